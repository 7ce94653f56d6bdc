// =============================================================================
// ctm_ras_flush.sv : queue flush and port flush engine
// =============================================================================

`include "ctm_assert.svh"

module ctm_ras_flush
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Oldest table entry waiting for its flush
  input  logic                        entry_ready_i,
  input  queue_t                      entry_queue_i,
  input  logic   [QuarEntryWidth-1:0] entry_idx_i,
  output logic                        entry_take_o,
  output logic                        flushed_valid_o,
  output logic   [QuarEntryWidth-1:0] flushed_idx_o,
  output logic                        flushed_brk_o,

  // Port flush requests, and the queue of the port being visited
  input  logic   [NumPorts-1:0] port_flush_i,
  output queue_t                port_queue_o,
  input  logic                  port_queue_held_i,

  // Enqueues still ahead of their tail read
  input logic                         enq_ready_i,
  input logic [EnqFifoCountWidth-1:0] enq_waiting_i,
  input logic [                  1:0] enq_issued_i,

  // Exclusion with the audit
  input logic audit_busy_i,

  // Ops to the dequeue pipes, behind the quarantine actions
  input  logic         [NumPipes-1:0] act_ctl_valid_i,
  output logic         [NumPipes-1:0] ctl_valid_o,
  output qm_ctl_t                     ctl_o,
  output logic         [NumPipes-1:0] ctl_hold_o,
  input  logic         [NumPipes-1:0] ctl_ready_i,
  input  logic         [NumPipes-1:0] done_valid_i,
  input  qm_ctl_done_t [NumPipes-1:0] done_i,
  input  logic         [NumPipes-1:0] marker_valid_i,
  input  marker_t      [NumPipes-1:0] marker_i,

  // Admission: port quarantines and releases, charge returns
  input  logic       adm_free_i,
  output quar_t      adm_o,
  output flush_ret_t flush_ret_o,
  input  logic       flush_ret_ready_i,

  // Status
  output logic                busy_o,
  output logic                port_any_o,
  output logic [NumPorts-1:0] port_busy_o
);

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
  // Engine state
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
  logic                                 rel_op_done_q;
  logic         [         NumPipes-1:0] hold_q;
  queue_t                               port_queue;
  logic                                 port_room;
  port_t                                port_pick;
  logic                                 port_any;
  logic         [         NumPipes-1:0] fl_ctl_valid;
  qm_ctl_t                              fl_ctl;
  pipe_t                                fl_pipe;
  logic                                 fl_offered;
  logic                                 fl_skip;
  logic                                 fl_ctl_take;
  logic                                 flush_done;
  logic                                 flush_complete;
  logic                                 flush_brk;
  logic                                 ret_idle;
  logic         [         NumPorts-1:0] port_running;

  assign port_queue = {port_q, index_q};
  assign index_last = (index_q == port_index_t'(QueuesPerPort - 1));
  assign ret_idle   = (&ret_empty) && (markers_q == '0);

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

  // ---------------------------------------------------------------------------
  // Op of the engine: a flush, or a release in the last port phase
  // ---------------------------------------------------------------------------
  // A queue that takes an entry or waits for one after its op was offered
  // keeps the offer until the pipe takes it, so only a new offer checks the
  // hold of the queue
  always_comb begin
    fl_ctl       = '0;
    fl_ctl.kind  = (state_q == FlPortRelease) ? CtlRelease : CtlFlush;
    fl_ctl.queue = port_mode_q ? port_queue : target_q;
    fl_pipe      = queue_pipe(fl_ctl.queue);
    fl_offered   = hold_q[fl_pipe];
    fl_ctl_valid = '0;
    if ((state_q == FlIssue) &&
        (!port_mode_q || fl_offered || (!port_queue_held_i && port_room))) begin
      fl_ctl_valid[fl_pipe] = 1'b1;
    end
    if ((state_q == FlPortRelease) && (fl_offered || (!port_queue_held_i && !rel_op_done_q))) begin
      fl_ctl_valid[fl_pipe] = 1'b1;
    end
    // The action's op of the same pipe goes first unless this one is held
    if (act_ctl_valid_i[fl_pipe]) begin
      fl_ctl_valid = '0;
    end
  end

  assign fl_ctl_take = |(fl_ctl_valid & ctl_ready_i);
  assign fl_skip     = port_queue_held_i && !fl_offered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= fl_ctl_valid & ~ctl_ready_i;
    end
  end

  always_comb begin
    port_running = '0;
    if (port_mode_q && (state_q != FlIdle)) begin
      port_running[port_q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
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
          if (!audit_busy_i && entry_ready_i) begin
            port_mode_q  <= 1'b0;
            target_q     <= entry_queue_i;
            target_idx_q <= entry_idx_i;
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
          if (adm_free_i) begin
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
          end else if (fl_ctl_take || fl_skip) begin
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
          if (fl_skip || (port_queue_held_i && fl_ctl_take) || (rel_op_done_q && adm_free_i)) begin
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

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    adm_o = '0;
    if (state_q == FlPortQuar) begin
      adm_o.valid = 1'b1;
      adm_o.queue = port_queue;
      adm_o.set   = 1'b1;
    end else if ((state_q == FlPortRelease) && rel_op_done_q && !port_queue_held_i) begin
      adm_o.valid = 1'b1;
      adm_o.queue = port_queue;
      adm_o.set   = 1'b0;
    end
  end

  // The table entry is marked flushed once its marker has returned
  always_comb begin
    flushed_valid_o = 1'b0;
    if ((state_q == FlReturn) && ret_idle) begin
      flushed_valid_o = 1'b1;
    end
  end

  assign entry_take_o  = (state_q == FlIdle) && !audit_busy_i && entry_ready_i;
  assign flushed_idx_o = target_idx_q;
  assign flushed_brk_o = target_brk_q;
  assign port_queue_o  = port_queue;
  assign ctl_valid_o   = fl_ctl_valid;
  assign ctl_o         = fl_ctl;
  assign ctl_hold_o    = hold_q;
  assign busy_o        = (state_q != FlIdle);
  assign port_any_o    = port_any;
  assign port_busy_o   = port_pend_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(flush_ret_never_full, |(flush_marker & ret_full) == 1'b0)
  `CTM_ASSERT(flush_one_result, $onehot0({done_valid_i[0] && (done_i[0].kind == CtlFlush),
                                          done_valid_i[1] && (done_i[1].kind == CtlFlush)}))
  `CTM_ASSERT(flush_markers_expected, (flush_marker != '0) |-> (markers_q != '0))
  `CTM_ASSERT(flush_not_in_audit, (state_q == FlIssue) |-> !audit_busy_i)
  `CTM_ASSERT(flush_ops_bounded, ops_q <= InFlightWidth'(PortInFlight))
  `CTM_ASSERT(flush_one_op, $onehot0(fl_ctl_valid))
  `CTM_ASSERT(flush_offer_held0, hold_q[0] |-> (fl_ctl_valid[0] && $stable(fl_ctl)))
  `CTM_ASSERT(flush_offer_held1, hold_q[1] |-> (fl_ctl_valid[1] && $stable(fl_ctl)))
  `CTM_COVER(flush_offer_held_queue, port_queue_held_i && fl_offered)
  `CTM_COVER(flush_retry, state_q == FlRetry)
  `CTM_COVER(flush_port, state_q == FlPortRelease)

endmodule
