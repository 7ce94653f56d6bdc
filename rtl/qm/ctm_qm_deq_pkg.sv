// =============================================================================
// ctm_qm_deq_pkg.sv : dequeue pipeline types and helpers
// =============================================================================

package ctm_qm_deq_pkg;

  import ctm_pkg::*;
  import ctm_qm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned PipeQueues = NumQueues / NumPipes;
  localparam int unsigned DeqTags = 32;
  localparam int unsigned DeqTagWidth = 5;
  localparam int unsigned XqDepth = 16;
  localparam int unsigned LinkTags = XqDepth + 4;
  localparam int unsigned SegDepth = 8;
  localparam int unsigned CommitDelay = 2;
  localparam int unsigned BlReserve = 2 * (CommitDelay + 2);
  localparam int unsigned BlDepth = DeqTags + BlReserve;
  localparam int unsigned RecipWidth = 16;
  localparam int unsigned RatioWidth = 16;
  localparam int unsigned RatioFrac = 8;
  localparam int unsigned TableCells = 64;
  localparam int unsigned SlotPosWidth = 4;
  localparam int unsigned ErrSources = 5;
  localparam int unsigned ReadIdWidth = 3;
  localparam int unsigned HitWidth = 4;

  typedef logic [PipeQueueWidth-1:0] pipe_queue_t;
  typedef logic [DeqTagWidth-1:0] deq_tag_t;
  typedef logic [SlotPosWidth-1:0] slot_pos_t;
  typedef logic [RatioWidth-1:0] ratio_t;
  typedef logic [ReadIdWidth-1:0] read_id_t;
  typedef logic [HitWidth-1:0] event_hits_t;

  // Commits or linked count broadcasts of one clock, by lane
  typedef struct packed {
    logic [NumPipes-1:0]   valid;
    queue_t [NumPipes-1:0] queue;
  } lane_events_t;

  // ---------------------------------------------------------------------------
  // Cached head link entry (owner dropped, checked on every read)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    node_t    next;
    qm_body_t body;
  } head_entry_t;

  // ---------------------------------------------------------------------------
  // Head state, one word per queue of the pipe
  // ---------------------------------------------------------------------------
  // slot 8 is a head parked after slot 7; base is the first packet start of
  // the node (8 when no packet starts there); cov is the committed count the
  // cached entry is known to describe; fresh_seen holds the fresh table
  // toggles as they were when the last fresh chain was taken.
  typedef struct packed {
    logic                quar;
    logic                drained;
    logic                broken;
    logic [NumPipes-1:0] fresh_seen;
    logic [1:0]          epoch;
    pkt_count_t          consumed;
    node_t               node;
    slot_pos_t           slot;
    slot_pos_t           base;
    logic                cached;
    pkt_count_t          cov;
    head_entry_t         entry;
  } head_state_t;

  localparam int unsigned HeadStateWidth = $bits(head_state_t);

  // ---------------------------------------------------------------------------
  // Node layout and context
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SlotsPerNode-1:0]        start;
    logic [SlotsPerNode-1:0]        cont;
    slot_count_t [SlotsPerNode-1:0] slots;
    cells_t [SlotsPerNode-1:0]      cells;
    beats_t [SlotsPerNode-1:0]      beats;
  } node_layout_t;

  typedef struct packed {
    node_t                      node;
    slot_pos_t                  base;
    head_entry_t                entry;
    node_layout_t               layout;
    charge_t [SlotsPerNode-1:0] charge;
  } node_ctx_t;

  // ---------------------------------------------------------------------------
  // Op on its way from the head lookup to the executor
  // ---------------------------------------------------------------------------
  // Op entering the lookup: a scheduler op or a containment op
  typedef struct packed {
    qm_ctl_kind_e ctl;
    queue_t       queue;
    deficit_t     deficit;
  } deq_in_op_t;

  typedef struct packed {
    qm_ctl_kind_e ctl;
    queue_t       queue;
    deq_tag_t     tag;
    deficit_t     deficit;
    pkt_count_t   committed;
    head_state_t  head;
    logic         need_read;
    logic         fault;
  } deq_xop_t;

  // Executor result: response, new head state and tag
  typedef struct packed {
    qm_ctl_kind_e ctl;
    logic         complete;
    logic         brk;
    deq_tag_t     tag;
    deq_rsp_t     rsp;
    head_state_t  head;
  } deq_done_t;

  // Link read bookkeeping, in request order: exec marks a successor read,
  // whose response goes to the owner of its read id
  typedef struct packed {
    logic      exec;
    read_id_t  id;
    node_t     node;
    slot_pos_t base;
    queue_t    queue;
  } link_tag_t;

  // Successor entry read ahead of its use
  typedef struct packed {
    logic      pending;
    logic      ready;
    logic      fault;
    err_code_e code;
    slot_pos_t base;
    read_id_t  id;
  } prefetch_t;

  typedef struct packed {
    logic      known;
    slot_pos_t base;
  } successor_t;

  // Link response held for the lookup path
  typedef struct packed {
    link_entry_t entry;
    logic        err_double;
  } link_hold_t;

  // ---------------------------------------------------------------------------
  // Executor op state
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    qm_ctl_kind_e        ctl;
    logic                quar;
    logic                marker_due;
    logic                complete;
    logic                brk;
    logic                walk_marked;
    queue_t              queue;
    deq_tag_t            tag;
    deficit_t            deficit;
    deficit_t            rem;
    op_charge_t          sum;
    op_pkts_t            taken;
    pkt_count_t          committed;
    pkt_count_t          consumed;
    pkt_count_t          linked;
    logic [1:0]          epoch;
    logic                drained;
    logic                broken;
    logic [NumPipes-1:0] fresh_seen;
    node_t               node;
    slot_pos_t           slot;
    slot_pos_t           base;
    logic                ctx_ok;
    pkt_count_t          cov;
    logic                mid;
    cells_t              rem_cells;
    cells_t              pkt_cells;
    charge_t             pkt_charge;
    port_t               pkt_port;
    logic                wait_rsp;
    logic                req;
    slot_pos_t           rd_base;
    node_t               rd_node;
    logic                abort;
  } exec_state_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic pipe_queue_t pipe_queue(queue_t queue);
    pipe_t pipe_unused;
    pipe_unused = queue_pipe(queue);
    return queue[PipeQueueWidth-1:0];
  endfunction

  // A lane copy written this clock for the queue of a stage
  function automatic logic queue_hit(logic valid, queue_t written, queue_t queue);
    return valid && (written == queue);
  endfunction

  // Counts are modular: a is newer than or equal to b when a - b is not negative
  function automatic logic count_newer(pkt_count_t a, pkt_count_t b);
    pkt_count_t diff;
    diff = a - b;
    return !diff[PktCountWidth-1];
  endfunction

  // Events of one queue among the lane events of a clock
  function automatic event_hits_t event_hits(lane_events_t events, queue_t queue);
    event_hits_t hits;
    hits = '0;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      if (events.valid[lane] && (events.queue[lane] == queue)) begin
        hits = hits + event_hits_t'(1);
      end
    end
    return hits;
  endfunction

  // Sequence number the newest event of a queue in a clock carries
  function automatic pkt_count_t event_seq(logic [NumPipes-1:0] valid, queue_t [NumPipes-1:0] queue,
                                           pkt_count_t [NumPipes-1:0] seq, queue_t match);
    pkt_count_t newest;
    newest = '0;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      if (valid[lane] && (queue[lane] == match)) begin
        newest = seq[lane];
      end
    end
    return newest;
  endfunction

  function automatic head_entry_t entry_from_link(link_entry_t entry);
    head_entry_t                head;
    logic        [QueueWidth:0] owner_unused;
    owner_unused         = {entry.owner_valid, entry.owner};
    head.next            = entry.next;
    head.body.ami        = entry.ami;
    head.body.fill       = entry.fill;
    head.body.cum_bytes  = entry.cum_bytes;
    head.body.cum_cells  = entry.cum_cells;
    head.body.last_beats = entry.last_beats;
    head.body.in_port    = entry.in_port;
    return head;
  endfunction

  // Packets starting in a node: boundaries from the AMI mask, the cell count
  // of the last one from the cumulative count, so it may run into the next node.
  function automatic node_layout_t node_layout(
      logic [SlotsPerNode-1:0] ami, slot_count_t fill, logic [CumCellsWidth-1:0] cum_cells,
      logic [SlotsPerNode-1:0][2:0] last_beats, slot_pos_t base);
    node_layout_t                    layout;
    logic         [SlotsPerNode-1:0] start;
    slot_pos_t                       next_start;
    logic         [ CumCellsWidth:0] last_cells;
    logic         [             2:0] end_slot;
    slot_pos_t                       span;

    for (int unsigned slot = 0; slot < SlotsPerNode; slot++) begin
      start[slot] = (slot_pos_t'(slot) >= base) && (slot_pos_t'(slot) < slot_pos_t'(fill)) &&
                    ((slot_pos_t'(slot) == base) ||
                     ((slot > 0) && (ami[slot] != ami[(slot + 7) % 8])));
    end

    layout       = '0;
    layout.start = start;
    for (int unsigned slot = 0; slot < SlotsPerNode; slot++) begin
      next_start = slot_pos_t'(SlotsPerNode);
      for (int unsigned later = SlotsPerNode - 1; later > slot; later--) begin
        if (start[later]) begin
          next_start = slot_pos_t'(later);
        end
      end
      last_cells = {1'b0, cum_cells} - (CumCellsWidth + 1)'(slot_pos_t'(slot) - base);
      span       = next_start - slot_pos_t'(slot);
      if (next_start != slot_pos_t'(SlotsPerNode)) begin
        layout.slots[slot] = slot_count_t'(span);
        layout.cells[slot] = cells_t'(span);
        layout.cont[slot]  = 1'b0;
      end else if (last_cells > (CumCellsWidth + 1)'(SlotsPerNode - slot)) begin
        layout.slots[slot] = slot_count_t'(SlotsPerNode - slot);
        layout.cells[slot] = cells_t'(last_cells);
        layout.cont[slot]  = 1'b1;
      end else begin
        layout.slots[slot] = slot_count_t'(last_cells);
        layout.cells[slot] = cells_t'(last_cells);
        layout.cont[slot]  = 1'b0;
      end
      end_slot           = 3'(slot_pos_t'(slot) + slot_pos_t'(layout.slots[slot]) - slot_pos_t'(1));
      layout.beats[slot] = beats_t'(last_beats[end_slot]) + beats_t'(1);
    end
    return layout;
  endfunction

  // The successor is linked once a committed packet lies beyond the packets
  // that end in this node; the entry was read with every committed packet in it.
  function automatic successor_t successor(
      logic [SlotsPerNode-1:0] start, logic [SlotsPerNode-1:0] cont,
      slot_count_t [SlotsPerNode-1:0] slots, cells_t [SlotsPerNode-1:0] cells, slot_count_t fill,
      slot_pos_t slot, pkt_count_t visible);
    successor_t       result;
    logic       [3:0] starts_left;
    logic       [3:0] ends_left;
    logic       [2:0] last_start;
    logic             last_cont;
    cells_t           last_rest;
    starts_left = '0;
    last_start  = '0;
    for (int unsigned index = 0; index < SlotsPerNode; index++) begin
      if (start[index]) begin
        last_start = 3'(index);
        if (slot_pos_t'(index) >= slot) begin
          starts_left = starts_left + 4'd1;
        end
      end
    end
    last_cont = (start != '0) && cont[last_start] && (slot_pos_t'(last_start) >= slot);
    last_rest = cells[last_start] - cells_t'(slots[last_start]);
    ends_left = starts_left - 4'(last_cont);
    result.known = (fill == slot_count_t'(SlotsPerNode)) && (visible > pkt_count_t'(ends_left));
    result.base  = !last_cont ? '0 :
                   (last_rest >= cells_t'(SlotsPerNode)) ? slot_pos_t'(SlotsPerNode) :
                   slot_pos_t'(last_rest);
    return result;
  endfunction

endpackage
