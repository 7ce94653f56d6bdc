// =============================================================================
// ctm_wr_pkg.sv : write path sizes and internal transactions
// =============================================================================

package ctm_wr_pkg;

  import ctm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned PlanFifoDepth = 4;
  localparam int unsigned WFifoLines = 32;
  localparam int unsigned WPtrWidth = $clog2(WFifoLines);
  localparam int unsigned WCountWidth = $clog2(WFifoLines + 1);
  localparam int unsigned AwFifoDepth = 16;
  localparam int unsigned BRespDepth = 2;
  localparam int unsigned WriteIdWidth = 4;
  localparam int unsigned RespLanes = 2;
  localparam int unsigned BusyFreeLines = 16;
  localparam int unsigned BusyOutstanding = 12;
  localparam int unsigned BusyAwCount = AwFifoDepth - 2;
  localparam int unsigned BeatIdxWidth = 2;
  localparam int unsigned BurstLenWidth = 3;

  typedef logic [WriteIdWidth-1:0] write_id_t;
  typedef logic [BeatIdxWidth-1:0] beat_idx_t;
  typedef logic [BurstLenWidth-1:0] burst_len_t;

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------
  // One buffer burst, queued for its channel's AW
  typedef struct packed {
    chan_addr_t  addr;
    burst_len_t  len;
    commit_tag_t tag;
  } wr_aw_t;

  // Front end request to a channel, granted per burst
  typedef struct packed {
    wr_aw_t aw;
    logic   two_lines;
  } wr_burst_t;

  // One staging line into a channel's W FIFO
  typedef struct packed {
    line_t     data;
    beat_idx_t last_beat;
    logic      burst_last;
  } wr_line_t;

  // Packet registration in the commit ROB, from its first burst
  typedef struct packed {
    commit_tag_t tag;
    cells_t      cells;
    queue_t      queue;
    pkt_count_t  seq;
    node_t       node;
    slot_t       slot;
  } wr_rob_init_t;

  // Write response of one burst
  typedef struct packed {
    commit_tag_t tag;
    logic        err;
  } wr_bresp_t;

endpackage
