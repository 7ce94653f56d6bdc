# =============================================================================
# constraints.sdc : one 384 MHz clock, ASAP7 units (ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 2604
set clock_port   [get_ports clk_i]

create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty 50 [get_clocks clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# Partners launch from and capture into flops of the same clock, with a fifth
# of the period on their side of the boundary. A partner's launch changes an
# input no sooner than 20 ps after the edge, and its capture needs every
# output held for 26 ps after the edge (1 % of the period, above the 20 ps
# hold time of the library's flops without scan).
set reset_port   [get_ports rst_ni]
set data_inputs  [delete_from_list [all_inputs] [list $clock_port $reset_port]]
set port_max     [expr {$clock_period * 0.2}]
set port_min     20
set port_hold    26

set_input_delay  -max $port_max           -clock clk $data_inputs
set_input_delay  -min $port_min           -clock clk $data_inputs
set_output_delay -max $port_max           -clock clk [all_outputs]
set_output_delay -min [expr {-$port_hold}] -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# The integrator releases rst_ni from a flop of clk_i, so it gets the budget
# of a data input. Its release is timed by the recovery and removal checks at
# the clear pin of every flop, which the timing scripts keep on.
set_input_delay  -max $port_max           -clock clk $reset_port
set_input_delay  -min $port_min           -clock clk $reset_port

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
