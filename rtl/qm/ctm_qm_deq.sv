// =============================================================================
// ctm_qm_deq.sv : dequeue side of the queue manager, one egress pipe
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_deq
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_deq_pkg::*;
#(
  parameter int unsigned Pipe = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Commits and linked counts from the enqueue side
  input  logic         [  NumPipes-1:0] commit_valid_i,
  input  commit_t      [  NumPipes-1:0] commit_i,
  input  logic         [  NumPipes-1:0] lnk_cnt_valid_i,
  input  qm_lnk_cnt_t  [  NumPipes-1:0] lnk_cnt_i,
  input  qm_inflight_t [QmInflight-1:0] enq_inflight_i,
  output logic                          commit_ready_o,
  output logic                          drain_valid_o,
  output qm_drain_t                     drain_o,

  // Link memory reads
  output logic        lnk_rd_valid_o,
  output node_t       lnk_rd_node_o,
  input  logic        lnk_rd_ready_i,
  input  logic        lnk_rsp_valid_i,
  input  qm_lnk_rsp_t lnk_rsp_i,

  // Scheduler
  output logic     bl_valid_o,
  output queue_t   bl_queue_o,
  input  logic     op_valid_i,
  input  deq_op_t  op_i,
  output logic     op_ready_o,
  output logic     rsp_valid_o,
  output deq_rsp_t rsp_o,

  // Containment ops and the faults that call for them
  input  logic                         ctl_valid_i,
  input  qm_ctl_t                      ctl_i,
  output logic                         ctl_ready_o,
  output logic                         ctl_done_valid_o,
  output qm_ctl_done_t                 ctl_done_o,
  output logic         [DeqCauses-1:0] cause_valid_o,
  output qm_cause_t    [DeqCauses-1:0] cause_o,

  // Head state scrub
  input  logic        scrub_valid_i,
  input  pipe_queue_t scrub_index_i,
  output logic        scrub_ready_o,

  // Audit marks: nodes reached by a walk, nodes named by a release
  output logic  walk_mark_valid_o,
  output node_t walk_mark_node_o,
  output logic  rel_mark_valid_o,
  output node_t rel_mark_node_o,

  // Read path
  output logic seg_valid_o,
  output seg_t seg_o,
  input  logic seg_ready_i,

  output logic      init_done_o,
  output logic      err_valid_o,
  output err_evt_t  err_o,
  output evt_lost_t err_lost_o
);

  // ---------------------------------------------------------------------------
  // Inputs of this pipe
  // ---------------------------------------------------------------------------
  logic [NumPipes-1:0] cm_valid;
  logic [NumPipes-1:0] lc_valid;
  logic [NumPipes-1:0] fr_valid;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      cm_valid[lane] = commit_valid_i[lane] && (queue_pipe(commit_i[lane].queue) == pipe_t'(Pipe));
      lc_valid[lane] = lnk_cnt_valid_i[lane] &&
          (queue_pipe(lnk_cnt_i[lane].queue) == pipe_t'(Pipe));
      fr_valid[lane] = lc_valid[lane] && lnk_cnt_i[lane].fresh;
    end
  end


  // ---------------------------------------------------------------------------
  // Lookup: head state, committed counts, fresh heads
  // ---------------------------------------------------------------------------
  logic                                init_done;
  logic                                w_valid_q;
  deq_done_t                           w_done_q;
  pkt_count_t  [         NumPipes-1:0] linked_rd;
  logic                                p_pop;
  pipe_queue_t                         p_index;
  logic        [$clog2(XqDepth+1)-1:0] xq_count;
  logic                                f3_valid;
  deq_xop_t                            f3_xop;
  logic                                track_valid;
  deq_tag_t                            track_tag;
  queue_t                              track_queue;
  logic                                lookup_busy;
  logic                                f3_err_valid;
  err_evt_t                            f3_err;
  logic                                sc_single;
  logic                                sc_double;
  pipe_queue_t                         sc_err_index;
  err_evt_t                            sc_err;
  logic                                lk_valid;
  logic                                lk_fire_ok;
  deq_in_op_t                          lk_op;
  logic                                lk_ready;
  logic                                op_queue_busy;

  // Containment ops go first and hold back scheduler ops meanwhile. An op
  // waits while its queue still has an op in flight.
  always_comb begin
    lk_op.ctl     = ctl_valid_i ? ctl_i.kind : CtlNone;
    lk_op.queue   = ctl_valid_i ? ctl_i.queue : op_i.queue;
    lk_op.deficit = ctl_valid_i ? '0 : op_i.deficit;
  end

  assign lk_fire_ok  = !lookup_busy && !op_queue_busy;
  assign lk_valid    = (ctl_valid_i || op_valid_i) && lk_fire_ok;
  assign op_ready_o  = lk_ready && lk_fire_ok && !ctl_valid_i;
  assign ctl_ready_o = lk_ready && lk_fire_ok;

  ctm_qm_deq_lookup u_lookup (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cm_valid_i       (cm_valid),
    .commit_i         (commit_i),
    .lc_valid_i       (lc_valid),
    .fr_valid_i       (fr_valid),
    .lnk_cnt_i        (lnk_cnt_i),
    .op_valid_i       (lk_valid),
    .op_i             (lk_op),
    .op_ready_o       (lk_ready),
    .xq_count_i       (xq_count),
    .wb_valid_i       (w_valid_q),
    .wb_queue_i       (w_done_q.rsp.queue),
    .wb_head_i        (w_done_q.head),
    .scrub_valid_i    (scrub_valid_i),
    .scrub_index_i    (scrub_index_i),
    .scrub_ready_o    (scrub_ready_o),
    .scrub_single_o   (sc_single),
    .scrub_double_o   (sc_double),
    .scrub_err_index_o(sc_err_index),
    .linked_rd_en_i   (p_pop),
    .linked_rd_index_i(p_index),
    .linked_rd_o      (linked_rd),
    .out_valid_o      (f3_valid),
    .out_xop_o        (f3_xop),
    .track_valid_o    (track_valid),
    .track_tag_o      (track_tag),
    .track_queue_o    (track_queue),
    .early_busy_o     (lookup_busy),
    .err_valid_o      (f3_err_valid),
    .err_o            (f3_err),
    .init_done_o      (init_done)
  );

  assign init_done_o = init_done;

  // ---------------------------------------------------------------------------
  // Op queue
  // ---------------------------------------------------------------------------
  logic xq_full, xq_empty;
  deq_xop_t xq_head;

  ctm_fifo #(
    .Depth(XqDepth),
    .Width($bits(deq_xop_t))
  ) u_xq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (f3_valid),
    .push_data_i(f3_xop),
    .full_o     (xq_full),
    .pop_i      (p_pop),
    .pop_data_o (xq_head),
    .empty_o    (xq_empty),
    .count_o    (xq_count)
  );

  // ---------------------------------------------------------------------------
  // Link memory reads
  // ---------------------------------------------------------------------------
  logic       x_req_valid;
  node_t      x_req_node;
  logic       x_req_taken;
  logic       p_req_valid;
  node_t      p_req_node;
  slot_pos_t  p_req_base;
  queue_t     p_req_queue;
  logic       p_req_taken;
  slot_pos_t  x_rd_base;
  queue_t     x_rd_queue;
  logic       x_rd_wait;
  read_id_t   x_rd_wait_id;
  read_id_t   read_id;
  logic       spec_ok;
  link_hold_t frsp_head;
  logic       frsp_empty;
  logic       b2_valid;
  read_id_t   b2_id;
  logic       b2_fault;
  err_code_e  b2_code;
  node_ctx_t  b_ctx;
  logic       r_err_valid;
  err_evt_t   r_err;

  ctm_qm_deq_link u_link (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .head_rd_i      (f3_valid && f3_xop.need_read),
    .head_rd_node_i (f3_xop.head.node),
    .x_req_valid_i  (x_req_valid),
    .x_req_node_i   (x_req_node),
    .x_req_base_i   (x_rd_base),
    .x_req_queue_i  (x_rd_queue),
    .x_req_taken_o  (x_req_taken),
    .p_req_valid_i  (p_req_valid),
    .p_req_node_i   (p_req_node),
    .p_req_base_i   (p_req_base),
    .p_req_queue_i  (p_req_queue),
    .p_req_taken_o  (p_req_taken),
    .read_id_o      (read_id),
    .spec_ok_o      (spec_ok),
    .lnk_rd_valid_o (lnk_rd_valid_o),
    .lnk_rd_node_o  (lnk_rd_node_o),
    .lnk_rd_ready_i (lnk_rd_ready_i),
    .lnk_rsp_valid_i(lnk_rsp_valid_i),
    .lnk_rsp_i      (lnk_rsp_i),
    .head_pop_i     (p_pop && xq_head.need_read),
    .head_o         (frsp_head),
    .head_empty_o   (frsp_empty),
    .xq_count_i     (xq_count),
    .b2_valid_o     (b2_valid),
    .b2_id_o        (b2_id),
    .b2_fault_o     (b2_fault),
    .b2_code_o      (b2_code),
    .b_ctx_o        (b_ctx),
    .err_valid_o    (r_err_valid),
    .err_o          (r_err)
  );

  // ---------------------------------------------------------------------------
  // Prepare stages: head entry layout, linked counts
  // ---------------------------------------------------------------------------
  logic p0_valid_q, p1_valid_q;
  deq_xop_t p0_op_q, p1_op_q;
  logic p0_ctx_ok_q, p1_ctx_ok_q;
  lane_events_t lc_now;
  lane_events_t lc_prev1_q, lc_prev2_q;
  pkt_count_t p0_linked_inc_q, p1_linked_inc_q;
  pkt_count_t  [NumPipes-1:0] p1_linked_q;
  logic                       p0_advance;
  logic                       p1_free;
  logic                       p0_free;
  logic                       x_take;
  logic                       p_fault;
  err_code_e                  p_code;
  head_entry_t                p_entry;
  node_ctx_t                  p_ctx;
  logic                       p_err_valid;
  err_evt_t                   p_err;

  assign p1_free = !p1_valid_q || x_take;
  assign p0_advance = p0_valid_q && p1_free;
  assign p0_free = !p0_valid_q || p0_advance;
  assign p_pop = p0_free && !xq_empty && (!xq_head.need_read || !frsp_empty);
  assign p_index = pipe_queue(xq_head.queue);
  assign p_entry = xq_head.need_read ? entry_from_link(frsp_head.entry) : xq_head.head.entry;
  assign p_fault    = xq_head.need_read &&
                      (frsp_head.err_double || !frsp_head.entry.owner_valid ||
                       (frsp_head.entry.owner != xq_head.queue));
  assign p_code = frsp_head.err_double ? ErrEccDouble : ErrOwner;

  always_comb begin
    p_err_valid = p_pop && p_fault;
    p_err       = '0;
    p_err.code  = p_code;
    p_err.unit  = UnitQm;
    p_err.queue = xq_head.queue;
    p_err.node  = xq_head.head.node;
  end

  ctm_qm_deq_expand u_p_expand (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (xq_head.need_read ? !p_fault : xq_head.head.cached),
    .load_i   (p_pop),
    .node_i   (xq_head.head.node),
    .base_i   (xq_head.head.base),
    .entry_i  (p_entry),
    .advance_i(p0_advance),
    .ctx_o    (p_ctx)
  );

  // Broadcasts of the last two clocks are not yet in the count copies
  always_comb begin
    lc_now.valid = lc_valid;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      lc_now.queue[lane] = lnk_cnt_i[lane].queue;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lc_prev1_q <= '0;
      lc_prev2_q <= '0;
    end else begin
      lc_prev1_q <= lc_now;
      lc_prev2_q <= lc_prev1_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
    end else begin
      if (p0_free) begin
        p0_valid_q <= p_pop;
      end
      if (p1_free) begin
        p1_valid_q <= p0_advance;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p_pop) begin
      p0_op_q       <= xq_head;
      p0_op_q.fault <= xq_head.fault || p_fault;
      p0_ctx_ok_q   <= xq_head.need_read ? !p_fault : xq_head.head.cached;
    end
    // Linked count: the copies read at the pop plus every broadcast from
    // two clocks before the read until the executor takes the op
    if (p_pop) begin
      p0_linked_inc_q <= pkt_count_t'(event_hits(lc_prev2_q, xq_head.queue)) + pkt_count_t'(
          event_hits(lc_prev1_q, xq_head.queue)) + pkt_count_t'(event_hits(lc_now, xq_head.queue));
    end else begin
      p0_linked_inc_q <= p0_linked_inc_q + pkt_count_t'(event_hits(lc_now, p0_op_q.queue));
    end
    if (p0_advance) begin
      p1_op_q         <= p0_op_q;
      p1_ctx_ok_q     <= p0_ctx_ok_q;
      p1_linked_q     <= linked_rd;
      p1_linked_inc_q <= p0_linked_inc_q + pkt_count_t'(event_hits(lc_now, p0_op_q.queue));
    end else begin
      p1_linked_inc_q <= p1_linked_inc_q + pkt_count_t'(event_hits(lc_now, p1_op_q.queue));
    end
  end

  // ---------------------------------------------------------------------------
  // Successor read for the op about to enter the executor
  // ---------------------------------------------------------------------------
  prefetch_t  p1_pf_q;
  node_ctx_t  p1_pf_ctx_q;
  prefetch_t  p1_pf_take;
  node_ctx_t  p1_pf_ctx_take;
  successor_t p1_next;
  logic       p_arrive;

  assign p1_next = successor(
      p_ctx.layout.start,
      p_ctx.layout.cont,
      p_ctx.layout.slots,
      p_ctx.layout.cells,
      p_ctx.entry.body.fill,
      p1_op_q.head.slot,
      p1_op_q.committed - p1_op_q.head.consumed
  );
  assign p_req_queue = p1_op_q.queue;
  assign p_req_valid = p1_valid_q && p1_ctx_ok_q && !p1_op_q.fault && !p1_op_q.head.broken &&
                       p1_next.known && !p1_pf_q.pending && !p1_pf_q.ready && spec_ok;
  assign p_req_node = p_ctx.entry.next;
  assign p_req_base = p1_next.base;
  assign p_arrive = b2_valid && p1_valid_q && p1_pf_q.pending && (b2_id == p1_pf_q.id);

  always_comb begin
    p1_pf_take     = p1_pf_q;
    p1_pf_ctx_take = p1_pf_ctx_q;
    if (p_req_taken) begin
      p1_pf_take.pending = 1'b1;
      p1_pf_take.base    = p1_next.base;
      p1_pf_take.id      = read_id;
    end
    if (p_arrive) begin
      p1_pf_take.pending = 1'b0;
      p1_pf_take.ready   = 1'b1;
      p1_pf_take.fault   = b2_fault;
      p1_pf_take.code    = b2_code;
      p1_pf_ctx_take     = b_ctx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_pf_q <= '0;
    end else begin
      if (p0_advance || x_take) begin
        p1_pf_q <= '0;
      end else begin
        p1_pf_q <= p1_pf_take;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    p1_pf_ctx_q <= p1_pf_ctx_take;
  end

  // ---------------------------------------------------------------------------
  // Executor
  // ---------------------------------------------------------------------------
  logic seg_full, seg_empty;
  logic                               seg_push;
  logic                               seg_frees_node;
  seg_t                               seg_push_data;
  logic                               x_rd_rsp_valid;
  logic                               x_done_valid;
  deq_done_t                          x_done;
  logic                               x_err_valid;
  err_evt_t                           x_err;
  logic      [$clog2(SegDepth+1)-1:0] seg_count;

  assign x_rd_rsp_valid = b2_valid && x_rd_wait && (b2_id == x_rd_wait_id);

  ctm_qm_deq_exec u_exec (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_valid_i     (p1_valid_q),
    .in_op_i        (p1_op_q),
    .in_ctx_i       (p_ctx),
    .in_ctx_ok_i    (p1_ctx_ok_q),
    .in_linked_i    (p1_linked_q),
    .in_linked_inc_i(p1_linked_inc_q),
    .in_pf_i        (p1_pf_take),
    .in_pf_ctx_i    (p1_pf_ctx_take),
    .in_take_o      (x_take),
    .lnk_cnt_valid_i(lc_valid),
    .lnk_cnt_i      (lnk_cnt_i),
    .enq_inflight_i (enq_inflight_i),
    .rd_req_valid_o (x_req_valid),
    .rd_req_node_o  (x_req_node),
    .rd_req_taken_i (x_req_taken),
    .rd_base_o      (x_rd_base),
    .rd_queue_o     (x_rd_queue),
    .rd_req_id_i    (read_id),
    .rd_spec_ok_i   (spec_ok),
    .rd_wait_o      (x_rd_wait),
    .rd_wait_id_o   (x_rd_wait_id),
    .rd_rsp_valid_i (x_rd_rsp_valid),
    .rd_rsp_ctx_i   (b_ctx),
    .rd_rsp_fault_i (b2_fault),
    .rd_rsp_code_i  (b2_code),
    .seg_room_i     (!seg_full),
    .seg_push_o     (seg_push),
    .seg_o          (seg_push_data),
    .mark_valid_o   (walk_mark_valid_o),
    .mark_node_o    (walk_mark_node_o),
    .drain_valid_o  (drain_valid_o),
    .drain_o        (drain_o),
    .done_valid_o   (x_done_valid),
    .done_o         (x_done),
    .err_valid_o    (x_err_valid),
    .err_o          (x_err)
  );

  ctm_fifo #(
    .Depth(SegDepth),
    .Width($bits(seg_t))
  ) u_seg (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (seg_push),
    .push_data_i(seg_push_data),
    .full_o     (seg_full),
    .pop_i      (seg_valid_o && seg_ready_i),
    .pop_data_o (seg_o),
    .empty_o    (seg_empty),
    .count_o    (seg_count)
  );

  assign seg_valid_o = !seg_empty;

  assign seg_frees_node = (seg_push_data.kind == SegRelease) ||
                          ((seg_push_data.kind == SegData) && seg_push_data.free_node);
  assign rel_mark_valid_o = seg_push && seg_frees_node;
  assign rel_mark_node_o = seg_push_data.node;

  // ---------------------------------------------------------------------------
  // Write-back and response
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else begin
      w_valid_q <= x_done_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_done_valid) begin
      w_done_q <= x_done;
    end
  end

  assign rsp_valid_o = w_valid_q && (w_done_q.ctl == CtlNone);
  assign rsp_o       = w_done_q.rsp;

  assign ctl_done_valid_o    = w_valid_q && (w_done_q.ctl != CtlNone);
  assign ctl_done_o.kind     = w_done_q.ctl;
  assign ctl_done_o.queue    = w_done_q.rsp.queue;
  assign ctl_done_o.complete = w_done_q.complete;
  assign ctl_done_o.brk      = w_done_q.brk;

  // ---------------------------------------------------------------------------
  // Backlog events
  // ---------------------------------------------------------------------------
  queue_t [NumPipes-1:0] bl_push_queue;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      bl_push_queue[lane] = commit_i[lane].queue;
    end
  end

  ctm_qm_deq_bl u_bl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_valid_i  (cm_valid),
    .push_queue_i  (bl_push_queue),
    .track_valid_i (track_valid),
    .track_tag_i   (track_tag),
    .track_queue_i (track_queue),
    .retire_valid_i(w_valid_q),
    .retire_tag_i  (w_done_q.tag),
    .query_queue_i (lk_op.queue),
    .query_busy_o  (op_queue_busy),
    .bl_valid_o    (bl_valid_o),
    .bl_queue_o    (bl_queue_o),
    .room_o        (commit_ready_o)
  );

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  logic     [ErrSources-1:0] err_new;
  err_evt_t [ErrSources-1:0] err_new_evt;

  // Faults on the queue's own state, passed on for quarantine
  assign cause_valid_o[0] = f3_err_valid && f3_valid && (f3_err.code != ErrEccSingle);
  assign cause_o[0].queue = f3_err.queue;
  assign cause_o[0].code  = f3_err.code;
  assign cause_valid_o[1] = p_err_valid;
  assign cause_o[1].queue = p_err.queue;
  assign cause_o[1].code  = p_err.code;
  assign cause_valid_o[2] = x_err_valid;
  assign cause_o[2].queue = x_err.queue;
  assign cause_o[2].code  = x_err.code;
  assign cause_valid_o[3] = sc_double;
  assign cause_o[3].queue = sc_err.queue;
  assign cause_o[3].code  = ErrEccDouble;

  always_comb begin
    sc_err       = '0;
    sc_err.code  = sc_double ? ErrEccDouble : ErrEccSingle;
    sc_err.unit  = UnitQm;
    sc_err.queue = {pipe_t'(Pipe), sc_err_index};
  end

  assign err_new = {sc_single || sc_double, x_err_valid, p_err_valid, r_err_valid, f3_err_valid};
  assign err_new_evt[0] = f3_err;
  assign err_new_evt[1] = r_err;
  assign err_new_evt[2] = p_err;
  assign err_new_evt[3] = x_err;
  assign err_new_evt[4] = sc_err;

  ctm_qm_deq_err #(
    .Sources(ErrSources)
  ) u_err (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .new_valid_i(err_new),
    .new_evt_i  (err_new_evt),
    .err_valid_o(err_valid_o),
    .err_o      (err_o),
    .lost_o     (err_lost_o)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic f_busy;

  assign f_busy = lookup_busy || op_queue_busy;

  `CTM_ASSERT(deq_op_queue_of_pipe, op_valid_i |-> (queue_pipe(op_i.queue) == pipe_t'(Pipe)))
  `CTM_ASSERT(deq_ctl_queue_of_pipe, ctl_valid_i |-> (queue_pipe(ctl_i.queue) == pipe_t'(Pipe)))
  `CTM_ASSERT(deq_ctl_stable, (ctl_valid_i && !ctl_ready_o) |=> (ctl_valid_i && $stable(ctl_i)))
  `CTM_ASSERT(deq_ctl_kind, ctl_valid_i |-> (ctl_i.kind != CtlNone))
  `CTM_ASSERT(deq_one_op_per_queue, lk_valid |-> !f_busy)
  `CTM_ASSERT(deq_op_stable, (op_valid_i && !op_ready_o) |=> (op_valid_i && $stable(op_i)))
  `CTM_ASSERT(deq_seg_stable, (seg_valid_o && !seg_ready_i) |=> (seg_valid_o && $stable(seg_o)))
  `CTM_ASSERT(deq_xq_never_full, f3_valid |-> !xq_full)
  `CTM_ASSERT(deq_early_owner, p_arrive |-> (p1_valid_q && p1_pf_q.pending))
  `CTM_ASSERT(deq_read_owner_unique, !(x_rd_rsp_valid && p_arrive))
  `CTM_COVER(deq_early_read, p_req_taken)
  `CTM_ASSERT(deq_seg_count, seg_count <= ($bits(seg_count))'(SegDepth))
  `CTM_ASSERT(deq_nothing_before_init, !init_done |-> !(|cm_valid || |lc_valid))
  `CTM_ASSERT(deq_seg_release_frees,
              (seg_valid_o && (seg_o.kind == SegRelease)) |-> seg_o.free_node)
  `CTM_ASSERT_KNOWN(deq_rsp_valid_known, rsp_valid_o)
  `CTM_ASSERT_KNOWN(deq_seg_valid_known, seg_valid_o)
  `CTM_ASSERT_KNOWN(deq_drain_valid_known, drain_valid_o)

endmodule
