// =============================================================================
// ctm_qm_enq_pkg.sv : enqueue pipeline and tail state types
// =============================================================================

package ctm_qm_enq_pkg;

  import ctm_pkg::*;
  import ctm_qm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned EnqLanes = 2;
  localparam int unsigned EnqFifoDepth = 32;
  localparam int unsigned EnqFifoCountWidth = $clog2(EnqFifoDepth + 1);
  localparam int unsigned PlanFifoDepth = 8;
  localparam int unsigned ReadSlots = 4;
  localparam int unsigned ReadSlotWidth = 2;
  localparam int unsigned HistoryGroups = ReadSlots + 1;
  localparam int unsigned TailReadLatency = 3;
  localparam int unsigned NodeRetDelay = 2;
  localparam int unsigned EpochWidth = 2;
  localparam int unsigned RecordWidth = 3;
  localparam int unsigned PosWidth = 6;
  localparam int unsigned OutstandWidth = CommitTagWidth + 1;
  localparam int unsigned TailErrSources = 6;
  localparam int unsigned LinkErrSources = 1 + StackPorts;
  localparam int unsigned InitClocksMax = 4096;

  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [RecordWidth-1:0] record_count_t;
  typedef logic [PosWidth-1:0] slot_pos6_t;
  typedef logic [ReadSlotWidth-1:0] read_slot_t;

  // ---------------------------------------------------------------------------
  // Tail state, one word per queue
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    epoch_t     epoch;
    node_t      node;
    logic       pol;
    pkt_count_t count;
    qm_body_t   body;
  } qm_tail_t;

  localparam int unsigned TailWidth = $bits(qm_tail_t);

  // ---------------------------------------------------------------------------
  // Where a packet starts
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    StartContinue = 2'd0,
    StartAppend   = 2'd1,
    StartFresh    = 2'd2
  } start_mode_e;

  // ---------------------------------------------------------------------------
  // Packet context from the slot stage to the node stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic          valid;
    queue_t        queue;
    pipe_t         pipe;
    port_t         in_port;
    len_t          length;
    logic          ecn;
    cells_t        cells;
    stg_line_t     stg_line;
    node_res_t     nodes;
    commit_tag_t   tag;
    pkt_count_t    seq;
    start_mode_e   mode;
    logic          chained;
    node_t         tail_node;
    qm_body_t      old_body;
    slot_t         first_slot;
    record_count_t records;
    slot_count_t   last_fill;
    logic          pol;
    epoch_t        epoch;
    qm_body_t      body_first;
    qm_body_t      body_last;
  } qm_ctx_t;

  // ---------------------------------------------------------------------------
  // Forwarding record of a finished packet
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic     valid;
    queue_t   queue;
    qm_tail_t tail;
  } qm_fwd_t;

  // ---------------------------------------------------------------------------
  // Link memory write
  // ---------------------------------------------------------------------------
  typedef struct packed {
    node_t       node;
    link_entry_t entry;
  } qm_link_wr_t;

  function automatic link_entry_t make_entry(node_t next, queue_t owner, qm_body_t body);
    link_entry_t entry;
    entry.next        = next;
    entry.owner_valid = 1'b1;
    entry.owner       = owner;
    entry.ami         = body.ami;
    entry.fill        = body.fill;
    entry.cum_bytes   = body.cum_bytes;
    entry.cum_cells   = body.cum_cells;
    entry.last_beats  = body.last_beats;
    entry.in_port     = body.in_port;
    return entry;
  endfunction

  // Banks needed so that a sweep of every word fits the initialization time
  function automatic int unsigned init_banks(int unsigned depth);
    return (depth > InitClocksMax) ? depth / InitClocksMax : 1;
  endfunction

endpackage
