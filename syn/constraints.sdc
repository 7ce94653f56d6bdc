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
# Partners are assumed to launch from and capture into flops of the same
# clock, with a fifth of the period on their side of the boundary.
set data_inputs  [delete_from_list [all_inputs] [list $clock_port [get_ports rst_ni]]]
set port_max     [expr {$clock_period * 0.2}]
set port_min     20

set_input_delay  -max $port_max -clock clk $data_inputs
set_input_delay  -min $port_min -clock clk $data_inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $port_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# The reset input is asynchronous and passes through the reset synchronizer,
# and its tree is built during layout, so no path starts at it.
set_false_path -from [get_ports rst_ni]
