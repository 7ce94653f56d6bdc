# =============================================================================
# checks.tcl : worst slack and failing endpoints of each timing check
# =============================================================================

# Setup and hold paths fall in the group of their clock, and recovery and
# removal paths in the asynchronous group of OpenSTA.
proc clock_groups {} {
  set clocks {}
  foreach clock [all_clocks] {
    lappend clocks [get_name $clock]
  }
  return $clocks
}

proc check_groups {} {
  set clocks [clock_groups]
  return [list setup max $clocks hold min $clocks \
            recovery max asynchronous removal min asynchronous]
}

# One line per check: name, worst slack (ps) and failing endpoints
proc write_checks {file_name} {
  set out [open $file_name w]
  foreach {check delay groups} [check_groups] {
    set worst ""
    set failing 0
    foreach group $groups {
      foreach path [find_timing_paths -path_delay $delay -path_group $group \
                      -group_path_count 1 -endpoint_path_count 1] {
        set slack [get_property $path slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
      incr failing [llength [find_timing_paths -path_delay $delay -path_group $group \
                               -group_path_count 10000000 -endpoint_path_count 1 \
                               -unique_paths_to_endpoint -slack_max 0]]
    }
    if {$worst eq ""} {
      puts $out [format "%-9s %10s %8d" $check none $failing]
    } else {
      puts $out [format "%-9s %10.1f %8d" $check $worst $failing]
    }
  }
  close $out
}
