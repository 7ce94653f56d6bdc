# =============================================================================
# keep_units.tcl : keep unit boundaries for per-unit figures
# =============================================================================

# Elaboration names each instance's module after its path, so units are
# matched on the name before the first dollar sign.
set units {ctm_core ctm_ing ctm_adm ctm_bufm ctm_qm ctm_wr ctm_sch ctm_rd ctm_egr
           ctm_csr ctm_ras ctm_sram_chan}

foreach module [yosys tee -q -s result.string select -list-mod *] {
  if {[lsearch -exact $units [lindex [split $module "\$"] 0]] >= 0} {
    rtlil::set_attr -mod -uint $module keep_hierarchy 1
  }
}
