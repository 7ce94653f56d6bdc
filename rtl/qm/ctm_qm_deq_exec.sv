// =============================================================================
// ctm_qm_deq_exec.sv : dequeue executor, one segment record per clock
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_deq_exec
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_deq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Next op with its head node context
  input  logic                      in_valid_i,
  input  deq_xop_t                  in_op_i,
  input  node_ctx_t                 in_ctx_i,
  input  logic                      in_ctx_ok_i,
  input  pkt_count_t [NumPipes-1:0] in_linked_i,
  input  pkt_count_t                in_linked_inc_i,
  input  prefetch_t                 in_pf_i,
  input  node_ctx_t                 in_pf_ctx_i,
  output logic                      in_take_o,

  // Linked count broadcasts and enqueues in flight
  input logic         [  NumPipes-1:0] lnk_cnt_valid_i,
  input qm_lnk_cnt_t  [  NumPipes-1:0] lnk_cnt_i,
  input qm_inflight_t [QmInflight-1:0] enq_inflight_i,

  // Successor reads
  output logic      rd_req_valid_o,
  output node_t     rd_req_node_o,
  input  logic      rd_req_taken_i,
  output slot_pos_t rd_base_o,
  output queue_t    rd_queue_o,
  input  read_id_t  rd_req_id_i,
  input  logic      rd_spec_ok_i,
  output logic      rd_wait_o,
  output read_id_t  rd_wait_id_o,
  input  logic      rd_rsp_valid_i,
  input  node_ctx_t rd_rsp_ctx_i,
  input  logic      rd_rsp_fault_i,
  input  err_code_e rd_rsp_code_i,

  // Segment records
  input  logic seg_room_i,
  output logic seg_push_o,
  output seg_t seg_o,

  output logic  mark_valid_o,
  output node_t mark_node_o,

  output logic      drain_valid_o,
  output qm_drain_t drain_o,
  output logic      done_valid_o,
  output deq_done_t done_o,
  output logic      err_valid_o,
  output err_evt_t  err_o
);

  localparam slot_pos_t SlotEnd = slot_pos_t'(SlotsPerNode);
  localparam op_pkts_t TakenMax = op_pkts_t'(MaxPktsPerOp);
  localparam cells_t CellsInNode = cells_t'(SlotsPerNode);

  // ---------------------------------------------------------------------------
  // Op state
  // ---------------------------------------------------------------------------
  exec_state_t state_q, state_d;
  node_ctx_t ctx_q, ctx_d;

  // ---------------------------------------------------------------------------
  // Decision inputs
  // ---------------------------------------------------------------------------
  pkt_count_t                  newest_linked;
  lane_events_t                lc_now;
  pkt_count_t   [NumPipes-1:0] lc_seq;
  logic                        enq_busy;
  logic                        avail;
  logic         [         2:0] head;
  node_layout_t                layout;
  charge_t                     head_charge;

  always_comb begin
    newest_linked = state_q.linked;
    lc_now.valid  = lnk_cnt_valid_i;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      lc_now.queue[lane] = lnk_cnt_i[lane].queue;
      lc_seq[lane]       = lnk_cnt_i[lane].seq;
    end
    enq_busy = 1'b0;
    for (int unsigned idx = 0; idx < QmInflight; idx++) begin
      if (enq_inflight_i[idx].valid && (enq_inflight_i[idx].queue == state_q.queue)) begin
        enq_busy = 1'b1;
      end
    end
    avail       = (state_q.consumed != state_q.committed);
    head        = state_q.slot[2:0];
    layout      = ctx_q.layout;
    head_charge = ctx_q.charge[head];
  end

  // ---------------------------------------------------------------------------
  // Successor of the current node
  // ---------------------------------------------------------------------------
  prefetch_t pf_q, pf_d;
  node_ctx_t pf_ctx_q, pf_ctx_d;
  successor_t next_node;

  assign next_node = successor(
      ctx_q.layout.start,
      ctx_q.layout.cont,
      ctx_q.layout.slots,
      ctx_q.layout.cells,
      ctx_q.entry.body.fill,
      state_q.slot,
      state_q.committed - state_q.consumed
  );

  // ---------------------------------------------------------------------------
  // Action of this clock
  // ---------------------------------------------------------------------------
  logic      finish;
  logic      empty;
  logic      fit_stop;
  charge_t   next_charge;
  logic      drain;
  logic      drain_quiet;
  logic      fault;
  err_code_e fault_code;
  logic      flush;
  logic      walk;
  logic      bulk;
  logic      settled;
  logic      rec_free;

  // Working values for the packet at the head
  slot_pos_t   end_slot;
  slot_pos_t   after_slot;
  pkt_count_t  done_count;
  logic        more;
  logic        ends_node;
  logic        pkt_done;
  logic        room_for_more;
  cells_t      rem_cells;
  logic        last_part;
  slot_count_t part_slots;
  cells_t      left_cells;

  // Move to the successor node: from the prefetched entry, by waiting for the
  // prefetch, or by a new read; go means the op continues in that node
  logic      advance;
  logic      advance_go;
  slot_pos_t advance_base;
  logic      pf_use_fault;
  logic      arrive_fault;

  always_comb begin
    state_d       = state_q;
    ctx_d         = ctx_q;
    finish        = 1'b0;
    empty         = 1'b0;
    fit_stop      = 1'b0;
    next_charge   = '0;
    drain         = 1'b0;
    drain_quiet   = 1'b0;
    fault         = 1'b0;
    fault_code    = ErrNone;
    seg_push_o    = 1'b0;
    seg_o         = '0;
    seg_o.queue   = state_q.queue;
    end_slot      = '0;
    after_slot    = '0;
    done_count    = state_q.consumed;
    more          = 1'b0;
    ends_node     = 1'b0;
    pkt_done      = 1'b0;
    room_for_more = 1'b0;
    rem_cells     = state_q.rem_cells;
    last_part     = 1'b0;
    part_slots    = '0;
    left_cells    = '0;
    advance       = 1'b0;
    advance_go    = 1'b0;
    advance_base  = '0;
    pf_use_fault  = 1'b0;
    arrive_fault  = 1'b0;
    pf_d          = pf_q;
    pf_ctx_d      = pf_ctx_q;
    rec_free      = 1'b0;

    // A flush consumes every committed packet without reading it and sends a
    // release record for each node it leaves; it completes only when nothing
    // of the queue is left to link, else the op ends and is issued again.
    flush        = (state_q.ctl == CtlFlush);
    walk         = (state_q.ctl == CtlWalk);
    bulk         = flush || walk;
    settled      = (state_q.committed == newest_linked) && !enq_busy;
    mark_valid_o = 1'b0;
    mark_node_o  = state_q.node;

    if (!state_q.valid || state_q.wait_rsp) begin
      // idle or waiting for a successor entry
    end else if (state_q.marker_due) begin
      // Marker behind the releases of a completed flush, or an audit marker
      if (seg_room_i) begin
        seg_push_o      = 1'b1;
        seg_o.kind      = SegMarker;
        seg_o.pkt_first = (state_q.ctl == CtlMarker);
        finish          = 1'b1;
        empty           = 1'b1;
      end
    end else if (state_q.ctl == CtlQuar) begin
      state_d.quar = 1'b1;
      finish       = 1'b1;
      empty        = 1'b1;
    end else if (state_q.ctl == CtlRelease) begin
      state_d.quar = 1'b0;
      finish       = 1'b1;
      empty        = 1'b1;
    end else if (state_q.ctl == CtlMarker) begin
      state_d.marker_due = 1'b1;
    end else if (walk && !state_q.walk_marked) begin
      // An audit walk marks the head node first, unless the queue holds none
      // or its entry is bad, and never changes the queue
      mark_valid_o        = !state_q.drained && !state_q.broken;
      state_d.walk_marked = 1'b1;
    end else if (state_q.broken && walk) begin
      state_d.brk = 1'b1;
      finish      = 1'b1;
      empty       = 1'b1;
    end else if (state_q.abort) begin
      // Chain broke after the packet's first record: close it for egress
      if (seg_room_i) begin
        seg_push_o     = 1'b1;
        seg_o.kind     = SegAbort;
        seg_o.node     = state_q.node;
        seg_o.pkt_last = 1'b1;
        seg_o.in_port  = state_q.pkt_port;
        seg_o.cells    = state_q.pkt_cells;
        seg_o.charge   = state_q.pkt_charge;
        state_d.abort  = 1'b0;
        finish         = 1'b1;
        empty          = 1'b1;
      end
    end else if (state_q.broken && flush) begin
      // Nothing past a bad entry is released; the queue restarts empty
      if (settled) begin
        state_d.consumed   = state_q.committed;
        state_d.mid        = 1'b0;
        state_d.broken     = 1'b0;
        state_d.brk        = 1'b1;
        state_d.complete   = 1'b1;
        state_d.marker_due = 1'b1;
        drain              = !state_q.drained;
        drain_quiet        = 1'b1;
      end else begin
        finish = 1'b1;
        empty  = 1'b1;
      end
    end else if (state_q.broken || (state_q.quar && !bulk)) begin
      finish = 1'b1;
      empty  = 1'b1;
    end else if (state_q.mid) begin
      // Continuation of a packet into the node just read
      last_part  = (rem_cells <= CellsInNode);
      part_slots = last_part ? slot_count_t'(rem_cells) : slot_count_t'(SlotsPerNode);
      left_cells = rem_cells - CellsInNode;
      done_count = state_q.consumed + pkt_count_t'(last_part);
      more       = (done_count != state_q.committed);
      drain      = last_part && (done_count == newest_linked) && !enq_busy && !walk;
      rec_free   = !last_part || ((rem_cells == CellsInNode) && more) || drain;
      if (seg_room_i) begin
        seg_push_o = !walk && (!flush || rec_free);
        seg_o.kind = flush ? SegRelease : SegData;
        seg_o.node = state_q.node;
        seg_o.first_slot = '0;
        seg_o.slots = part_slots;
        seg_o.last_beats = last_part ?
            beats_t'(ctx_q.entry.body.last_beats[3'(rem_cells - cells_t'(1))]) + beats_t'(1) :
            beats_t'(BeatsPerBuffer);
        seg_o.pkt_last = last_part && !flush;
        seg_o.free_node = rec_free;
        seg_o.in_port = state_q.pkt_port;
        seg_o.cells = state_q.pkt_cells;
        seg_o.charge = state_q.pkt_charge;
        if (!last_part) begin
          state_d.rem_cells = left_cells;
          advance           = 1'b1;
          advance_go        = 1'b1;
          advance_base      = (left_cells >= CellsInNode) ? SlotEnd : slot_pos_t'(left_cells);
        end else begin
          state_d.mid      = 1'b0;
          state_d.consumed = done_count;
          if (rem_cells != CellsInNode) begin
            state_d.slot = slot_pos_t'(rem_cells);
          end else if (more) begin
            advance    = 1'b1;
            advance_go = bulk || (state_q.taken != TakenMax);
          end else begin
            state_d.slot = SlotEnd;
          end
          finish = !more || (!bulk && (state_q.taken == TakenMax));
          empty = (done_count == state_q.committed);
          next_charge = (more && (rem_cells < CellsInNode) &&
                         layout.start[3'(rem_cells)]) ? ctx_q.charge[3'(rem_cells)] : '0;
        end
      end
    end else if (!avail) begin
      // Nothing visible: the queue may drain, releasing its tail node
      drain = !state_q.drained && (state_q.consumed == newest_linked) && !enq_busy && !walk;
      if (walk) begin
        finish = 1'b1;
        empty  = 1'b1;
      end else if (flush && state_q.drained && settled) begin
        state_d.complete   = 1'b1;
        state_d.marker_due = 1'b1;
      end else if (!drain) begin
        finish = 1'b1;
        empty  = 1'b1;
      end else if (seg_room_i) begin
        seg_push_o      = 1'b1;
        seg_o.kind      = SegRelease;
        seg_o.node      = state_q.node;
        seg_o.free_node = 1'b1;
        finish          = 1'b1;
        empty           = 1'b1;
      end else begin
        drain = 1'b0;
      end
    end else if (!bulk && (state_q.taken == TakenMax)) begin
      finish = 1'b1;
      next_charge = (state_q.ctx_ok && (state_q.slot != SlotEnd) && layout.start[head]) ?
                    head_charge : '0;
    end else if (!state_q.ctx_ok) begin
      fault      = 1'b1;
      fault_code = ErrCountRange;
      finish     = !bulk;
      empty      = 1'b1;
    end else if (state_q.slot == SlotEnd) begin
      // Parked head: the successor is known now, so the old node is released
      if (seg_room_i) begin
        seg_push_o      = !walk;
        seg_o.kind      = SegRelease;
        seg_o.node      = state_q.node;
        seg_o.free_node = 1'b1;
        advance         = 1'b1;
        advance_go      = 1'b1;
      end
    end else if (!layout.start[head] || (layout.slots[head] == '0)) begin
      fault      = 1'b1;
      fault_code = ErrCountRange;
      finish     = !bulk;
      empty      = 1'b1;
    end else if (!bulk && (deficit_t'(head_charge) > state_q.rem)) begin
      finish      = 1'b1;
      fit_stop    = 1'b1;
      next_charge = head_charge;
    end else if (seg_room_i) begin
      // Take the packet at the head
      end_slot      = state_q.slot + slot_pos_t'(layout.slots[head]) - slot_pos_t'(1);
      after_slot    = end_slot + slot_pos_t'(1);
      pkt_done      = !layout.cont[head];
      done_count    = state_q.consumed + pkt_count_t'(pkt_done);
      more          = (done_count != state_q.committed);
      ends_node     = (after_slot == SlotEnd);
      room_for_more = bulk || ((state_q.taken + op_pkts_t'(1)) != TakenMax);
      drain         = pkt_done && (done_count == newest_linked) && !enq_busy && !walk;
      rec_free      = !pkt_done || (ends_node && more) || drain;

      seg_push_o       = !walk && (!flush || rec_free);
      seg_o.kind       = flush ? SegRelease : SegData;
      seg_o.node       = state_q.node;
      seg_o.first_slot = head;
      seg_o.slots      = layout.slots[head];
      seg_o.last_beats = pkt_done ? layout.beats[head] : beats_t'(BeatsPerBuffer);
      seg_o.pkt_first  = !flush;
      seg_o.pkt_last   = pkt_done && !flush;
      seg_o.free_node  = rec_free;
      seg_o.in_port    = ctx_q.entry.body.in_port[head];
      seg_o.cells      = layout.cells[head];
      seg_o.charge     = head_charge;

      if (!bulk) begin
        state_d.taken = state_q.taken + op_pkts_t'(1);
        state_d.rem   = state_q.rem - deficit_t'(head_charge);
        state_d.sum   = state_q.sum + op_charge_t'(head_charge);
      end

      if (!pkt_done) begin
        state_d.mid = 1'b1;
        state_d.rem_cells = layout.cells[head] - cells_t'(layout.slots[head]);
        state_d.pkt_cells = layout.cells[head];
        state_d.pkt_charge = head_charge;
        state_d.pkt_port = ctx_q.entry.body.in_port[head];
        advance = 1'b1;
        advance_go = 1'b1;
        advance_base       = (state_d.rem_cells >= CellsInNode) ? SlotEnd :
                             slot_pos_t'(state_d.rem_cells);
      end else begin
        state_d.consumed = done_count;
        if (!ends_node) begin
          state_d.slot = after_slot;
        end else if (more) begin
          advance    = 1'b1;
          advance_go = room_for_more;
        end else begin
          state_d.slot = SlotEnd;
        end
        finish = !more || !room_for_more;
        empty = !more;
        next_charge = (more && !ends_node && layout.start[after_slot[2:0]]) ?
                      ctx_q.charge[after_slot[2:0]] : '0;
      end
    end

    if (advance) begin
      state_d.node   = ctx_q.entry.next;
      state_d.slot   = '0;
      state_d.base   = advance_base;
      state_d.ctx_ok = 1'b0;
      if (pf_q.ready) begin
        pf_d.ready = 1'b0;
        if (!pf_q.fault) begin
          ctx_d          = pf_ctx_q;
          state_d.ctx_ok = 1'b1;
          state_d.cov    = state_q.committed;
          mark_valid_o   = walk;
          mark_node_o    = ctx_q.entry.next;
        end else if (advance_go) begin
          pf_use_fault   = 1'b1;
          state_d.broken = 1'b1;
          state_d.abort  = state_d.mid && !bulk;
        end
      end else if (pf_q.pending) begin
        state_d.wait_rsp = advance_go;
      end else if (advance_go) begin
        pf_d.pending     = 1'b1;
        pf_d.base        = advance_base;
        state_d.req      = 1'b1;
        state_d.wait_rsp = 1'b1;
        state_d.rd_base  = advance_base;
        state_d.rd_node  = ctx_q.entry.next;
      end
    end

    // Prefetch the successor entry while the packets of this node go out
    if (state_q.valid && !state_q.wait_rsp && !state_q.req && !state_q.mid && state_q.ctx_ok &&
        !state_q.marker_due && !state_d.marker_due && (state_q.ctl == CtlNone || bulk) &&
        !pf_q.pending && !pf_q.ready && rd_spec_ok_i && next_node.known && !finish &&
        !advance && !fault) begin
      pf_d.pending    = 1'b1;
      pf_d.base       = next_node.base;
      state_d.req     = 1'b1;
      state_d.rd_base = next_node.base;
      state_d.rd_node = ctx_q.entry.next;
    end

    // A flush that took the last linked packet has drained the queue
    if (flush && finish && drain && (seg_push_o || !rec_free)) begin
      finish             = 1'b0;
      empty              = 1'b0;
      state_d.complete   = 1'b1;
      state_d.marker_due = 1'b1;
    end

    // A walk that ran out of committed packets has marked the whole chain
    if (walk && finish && !state_d.brk && !fault) begin
      state_d.complete = 1'b1;
    end

    if (drain && (seg_push_o || finish || drain_quiet || state_d.marker_due)) begin
      state_d.drained = 1'b1;
      state_d.ctx_ok  = 1'b0;
      state_d.epoch   = state_q.epoch + 2'd1;
    end
    if (fault) begin
      state_d.broken = 1'b1;
    end

    // Successor entry arrives; a read of an op that has finished is not routed here
    if (rd_rsp_valid_i) begin
      if (state_d.wait_rsp) begin
        state_d.wait_rsp = 1'b0;
        pf_d.pending     = 1'b0;
        arrive_fault     = rd_rsp_fault_i;
        if (rd_rsp_fault_i) begin
          state_d.broken = 1'b1;
          state_d.abort  = state_d.mid && !bulk;
        end else begin
          ctx_d          = rd_rsp_ctx_i;
          state_d.ctx_ok = 1'b1;
          state_d.cov    = state_q.committed;
          mark_valid_o   = walk;
          mark_node_o    = state_d.node;
        end
      end else begin
        pf_d.pending = 1'b0;
        pf_d.ready   = 1'b1;
        pf_d.fault   = rd_rsp_fault_i;
        pf_d.code    = rd_rsp_code_i;
        pf_ctx_d     = rd_rsp_ctx_i;
      end
    end
    // A read still in flight when the op finishes is dropped on return
    if (finish) begin
      pf_d = '0;
    end
    if (rd_req_taken_i) begin
      state_d.req = 1'b0;
      pf_d.id     = rd_req_id_i;
    end

    // Linked count broadcasts for the op's queue
    state_d.linked = state_q.linked + pkt_count_t'(event_hits(lc_now, state_q.queue));
  end

  // ---------------------------------------------------------------------------
  // Op load, response and new head state
  // ---------------------------------------------------------------------------
  assign in_take_o = in_valid_i && (!state_q.valid || finish);

  exec_state_t load_state;
  head_state_t walk_head;

  ctm_qm_deq_load u_load (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .take_i         (in_take_o),
    .op_i           (in_op_i),
    .entry_i        (in_ctx_i.entry),
    .ctx_ok_i       (in_ctx_ok_i),
    .linked_i       (in_linked_i),
    .linked_inc_i   (in_linked_inc_i),
    .lnk_cnt_valid_i(lnk_cnt_valid_i),
    .lnk_cnt_i      (lnk_cnt_i),
    .state_o        (load_state),
    .walk_head_o    (walk_head)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (in_take_o) begin
      state_q <= load_state;
    end else if (finish) begin
      state_q       <= state_d;
      state_q.valid <= 1'b0;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take_o) begin
      ctx_q <= in_ctx_i;
    end else begin
      ctx_q <= ctx_d;
    end
    pf_ctx_q <= in_take_o ? in_pf_ctx_i : pf_ctx_d;
  end

  // The op entering the executor brings the successor read its prepare stage made
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_q <= '0;
    end else begin
      pf_q <= in_take_o ? in_pf_i : pf_d;
    end
  end

  always_comb begin
    done_valid_o           = state_q.valid && finish;
    done_o.ctl             = state_q.ctl;
    done_o.complete        = state_d.complete;
    done_o.brk             = state_d.brk;
    done_o.tag             = state_q.tag;
    done_o.rsp.queue       = state_q.queue;
    done_o.rsp.packets     = state_d.taken;
    done_o.rsp.charge      = state_d.sum;
    done_o.rsp.empty       = empty;
    done_o.rsp.fit_stop    = fit_stop;
    done_o.rsp.head_charge = next_charge;
    done_o.head.quar       = state_d.quar;
    done_o.head.drained    = state_d.drained;
    done_o.head.broken     = state_d.broken;
    done_o.head.fresh_seen = state_d.fresh_seen;
    done_o.head.epoch      = state_d.epoch;
    done_o.head.consumed   = state_d.consumed;
    done_o.head.node       = state_d.node;
    done_o.head.slot       = state_d.slot;
    done_o.head.base       = state_d.base;
    done_o.head.cached     = state_d.ctx_ok && !state_d.drained;
    done_o.head.cov        = state_d.cov;
    done_o.head.entry      = ctx_d.entry;
    if (state_q.ctl == CtlWalk) begin
      done_o.head = walk_head;
    end

    drain_valid_o = state_q.valid && drain &&
                    (seg_push_o || finish || drain_quiet || state_d.marker_due);
    drain_o.queue = state_q.queue;
    drain_o.epoch = state_q.epoch + 2'd1;

    rd_req_valid_o = state_q.valid && state_q.req;
    rd_req_node_o  = state_q.rd_node;
    rd_base_o      = state_q.rd_base;
    rd_queue_o     = state_q.queue;
    rd_wait_o      = state_q.valid && pf_q.pending && !state_q.req;
    rd_wait_id_o   = pf_q.id;

    err_valid_o = (state_q.valid && fault) || pf_use_fault || arrive_fault;
    err_o.code  = fault ? fault_code : pf_use_fault ? pf_q.code : rd_rsp_code_i;
    err_o.unit  = UnitQm;
    err_o.queue = state_q.queue;
    err_o.node  = state_q.node;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic       consumed_in_commit;
  logic       charge_fits;
  logic       state_link_hit;
  pkt_count_t state_link_seq;

  assign consumed_in_commit = count_newer(state_q.committed, state_q.consumed);
  assign state_link_hit     = event_hits(lc_now, state_q.queue) != '0;
  assign state_link_seq     = event_seq(lnk_cnt_valid_i, lc_now.queue, lc_seq, state_q.queue);

  assign charge_fits = (op_charge_t'(state_q.rem) + state_q.sum) == op_charge_t'(state_q.deficit);

  `CTM_ASSERT(exec_rsp_expected, rd_rsp_valid_i |-> rd_wait_o)
  `CTM_ASSERT(exec_one_prefetch, !(pf_q.pending && pf_q.ready))
  `CTM_ASSERT(
      exec_prefetch_base,
      (advance && advance_go && (pf_q.ready || pf_q.pending)) |-> (pf_q.base == advance_base))
  `CTM_COVER(exec_prefetch_used, advance && advance_go && pf_q.ready)
  `CTM_ASSERT(exec_never_past_committed, state_q.valid |-> consumed_in_commit)
  `CTM_ASSERT(exec_linked_sum_is_seq,
              (state_q.valid && state_link_hit) |-> (state_d.linked == state_link_seq))
  `CTM_ASSERT(exec_taken_bound, state_q.valid |-> (state_q.taken <= TakenMax))
  `CTM_ASSERT(exec_seg_has_room, seg_push_o |-> seg_room_i)
  `CTM_ASSERT(exec_charge_fits, state_q.valid |-> charge_fits)
  `CTM_ASSERT(exec_no_drain_with_enqueue, drain_valid_o |-> !enq_busy)
  `CTM_COVER(exec_parked_release, seg_push_o && (seg_o.kind == SegRelease) && !drain)
  `CTM_COVER(exec_drain_release, seg_push_o && (seg_o.kind == SegRelease) && drain)
  `CTM_COVER(exec_drain_on_data, seg_push_o && (seg_o.kind == SegData) && drain)
  `CTM_COVER(exec_fit_stop, done_valid_o && fit_stop)

endmodule
