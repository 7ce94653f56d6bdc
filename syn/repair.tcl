# =============================================================================
# repair.tcl : slow-corner setup timing after buffering (repair_design)
# =============================================================================
# The netlist of the flow's synthesis step has no buffer trees: a net with a
# fanout of thousands is timed as one slow driver. This view buffers and
# sizes for slew, capacitance and fanout (no placement, wire-load estimate)
# with gain-based buffering, without which nets to macro pins keep no buffers,
# and times the result again, as a closer figure for what layout will give.

set syn_dir $::env(CTM_SYN_DIR)
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
set report  $::env(CTM_REPORT)

foreach group {AO INVBUF OA SEQ SIMPLE} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib*] {
    read_liberty $lib
  }
}
set macro_file [open $syn_dir/macros.txt]
foreach macro [split [string trim [read $macro_file]]] {
  read_liberty $lib_dir/$macro.lib
}
close $macro_file

read_db $::env(CTM_ODB)
read_sdc $syn_dir/constraints.sdc
set sta_recovery_removal_checks_enabled 0

repair_design -buffer_gain 4.0

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report.full
report_tns > $report.summary
report_wns >> $report.summary

# Worst path into every failing endpoint, one line each
set out [open $report w]
foreach path [find_timing_paths -path_delay max -group_path_count 10000000 \
                -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 0] {
  puts $out [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
close $out
