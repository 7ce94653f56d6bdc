// =============================================================================
// ctm_bufm_pkg.sv : free-node manager sizes and types
// =============================================================================

package ctm_bufm_pkg;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  // ---------------------------------------------------------------------------
  // Per-channel lists
  // ---------------------------------------------------------------------------
  localparam int unsigned CacheDepth = 32;
  localparam int unsigned CachePtrWidth = 5;
  localparam int unsigned CacheCountWidth = 6;
  localparam int unsigned SpillMark = 16;
  localparam int unsigned RefillMark = 4;
  localparam int unsigned ReadyDepth = 4;
  localparam int unsigned ReadyPtrWidth = 2;
  localparam int unsigned ReadyCountWidth = 3;
  localparam int unsigned FreeCheckDelay = 4;
  localparam int unsigned TakenCount = FreeCheckDelay * NumPipes;
  localparam int unsigned HoldCount = ReadyDepth + NumPipes + TakenCount;
  localparam int unsigned FlightWidth = 3;
  localparam int unsigned RefillReserve = 1;
  localparam int unsigned AuditMarks = 4;
  localparam int unsigned MarkSources = AuditMarks + 1;
  localparam int unsigned MarkDepth = 8;
  localparam int unsigned MarkCountWidth = 4;
  localparam int unsigned MarkLostWidth = $clog2(MarkSources + 1);
  localparam int unsigned RebuildWidth = 16;
  localparam int unsigned LocalStackMax = 2048;
  localparam int unsigned LocalStackDepth = (NodesPerChan < LocalStackMax) ? NodesPerChan :
                                                                             LocalStackMax;

  // ---------------------------------------------------------------------------
  // Free bitmap, one bit per node, set while allocated or held for allocation,
  // and the audit mark bit of the same node in the same word
  // ---------------------------------------------------------------------------
  localparam int unsigned WordBits = 64;
  localparam int unsigned WordBitWidth = 6;
  localparam int unsigned WordAddrWidth = NodeIndexWidth - WordBitWidth;
  localparam int unsigned BitmapWords = NodesPerChan / WordBits;
  localparam int unsigned ChanCountWidth = NodeIndexWidth + 1;

  typedef logic [ChanCountWidth-1:0] chan_count_t;
  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [WordBits-1:0] word_t;

  typedef struct packed {
    word_t mark;
    word_t used;
  } bitmap_entry_t;

  localparam int unsigned EntryBits = $bits(bitmap_entry_t);

  // One bitmap operation. With no kind bit set it is a free to check and
  // clear. A check sets the used bit, a mark sets the mark bit, and a sweep
  // releases the unmarked used nodes of the whole word, unless marks were lost.
  // A peek only reads the word for the scrubber. A quiet mark reports no
  // conflict. A repair rewrites a word with a double-bit error: on lane 0 it
  // clears copy 0, and with the sweep on lane 1 it writes the word from the
  // channel's remembered marks and frees.
  typedef struct packed {
    logic        valid;
    logic        check;
    logic        mark;
    logic        sweep;
    logic        peek;
    logic        repair;
    logic        rebuild;
    logic        keep_used;
    logic        range_err;
    logic        quiet;
    node_index_t index;
  } bitmap_op_t;

  // A queued audit mark. The marks of the unit's own takes, and marks that a
  // free of their node has met, are quiet.
  typedef struct packed {
    logic        quiet;
    node_index_t index;
  } mark_entry_t;

  typedef struct packed {
    logic        valid;
    logic        check;
    logic        mark;
    logic        sweep;
    logic        repair;
    logic        ok;
    logic        conflict;
    logic        ecc_single;
    logic        ecc_double;
    err_code_e   code;
    node_index_t index;
  } bitmap_res_t;

endpackage
