// =============================================================================
// ctm_core.sv : traffic manager core, all units
// =============================================================================

`include "ctm_assert.svh"

module ctm_core
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  output logic partner_rst_no,

  // Ingress pipes
  input  logic [NumPipes-1:0]                   s_axis_tvalid_i,
  output logic [NumPipes-1:0]                   s_axis_tready_o,
  input  logic [NumPipes-1:0][    LineBits-1:0] s_axis_tdata_i,
  input  logic [NumPipes-1:0][  TkeepWidth-1:0] s_axis_tkeep_i,
  input  logic [NumPipes-1:0]                   s_axis_tlast_i,
  input  logic [NumPipes-1:0][TuserInWidth-1:0] s_axis_tuser_i,

  // Egress pipes
  output logic [NumPipes-1:0]                    m_axis_tvalid_o,
  input  logic [NumPipes-1:0]                    m_axis_tready_i,
  output logic [NumPipes-1:0][     LineBits-1:0] m_axis_tdata_o,
  output logic [NumPipes-1:0][   TkeepWidth-1:0] m_axis_tkeep_o,
  output logic [NumPipes-1:0]                    m_axis_tlast_o,
  output logic [NumPipes-1:0][    PortWidth-1:0] m_axis_tdest_o,
  output logic [NumPipes-1:0][TuserOutWidth-1:0] m_axis_tuser_o,
  input  logic [NumPorts-1:0]                    port_credit_i,

  // Memory channels
  output logic   [NumChannels-1:0] aw_valid_o,
  output axi_a_t [NumChannels-1:0] aw_o,
  input  logic   [NumChannels-1:0] aw_ready_i,
  output logic   [NumChannels-1:0] w_valid_o,
  output axi_w_t [NumChannels-1:0] w_o,
  input  logic   [NumChannels-1:0] w_ready_i,
  input  logic   [NumChannels-1:0] b_valid_i,
  input  axi_b_t [NumChannels-1:0] b_i,
  output logic   [NumChannels-1:0] b_ready_o,
  output logic   [NumChannels-1:0] ar_valid_o,
  output axi_a_t [NumChannels-1:0] ar_o,
  input  logic   [NumChannels-1:0] ar_ready_i,
  input  logic   [NumChannels-1:0] r_valid_i,
  input  axi_r_t [NumChannels-1:0] r_i,
  output logic   [NumChannels-1:0] r_ready_o,

  // Priority flow control
  output logic [NumGroups-1:0] pfc_xoff_o,
  input  logic [NumGroups-1:0] pfc_pause_i,

  // Control
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [ApbAddrWidth-1:0] paddr_i,
  input  logic [            31:0] pwdata_i,
  output logic [            31:0] prdata_o,
  output logic                    pready_o,
  output logic                    pslverr_o,
  output logic                    irq_o,

  // Bank group errors (build S)
  input logic      sram_err_valid_i,
  input err_evt_t  sram_err_i,
  input evt_lost_t sram_err_lost_i
);

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  cfg_t       cfg;
  logic [1:0] read_burst;
  logic       init_done;
  logic       adm_init_done;
  logic       bufm_init_done;
  logic       qm_init_done;
  logic       sch_init_done;
  logic       cnt_init_done;

  logic     [NumPipes-1:0] adm_req_valid;
  adm_req_t [NumPipes-1:0] adm_req;
  logic                    adm_ready;
  logic     [NumPipes-1:0] eop_pending;
  logic     [NumPipes-1:0] adm_res_valid;
  adm_res_t [NumPipes-1:0] adm_res;
  logic     [NumPipes-1:0] adm_rel_valid;
  adm_rel_t [NumPipes-1:0] adm_rel;

  logic        [NumPipes-1:0] node_ret_valid;
  node_res_t   [NumPipes-1:0] node_ret;
  node_count_t                free_nodes;

  // Admission hooks
  cnt_evt_t  [NumPipes-1:0] adm_cnt_evt;
  adm_stat_t                adm_stat;
  logic      [NumPipes-1:0] stg_rd_err;

  logic  [   NumPipes-1:0] alloc_valid;
  node_t [   NumPipes-1:0] alloc_node;
  logic  [   NumPipes-1:0] alloc_take;
  logic  [   NumPipes-1:0] free_valid;
  node_t [   NumPipes-1:0] free_node;
  logic  [   NumPipes-1:0] free_ready;
  logic  [NumChannels-1:0] chan_busy;

  logic         [StackPorts-1:0] lnk_aux_req_valid;
  lnk_aux_req_t [StackPorts-1:0] lnk_aux_req;
  logic         [StackPorts-1:0] lnk_aux_req_ready;
  logic         [StackPorts-1:0] lnk_aux_rsp_valid;
  lnk_aux_rsp_t [StackPorts-1:0] lnk_aux_rsp;

  logic       [     NumPipes-1:0] plan_valid;
  wr_plan_t   [     NumPipes-1:0] plan;
  logic       [     NumPipes-1:0] plan_ready;
  logic       [     NumPipes-1:0] stg_rd_en;
  stg_line_t  [     NumPipes-1:0] stg_rd_line;
  line_t      [     NumPipes-1:0] stg_rd_data;
  logic       [     NumPipes-1:0] stg_done;
  logic       [     NumPipes-1:0] commit_valid;
  commit_t    [     NumPipes-1:0] commit;
  logic                           commit_ready;
  poison_wr_t [PoisonWrLanes-1:0] poison_wr;

  logic         [NumPipes-1:0] bl_valid;
  queue_t       [NumPipes-1:0] bl_queue;
  logic         [NumPipes-1:0] op_valid;
  deq_op_t      [NumPipes-1:0] op;
  logic         [NumPipes-1:0] op_ready;
  logic         [NumPipes-1:0] rsp_valid;
  deq_rsp_t     [NumPipes-1:0] rsp;
  logic         [NumPipes-1:0] cor_valid;
  deficit_cor_t [NumPipes-1:0] cor;

  logic     [NumPipes-1:0] seg_valid;
  seg_t     [NumPipes-1:0] seg;
  logic     [NumPipes-1:0] seg_ready;
  logic     [NumPipes-1:0] rec_valid;
  seg_t     [NumPipes-1:0] rec;
  logic     [NumPipes-1:0] rec_ready;
  logic     [NumPipes-1:0] line_valid;
  rd_line_t [NumPipes-1:0] line;
  logic     [NumPipes-1:0] line_ready;

  logic   [NumPipes-1:0][NumChannels-1:0] rd_ar_valid;
  axi_a_t [NumPipes-1:0][NumChannels-1:0] rd_ar;
  logic   [NumPipes-1:0][NumChannels-1:0] rd_ar_ready;
  logic   [NumPipes-1:0][NumChannels-1:0] rd_r_valid;
  logic   [NumPipes-1:0][NumChannels-1:0] rd_r_ready;

  logic                                                   scrub_peek_valid;
  node_t                                                  scrub_peek_node;
  logic                                                   scrub_peek_ready;
  logic                                                   scrub_peek_rsp_valid;
  ctm_bufm_pkg::word_t                                    scrub_peek_used;
  logic                                                   scrub_peek_error;
  logic                                                   scrub_req_valid;
  node_t                                                  scrub_req_node;
  logic                                                   scrub_req_ready;
  logic                [EnqLanes-1:0]                     unwritten_valid;
  node_t               [EnqLanes-1:0]                     unwritten_node;
  logic                [NumPipes-1:0]                     scrub_head_valid;
  logic                [NumPipes-1:0][PipeQueueWidth-1:0] scrub_head_index;
  logic                [NumPipes-1:0]                     scrub_head_ready;
  logic                                                   scrub_tail_valid;
  queue_t                                                 scrub_tail_queue;
  logic                                                   scrub_tail_lane;
  logic                                                   scrub_tail_ready;

  logic            tab_req_valid;
  tab_req_t        tab_req;
  logic            tab_req_ready;
  logic            tab_rsp_valid;
  logic     [31:0] tab_rsp;
  logic            cnt_req_valid;
  logic            cnt_req_ready;
  logic            cnt_rsp_valid;
  logic     [63:0] cnt_rsp;

  logic      [  NumChannels-1:0] stack_lost;
  logic      [             15:0] stack_rebuilds;
  logic      [NumErrSources-1:0] err_valid;
  err_evt_t  [NumErrSources-1:0] err;
  evt_lost_t [NumErrSources-1:0] err_lost;

  // Sources without events of their own
  assign err_valid[UnitSram] = sram_err_valid_i;
  assign err[UnitSram]       = sram_err_i;
  assign err_lost[UnitSram]  = sram_err_lost_i;

  // Sources with no lost count of their own
  assign err_lost[UnitRas] = '0;

  logic            log_pop;
  logic     [ 7:0] log_count;
  err_evt_t        log_head;
  logic     [31:0] irq_status;
  logic     [31:0] irq_clear;
  logic     [31:0] irq_enable;
  logic     [31:0] ecc_corrected;

  ras_req_t                             ras_req;
  ras_status_t                          ras_status;
  quar_t                                quar;
  flush_ret_t                           flush_ret;
  logic                                 flush_ret_ready;
  logic                                 cause_valid;
  qm_cause_t                            cause;
  logic                                 cause_ready;
  logic         [         NumPipes-1:0] ctl_valid;
  qm_ctl_t      [         NumPipes-1:0] ctl;
  logic         [         NumPipes-1:0] ctl_ready;
  logic         [         NumPipes-1:0] ctl_done_valid;
  qm_ctl_done_t [         NumPipes-1:0] ctl_done;
  logic         [EnqFifoCountWidth-1:0] enq_waiting;
  logic         [                  1:0] enq_issued;
  logic         [                  1:0] enq_linked;
  logic         [                  1:0] commits;
  logic         [         NumPipes-1:0] walk_mark_valid;
  node_t        [         NumPipes-1:0] walk_mark_node;
  logic         [         NumPipes-1:0] rel_mark_valid;
  node_t        [         NumPipes-1:0] rel_mark_node;
  logic         [         NumPipes-1:0] marker_valid;
  marker_t      [         NumPipes-1:0] marker;
  logic                                 audit_start;
  logic         [   AuditMarkPorts-1:0] audit_mark_valid;
  node_t        [   AuditMarkPorts-1:0] audit_mark_node;
  logic                                 audit_sweep;
  logic                                 audit_busy;
  logic                                 audit_sweep_done;
  node_count_t                          audit_returned;
  logic                                 audit_conflict_valid;
  node_t                                audit_conflict_node;

  // ---------------------------------------------------------------------------
  // Initialization and partner reset
  // ---------------------------------------------------------------------------
  logic units_ready;
  logic init_done_q;

  assign units_ready = adm_init_done && bufm_init_done && qm_init_done && sch_init_done &&
                       cnt_init_done;

  // Partners leave reset in the clock that ingress opens, so no transfer from
  // before the reset can meet the reinitialized state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= units_ready;
    end
  end

  assign init_done      = init_done_q;
  assign partner_rst_no = init_done_q;

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_ing
    ctm_ing #(
      .Pipe(pipe)
    ) u_ing (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done),
      .s_tvalid_i     (s_axis_tvalid_i[pipe]),
      .s_tready_o     (s_axis_tready_o[pipe]),
      .s_tdata_i      (s_axis_tdata_i[pipe]),
      .s_tkeep_i      (s_axis_tkeep_i[pipe]),
      .s_tlast_i      (s_axis_tlast_i[pipe]),
      .s_tuser_i      (s_axis_tuser_i[pipe]),
      .adm_req_valid_o(adm_req_valid[pipe]),
      .adm_req_o      (adm_req[pipe]),
      .adm_ready_i    (adm_ready),
      .eop_pending_o  (eop_pending[pipe]),
      .peer_pending_i (eop_pending[NumPipes-1-pipe]),
      .adm_res_valid_i(adm_res_valid[pipe]),
      .adm_res_i      (adm_res[pipe]),
      .stg_rd_en_i    (stg_rd_en[pipe]),
      .stg_rd_line_i  (stg_rd_line[pipe]),
      .stg_rd_data_o  (stg_rd_data[pipe]),
      .stg_rd_err_o   (stg_rd_err[pipe]),
      .stg_done_i     (stg_done[pipe]),
      .err_valid_o    (err_valid[UnitIng0+pipe]),
      .err_o          (err[UnitIng0+pipe]),
      .err_lost_o     (err_lost[UnitIng0+pipe])
    );
  end

  ctm_adm u_adm (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .req_valid_i      (adm_req_valid),
    .req_i            (adm_req),
    .res_valid_o      (adm_res_valid),
    .res_o            (adm_res),
    .rel_valid_i      (adm_rel_valid),
    .rel_i            (adm_rel),
    .node_ret_valid_i (node_ret_valid),
    .node_ret_i       (node_ret),
    .free_nodes_i     (free_nodes),
    .quar_i           (quar),
    .flush_ret_i      (flush_ret),
    .flush_ret_ready_o(flush_ret_ready),
    .pfc_xoff_o       (pfc_xoff_o),
    .cnt_evt_o        (adm_cnt_evt),
    .stat_o           (adm_stat),
    .init_done_o      (adm_init_done),
    .err_valid_o      (err_valid[UnitAdm]),
    .err_o            (err[UnitAdm]),
    .err_lost_o       (err_lost[UnitAdm])
  );

  ctm_bufm u_bufm (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .alloc_valid_o         (alloc_valid),
    .alloc_node_o          (alloc_node),
    .alloc_take_i          (alloc_take),
    .free_valid_i          (free_valid),
    .free_node_i           (free_node),
    .free_ready_o          (free_ready),
    .chan_busy_i           (chan_busy),
    .free_nodes_o          (free_nodes),
    .lnk_req_valid_o       (lnk_aux_req_valid),
    .lnk_req_o             (lnk_aux_req),
    .lnk_req_ready_i       (lnk_aux_req_ready),
    .lnk_rsp_valid_i       (lnk_aux_rsp_valid),
    .lnk_rsp_i             (lnk_aux_rsp),
    .stack_lost_o          (stack_lost),
    .stack_rebuilds_o      (stack_rebuilds),
    .audit_start_i         (audit_start),
    .audit_mark_valid_i    (audit_mark_valid),
    .audit_mark_node_i     (audit_mark_node),
    .audit_sweep_i         (audit_sweep),
    .audit_busy_o          (audit_busy),
    .audit_sweep_done_o    (audit_sweep_done),
    .audit_returned_o      (audit_returned),
    .audit_conflict_valid_o(audit_conflict_valid),
    .audit_conflict_node_o (audit_conflict_node),
    .peek_valid_i          (scrub_peek_valid),
    .peek_node_i           (scrub_peek_node),
    .peek_ready_o          (scrub_peek_ready),
    .peek_rsp_valid_o      (scrub_peek_rsp_valid),
    .peek_used_o           (scrub_peek_used),
    .peek_error_o          (scrub_peek_error),
    .init_done_o           (bufm_init_done),
    .err_valid_o           (err_valid[UnitBufm]),
    .err_o                 (err[UnitBufm]),
    .err_lost_o            (err_lost[UnitBufm])
  );

  // ---------------------------------------------------------------------------
  // Queue management
  // ---------------------------------------------------------------------------
  ctm_qm u_qm (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .enq_valid_i        (adm_res_valid),
    .enq_i              (adm_res),
    .enq_ready_o        (adm_ready),
    .node_ret_valid_o   (node_ret_valid),
    .node_ret_o         (node_ret),
    .alloc_valid_i      (alloc_valid),
    .alloc_node_i       (alloc_node),
    .alloc_take_o       (alloc_take),
    .plan_valid_o       (plan_valid),
    .plan_o             (plan),
    .plan_ready_i       (plan_ready),
    .commit_valid_i     (commit_valid),
    .commit_i           (commit),
    .commit_ready_o     (commit_ready),
    .bl_valid_o         (bl_valid),
    .bl_queue_o         (bl_queue),
    .op_valid_i         (op_valid),
    .op_i               (op),
    .op_ready_o         (op_ready),
    .rsp_valid_o        (rsp_valid),
    .rsp_o              (rsp),
    .seg_valid_o        (seg_valid),
    .seg_o              (seg),
    .seg_ready_i        (seg_ready),
    .lnk_aux_req_valid_i(lnk_aux_req_valid),
    .lnk_aux_req_i      (lnk_aux_req),
    .lnk_aux_req_ready_o(lnk_aux_req_ready),
    .lnk_aux_rsp_valid_o(lnk_aux_rsp_valid),
    .lnk_aux_rsp_o      (lnk_aux_rsp),
    .scrub_req_valid_i  (scrub_req_valid),
    .scrub_req_node_i   (scrub_req_node),
    .scrub_req_ready_o  (scrub_req_ready),
    .unwritten_valid_o  (unwritten_valid),
    .unwritten_node_o   (unwritten_node),
    .scrub_tail_valid_i (scrub_tail_valid),
    .scrub_tail_queue_i (scrub_tail_queue),
    .scrub_tail_lane_i  (scrub_tail_lane),
    .scrub_tail_ready_o (scrub_tail_ready),
    .scrub_head_valid_i (scrub_head_valid),
    .scrub_head_index_i (scrub_head_index),
    .scrub_head_ready_o (scrub_head_ready),
    .ctl_valid_i        (ctl_valid),
    .ctl_i              (ctl),
    .ctl_ready_o        (ctl_ready),
    .ctl_done_valid_o   (ctl_done_valid),
    .ctl_done_o         (ctl_done),
    .cause_valid_o      (cause_valid),
    .cause_o            (cause),
    .cause_ready_i      (cause_ready),
    .enq_waiting_o      (enq_waiting),
    .enq_issued_o       (enq_issued),
    .enq_linked_o       (enq_linked),
    .walk_mark_valid_o  (walk_mark_valid),
    .walk_mark_node_o   (walk_mark_node),
    .rel_mark_valid_o   (rel_mark_valid),
    .rel_mark_node_o    (rel_mark_node),
    .init_done_o        (qm_init_done),
    .err_valid_o        (err_valid[UnitQm]),
    .err_o              (err[UnitQm]),
    .err_lost_o         (err_lost[UnitQm])
  );

  assign commits = 2'(commit_valid[0]) + 2'(commit_valid[1]);

  // ---------------------------------------------------------------------------
  // Write path
  // ---------------------------------------------------------------------------
  ctm_wr u_wr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .plan_valid_i  (plan_valid),
    .plan_i        (plan),
    .plan_ready_o  (plan_ready),
    .stg_rd_en_o   (stg_rd_en),
    .stg_rd_line_o (stg_rd_line),
    .stg_rd_data_i (stg_rd_data),
    .stg_rd_err_i  (stg_rd_err),
    .stg_done_o    (stg_done),
    .commit_valid_o(commit_valid),
    .commit_o      (commit),
    .commit_ready_i(commit_ready),
    .clear_valid_i (alloc_take),
    .clear_node_i  (alloc_node),
    .poison_wr_o   (poison_wr),
    .chan_busy_o   (chan_busy),
    .aw_valid_o    (aw_valid_o),
    .aw_o          (aw_o),
    .aw_ready_i    (aw_ready_i),
    .w_valid_o     (w_valid_o),
    .w_o           (w_o),
    .w_ready_i     (w_ready_i),
    .b_valid_i     (b_valid_i),
    .b_i           (b_i),
    .b_ready_o     (b_ready_o),
    .err_valid_o   (err_valid[UnitWr]),
    .err_o         (err[UnitWr]),
    .err_lost_o    (err_lost[UnitWr])
  );

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  ctm_sch u_sch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg),
    .bl_valid_i     (bl_valid),
    .bl_queue_i     (bl_queue),
    .op_valid_o     (op_valid),
    .op_o           (op),
    .op_ready_i     (op_ready),
    .rsp_valid_i    (rsp_valid),
    .rsp_i          (rsp),
    .cor_valid_i    (cor_valid),
    .cor_i          (cor),
    .pfc_pause_i    (pfc_pause_i),
    .port_credit_i  (port_credit_i),
    .tab_req_valid_i(tab_req_valid),
    .tab_req_i      (tab_req),
    .tab_req_ready_o(tab_req_ready),
    .tab_rsp_valid_o(tab_rsp_valid),
    .tab_rsp_o      (tab_rsp),
    .init_done_o    (sch_init_done),
    .err_valid_o    (err_valid[UnitSch]),
    .err_o          (err[UnitSch]),
    .err_lost_o     (err_lost[UnitSch])
  );

  // ---------------------------------------------------------------------------
  // Read path and egress
  // ---------------------------------------------------------------------------
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_egress
    ctm_rd #(
      .Pipe(pipe)
    ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .seg_valid_i    (seg_valid[pipe]),
      .seg_i          (seg[pipe]),
      .seg_ready_o    (seg_ready[pipe]),
      .burst_packets_i(read_burst),
      .ar_valid_o     (rd_ar_valid[pipe]),
      .ar_o           (rd_ar[pipe]),
      .ar_ready_i     (rd_ar_ready[pipe]),
      .r_valid_i      (rd_r_valid[pipe]),
      .r_i            (r_i),
      .r_ready_o      (rd_r_ready[pipe]),
      .rec_valid_o    (rec_valid[pipe]),
      .rec_o          (rec[pipe]),
      .rec_ready_i    (rec_ready[pipe]),
      .line_valid_o   (line_valid[pipe]),
      .line_o         (line[pipe]),
      .line_ready_i   (line_ready[pipe]),
      .err_valid_o    (err_valid[UnitRd0+pipe]),
      .err_o          (err[UnitRd0+pipe]),
      .err_lost_o     (err_lost[UnitRd0+pipe])
    );

    ctm_egr #(
      .Pipe(pipe)
    ) u_egr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rec_valid_i   (rec_valid[pipe]),
      .rec_i         (rec[pipe]),
      .rec_ready_o   (rec_ready[pipe]),
      .line_valid_i  (line_valid[pipe]),
      .line_i        (line[pipe]),
      .line_ready_o  (line_ready[pipe]),
      .m_tvalid_o    (m_axis_tvalid_o[pipe]),
      .m_tready_i    (m_axis_tready_i[pipe]),
      .m_tdata_o     (m_axis_tdata_o[pipe]),
      .m_tkeep_o     (m_axis_tkeep_o[pipe]),
      .m_tlast_o     (m_axis_tlast_o[pipe]),
      .m_tdest_o     (m_axis_tdest_o[pipe]),
      .m_tuser_o     (m_axis_tuser_o[pipe]),
      .poison_wr_i   (poison_wr),
      .cor_valid_o   (cor_valid[pipe]),
      .cor_o         (cor[pipe]),
      .rel_valid_o   (adm_rel_valid[pipe]),
      .rel_o         (adm_rel[pipe]),
      .free_valid_o  (free_valid[pipe]),
      .free_node_o   (free_node[pipe]),
      .free_ready_i  (free_ready[pipe]),
      .marker_valid_o(marker_valid[pipe]),
      .marker_o      (marker[pipe]),
      .err_valid_o   (err_valid[UnitEgr0+pipe]),
      .err_o         (err[UnitEgr0+pipe]),
      .err_lost_o    (err_lost[UnitEgr0+pipe])
    );
  end

  // Read channels shared by the pipes
  pipe_t [NumChannels-1:0] r_pipe;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_r_pipe
    assign r_pipe[chan] = r_i[chan].id[AxiIdWidth-1];
  end

  ctm_core_rd_mux u_rd_mux (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pipe_ar_valid_i(rd_ar_valid),
    .pipe_ar_i      (rd_ar),
    .pipe_ar_ready_o(rd_ar_ready),
    .pipe_r_valid_o (rd_r_valid),
    .pipe_r_ready_i (rd_r_ready),
    .ar_valid_o     (ar_valid_o),
    .ar_o           (ar_o),
    .ar_ready_i     (ar_ready_i),
    .r_valid_i      (r_valid_i),
    .r_pipe_i       (r_pipe),
    .r_ready_o      (r_ready_o)
  );

  // ---------------------------------------------------------------------------
  // Registers and reliability
  // ---------------------------------------------------------------------------
  ctm_csr u_csr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .cfg_o           (cfg),
    .read_burst_o    (read_burst),
    .init_done_i     (init_done),
    .free_nodes_i    (free_nodes),
    .tab_req_valid_o (tab_req_valid),
    .tab_req_o       (tab_req),
    .tab_req_ready_i (tab_req_ready),
    .tab_rsp_valid_i (tab_rsp_valid),
    .tab_rsp_i       (tab_rsp),
    .cnt_req_valid_o (cnt_req_valid),
    .cnt_req_ready_i (cnt_req_ready),
    .cnt_rsp_valid_i (cnt_rsp_valid),
    .cnt_rsp_i       (cnt_rsp),
    .log_count_i     (log_count),
    .log_head_i      (log_head),
    .log_pop_o       (log_pop),
    .irq_status_i    (irq_status),
    .irq_clear_o     (irq_clear),
    .irq_enable_o    (irq_enable),
    .ecc_corrected_i (ecc_corrected),
    .stack_lost_i    (stack_lost),
    .stack_rebuilds_i(stack_rebuilds),
    .adm_stat_i      (adm_stat),
    .ras_req_o       (ras_req),
    .ras_status_i    (ras_status)
  );

  ctm_cnt u_cnt (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .evt_i      (adm_cnt_evt),
    .req_valid_i(cnt_req_valid),
    .req_i      (tab_req),
    .req_ready_o(cnt_req_ready),
    .rsp_valid_o(cnt_rsp_valid),
    .rsp_o      (cnt_rsp),
    .init_done_o(cnt_init_done),
    .err_valid_o(err_valid[UnitCsr]),
    .err_o      (err[UnitCsr]),
    .err_lost_o (err_lost[UnitCsr])
  );

  ctm_ras u_ras (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .cfg_i                 (cfg),
    .init_done_i           (init_done),
    .err_valid_i           (err_valid),
    .err_i                 (err),
    .err_lost_i            (err_lost),
    .evt_valid_o           (err_valid[UnitRas]),
    .evt_o                 (err[UnitRas]),
    .req_i                 (ras_req),
    .status_o              (ras_status),
    .cause_valid_i         (cause_valid),
    .cause_i               (cause),
    .cause_ready_o         (cause_ready),
    .ctl_valid_o           (ctl_valid),
    .ctl_o                 (ctl),
    .ctl_ready_i           (ctl_ready),
    .ctl_done_valid_i      (ctl_done_valid),
    .ctl_done_i            (ctl_done),
    .enq_ready_i           (adm_ready),
    .enq_waiting_i         (enq_waiting),
    .enq_issued_i          (enq_issued),
    .enq_linked_i          (enq_linked),
    .commits_i             (commits),
    .walk_mark_valid_i     (walk_mark_valid),
    .walk_mark_node_i      (walk_mark_node),
    .rel_mark_valid_i      (rel_mark_valid),
    .rel_mark_node_i       (rel_mark_node),
    .marker_valid_i        (marker_valid),
    .marker_i              (marker),
    .quar_o                (quar),
    .flush_ret_o           (flush_ret),
    .flush_ret_ready_i     (flush_ret_ready),
    .audit_start_o         (audit_start),
    .audit_mark_valid_o    (audit_mark_valid),
    .audit_mark_node_o     (audit_mark_node),
    .audit_sweep_o         (audit_sweep),
    .audit_busy_i          (audit_busy),
    .audit_sweep_done_i    (audit_sweep_done),
    .audit_returned_i      (audit_returned),
    .audit_conflict_valid_i(audit_conflict_valid),
    .audit_conflict_node_i (audit_conflict_node),
    .scrub_peek_valid_o    (scrub_peek_valid),
    .scrub_peek_node_o     (scrub_peek_node),
    .scrub_peek_ready_i    (scrub_peek_ready),
    .scrub_peek_rsp_valid_i(scrub_peek_rsp_valid),
    .scrub_peek_used_i     (scrub_peek_used),
    .scrub_peek_error_i    (scrub_peek_error),
    .unwritten_valid_i     (unwritten_valid),
    .unwritten_node_i      (unwritten_node),
    .scrub_req_valid_o     (scrub_req_valid),
    .scrub_req_node_o      (scrub_req_node),
    .scrub_req_ready_i     (scrub_req_ready),
    .scrub_head_valid_o    (scrub_head_valid),
    .scrub_head_index_o    (scrub_head_index),
    .scrub_head_ready_i    (scrub_head_ready),
    .scrub_tail_valid_o    (scrub_tail_valid),
    .scrub_tail_queue_o    (scrub_tail_queue),
    .scrub_tail_lane_o     (scrub_tail_lane),
    .scrub_tail_ready_i    (scrub_tail_ready),
    .log_count_o           (log_count),
    .log_head_o            (log_head),
    .log_pop_i             (log_pop),
    .irq_status_o          (irq_status),
    .irq_clear_i           (irq_clear),
    .irq_enable_i          (irq_enable),
    .ecc_corrected_o       (ecc_corrected),
    .irq_o                 (irq_o)
  );

  `CTM_ASSERT(core_no_ingress_before_init, !init_done |-> (s_axis_tready_o == '0))

endmodule
