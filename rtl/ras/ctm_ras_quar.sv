// =============================================================================
// ctm_ras_quar.sv : quarantine table, queue flush and port flush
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
  localparam int unsigned RetDepth = 8;
  localparam int unsigned PortIndexWidth = QueueWidth - PortWidth;
  localparam int unsigned QueuesPerPort = 1 << PortIndexWidth;
  localparam int unsigned SettleClocks = 16;
  localparam int unsigned SettleWidth = 5;
  localparam int unsigned RetryClocks = 64;
  localparam int unsigned RetryWidth = 7;
  localparam int unsigned PortInFlight = 8;
  localparam int unsigned InFlightWidth = 4;

  typedef logic [PortIndexWidth-1:0] port_index_t;
  typedef logic [QuarEntryWidth-1:0] entry_idx_t;

  typedef struct packed {
    queue_t     queue;
    logic       set;
    logic       has_entry;
    entry_idx_t idx;
  } action_t;

  typedef enum logic [3:0] {
    FlIdle,
    FlPortQuar,
    FlSettle,
    FlFence,
    FlIssue,
    FlWait,
    FlRetry,
    FlReturn,
    FlPortRelease
  } flush_state_e;

  // ---------------------------------------------------------------------------
  // Table lookups
  // ---------------------------------------------------------------------------
  quar_entry_t [QuarEntries-1:0] entry_q;
  logic        [QuarEntries-1:0] applied_q;

  function automatic logic table_hit(quar_entry_t [QuarEntries-1:0] table_entries, queue_t queue);
    logic hit;
    hit = 1'b0;
    for (int unsigned idx = 0; idx < QuarEntries; idx++) begin
      hit |= table_entries[idx].valid && (table_entries[idx].queue == queue);
    end
    return hit;
  endfunction

  logic       in_hit;
  logic       free_found;
  entry_idx_t free_idx;
  logic       rel_hit;
  entry_idx_t rel_idx;
  queue_t     in_queue;
  err_code_e  in_code;
  logic       rel_pending_q;
  queue_t     rel_queue_q;

  assign in_queue = conflict_valid_i ? conflict_queue_i : cause_i.queue;
  assign in_code  = conflict_valid_i ? ErrDoubleFree : cause_i.code;

  always_comb begin
    in_hit     = 1'b0;
    free_found = 1'b0;
    free_idx   = '0;
    rel_hit    = 1'b0;
    rel_idx    = '0;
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
  logic                              in_valid;
  logic                              in_take;
  logic                              in_new;
  logic     [                  15:0] refused_q;
  logic                              evt_valid_q;
  err_evt_t                          evt_q;
  // verilator lint_off UNUSEDSIGNAL
  logic     [$clog2(ActDepth+1)-1:0] act_count;
  // verilator lint_on UNUSEDSIGNAL

  // A release goes first; it only needs room when it takes effect
  assign rel_take        = rel_pending_q && (!act_full || !(rel_hit && entry_q[rel_idx].flushed));
  assign in_valid        = conflict_valid_i || cause_valid_i;
  assign in_take         = in_valid && !rel_pending_q && !act_full;
  assign in_new          = in_take && !in_hit;
  assign cause_ready_o   = !conflict_valid_i && !rel_pending_q && !act_full;
  assign conflict_lost_o = conflict_valid_i && !in_take;

  always_comb begin
    act_push      = 1'b0;
    act_push_data = '0;
    if (rel_take && rel_hit && entry_q[rel_idx].flushed) begin
      act_push            = 1'b1;
      act_push_data.queue = rel_queue_q;
      act_push_data.set   = 1'b0;
    end else if (in_new) begin
      act_push                = 1'b1;
      act_push_data.queue     = in_queue;
      act_push_data.set       = 1'b1;
      act_push_data.has_entry = free_found;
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
      if (in_new && !free_found && (refused_q != '1)) begin
        refused_q <= refused_q + 16'd1;
      end
      evt_valid_q <= in_new;
      evt_q.code  <= ErrQuarantine;
      evt_q.unit  <= UnitRas;
      evt_q.queue <= in_queue;
      evt_q.node  <= free_found ? '0 : '1;
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o       = evt_q;
  assign refused_o   = refused_q;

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
  logic  [NumPipes-1:0] fl_hold_q;

  assign act_pipe = queue_pipe(act_head.queue);
  assign act_adm_go = !act_empty && !act_adm_done_q;
  assign act_deq_go = act_ctl_valid[act_pipe] && ctl_ready_i[act_pipe];
  assign act_pop = !act_empty && (act_adm_done_q || act_adm_go) && (act_deq_done_q || act_deq_go);

  always_comb begin
    act_ctl_valid           = '0;
    act_ctl_valid[act_pipe] = !act_empty && !act_deq_done_q && !fl_hold_q[act_pipe];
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
  logic                                   order_pop;
  entry_idx_t                             order_head;
  // verilator lint_off UNUSEDSIGNAL
  logic       [$clog2(QuarEntries+1)-1:0] order_count;
  // verilator lint_on UNUSEDSIGNAL

  ctm_fifo #(
    .Depth(QuarEntries),
    .Width(QuarEntryWidth)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (in_new && free_found),
    .push_data_i(free_idx),
    .full_o     (order_full),
    .pop_i      (order_pop),
    .pop_data_o (order_head),
    .empty_o    (order_empty),
    .count_o    (order_count)
  );

  // ---------------------------------------------------------------------------
  // Flush markers back from egress, charge returns to admission
  // ---------------------------------------------------------------------------
  logic   [NumPipes-1:0] ret_full;
  logic   [NumPipes-1:0] ret_empty;
  logic   [NumPipes-1:0] ret_pop;
  queue_t [NumPipes-1:0] ret_head;
  logic   [NumPipes-1:0] flush_marker;
  logic                  ret_sel;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_ret
    // verilator lint_off UNUSEDSIGNAL
    logic [$clog2(RetDepth+1)-1:0] count;
    // verilator lint_on UNUSEDSIGNAL

    assign flush_marker[pipe] = marker_valid_i[pipe] && !marker_i[pipe].audit;

    ctm_fifo #(
      .Depth(RetDepth),
      .Width(QueueWidth)
    ) u_ret (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (flush_marker[pipe]),
      .push_data_i(marker_i[pipe].queue),
      .full_o     (ret_full[pipe]),
      .pop_i      (ret_pop[pipe]),
      .pop_data_o (ret_head[pipe]),
      .empty_o    (ret_empty[pipe]),
      .count_o    (count)
    );
  end

  assign ret_sel           = ret_empty[0];
  assign flush_ret_o.valid = !(&ret_empty);
  assign flush_ret_o.queue = ret_head[ret_sel];

  always_comb begin
    ret_pop          = '0;
    ret_pop[ret_sel] = flush_ret_o.valid && flush_ret_ready_i;
  end

  // ---------------------------------------------------------------------------
  // Flush engine: one table entry or one port at a time
  // ---------------------------------------------------------------------------
  flush_state_e                         state_q;
  logic                                 port_mode_q;
  port_t                                port_q;
  port_index_t                          index_q;
  logic                                 index_last;
  queue_t                               target_q;
  entry_idx_t                           target_idx_q;
  logic                                 target_brk_q;
  logic         [         NumPorts-1:0] port_pend_q;
  logic         [      SettleWidth-1:0] settle_q;
  logic         [EnqFifoCountWidth-1:0] fence_q;
  logic         [       RetryWidth-1:0] retry_q;
  logic         [    InFlightWidth-1:0] ops_q;
  logic         [    InFlightWidth-1:0] markers_q;
  logic                                 pass_retry_q;
  queue_t                               port_queue;
  logic                                 port_queue_held;
  logic                                 port_room;
  logic                                 entry_ready;
  port_t                                port_pick;
  logic                                 port_any;
  logic         [         NumPipes-1:0] fl_ctl_valid;
  qm_ctl_t                              fl_ctl;
  pipe_t                                fl_pipe;
  logic                                 fl_ctl_take;
  logic                                 flush_done;
  logic                                 flush_complete;
  logic                                 flush_brk;
  logic                                 adm_free;
  logic                                 ret_idle;
  logic                                 rel_op_done_q;
  logic         [         NumPorts-1:0] port_running;

  assign port_queue      = {port_q, index_q};
  assign port_queue_held = table_hit(entry_q, port_queue);
  assign index_last      = (index_q == port_index_t'(QueuesPerPort - 1));
  assign entry_ready     = !order_empty && applied_q[order_head];
  assign adm_free        = !act_adm_go;
  assign ret_idle        = (&ret_empty) && (markers_q == '0);

  always_comb begin
    port_any  = 1'b0;
    port_pick = '0;
    for (int port = NumPorts - 1; port >= 0; port--) begin
      if (port_pend_q[port]) begin
        port_any  = 1'b1;
        port_pick = port_t'(port);
      end
    end
  end

  // Results of this engine's flush ops; the other op kinds answer too
  always_comb begin
    flush_done     = 1'b0;
    flush_complete = 1'b0;
    flush_brk      = 1'b0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (done_valid_i[pipe] && (done_i[pipe].kind == CtlFlush)) begin
        flush_done     = 1'b1;
        flush_complete = done_i[pipe].complete;
        flush_brk      = done_i[pipe].brk;
      end
    end
  end

  assign port_room = (ops_q + markers_q < InFlightWidth'(PortInFlight));

  // Op of the engine: a flush, or a release in the last port phase
  always_comb begin
    fl_ctl       = '0;
    fl_ctl.kind  = (state_q == FlPortRelease) ? CtlRelease : CtlFlush;
    fl_ctl.queue = port_mode_q ? port_queue : target_q;
    fl_pipe      = queue_pipe(fl_ctl.queue);
    fl_ctl_valid = '0;
    if ((state_q == FlIssue) && (!port_mode_q || (!port_queue_held && port_room))) begin
      fl_ctl_valid[fl_pipe] = 1'b1;
    end
    if ((state_q == FlPortRelease) && !port_queue_held && !rel_op_done_q) begin
      fl_ctl_valid[fl_pipe] = 1'b1;
    end
    // The action's op of the same pipe goes first unless this one is held
    if (act_ctl_valid[fl_pipe]) begin
      fl_ctl_valid = '0;
    end
  end

  assign fl_ctl_take = |(fl_ctl_valid & ctl_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_hold_q <= '0;
    end else begin
      fl_hold_q <= fl_ctl_valid & ~ctl_ready_i;
    end
  end

  always_comb begin
    port_running = '0;
    if (port_mode_q && (state_q != FlIdle)) begin
      port_running[port_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FlIdle;
      port_mode_q   <= 1'b0;
      port_q        <= '0;
      index_q       <= '0;
      target_q      <= '0;
      target_idx_q  <= '0;
      target_brk_q  <= 1'b0;
      port_pend_q   <= '0;
      settle_q      <= '0;
      fence_q       <= '0;
      retry_q       <= '0;
      ops_q         <= '0;
      markers_q     <= '0;
      pass_retry_q  <= 1'b0;
      rel_op_done_q <= 1'b0;
    end else begin
      port_pend_q <= port_pend_q | (port_flush_i & ~port_running);

      // Flush ops in flight and markers still to come back
      ops_q     <= ops_q + InFlightWidth'(fl_ctl_take && (fl_ctl.kind == CtlFlush)) -
                   InFlightWidth'(flush_done);
      markers_q <= markers_q + InFlightWidth'(flush_done && flush_complete) -
                   InFlightWidth'(flush_marker[0]) - InFlightWidth'(flush_marker[1]);

      // A port pass with any queue not yet settled is run again
      if (port_mode_q && flush_done && !flush_complete) begin
        pass_retry_q <= 1'b1;
      end

      case (state_q)
        FlIdle: begin
          if (!audit_busy_i && entry_ready) begin
            port_mode_q  <= 1'b0;
            target_q     <= entry_q[order_head].queue;
            target_idx_q <= order_head;
            state_q      <= FlSettle;
            settle_q     <= '0;
          end else if (!audit_busy_i && port_any) begin
            port_mode_q <= 1'b1;
            port_q      <= port_pick;
            index_q     <= '0;
            state_q     <= FlPortQuar;
          end
        end

        // Admission drops every queue of the port from here on
        FlPortQuar: begin
          if (adm_free) begin
            index_q <= index_q + port_index_t'(1);
            if (index_last) begin
              state_q  <= FlSettle;
              settle_q <= '0;
            end
          end
        end

        // Packets decided before the quarantine reach the enqueue, then
        // every one of them reaches its tail read
        FlSettle: begin
          if (enq_ready_i) begin
            settle_q <= settle_q + SettleWidth'(1);
            if (settle_q == SettleWidth'(SettleClocks - 1)) begin
              state_q <= FlFence;
              fence_q <= enq_waiting_i;
            end
          end
        end

        FlFence: begin
          if (fence_q <= EnqFifoCountWidth'(enq_issued_i)) begin
            state_q      <= FlIssue;
            index_q      <= '0;
            pass_retry_q <= 1'b0;
          end else begin
            fence_q <= fence_q - EnqFifoCountWidth'(enq_issued_i);
          end
        end

        FlIssue: begin
          if (!port_mode_q) begin
            if (fl_ctl_take) begin
              state_q <= FlWait;
            end
          end else if (fl_ctl_take || port_queue_held) begin
            index_q <= index_q + port_index_t'(1);
            if (index_last) begin
              state_q <= FlWait;
            end
          end
        end

        FlWait: begin
          if (!port_mode_q) begin
            if (flush_done && flush_complete) begin
              target_brk_q <= flush_brk;
              state_q      <= FlReturn;
            end else if (flush_done) begin
              state_q <= FlRetry;
              retry_q <= '0;
            end
          end else begin
            if ((ops_q == '0) && ret_idle && !flush_done) begin
              if (pass_retry_q) begin
                state_q <= FlRetry;
                retry_q <= '0;
              end else begin
                state_q <= FlPortRelease;
                index_q <= '0;
              end
            end
          end
        end

        // Commits are still outstanding: try again later
        FlRetry: begin
          retry_q <= retry_q + RetryWidth'(1);
          if (retry_q == RetryWidth'(RetryClocks - 1)) begin
            state_q      <= FlIssue;
            index_q      <= '0;
            pass_retry_q <= 1'b0;
          end
        end

        FlReturn: begin
          if (ret_idle) begin
            state_q <= FlIdle;
          end
        end

        // Release at the dequeue first, then at admission
        FlPortRelease: begin
          if (fl_ctl_take) begin
            rel_op_done_q <= 1'b1;
          end
          if (port_queue_held || (rel_op_done_q && adm_free)) begin
            rel_op_done_q <= 1'b0;
            index_q       <= index_q + port_index_t'(1);
            if (index_last) begin
              state_q             <= FlIdle;
              port_pend_q[port_q] <= 1'b0;
            end
          end
        end

        default: begin
          state_q <= FlIdle;
        end
      endcase
    end
  end

  assign order_pop = (state_q == FlIdle) && !audit_busy_i && entry_ready;

  // ---------------------------------------------------------------------------
  // Table state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q   <= '0;
      applied_q <= '0;
    end else begin
      if (rel_take && rel_hit && entry_q[rel_idx].flushed) begin
        entry_q[rel_idx]   <= '0;
        applied_q[rel_idx] <= 1'b0;
      end
      if (in_new && free_found) begin
        entry_q[free_idx].valid   <= 1'b1;
        entry_q[free_idx].flushed <= 1'b0;
        entry_q[free_idx].brk     <= 1'b0;
        entry_q[free_idx].code    <= in_code;
        entry_q[free_idx].queue   <= in_queue;
        applied_q[free_idx]       <= 1'b0;
      end
      if (act_pop && act_head.set && act_head.has_entry) begin
        applied_q[act_head.idx] <= 1'b1;
      end
      if ((state_q == FlReturn) && ret_idle) begin
        entry_q[target_idx_q].flushed <= 1'b1;
        entry_q[target_idx_q].brk     <= target_brk_q;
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
  assign flush_busy_o    = (state_q != FlIdle);
  assign flush_pending_o = entry_ready || port_any;
  assign port_busy_o     = port_pend_q;

  // ---------------------------------------------------------------------------
  // Outputs to admission and the dequeue
  // ---------------------------------------------------------------------------
  always_comb begin
    quar_o = '0;
    if (act_adm_go) begin
      quar_o.valid = 1'b1;
      quar_o.queue = act_head.queue;
      quar_o.set   = act_head.set;
    end else if (state_q == FlPortQuar) begin
      quar_o.valid = 1'b1;
      quar_o.queue = port_queue;
      quar_o.set   = 1'b1;
    end else if ((state_q == FlPortRelease) && rel_op_done_q && !port_queue_held) begin
      quar_o.valid = 1'b1;
      quar_o.queue = port_queue;
      quar_o.set   = 1'b0;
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

  `CTM_ASSERT(quar_ret_never_full, |(flush_marker & ret_full) == 1'b0)
  `CTM_ASSERT(quar_order_never_full, !(in_new && free_found && order_full))
  `CTM_ASSERT(quar_one_flush_result, $onehot0({done_valid_i[0] && (done_i[0].kind == CtlFlush),
                                               done_valid_i[1] && (done_i[1].kind == CtlFlush)}))
  `CTM_ASSERT(quar_markers_expected, (flush_marker != '0) |-> (markers_q != '0))
  `CTM_ASSERT(quar_no_flush_in_audit, (state_q == FlIssue) |-> !audit_busy_i)
  `CTM_ASSERT(quar_ctl_held0, ctl_stall[0] |=> (ctl_valid_o[0] && $stable(ctl_o[0])))
  `CTM_ASSERT(quar_ctl_held1, ctl_stall[1] |=> (ctl_valid_o[1] && $stable(ctl_o[1])))
  `CTM_ASSERT(quar_ops_bounded, ops_q <= InFlightWidth'(PortInFlight))
  `CTM_COVER(quar_table_full, in_new && !free_found)
  `CTM_COVER(quar_flush_retry, state_q == FlRetry)
  `CTM_COVER(quar_port_flush, state_q == FlPortRelease)

endmodule
