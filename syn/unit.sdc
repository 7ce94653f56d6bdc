# =============================================================================
# unit.sdc : one 384 MHz clock for unit layout, ASAP7 units (ps)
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
# Every port of a unit faces a flop of another unit on the same clock, so
# every boundary gets one budget. Each side of a boundary takes half the
# period, so a path between two units that pass their own runs fits in one
# clock. The earliest change is 1% of the period after the edge (above the
# 20 ps hold time of the library's flops without scan), so an input may
# change that soon and an output must not change sooner. The reset is timed
# as an input too, with recovery and removal checks at the flops it clears,
# because its release is synchronous to clk_i.
set inputs       [delete_from_list [all_inputs] $clock_port]
set port_share   0.5
set hold_share   0.01
set port_max     [expr {$clock_period * $port_share}]
set port_min     [expr {$clock_period * $hold_share}]

set_input_delay  -max $port_max           -clock clk $inputs
set_input_delay  -min $port_min           -clock clk $inputs
set_output_delay -max $port_max           -clock clk [all_outputs]
set_output_delay -min [expr {-$port_min}] -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
