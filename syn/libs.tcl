# =============================================================================
# libs.tcl : slow-corner cell and macro libraries
# =============================================================================

set lib_dir $::env(PLATFORM_DIR)/lib/NLDM

foreach group {AO INVBUF OA SEQ SIMPLE} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib*] {
    read_liberty $lib
  }
}

set macro_file [open $::env(CTM_SYN_DIR)/macros.txt]
foreach macro [split [string trim [read $macro_file]]] {
  read_liberty $lib_dir/$macro.lib
}
close $macro_file
