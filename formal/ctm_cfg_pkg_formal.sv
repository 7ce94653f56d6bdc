// =============================================================================
// ctm_cfg_pkg_formal.sv : small sizes for the formal proofs
// =============================================================================

package ctm_cfg_pkg;

  localparam int unsigned QueueIndexWidth = 1;
  localparam int unsigned NodeIndexWidth  = 2;
  localparam int unsigned ChanAddrWidth   = 13;
  localparam string       BuildName       = "F";

endpackage
