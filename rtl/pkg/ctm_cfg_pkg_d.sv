// =============================================================================
// ctm_cfg_pkg_d.sv : sizes for build D (external memory)
// =============================================================================

package ctm_cfg_pkg;

  localparam int unsigned QueueIndexWidth = 9;
  localparam int unsigned NodeIndexWidth = 15;
  localparam int unsigned ChanAddrWidth = 26;
  localparam int unsigned ReadBurstPackets = 3;
  localparam string BuildName = "D";

endpackage
