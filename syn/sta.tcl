# =============================================================================
# sta.tcl : slow-corner timing of a synthesized netlist
# =============================================================================

set syn_dir $::env(CTM_SYN_DIR)
set report  $::env(CTM_REPORT)

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------
source $syn_dir/libs.tcl

read_verilog $::env(CTM_NETLIST)
link_design $::env(CTM_TOP)
# CTM_SDC names other constraints, such as those of a unit timed alone
set sdc $syn_dir/constraints.sdc
if {[info exists ::env(CTM_SDC)]} {
  set sdc $::env(CTM_SDC)
}
read_sdc $sdc

# The release of rst_ni is timed at the clear pin of every flop
set sta_recovery_removal_checks_enabled 1

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
source $syn_dir/checks.tcl

report_checks -path_delay min_max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report.full
report_tns > $report.summary
report_wns >> $report.summary
report_tns -min >> $report.summary
report_wns -min >> $report.summary
write_checks $report.checks

# Worst setup path into every endpoint, one line each
set out [open $report w]
foreach path [find_timing_paths -path_delay max -path_group [clock_groups] \
                -group_path_count 10000000 -endpoint_path_count 1 \
                -unique_paths_to_endpoint] {
  puts $out [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
close $out
