# =============================================================================
# unit_report.tcl : worst slack per corner and routing state of a unit
# =============================================================================

set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set stream        [open $corner_report w]
puts $stream [format "setup_slack_WC %.1f" [worst_slack -max -corner WC]]
puts $stream [format "hold_slack_BC  %.1f" [worst_slack -min -corner BC]]
puts $stream [format "setup_slack_BC %.1f" [worst_slack -max -corner BC]]
puts $stream [format "hold_slack_WC  %.1f" [worst_slack -min -corner WC]]
puts $stream [format "routed         %d"   [design_is_routed]]
close $stream
