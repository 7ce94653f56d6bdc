// =============================================================================
// ctm_cfg_pkg_pnr.sv : reduced sizes for place and route
// =============================================================================

package ctm_cfg_pkg;

  localparam int unsigned QueueIndexWidth = 5;
  localparam int unsigned NodeIndexWidth = 10;
  localparam int unsigned ChanAddrWidth = 21;
  localparam int unsigned ReadBurstPackets = 3;
  localparam string BuildName = "P";

endpackage
