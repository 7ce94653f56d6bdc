// =============================================================================
// ctm_sch_pipe.sv : scheduler for the two ports of one pipe
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_pipe
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
#(
  parameter int unsigned Pipe = 0
) (
  input logic clk_i,
  input logic rst_ni,

  input sch_class_cfg_t [ PipeClasses-1:0] cls_cfg_i,
  input sch_port_cfg_t  [PortsPerPipe-1:0] port_cfg_i,
  input logic           [             7:0] overhead_i,
  input logic           [ PipeClasses-1:0] pause_i,
  input logic           [PortsPerPipe-1:0] credit_pulse_i,

  input  logic         bl_valid_i,
  input  queue_t       bl_queue_i,
  output logic         op_valid_o,
  output deq_op_t      op_o,
  input  logic         op_ready_i,
  input  logic         rsp_valid_i,
  input  deq_rsp_t     rsp_i,
  input  logic         cor_valid_i,
  input  deficit_cor_t cor_i,

  input  logic            tab_write_i,
  input  logic            tab_read_i,
  input  logic            tab_port_i,
  input  sch_port_queue_t tab_addr_i,
  input  quantum_t        tab_wdata_i,
  output quantum_t        tab_rdata_o,

  output logic      init_done_o,
  output logic      err_valid_o,
  output err_evt_t  err_o,
  output evt_lost_t err_lost_o
);

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------
  logic            init_busy;
  logic            init_done;
  sch_port_queue_t init_addr;

  ctm_init_sweep #(
    .Rows(PortQueues)
  ) u_init_sweep (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .busy_o(init_busy),
    .done_o(init_done),
    .row_o (init_addr)
  );

  assign init_done_o = init_done;

  // ---------------------------------------------------------------------------
  // Per-port RAM read data
  // ---------------------------------------------------------------------------
  quantum_t [PortsPerPipe-1:0] quantum_rd_data;
  deficit_t [PortsPerPipe-1:0] dq_rd_data;
  deficit_t [PortsPerPipe-1:0] dc_cor_rd_data;
  deficit_t [PortsPerPipe-1:0] dc_iss_rd_data;
  logic     [PortsPerPipe-1:0] set_rd_data;
  logic     [PortsPerPipe-1:0] clr_rd_data;
  sch_ecc_t [PortsPerPipe-1:0] quantum_ecc;
  sch_ecc_t [PortsPerPipe-1:0] dq_ecc;
  sch_ecc_t [PortsPerPipe-1:0] dc_cor_ecc;
  sch_ecc_t [PortsPerPipe-1:0] dc_iss_ecc;
  sch_ecc_t [PortsPerPipe-1:0] set_ecc;
  sch_ecc_t [PortsPerPipe-1:0] clr_ecc;

  // ---------------------------------------------------------------------------
  // Error sources
  // ---------------------------------------------------------------------------
  localparam int unsigned ErrProtocol = 0;
  localparam int unsigned ErrIssue = 1;
  localparam int unsigned ErrCorrection = 2;
  localparam int unsigned ErrActive = 3;
  localparam int unsigned ErrListA = 4;
  localparam int unsigned ErrListB = 5;
  localparam int unsigned ErrSources = 6;

  logic     [ErrSources-1:0] src_err_valid;
  err_evt_t [ErrSources-1:0] src_err;

  function automatic err_evt_t ecc_event(sch_ecc_t ecc, sch_pipe_queue_t queue);
    err_evt_t evt;
    evt.code  = ecc.double ? ErrEccDouble : (ecc.single ? ErrEccSingle : ErrNone);
    evt.unit  = UnitSch;
    evt.queue = {pipe_t'(Pipe), queue};
    evt.node  = '0;
    return evt;
  endfunction

  // ---------------------------------------------------------------------------
  // Lists and selection
  // ---------------------------------------------------------------------------
  logic                         iss_pop;
  sch_class_t                   iss_class;
  logic                         iss_from_b;
  logic                         iss_ok;
  sch_round_t [PipeClasses-1:0] round;
  sch_round_t [PipeClasses-1:0] round_next;

  logic                         a_push;
  sch_class_t                   a_push_class;
  sch_elem_t                    a_push_elem;
  logic       [PipeClasses-1:0] a_nonempty;
  logic       [PipeClasses-1:0] a_pending;
  sch_elem_t  [PipeClasses-1:0] a_head;
  sch_round_t [PipeClasses-1:0] a_tag;

  logic                         b_push;
  logic                         b_push_front;
  sch_class_t                   b_push_class;
  sch_elem_t                    b_push_elem;
  logic       [PipeClasses-1:0] b_nonempty;
  logic       [PipeClasses-1:0] b_pending;
  logic       [PipeClasses-1:0] b_nonempty_seen;
  logic       [PipeClasses-1:0] b_pending_seen;
  sch_elem_t  [PipeClasses-1:0] b_head;
  sch_round_t [PipeClasses-1:0] b_tag;

  logic       a_ecc_valid;
  sch_ecc_t   a_ecc;
  sch_class_t a_ecc_class;
  sch_index_t a_ecc_index;
  logic       b_ecc_valid;
  sch_ecc_t   b_ecc;
  sch_class_t b_ecc_class;
  sch_index_t b_ecc_index;

  ctm_sch_list u_list_a (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pop_i       (iss_pop && !iss_from_b),
    .pop_class_i (iss_class),
    .push_i      (a_push),
    .push_front_i(1'b0),
    .push_class_i(a_push_class),
    .push_elem_i (a_push_elem),
    .nonempty_o  (a_nonempty),
    .pending_o   (a_pending),
    .head_o      (a_head),
    .ecc_valid_o (a_ecc_valid),
    .ecc_o       (a_ecc),
    .ecc_class_o (a_ecc_class),
    .ecc_index_o (a_ecc_index)
  );

  ctm_sch_list u_list_b (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pop_i       (iss_pop && iss_from_b),
    .pop_class_i (iss_class),
    .push_i      (b_push),
    .push_front_i(b_push_front),
    .push_class_i(b_push_class),
    .push_elem_i (b_push_elem),
    .nonempty_o  (b_nonempty),
    .pending_o   (b_pending),
    .head_o      (b_head),
    .ecc_valid_o (b_ecc_valid),
    .ecc_o       (b_ecc),
    .ecc_class_o (b_ecc_class),
    .ecc_index_o (b_ecc_index)
  );

  assign src_err_valid[ErrListA] = a_ecc_valid;
  assign src_err[ErrListA]       = ecc_event(a_ecc, {a_ecc_class, a_ecc_index});
  assign src_err_valid[ErrListB] = b_ecc_valid;
  assign src_err[ErrListB]       = ecc_event(b_ecc, {b_ecc_class, b_ecc_index});

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      a_tag[cls] = a_head[cls].meta.tag;
      b_tag[cls] = b_head[cls].meta.tag;
    end
  end

  // Response stage 1 signals used by selection
  logic                                 r1_valid_q;
  sch_outcome_e                         r1_outcome_q;
  sch_pipe_queue_t                      r1_queue_q;
  deficit_t                             r1_dq_q;
  logic                                 r1_epoch_q;
  sch_round_t                           r1_tag_q;
  op_charge_t                           r1_charge_q;
  op_pkts_t                             r1_packets_q;
  sch_room_t                            r1_handed_q;
  sch_reserve_t                         r1_reserve_q;
  sch_reserve_t                         r1_consumed_q;
  sch_shape_reserve_t                   r1_shape_q;
  logic                                 r1_shape_class_q;
  logic                                 r1_shape_port_q;
  logic                                 r1_round_hit_q;
  logic               [PipeClasses-1:0] r1_front_q;

  // Backlog stage 1 signal used by the response stage
  logic b1_activate;

  // Issue stage signals used by selection
  logic            i2_valid;
  logic            i2_port;
  sch_pipe_queue_t i2_queue;
  deficit_t        i2_deficit;
  deficit_t        i2_base;
  logic            i2_epoch;
  sch_round_t      i2_tag;
  sch_mode_e       i2_mode;
  logic            i2_issue;
  logic            i2_short;
  deficit_t        i2_op_deficit;
  sch_reserve_t    i2_reserve;

  // Services held back at issue, and response pushes behind them
  sch_cancel_t                   cancel_head;
  logic                          cancel_pop;
  logic                          cancel_empty;
  logic        [PipeClasses-1:0] deferred;
  logic                          defer_empty;

  // A class with a deferred push looks backlogged and still loading to
  // selection, so it neither moves to the next round nor loses its balance.
  assign b_nonempty_seen = b_nonempty | deferred;
  assign b_pending_seen  = b_pending | deferred;

  // Correction stage 1 signals used by selection
  logic                        c1_valid;
  sch_class_t                  c1_class;
  logic signed [CorrWidth-1:0] c1_delta;

  // Shaper and pause cap state seen by selection
  logic             [ PipeClasses-1:0]       class_hold;
  logic             [PortsPerPipe-1:0]       port_hold;
  logic             [ PipeClasses-1:0]       class_spent;
  sch_shape_limit_t [ PipeClasses-1:0]       class_limit;
  sch_shape_limit_t [PortsPerPipe-1:0]       port_limit;
  logic             [ PipeClasses-1:0]       window_issue;
  logic             [ PipeClasses-1:0]       room_ok;
  logic             [PortsPerPipe-1:0][15:0] port_credit_cfg;

  always_comb begin
    for (int unsigned port = 0; port < PortsPerPipe; port++) begin
      port_credit_cfg[port] = port_cfg_i[port].credit;
    end
  end

  ctm_sch_arb u_arb (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cls_cfg_i        (cls_cfg_i),
    .port_credit_cfg_i(port_credit_cfg),
    .pause_i          (pause_i),
    .credit_pulse_i   (credit_pulse_i),
    .class_hold_i     (class_hold),
    .room_ok_i        (room_ok),
    .port_hold_i      (port_hold),
    .class_spent_i    (class_spent),
    .class_limit_i    (class_limit),
    .port_limit_i     (port_limit),
    .a_nonempty_i     (a_nonempty),
    .a_pending_i      (a_pending),
    .a_tag_i          (a_tag),
    .b_nonempty_i     (b_nonempty_seen),
    .b_pending_i      (b_pending_seen),
    .b_tag_i          (b_tag),
    .front_i          (r1_front_q),
    .issue_ok_i       (iss_ok),
    .issue_o          (iss_pop),
    .issue_class_o    (iss_class),
    .issue_from_b_o   (iss_from_b),
    .round_o          (round),
    .round_next_o     (round_next),
    .window_issue_o   (window_issue),
    .reserve_valid_i  (i2_issue),
    .reserve_port_i   (i2_port),
    .reserve_i        (i2_reserve),
    .cancel_valid_i   (cancel_pop),
    .cancel_class_i   (cancel_head.cls),
    .cancel_parity_i  (cancel_head.elem.meta.tag[0]),
    .done_valid_i     (r1_valid_q),
    .done_class_i     ({r1_queue_q.port, r1_queue_q.cls}),
    .done_tag_i       (r1_tag_q),
    .done_charge_i    (r1_charge_q),
    .done_reserve_i   (r1_reserve_q),
    .done_consumed_i  (r1_consumed_q),
    .cor_valid_i      (c1_valid),
    .cor_class_i      (c1_class),
    .cor_delta_i      (c1_delta)
  );

  // ---------------------------------------------------------------------------
  // Issue stage 0: pop and read deficit state
  // ---------------------------------------------------------------------------
  sch_inflight_count_t                             inflight_count;
  logic                [$clog2(OpFifoDepth+1)-1:0] op_count;
  sch_elem_t                                       iss_elem;
  sch_port_queue_t                                 iss_addr;
  logic                                            iss_port;
  logic                [                      2:0] iss_pending;

  // Every operation issued may need a release entry once it is answered
  logic            [ReleaseCountWidth-1:0] release_count;
  sch_ecc_t                                issue_ecc;
  sch_pipe_queue_t                         issue_ecc_queue;
  logic                                    clear_request;
  sch_pipe_queue_t                         clear_request_queue;

  assign iss_ok      = !init_busy && !tab_read_i && cancel_empty && defer_empty &&
                       (32'(inflight_count) + 32'(iss_pending) < InflightDepth) &&
                       (32'(op_count) + 32'(iss_pending) < OpFifoDepth) &&
                       (32'(release_count) + 32'(inflight_count) + 32'(iss_pending) +
                        32'(r1_valid_q) < ReleaseDepth);
  assign iss_elem = iss_from_b ? b_head[iss_class] : a_head[iss_class];
  assign iss_port = iss_class[PipeClassWidth-1];
  assign iss_addr = {iss_class[ClassWidth-1:0], iss_elem.index};

  ctm_sch_issue u_issue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pop_i        (iss_pop),
    .pop_port_i   (iss_port),
    .pop_queue_i  ({iss_class, iss_elem.index}),
    .pop_meta_i   (iss_elem.meta),
    .quantum_i    (quantum_rd_data),
    .quantum_ecc_i(quantum_ecc),
    .dq_i         (dq_rd_data),
    .dq_ecc_i     (dq_ecc),
    .dc_i         (dc_iss_rd_data),
    .dc_ecc_i     (dc_iss_ecc),
    .pending_o    (iss_pending),
    .i2_valid_o   (i2_valid),
    .i2_port_o    (i2_port),
    .i2_queue_o   (i2_queue),
    .i2_deficit_o (i2_deficit),
    .i2_base_o    (i2_base),
    .i2_epoch_o   (i2_epoch),
    .i2_tag_o     (i2_tag),
    .i2_mode_o    (i2_mode),
    .ecc_valid_o  (src_err_valid[ErrIssue]),
    .ecc_o        (issue_ecc),
    .ecc_queue_o  (issue_ecc_queue),
    .clear_valid_o(clear_request),
    .clear_queue_o(clear_request_queue)
  );

  assign src_err[ErrIssue] = ecc_event(issue_ecc, issue_ecc_queue);

  // ---------------------------------------------------------------------------
  // Issue stage 3: operation out, entry in flight
  // ---------------------------------------------------------------------------
  // The credit reservation bounds what the response can consume: the charge
  // never exceeds the deficit and an operation takes at most MaxPktsPerOp
  // packets.
  logic [DeficitWidth:0] i2_reserve_sum;

  sch_room_t i2_handed;
  logic      i2_capped;
  logic      cap_open_ops;

  assign cap_open_ops = (inflight_count != '0) || r1_valid_q;
  assign i2_issue     = i2_valid && !i2_short;

  ctm_sch_cap u_cap (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .take_valid_i    (i2_issue),
    .take_class_i    ({i2_queue.port, i2_queue.cls}),
    .take_deficit_i  (i2_deficit),
    .take_handed_o   (i2_handed),
    .take_capped_o   (i2_capped),
    .take_short_o    (i2_short),
    .answer_valid_i  (r1_valid_q),
    .answer_class_i  ({r1_queue_q.port, r1_queue_q.cls}),
    .answer_handed_i (r1_handed_q),
    .answer_charge_i (r1_charge_q),
    .answer_packets_i(r1_packets_q),
    .cor_valid_i     (c1_valid),
    .open_ops_i      (cap_open_ops),
    .room_ok_o       (room_ok),
    .release_count_o (release_count)
  );

  // Shapers reserve on the deficit after the cap, and only those that are on
  sch_shape_reserve_t i2_shape;
  logic               i2_shape_class;
  logic               i2_shape_port;

  assign i2_shape = sch_shape_reserve_t'(i2_handed) + sch_shape_reserve_t'({overhead_i, 5'b00000});
  assign i2_shape_class = class_limit[{i2_queue.port, i2_queue.cls}] != '0;
  assign i2_shape_port = port_limit[i2_queue.port] != '0;

  // Credits are reserved on the deficit before the cap, which covers more
  assign i2_op_deficit  = i2_deficit[DeficitWidth-1] ? '0 : i2_deficit;
  assign i2_reserve_sum = {1'b0, i2_op_deficit} + (DeficitWidth + 1)'(OpWireBytes + 63);
  assign i2_reserve     = sch_reserve_t'(i2_reserve_sum >> 6);

  deq_op_t       op_push_data;
  deq_op_t       op_pop_data;
  logic          op_empty;
  logic          op_full;
  sch_inflight_t inflight_push;

  assign op_push_data.queue   = {pipe_t'(Pipe), i2_queue};
  assign op_push_data.deficit = deficit_t'(i2_handed);

  ctm_fifo #(
    .Depth(OpFifoDepth),
    .Width($bits(deq_op_t))
  ) u_op_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (i2_issue),
    .push_data_i(op_push_data),
    .full_o     (op_full),
    .pop_i      (op_valid_o && op_ready_i),
    .pop_data_o (op_pop_data),
    .empty_o    (op_empty),
    .count_o    (op_count)
  );

  assign op_valid_o = !op_empty;
  assign op_o       = op_pop_data;

  assign inflight_push.queue       = i2_queue;
  assign inflight_push.deficit     = i2_deficit;
  assign inflight_push.base        = i2_base;
  assign inflight_push.reserve     = i2_reserve;
  assign inflight_push.handed      = i2_handed;
  assign inflight_push.shape       = i2_shape;
  assign inflight_push.shape_class = i2_shape_class;
  assign inflight_push.shape_port  = i2_shape_port;
  assign inflight_push.capped      = i2_capped;
  assign inflight_push.epoch       = i2_epoch;
  assign inflight_push.tag         = i2_tag;

  // ---------------------------------------------------------------------------
  // Services held back at issue
  // ---------------------------------------------------------------------------
  // A service whose class is short of room at issue was selected before an
  // older service of its class took the room. It is not issued, and its list
  // element goes back to the front of list B ahead of every later response
  // push, so the older service's response still lands in front of it.
  // Selection stops until both FIFOs below are empty.
  logic                                    i2_cancel;
  sch_cancel_t                             cancel_push;
  logic                                    cancel_full;
  logic        [$clog2(CancelDepth+1)-1:0] cancel_count;
  logic                                    unused_cancel_count;
  logic        [          PipeClasses-1:0] cancel_waiting_q;

  assign i2_cancel                   = i2_valid && i2_short;
  assign cancel_push.cls             = {i2_queue.port, i2_queue.cls};
  assign cancel_push.elem.index      = i2_queue.index;
  assign cancel_push.elem.meta.tag   = i2_tag;
  assign cancel_push.elem.meta.mode  = i2_mode;
  assign cancel_push.elem.meta.epoch = i2_epoch;
  assign cancel_pop                  = !cancel_empty;

  ctm_fifo #(
    .Depth(CancelDepth),
    .Width($bits(sch_cancel_t))
  ) u_cancel_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (i2_cancel),
    .push_data_i(cancel_push),
    .full_o     (cancel_full),
    .pop_i      (cancel_pop),
    .pop_data_o (cancel_head),
    .empty_o    (cancel_empty),
    .count_o    (cancel_count)
  );

  assign unused_cancel_count = ^cancel_count;

  // Classes with an element in the cancel FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_waiting_q <= '0;
    end else begin
      if (cancel_pop) begin
        cancel_waiting_q[cancel_head.cls] <= 1'b0;
      end
      if (i2_cancel) begin
        cancel_waiting_q[cancel_push.cls] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // In-flight operations
  // ---------------------------------------------------------------------------
  logic            fl_head_valid;
  sch_inflight_t   fl_head;
  logic            fl_head_recheck;
  logic            b1_valid_q;
  sch_pipe_queue_t b1_queue_q;
  logic            b1_hit;

  ctm_sch_inflight u_inflight (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (i2_issue),
    .push_entry_i  (inflight_push),
    .pop_i         (rsp_valid_i && fl_head_valid),
    .head_valid_o  (fl_head_valid),
    .head_o        (fl_head),
    .head_recheck_o(fl_head_recheck),
    .count_o       (inflight_count),
    .lookup_i      (b1_valid_q),
    .lookup_queue_i(b1_queue_q),
    .lookup_hit_o  (b1_hit)
  );

  // ---------------------------------------------------------------------------
  // Response stage 0: outcome
  // ---------------------------------------------------------------------------
  deficit_t                         r0_deficit;
  deficit_t                         r0_dq;
  deficit_t                         r0_dq_store;
  logic                             r0_head_stop;
  sch_outcome_e                     r0_outcome;
  logic         [OpChargeWidth+1:0] r0_wire;
  sch_reserve_t                     r0_consumed;

  always_comb begin
    r0_deficit = fl_head.deficit - deficit_t'(rsp_i.charge);
    r0_dq = fl_head.base - deficit_t'(rsp_i.charge);
    r0_head_stop = (rsp_i.head_charge != '0) && ($signed({1'b0, deficit_t'(rsp_i.head_charge)}) >
                                                 $signed({r0_deficit[DeficitWidth-1], r0_deficit}));
    // An operation stopped by the pause cap keeps the queue's turn while the
    // next packet fits the queue's own deficit
    if (rsp_i.empty) begin
      r0_outcome = fl_head_recheck ? OutRejoin : OutLeave;
    end else if (fl_head.capped) begin
      r0_outcome = r0_head_stop ? OutBack : OutStay;
    end else if (rsp_i.fit_stop || (rsp_i.packets == '0) || r0_head_stop) begin
      r0_outcome = OutBack;
    end else begin
      r0_outcome = OutStay;
    end
    // A queue found empty gives up a positive balance and keeps a negative one
    r0_dq_store = r0_dq;
    if (rsp_i.empty && !r0_deficit[DeficitWidth-1]) begin
      r0_dq_store = fl_head.base - fl_head.deficit;
    end
    r0_wire     = (OpChargeWidth + 2)'(rsp_i.charge) +
                  (OpChargeWidth + 2)'({rsp_i.packets, 4'b0000}) +
                  (OpChargeWidth + 2)'({rsp_i.packets, 2'b00}) +
                  (OpChargeWidth + 2)'(63);
    r0_consumed = sch_reserve_t'(r0_wire >> 6);
  end

  // The front push of the next clock is decided here and registered per
  // class, because selection must not pop a class whose head is being
  // replaced. The round of the next clock is this clock's round_next.
  sch_class_t                   r0_class;
  logic                         r0_round_hit;
  logic                         r0_front;
  logic       [PipeClasses-1:0] r0_front_mask;

  always_comb begin
    r0_class = {fl_head.queue.port, fl_head.queue.cls};
    r0_round_hit = (fl_head.tag + sch_round_t'(1)) == round_next[r0_class];
    r0_front      = rsp_valid_i && fl_head_valid &&
                    ((r0_outcome == OutStay) || ((r0_outcome == OutBack) && r0_round_hit));
    r0_front_mask = '0;
    r0_front_mask[r0_class] = r0_front;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_front_q <= '0;
    end else begin
      r1_valid_q <= rsp_valid_i && fl_head_valid;
      r1_front_q <= r0_front_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      r1_outcome_q     <= r0_outcome;
      r1_queue_q       <= fl_head.queue;
      r1_dq_q          <= r0_dq_store;
      r1_epoch_q       <= fl_head.epoch;
      r1_tag_q         <= fl_head.tag;
      r1_charge_q      <= rsp_i.charge;
      r1_packets_q     <= rsp_i.packets;
      r1_handed_q      <= fl_head.handed;
      r1_reserve_q     <= fl_head.reserve;
      r1_consumed_q    <= r0_consumed;
      r1_round_hit_q   <= r0_round_hit;
      r1_shape_q       <= fl_head.shape;
      r1_shape_class_q <= fl_head.shape_class;
      r1_shape_port_q  <= fl_head.shape_port;
    end
  end

  // ---------------------------------------------------------------------------
  // Response stage 1: list and state update
  // ---------------------------------------------------------------------------
  // A queue that stays keeps its round and goes to the front. A queue whose
  // next packet does not fit moves one round on: to the front when that is the
  // current round (it was finishing the previous one), else to the back.
  // A queue that rejoins goes to the end of the round in progress like a new
  // one, through list A, unless an activation takes list A in the same clock.
  logic       r1_leave;
  logic       r1_rejoin;
  logic       r1_rejoin_a;
  sch_round_t r1_next_tag;
  sch_class_t r1_class;
  logic       r1_push;
  logic       r1_push_front;
  sch_elem_t  r1_push_elem;
  logic       r1_next_front;

  assign r1_next_front = (r1_outcome_q == OutBack) && r1_round_hit_q;
  assign r1_leave      = r1_valid_q && (r1_outcome_q == OutLeave);
  assign r1_rejoin     = r1_valid_q && (r1_outcome_q == OutRejoin);
  assign r1_rejoin_a   = r1_rejoin && !b1_activate;
  assign r1_next_tag   = r1_tag_q + sch_round_t'(1);
  assign r1_class      = {r1_queue_q.port, r1_queue_q.cls};
  assign r1_push       = r1_valid_q && (r1_outcome_q != OutLeave) && !r1_rejoin_a;
  assign r1_push_front = (r1_outcome_q == OutStay) || r1_next_front;

  always_comb begin
    r1_push_elem.index      = r1_queue_q.index;
    r1_push_elem.meta.epoch = r1_epoch_q;
    r1_push_elem.meta.tag   = r1_next_tag;
    r1_push_elem.meta.mode  = ModeNewRound;
    case (r1_outcome_q)
      OutStay: begin
        r1_push_elem.meta.tag  = r1_tag_q;
        r1_push_elem.meta.mode = ModeContinue;
      end
      OutRejoin: begin
        r1_push_elem.meta.tag = round[r1_class] + sch_round_t'(1);
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // List B push port
  // ---------------------------------------------------------------------------
  // Held-back services go first, then deferred response pushes in order, then
  // the response in the list stage. A response push waits in the defer FIFO
  // while either FIFO holds an entry. A response that arrives while a service
  // is held back belongs to an older operation, so its front push must land
  // after the held-back one.
  localparam int unsigned DeferCountWidth = $clog2(CancelDepth + 1);

  sch_defer_t                                            defer_push_data;
  sch_defer_t                                            defer_head;
  logic                                                  defer_push;
  logic                                                  defer_pop;
  logic                                                  defer_full;
  logic       [DeferCountWidth-1:0]                      defer_count;
  logic                                                  unused_defer_count;
  logic                                                  r1_push_direct;
  logic       [    PipeClasses-1:0][DeferCountWidth-1:0] deferred_count_q;

  assign defer_push_data.cls   = r1_class;
  assign defer_push_data.elem  = r1_push_elem;
  assign defer_push_data.front = r1_push_front;

  assign defer_push     = r1_push && (!cancel_empty || !defer_empty);
  assign defer_pop      = cancel_empty && !defer_empty;
  assign r1_push_direct = r1_push && cancel_empty && defer_empty;

  ctm_fifo #(
    .Depth(CancelDepth),
    .Width($bits(sch_defer_t))
  ) u_defer_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (defer_push),
    .push_data_i(defer_push_data),
    .full_o     (defer_full),
    .pop_i      (defer_pop),
    .pop_data_o (defer_head),
    .empty_o    (defer_empty),
    .count_o    (defer_count)
  );

  assign unused_defer_count = ^defer_count;

  // Deferred pushes per class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_count_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
        deferred_count_q[cls] <= deferred_count_q[cls] +
            DeferCountWidth'(defer_push && (r1_class == sch_class_t'(cls))) -
            DeferCountWidth'(defer_pop && (defer_head.cls == sch_class_t'(cls)));
      end
    end
  end

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      deferred[cls] = deferred_count_q[cls] != '0;
    end
  end

  always_comb begin
    b_push       = cancel_pop || defer_pop || r1_push_direct;
    b_push_front = r1_push_front;
    b_push_class = r1_class;
    b_push_elem  = r1_push_elem;
    if (cancel_pop) begin
      b_push_front = 1'b1;
      b_push_class = cancel_head.cls;
      b_push_elem  = cancel_head.elem;
    end else if (defer_pop) begin
      b_push_front = defer_head.front;
      b_push_class = defer_head.cls;
      b_push_elem  = defer_head.elem;
    end
  end

  logic            r2_leave_q;
  sch_pipe_queue_t r2_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_leave_q <= 1'b0;
    end else begin
      r2_leave_q <= r1_leave;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r1_leave) begin
      r2_queue_q <= r1_queue_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Backlog stage 0 and 1: activation
  // ---------------------------------------------------------------------------
  // The active flag is act_set xor act_clr, with act_set written by activation
  // and act_clr by a response that leaves, so each RAM has one writer. Writes
  // of the last two clocks are forwarded because the read was issued earlier.
  sch_pipe_queue_t bl_queue;
  logic            b1_set;
  logic            b1_active;
  logic            b1_fwd_leave;
  logic            b2_valid_q;
  sch_pipe_queue_t b2_queue_q;

  assign bl_queue = bl_queue_i[PipeQueueWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= bl_valid_i;
      b2_valid_q <= b1_activate;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bl_valid_i) begin
      b1_queue_q <= bl_queue;
    end
    if (b1_activate) begin
      b2_queue_q <= b1_queue_q;
    end
  end

  // A flag with a double error is taken as active, so no second list entry
  // is made for the queue
  sch_ecc_t b1_ecc;

  assign b1_ecc                   = set_ecc[b1_queue_q.port] | clr_ecc[b1_queue_q.port];
  assign src_err_valid[ErrActive] = b1_valid_q && (b1_ecc.single || b1_ecc.double);
  assign src_err[ErrActive]       = ecc_event(b1_ecc, b1_queue_q);

  always_comb begin
    b1_set = set_rd_data[b1_queue_q.port];
    b1_fwd_leave = (r1_leave && (r1_queue_q == b1_queue_q)) ||
                   (r2_leave_q && (r2_queue_q == b1_queue_q));
    if (b2_valid_q && (b2_queue_q == b1_queue_q)) begin
      b1_active = 1'b1;
    end else if (b1_fwd_leave) begin
      b1_active = 1'b0;
    end else begin
      b1_active = (b1_set ^ clr_rd_data[b1_queue_q.port]) || b1_ecc.double;
    end
    b1_activate = b1_valid_q && !b1_hit && !b1_active;
  end

  assign a_push = b1_activate || r1_rejoin_a;
  assign a_push_class           = b1_activate ? {b1_queue_q.port, b1_queue_q.cls} :
                                                {r1_queue_q.port, r1_queue_q.cls};
  assign a_push_elem.index = b1_activate ? b1_queue_q.index : r1_queue_q.index;
  assign a_push_elem.meta.tag = round[a_push_class];
  assign a_push_elem.meta.mode = ModeNewRound;
  assign a_push_elem.meta.epoch = b1_activate ? !b1_set : r1_epoch_q;

  // ---------------------------------------------------------------------------
  // Correction lane
  // ---------------------------------------------------------------------------
  logic            dc_rd_valid;
  sch_pipe_queue_t dc_rd_queue;
  logic            dc_wr_valid;
  sch_pipe_queue_t dc_wr_queue;
  deficit_t        dc_wr_value;
  sch_ecc_t        cor_ecc;
  sch_pipe_queue_t cor_ecc_queue;

  ctm_sch_cor u_cor (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cor_valid_i  (cor_valid_i),
    .cor_i        (cor_i),
    .clear_valid_i(clear_request),
    .clear_queue_i(clear_request_queue),
    .rd_valid_o   (dc_rd_valid),
    .rd_queue_o   (dc_rd_queue),
    .rd_data_i    (dc_cor_rd_data),
    .rd_ecc_i     (dc_cor_ecc),
    .wr_valid_o   (dc_wr_valid),
    .wr_queue_o   (dc_wr_queue),
    .wr_value_o   (dc_wr_value),
    .c1_valid_o   (c1_valid),
    .c1_class_o   (c1_class),
    .c1_delta_o   (c1_delta),
    .ecc_valid_o  (src_err_valid[ErrCorrection]),
    .ecc_o        (cor_ecc),
    .ecc_queue_o  (cor_ecc_queue)
  );

  assign src_err[ErrCorrection] = ecc_event(cor_ecc, cor_ecc_queue);

  // ---------------------------------------------------------------------------
  // Shapers
  // ---------------------------------------------------------------------------
  sch_shape_cfg_t [PipeBuckets-1:0] shape_cfg;

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      shape_cfg[cls].rate  = cls_cfg_i[cls].rate;
      shape_cfg[cls].burst = cls_cfg_i[cls].burst;
    end
    for (int unsigned port = 0; port < PortsPerPipe; port++) begin
      shape_cfg[PipeClasses+port].rate  = port_cfg_i[port].rate;
      shape_cfg[PipeClasses+port].burst = port_cfg_i[port].burst;
    end
  end

  ctm_sch_shaper u_shaper (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (shape_cfg),
    .overhead_i    (overhead_i),
    .res_valid_i   (i2_issue),
    .res_class_i   ({i2_queue.port, i2_queue.cls}),
    .res_amount_i  (i2_shape),
    .res_class_on_i(i2_shape_class),
    .res_port_on_i (i2_shape_port),
    .rsp_valid_i   (r1_valid_q),
    .rsp_class_i   ({r1_queue_q.port, r1_queue_q.cls}),
    .rsp_charge_i  (r1_charge_q),
    .rsp_packets_i (r1_packets_q),
    .rsp_reserve_i (r1_shape_q),
    .rsp_class_on_i(r1_shape_class_q),
    .rsp_port_on_i (r1_shape_port_q),
    .cor_valid_i   (c1_valid),
    .cor_class_i   (c1_class),
    .cor_delta_i   (c1_delta),
    .class_hold_o  (class_hold),
    .class_spent_o (class_spent),
    .port_hold_o   (port_hold),
    .class_limit_o (class_limit),
    .port_limit_o  (port_limit)
  );

  // ---------------------------------------------------------------------------
  // Per-port RAM banks
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < PortsPerPipe; port++) begin : g_bank
    logic mine_iss;
    logic mine_tab;

    assign mine_iss = iss_pop && (iss_port == 1'(port));
    assign mine_tab = tab_port_i == 1'(port);

    ctm_sch_bank u_bank (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_i           (init_busy),
      .init_addr_i      (init_addr),
      .quantum_wr_i     (tab_write_i && mine_tab),
      .quantum_wr_addr_i(tab_addr_i),
      .quantum_wdata_i  (tab_wdata_i),
      .quantum_rd_i     (mine_iss || (tab_read_i && mine_tab)),
      .quantum_rd_addr_i((tab_read_i && mine_tab) ? tab_addr_i : iss_addr),
      .quantum_o        (quantum_rd_data[port]),
      .quantum_ecc_o    (quantum_ecc[port]),
      .iss_rd_i         (mine_iss),
      .iss_addr_i       (iss_addr),
      .dq_o             (dq_rd_data[port]),
      .dq_ecc_o         (dq_ecc[port]),
      .dc_iss_o         (dc_iss_rd_data[port]),
      .dc_iss_ecc_o     (dc_iss_ecc[port]),
      .dq_wr_i          (r1_valid_q && (r1_queue_q.port == 1'(port))),
      .dq_wr_addr_i     ({r1_queue_q.cls, r1_queue_q.index}),
      .dq_wdata_i       (r1_dq_q),
      .dc_wr_i          (dc_wr_valid && (dc_wr_queue.port == 1'(port))),
      .dc_wr_addr_i     ({dc_wr_queue.cls, dc_wr_queue.index}),
      .dc_wdata_i       (dc_wr_value),
      .dc_rd_i          (dc_rd_valid && (dc_rd_queue.port == 1'(port))),
      .dc_rd_addr_i     ({dc_rd_queue.cls, dc_rd_queue.index}),
      .dc_o             (dc_cor_rd_data[port]),
      .dc_ecc_o         (dc_cor_ecc[port]),
      .set_wr_i         (b1_activate && (b1_queue_q.port == 1'(port))),
      .set_wr_addr_i    ({b1_queue_q.cls, b1_queue_q.index}),
      .set_wdata_i      (!b1_set),
      .clr_wr_i         (r1_leave && (r1_queue_q.port == 1'(port))),
      .clr_wr_addr_i    ({r1_queue_q.cls, r1_queue_q.index}),
      .clr_wdata_i      (r1_epoch_q),
      .act_rd_i         (bl_valid_i && (bl_queue.port == 1'(port))),
      .act_rd_addr_i    ({bl_queue.cls, bl_queue.index}),
      .set_o            (set_rd_data[port]),
      .set_ecc_o        (set_ecc[port]),
      .clr_o            (clr_rd_data[port]),
      .clr_ecc_o        (clr_ecc[port])
    );
  end

  assign tab_rdata_o = quantum_rd_data[tab_port_i];

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  // A response with no operation in flight, or for another queue, breaks the
  // dequeue protocol; it is reported and the in-flight head is used as is.
  assign src_err_valid[ErrProtocol] = rsp_valid_i &&
                                      (!fl_head_valid ||
                                       (rsp_i.queue != {pipe_t'(Pipe), fl_head.queue}));
  assign src_err[ErrProtocol].code = ErrCountRange;
  assign src_err[ErrProtocol].unit = UnitSch;
  assign src_err[ErrProtocol].queue = rsp_i.queue;
  assign src_err[ErrProtocol].node = '0;

  ctm_sch_err #(
    .Sources(ErrSources)
  ) u_err (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (src_err_valid),
    .evt_i      (src_err),
    .err_valid_o(err_valid_o),
    .err_o      (err_o),
    .err_lost_o (err_lost_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(sch_op_valid_stable, (op_valid_o && !op_ready_i) |=> op_valid_o)
  `CTM_ASSERT(sch_op_data_stable, (op_valid_o && !op_ready_i) |=> $stable(op_o))
  `CTM_ASSERT(sch_op_fifo_room, i2_issue |-> !op_full)
  `CTM_ASSERT(sch_cancel_room, i2_cancel |-> !cancel_full)
  `CTM_ASSERT(sch_cancel_no_issue, !cancel_empty |-> !iss_pop)
  `CTM_ASSERT(sch_defer_no_issue, !defer_empty |-> !iss_pop)
  `CTM_ASSERT(sch_defer_room, defer_push |-> (!defer_full || defer_pop))
  `CTM_ASSERT(
      sch_cancel_one_per_class,
      i2_cancel |-> !(cancel_waiting_q[cancel_push.cls] && !(cancel_pop && (cancel_head.cls == cancel_push.cls))))
  `CTM_ASSERT(sch_no_front_push_over_cancel,
              (b_push && b_push_front && !cancel_pop) |-> !cancel_waiting_q[b_push_class])
  `CTM_COVER(sch_defer, defer_push)
  `CTM_ASSERT(sch_issue_not_short, i2_issue |-> !i2_short)
  `CTM_COVER(sch_cancel, i2_cancel)
  `CTM_ASSERT(sch_bl_own_pipe, bl_valid_i |-> (queue_pipe(bl_queue_i) == pipe_t'(Pipe)))
  `CTM_ASSERT(sch_cor_own_pipe, cor_valid_i |-> (queue_pipe(cor_i.queue) == pipe_t'(Pipe)))
  `CTM_ASSERT(sch_rsp_matches_op,
              rsp_valid_i |-> (fl_head_valid && (rsp_i.queue == {pipe_t'(Pipe), fl_head.queue})))
  `CTM_ASSERT(sch_rsp_took_or_stopped,
              rsp_valid_i |-> ((rsp_i.packets != '0) || rsp_i.fit_stop || rsp_i.empty))
  `CTM_ASSERT(
      sch_quiet_during_init,
      init_busy |-> !(bl_valid_i || rsp_valid_i || cor_valid_i || tab_write_i || tab_read_i))
  `CTM_ASSERT(sch_round_hit_registered,
              r1_valid_q |-> (r1_round_hit_q == (r1_next_tag == round[r1_class])))
  `CTM_ASSERT(sch_front_mask_matches,
              r1_front_q == ((r1_push && r1_push_front) ? (PipeClasses'(1) << r1_class) : '0))
  `CTM_ASSERT(sch_window_meets_issue,
              window_issue == (i2_valid ? (PipeClasses'(1) << {i2_queue.port, i2_queue.cls}) : '0))
  `CTM_ASSERT_KNOWN(sch_op_valid_known, op_valid_o)

endmodule
