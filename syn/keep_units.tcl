# =============================================================================
# keep_units.tcl : keep unit boundaries for per-unit figures
# =============================================================================

# Elaboration names each instance's module after its path, so modules are
# matched on the name before the first dollar sign. The submodules of every
# unit and the RAM wrappers are kept as well, because ABC maps one module at
# a time and a whole queue manager exhausts memory.
set units {ctm_core ctm_ing ctm_adm ctm_bufm ctm_qm ctm_wr ctm_sch ctm_rd ctm_egr ctm_cnt
           ctm_csr ctm_ras ctm_sram_chan}

foreach module [yosys tee -q -s result.string select -list-mod *] {
  set base [lindex [split $module "\$"] 0]
  set kept [expr {[lsearch -exact $units $base] >= 0 || [string match ctm_ram_* $base]}]
  foreach unit $units {
    if {[string match ${unit}_* $base]} {
      set kept 1
    }
  }
  if {$kept} {
    rtlil::set_attr -mod -uint $module keep_hierarchy 1
  }
}
