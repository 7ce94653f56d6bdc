// =============================================================================
// ctm_ras_quar.sv : quarantine table, wait list and actions
// =============================================================================

`include "ctm_assert.svh"

module ctm_ras_quar
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Faults on queue state, and queues the audit found on free nodes
  input  logic      cause_valid_i,
  input  qm_cause_t cause_i,
  output logic      cause_ready_o,
  input  logic      conflict_valid_i,
  input  queue_t    conflict_queue_i,
  output logic      conflict_lost_o,

  // Software requests
  input logic                  release_valid_i,
  input queue_t                release_queue_i,
  input logic   [NumPorts-1:0] port_flush_i,

  // Enqueues still ahead of their tail read
  input logic                         enq_ready_i,
  input logic [EnqFifoCountWidth-1:0] enq_waiting_i,
  input logic [                  1:0] enq_issued_i,

  // Exclusion with the audit
  input  logic audit_busy_i,
  output logic flush_busy_o,
  output logic flush_pending_o,

  // Containment ops to the dequeue pipes
  output logic         [NumPipes-1:0] ctl_valid_o,
  output qm_ctl_t      [NumPipes-1:0] ctl_o,
  input  logic         [NumPipes-1:0] ctl_ready_i,
  input  logic         [NumPipes-1:0] done_valid_i,
  input  qm_ctl_done_t [NumPipes-1:0] done_i,
  input  logic         [NumPipes-1:0] marker_valid_i,
  input  marker_t      [NumPipes-1:0] marker_i,

  // Admission
  output quar_t      quar_o,
  output flush_ret_t flush_ret_o,
  input  logic       flush_ret_ready_i,

  // Log and status
  output logic                             evt_valid_o,
  output err_evt_t                         evt_o,
  output quar_entry_t [   QuarEntries-1:0] entry_o,
  output logic        [QuarEntryWidth-1:0] used_o,
  output logic        [              15:0] refused_o,
  output logic        [      NumPorts-1:0] port_busy_o
);

  localparam int unsigned ActDepth = 8;
  localparam int unsigned ConflictDepth = 4;
  localparam int unsigned WaitDepth = 16;
  localparam int unsigned WaitPtrWidth = $clog2(WaitDepth);
  localparam int unsigned WaitCountWidth = $clog2(WaitDepth + 1);

  typedef logic [QuarEntryWidth-1:0] entry_idx_t;
  typedef logic [WaitPtrWidth-1:0] wait_ptr_t;
  typedef logic [WaitCountWidth-1:0] wait_count_t;

  typedef struct packed {
    queue_t     queue;
    logic       set;
    logic       has_entry;
    logic       waits;
    entry_idx_t idx;
  } action_t;

  // ---------------------------------------------------------------------------
  // Table and wait list lookups
  // ---------------------------------------------------------------------------
  quar_entry_t [QuarEntries-1:0] entry_q;
  logic        [QuarEntries-1:0] applied_q;
  logic        [  WaitDepth-1:0] wait_valid_q;
  queue_t      [  WaitDepth-1:0] wait_queue_q;
  err_code_e   [  WaitDepth-1:0] wait_code_q;
  wait_ptr_t                     wait_head_q;
  wait_ptr_t                     wait_tail_q;
  wait_count_t                   wait_count_q;
  wait_count_t                   wait_applied_q;

  logic       in_hit;
  logic       free_found;
  entry_idx_t free_idx;
  logic       rel_hit;
  entry_idx_t rel_idx;
  logic       port_queue_held;
  queue_t     port_queue;
  queue_t     in_queue;
  err_code_e  in_code;
  logic       rel_pending_q;
  queue_t     rel_queue_q;

  // Audit conflicts have no ready, so they wait here while a release or a
  // full action queue holds the input, and leave in arrival order
  logic                                 conf_full;
  logic                                 conf_empty;
  logic                                 conf_push;
  logic                                 conf_pop;
  queue_t                               conf_head;
  logic                                 conf_valid;
  queue_t                               conf_queue;
  // verilator lint_off UNUSEDSIGNAL
  logic   [$clog2(ConflictDepth+1)-1:0] conf_count;
  // verilator lint_on UNUSEDSIGNAL

  assign conf_valid = !conf_empty || conflict_valid_i;
  assign conf_queue = conf_empty ? conflict_queue_i : conf_head;
  assign in_queue   = conf_valid ? conf_queue : cause_i.queue;
  assign in_code    = conf_valid ? ErrDoubleFree : cause_i.code;

  always_comb begin
    in_hit          = 1'b0;
    free_found      = 1'b0;
    free_idx        = '0;
    rel_hit         = 1'b0;
    rel_idx         = '0;
    port_queue_held = 1'b0;
    for (int idx = QuarEntries - 1; idx >= 0; idx--) begin
      if (entry_q[idx].valid && (entry_q[idx].queue == in_queue)) begin
        in_hit = 1'b1;
      end
      if (!entry_q[idx].valid) begin
        free_found = 1'b1;
        free_idx   = entry_idx_t'(idx);
      end
      if (entry_q[idx].valid && (entry_q[idx].queue == rel_queue_q)) begin
        rel_hit = 1'b1;
        rel_idx = entry_idx_t'(idx);
      end
      if (entry_q[idx].valid && (entry_q[idx].queue == port_queue)) begin
        port_queue_held = 1'b1;
      end
    end
    for (int unsigned slot = 0; slot < WaitDepth; slot++) begin
      if (wait_valid_q[slot] && (wait_queue_q[slot] == in_queue)) begin
        in_hit = 1'b1;
      end
      if (wait_valid_q[slot] && (wait_queue_q[slot] == port_queue)) begin
        port_queue_held = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // New quarantines and releases, one per clock
  // ---------------------------------------------------------------------------
  logic                              act_full;
  logic                              act_empty;
  logic                              act_push;
  action_t                           act_push_data;
  logic                              act_pop;
  action_t                           act_head;
  logic                              rel_take;
  logic                              rel_free;
  logic                              in_valid;
  logic                              in_take;
  logic                              in_new;
  logic                              in_entry;
  logic                              in_wait;
  logic                              wait_empty;
  logic                              wait_full;
  logic                              wait_move;
  logic     [                  15:0] refused_q;
  logic                              evt_valid_q;
  err_evt_t                          evt_q;
  // verilator lint_off UNUSEDSIGNAL
  logic     [$clog2(ActDepth+1)-1:0] act_count;
  // verilator lint_on UNUSEDSIGNAL

  assign wait_empty = (wait_count_q == '0);
  assign wait_full  = (wait_count_q == wait_count_t'(WaitDepth));

  // A release goes first; it only needs room when it takes effect
  assign rel_free        = rel_pending_q && rel_hit && entry_q[rel_idx].flushed;
  assign rel_take        = rel_pending_q && (!act_full || !rel_free);
  assign in_valid        = conf_valid || cause_valid_i;
  assign in_take         = in_valid && !rel_pending_q && !act_full;
  assign in_new          = in_take && !in_hit;
  assign cause_ready_o   = !conf_valid && !rel_pending_q && !act_full;
  assign conf_pop        = !conf_empty && in_take;
  assign conf_push       = conflict_valid_i && !(conf_empty && in_take) && (!conf_full || conf_pop);
  assign conflict_lost_o = conflict_valid_i && !(conf_empty && in_take) && conf_full && !conf_pop;

  ctm_fifo #(
    .Depth(ConflictDepth),
    .Width(QueueWidth)
  ) u_conflicts (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (conf_push),
    .push_data_i(conflict_queue_i),
    .full_o     (conf_full),
    .pop_i      (conf_pop),
    .pop_data_o (conf_head),
    .empty_o    (conf_empty),
    .count_o    (conf_count)
  );

  // A new queue takes a free entry only while none waits, so that flushes
  // keep the order of the quarantines
  assign in_entry = in_new && free_found && wait_empty;
  assign in_wait  = in_new && !in_entry && !wait_full;

  always_comb begin
    act_push      = 1'b0;
    act_push_data = '0;
    if (rel_take && rel_free) begin
      act_push            = 1'b1;
      act_push_data.queue = rel_queue_q;
      act_push_data.set   = 1'b0;
    end else if (in_new) begin
      act_push                = 1'b1;
      act_push_data.queue     = in_queue;
      act_push_data.set       = 1'b1;
      act_push_data.has_entry = in_entry;
      act_push_data.waits     = in_wait;
      act_push_data.idx       = free_idx;
    end
  end

  ctm_fifo #(
    .Depth(ActDepth),
    .Width($bits(action_t))
  ) u_actions (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (act_push),
    .push_data_i(act_push_data),
    .full_o     (act_full),
    .pop_i      (act_pop),
    .pop_data_o (act_head),
    .empty_o    (act_empty),
    .count_o    (act_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_pending_q <= 1'b0;
      rel_queue_q   <= '0;
      refused_q     <= '0;
      evt_valid_q   <= 1'b0;
      evt_q         <= '0;
    end else begin
      if (release_valid_i) begin
        rel_pending_q <= 1'b1;
        rel_queue_q   <= release_queue_i;
      end else if (rel_take) begin
        rel_pending_q <= 1'b0;
      end
      if (in_new && !in_entry && (refused_q != '1)) begin
        refused_q <= refused_q + 16'd1;
      end
      evt_valid_q <= in_new;
      evt_q.code  <= ErrQuarantine;
      evt_q.unit  <= UnitRas;
      evt_q.queue <= in_queue;
      evt_q.node  <= in_entry ? '0 : '1;
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o       = evt_q;
  assign refused_o   = refused_q;

  // ---------------------------------------------------------------------------
  // Wait list of refused queues
  // ---------------------------------------------------------------------------
  // The actions of waiting queues complete in wait order, so a count of the
  // completed ones tells whether the oldest may take an entry.
  logic wait_done;

  assign wait_done = act_pop && act_head.set && act_head.waits;
  assign wait_move = !wait_empty && (wait_applied_q != '0) && free_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q   <= '0;
      wait_head_q    <= '0;
      wait_tail_q    <= '0;
      wait_count_q   <= '0;
      wait_applied_q <= '0;
    end else begin
      if (in_wait) begin
        wait_valid_q[wait_tail_q] <= 1'b1;
        wait_tail_q               <= wait_tail_q + wait_ptr_t'(1);
      end
      if (wait_move) begin
        wait_valid_q[wait_head_q] <= 1'b0;
        wait_head_q               <= wait_head_q + wait_ptr_t'(1);
      end
      wait_count_q   <= wait_count_q + wait_count_t'(in_wait) - wait_count_t'(wait_move);
      wait_applied_q <= wait_applied_q + wait_count_t'(wait_done) - wait_count_t'(wait_move);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_wait) begin
      wait_queue_q[wait_tail_q] <= in_queue;
      wait_code_q[wait_tail_q]  <= in_code;
    end
  end

  // ---------------------------------------------------------------------------
  // Action: drop at admission and stop the dequeue
  // ---------------------------------------------------------------------------
  // Admission takes a quarantine every clock, so only the dequeue op waits.
  // An op offered to a pipe stays offered until taken, so the action's op
  // waits while the engine's op is held there.
  logic                 act_adm_done_q;
  logic                 act_deq_done_q;
  logic                 act_adm_go;
  logic                 act_deq_go;
  pipe_t                act_pipe;
  logic  [NumPipes-1:0] act_ctl_valid;
  logic  [NumPipes-1:0] fl_hold;

  assign act_pipe = queue_pipe(act_head.queue);
  assign act_adm_go = !act_empty && !act_adm_done_q;
  assign act_deq_go = act_ctl_valid[act_pipe] && ctl_ready_i[act_pipe];
  assign act_pop = !act_empty && (act_adm_done_q || act_adm_go) && (act_deq_done_q || act_deq_go);

  always_comb begin
    act_ctl_valid           = '0;
    act_ctl_valid[act_pipe] = !act_empty && !act_deq_done_q && !fl_hold[act_pipe];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_adm_done_q <= 1'b0;
      act_deq_done_q <= 1'b0;
    end else if (act_pop) begin
      act_adm_done_q <= 1'b0;
      act_deq_done_q <= 1'b0;
    end else begin
      act_adm_done_q <= act_adm_done_q || act_adm_go;
      act_deq_done_q <= act_deq_done_q || act_deq_go;
    end
  end

  // ---------------------------------------------------------------------------
  // Flush order of the table
  // ---------------------------------------------------------------------------
  logic                                   order_full;
  logic                                   order_empty;
  logic                                   order_push;
  logic                                   order_pop;
  entry_idx_t                             order_head;
  logic                                   entry_ready;
  // verilator lint_off UNUSEDSIGNAL
  logic       [$clog2(QuarEntries+1)-1:0] order_count;
  // verilator lint_on UNUSEDSIGNAL

  assign order_push  = in_entry || wait_move;
  assign entry_ready = !order_empty && applied_q[order_head];

  ctm_fifo #(
    .Depth(QuarEntries),
    .Width(QuarEntryWidth)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (order_push),
    .push_data_i(free_idx),
    .full_o     (order_full),
    .pop_i      (order_pop),
    .pop_data_o (order_head),
    .empty_o    (order_empty),
    .count_o    (order_count)
  );

  // ---------------------------------------------------------------------------
  // Flush engine
  // ---------------------------------------------------------------------------
  logic                      flushed_valid;
  entry_idx_t                flushed_idx;
  logic                      flushed_brk;
  logic                      port_any;
  logic       [NumPipes-1:0] fl_ctl_valid;
  qm_ctl_t                   fl_ctl;
  quar_t                     fl_adm;

  ctm_ras_flush u_flush (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .entry_ready_i    (entry_ready),
    .entry_queue_i    (entry_q[order_head].queue),
    .entry_idx_i      (order_head),
    .entry_take_o     (order_pop),
    .flushed_valid_o  (flushed_valid),
    .flushed_idx_o    (flushed_idx),
    .flushed_brk_o    (flushed_brk),
    .port_flush_i     (port_flush_i),
    .port_queue_o     (port_queue),
    .port_queue_held_i(port_queue_held),
    .enq_ready_i      (enq_ready_i),
    .enq_waiting_i    (enq_waiting_i),
    .enq_issued_i     (enq_issued_i),
    .audit_busy_i     (audit_busy_i),
    .act_ctl_valid_i  (act_ctl_valid),
    .ctl_valid_o      (fl_ctl_valid),
    .ctl_o            (fl_ctl),
    .ctl_hold_o       (fl_hold),
    .ctl_ready_i      (ctl_ready_i),
    .done_valid_i     (done_valid_i),
    .done_i           (done_i),
    .marker_valid_i   (marker_valid_i),
    .marker_i         (marker_i),
    .adm_free_i       (!act_adm_go),
    .adm_o            (fl_adm),
    .flush_ret_o      (flush_ret_o),
    .flush_ret_ready_i(flush_ret_ready_i),
    .busy_o           (flush_busy_o),
    .port_any_o       (port_any),
    .port_busy_o      (port_busy_o)
  );

  // ---------------------------------------------------------------------------
  // Table state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q   <= '0;
      applied_q <= '0;
    end else begin
      if (rel_take && rel_free) begin
        entry_q[rel_idx]   <= '0;
        applied_q[rel_idx] <= 1'b0;
      end
      if (in_entry) begin
        entry_q[free_idx].valid   <= 1'b1;
        entry_q[free_idx].flushed <= 1'b0;
        entry_q[free_idx].brk     <= 1'b0;
        entry_q[free_idx].code    <= in_code;
        entry_q[free_idx].queue   <= in_queue;
        applied_q[free_idx]       <= 1'b0;
      end
      if (wait_move) begin
        entry_q[free_idx].valid   <= 1'b1;
        entry_q[free_idx].flushed <= 1'b0;
        entry_q[free_idx].brk     <= 1'b0;
        entry_q[free_idx].code    <= wait_code_q[wait_head_q];
        entry_q[free_idx].queue   <= wait_queue_q[wait_head_q];
        applied_q[free_idx]       <= 1'b1;
      end
      if (act_pop && act_head.set && act_head.has_entry) begin
        applied_q[act_head.idx] <= 1'b1;
      end
      if (flushed_valid) begin
        entry_q[flushed_idx].flushed <= 1'b1;
        entry_q[flushed_idx].brk     <= flushed_brk;
      end
    end
  end

  always_comb begin
    used_o = '0;
    for (int unsigned idx = 0; idx < QuarEntries; idx++) begin
      used_o = used_o + entry_idx_t'(entry_q[idx].valid);
    end
  end

  assign entry_o         = entry_q;
  assign flush_pending_o = entry_ready || port_any;

  // ---------------------------------------------------------------------------
  // Outputs to admission and the dequeue
  // ---------------------------------------------------------------------------
  always_comb begin
    quar_o = fl_adm;
    if (act_adm_go) begin
      quar_o.valid = 1'b1;
      quar_o.queue = act_head.queue;
      quar_o.set   = act_head.set;
    end

    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      ctl_valid_o[pipe] = act_ctl_valid[pipe] || fl_ctl_valid[pipe];
      ctl_o[pipe]       = fl_ctl;
      if (act_ctl_valid[pipe]) begin
        ctl_o[pipe].kind  = act_head.set ? CtlQuar : CtlRelease;
        ctl_o[pipe].queue = act_head.queue;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [NumPipes-1:0] ctl_stall;

  assign ctl_stall = ctl_valid_o & ~ctl_ready_i;

  `CTM_ASSERT(quar_order_never_full, !(order_push && order_full))
  `CTM_ASSERT(quar_ctl_held0, ctl_stall[0] |=> (ctl_valid_o[0] && $stable(ctl_o[0])))
  `CTM_ASSERT(quar_ctl_held1, ctl_stall[1] |=> (ctl_valid_o[1] && $stable(ctl_o[1])))
  `CTM_ASSERT(quar_one_entry_source, !(in_entry && wait_move))
  `CTM_ASSERT(quar_wait_bound, wait_count_q <= wait_count_t'(WaitDepth))
  `CTM_ASSERT(quar_wait_applied, wait_applied_q <= wait_count_q)
  `CTM_ASSERT(quar_wait_head, !wait_empty |-> wait_valid_q[wait_head_q])
  `CTM_ASSERT(quar_wait_count, $countones(wait_valid_q) == int'(wait_count_q))
  `CTM_ASSERT(quar_conflict_kept, conflict_lost_o |-> conf_full)
  `CTM_COVER(quar_conflict_held, conf_push)
  `CTM_COVER(quar_table_full, in_new && !free_found)
  `CTM_COVER(quar_wait_taken, wait_move)
  `CTM_COVER(quar_wait_full, in_new && !in_entry && wait_full)

endmodule
