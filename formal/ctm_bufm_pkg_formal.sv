// =============================================================================
// ctm_bufm_pkg_formal.sv : free-node manager sizes for the formal proof
// =============================================================================

package ctm_bufm_pkg;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  // ---------------------------------------------------------------------------
  // Per-channel lists
  // ---------------------------------------------------------------------------
  localparam int unsigned CacheDepth      = 4;
  localparam int unsigned CachePtrWidth   = 2;
  localparam int unsigned CacheCountWidth = 3;
  localparam int unsigned SpillMark       = 2;
  localparam int unsigned RefillMark      = 1;
  localparam int unsigned ReadyDepth      = 4;
  localparam int unsigned ReadyPtrWidth   = 2;
  localparam int unsigned ReadyCountWidth = 3;
  localparam int unsigned HoldCount       = ReadyDepth + NumPipes;

  // ---------------------------------------------------------------------------
  // Free bitmap, two words of four bits per channel
  // ---------------------------------------------------------------------------
  localparam int unsigned WordBits       = 4;
  localparam int unsigned WordBitWidth   = 2;
  localparam int unsigned WordAddrWidth  = NodeIndexWidth - WordBitWidth;
  localparam int unsigned BitmapWords    = NodesPerChan / WordBits;
  localparam int unsigned ChanCountWidth = NodeIndexWidth + 1;

  typedef logic [ChanCountWidth-1:0] chan_count_t;
  typedef logic [WordAddrWidth-1:0]  word_addr_t;
  typedef logic [WordBits-1:0]       word_t;

  typedef struct packed {
    logic        valid;
    logic        check;
    logic        range_err;
    node_index_t index;
  } bitmap_op_t;

  typedef struct packed {
    logic        valid;
    logic        check;
    logic        ok;
    err_code_e   code;
    node_index_t index;
  } bitmap_res_t;

endpackage
