# =============================================================================
# repair.tcl : slow-corner timing after buffering (repair_design)
# =============================================================================
# The netlist of the flow's synthesis step has no buffer trees: a net with a
# fanout of thousands is timed as one slow driver. This view buffers and
# sizes for slew, capacitance and fanout (no placement, wire-load estimate)
# and times the result again, as a closer figure for what layout will give.
# Buffering needs a gain, without which nets to macro pins keep no buffers.

set syn_dir $::env(CTM_SYN_DIR)
set report  $::env(CTM_REPORT)

source $syn_dir/libs.tcl

read_db $::env(CTM_ODB)
# CTM_SDC names other constraints, such as those of a unit timed alone
set sdc $syn_dir/constraints.sdc
if {[info exists ::env(CTM_SDC)]} {
  set sdc $::env(CTM_SDC)
}
read_sdc $sdc
set sta_recovery_removal_checks_enabled 1

repair_design -buffer_gain 4.0

source $syn_dir/checks.tcl

report_checks -path_delay min_max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report.full
report_tns > $report.summary
report_wns >> $report.summary
report_tns -min >> $report.summary
report_wns -min >> $report.summary
write_checks $report.checks

# Worst setup path into every failing endpoint, one line each
set out [open $report w]
foreach path [find_timing_paths -path_delay max -path_group [clock_groups] \
                -group_path_count 10000000 -endpoint_path_count 1 \
                -unique_paths_to_endpoint -slack_max 0] {
  puts $out [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
close $out
