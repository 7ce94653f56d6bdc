// =============================================================================
// ctm_cfg_pkg_formal.sv : small sizes for the formal proofs
// =============================================================================

package ctm_cfg_pkg;

  localparam int unsigned QueueIndexWidth = 1;
  localparam int unsigned NodeIndexWidth  = 3;
  localparam int unsigned ChanAddrWidth   = 14;
  localparam string       BuildName       = "F";

endpackage
