// =============================================================================
// ctm_cfg_pkg_s.sv : sizes for build S (on-chip buffer)
// =============================================================================

package ctm_cfg_pkg;

  localparam int unsigned QueueIndexWidth = 9;
  localparam int unsigned NodeIndexWidth = 9;
  localparam int unsigned ChanAddrWidth = 20;
  localparam int unsigned ReadBurstPackets = 1;
  localparam string BuildName = "S";

endpackage
