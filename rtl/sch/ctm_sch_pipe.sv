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

  // Response stage 1 signals
  logic                           r1_valid_q;
  sch_outcome_e                   r1_outcome_q;
  sch_answer_t                    r1_answer;
  logic         [PipeClasses-1:0] r1_front_q;
  logic                           r1_leave;
  logic                           r1_rejoin_a;
  sch_class_t                     r1_class;
  logic                           r1_push;
  logic                           r1_push_front;
  sch_elem_t                      r1_push_elem;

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
  sch_reserve_t    i2_reserve;

  // Services held back at issue, and response pushes behind them
  sch_cancel_t                   cancel_head;
  logic                          cancel_pop;
  logic                          cancel_empty;
  logic        [PipeClasses-1:0] deferred;
  logic                          defer_push;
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
    .done_class_i     ({r1_answer.queue.port, r1_answer.queue.cls}),
    .done_tag_i       (r1_answer.tag),
    .done_charge_i    (r1_answer.charge),
    .done_reserve_i   (r1_answer.reserve),
    .done_consumed_i  (r1_answer.consumed),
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
  sch_room_t          i2_handed;
  logic               i2_capped;
  logic               cap_open_ops;
  sch_shape_reserve_t i2_shape;
  logic               i2_shape_class;
  logic               i2_shape_port;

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
    .answer_class_i  ({r1_answer.queue.port, r1_answer.queue.cls}),
    .answer_handed_i (r1_answer.handed),
    .answer_charge_i (r1_answer.charge),
    .answer_packets_i(r1_answer.packets),
    .cor_valid_i     (c1_valid),
    .open_ops_i      (cap_open_ops),
    .room_ok_o       (room_ok),
    .release_count_o (release_count)
  );

  logic            fl_head_valid;
  sch_inflight_t   fl_head;
  logic            fl_head_recheck;
  logic            b1_valid_q;
  sch_pipe_queue_t b1_queue_q;
  logic            b1_hit;

  ctm_sch_dispatch #(
    .Pipe(Pipe)
  ) u_dispatch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .overhead_i    (overhead_i),
    .class_limit_i (class_limit),
    .port_limit_i  (port_limit),
    .issue_i       (i2_issue),
    .queue_i       (i2_queue),
    .deficit_i     (i2_deficit),
    .base_i        (i2_base),
    .handed_i      (i2_handed),
    .capped_i      (i2_capped),
    .epoch_i       (i2_epoch),
    .tag_i         (i2_tag),
    .reserve_o     (i2_reserve),
    .shape_o       (i2_shape),
    .shape_class_o (i2_shape_class),
    .shape_port_o  (i2_shape_port),
    .op_valid_o    (op_valid_o),
    .op_o          (op_o),
    .op_ready_i    (op_ready_i),
    .op_count_o    (op_count),
    .rsp_valid_i   (rsp_valid_i),
    .head_valid_o  (fl_head_valid),
    .head_o        (fl_head),
    .head_recheck_o(fl_head_recheck),
    .count_o       (inflight_count),
    .lookup_i      (b1_valid_q),
    .lookup_queue_i(b1_queue_q),
    .lookup_hit_o  (b1_hit)
  );

  // ---------------------------------------------------------------------------
  // Services held back at issue and list B push port
  // ---------------------------------------------------------------------------
  logic i2_cancel;

  assign i2_cancel = i2_valid && i2_short;

  ctm_sch_requeue u_requeue (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cancel_i        (i2_cancel),
    .cancel_queue_i  (i2_queue),
    .cancel_tag_i    (i2_tag),
    .cancel_mode_i   (i2_mode),
    .cancel_epoch_i  (i2_epoch),
    .rsp_push_i      (r1_push),
    .rsp_push_front_i(r1_push_front),
    .rsp_push_class_i(r1_class),
    .rsp_push_elem_i (r1_push_elem),
    .cancel_pop_o    (cancel_pop),
    .cancel_head_o   (cancel_head),
    .cancel_empty_o  (cancel_empty),
    .defer_push_o    (defer_push),
    .defer_empty_o   (defer_empty),
    .deferred_o      (deferred),
    .push_o          (b_push),
    .push_front_o    (b_push_front),
    .push_class_o    (b_push_class),
    .push_elem_o     (b_push_elem)
  );

  // ---------------------------------------------------------------------------
  // Response stages
  // ---------------------------------------------------------------------------
  ctm_sch_rsp u_rsp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rsp_valid_i   (rsp_valid_i),
    .rsp_i         (rsp_i),
    .head_valid_i  (fl_head_valid),
    .head_i        (fl_head),
    .head_recheck_i(fl_head_recheck),
    .round_i       (round),
    .round_next_i  (round_next),
    .activate_i    (b1_activate),
    .valid_o       (r1_valid_q),
    .front_o       (r1_front_q),
    .outcome_o     (r1_outcome_q),
    .answer_o      (r1_answer),
    .rejoin_a_o    (r1_rejoin_a),
    .push_o        (r1_push),
    .push_front_o  (r1_push_front),
    .push_class_o  (r1_class),
    .push_elem_o   (r1_push_elem)
  );

  assign r1_leave = r1_valid_q && (r1_outcome_q == OutLeave);

  // ---------------------------------------------------------------------------
  // Backlog stages
  // ---------------------------------------------------------------------------
  sch_pipe_queue_t bl_queue;
  logic            b1_set;
  sch_ecc_t        b1_ecc;

  assign bl_queue = bl_queue_i[PipeQueueWidth-1:0];

  ctm_sch_backlog u_backlog (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .bl_valid_i    (bl_valid_i),
    .bl_queue_i    (bl_queue),
    .hit_i         (b1_hit),
    .set_i         (set_rd_data),
    .set_ecc_i     (set_ecc),
    .clr_i         (clr_rd_data),
    .clr_ecc_i     (clr_ecc),
    .leave_i       (r1_leave),
    .rejoin_i      (r1_rejoin_a),
    .rsp_queue_i   (r1_answer.queue),
    .rsp_epoch_i   (r1_answer.epoch),
    .round_i       (round),
    .b1_valid_o    (b1_valid_q),
    .b1_queue_o    (b1_queue_q),
    .b1_set_o      (b1_set),
    .activate_o    (b1_activate),
    .ecc_valid_o   (src_err_valid[ErrActive]),
    .ecc_o         (b1_ecc),
    .a_push_o      (a_push),
    .a_push_class_o(a_push_class),
    .a_push_elem_o (a_push_elem)
  );

  assign src_err[ErrActive] = ecc_event(b1_ecc, b1_queue_q);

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
    .rsp_class_i   ({r1_answer.queue.port, r1_answer.queue.cls}),
    .rsp_charge_i  (r1_answer.charge),
    .rsp_packets_i (r1_answer.packets),
    .rsp_reserve_i (r1_answer.shape),
    .rsp_class_on_i(r1_answer.shape_class),
    .rsp_port_on_i (r1_answer.shape_port),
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
      .dq_wr_i          (r1_valid_q && (r1_answer.queue.port == 1'(port))),
      .dq_wr_addr_i     ({r1_answer.queue.cls, r1_answer.queue.index}),
      .dq_wdata_i       (r1_answer.dq),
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
      .clr_wr_i         (r1_leave && (r1_answer.queue.port == 1'(port))),
      .clr_wr_addr_i    ({r1_answer.queue.cls, r1_answer.queue.index}),
      .clr_wdata_i      (r1_answer.epoch),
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
  `CTM_ASSERT(sch_cancel_no_issue, !cancel_empty |-> !iss_pop)
  `CTM_ASSERT(sch_defer_no_issue, !defer_empty |-> !iss_pop)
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
  `CTM_ASSERT(sch_window_meets_issue,
              window_issue == (i2_valid ? (PipeClasses'(1) << {i2_queue.port, i2_queue.cls}) : '0))

endmodule
