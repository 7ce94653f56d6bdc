// =============================================================================
// ctm_qm.sv : queue manager, link memory and queue pipelines
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Admission results
  input  logic      [NumPipes-1:0] enq_valid_i,
  input  adm_res_t  [NumPipes-1:0] enq_i,
  output logic                     enq_ready_o,
  output logic      [NumPipes-1:0] node_ret_valid_o,
  output node_res_t [NumPipes-1:0] node_ret_o,

  // Node allocation
  input  logic  [NumPipes-1:0] alloc_valid_i,
  input  node_t [NumPipes-1:0] alloc_node_i,
  output logic  [NumPipes-1:0] alloc_take_o,

  // Write path
  output logic     [NumPipes-1:0] plan_valid_o,
  output wr_plan_t [NumPipes-1:0] plan_o,
  input  logic     [NumPipes-1:0] plan_ready_i,
  input  logic     [NumPipes-1:0] commit_valid_i,
  input  commit_t  [NumPipes-1:0] commit_i,
  output logic                    commit_ready_o,

  // Scheduler
  output logic     [NumPipes-1:0] bl_valid_o,
  output queue_t   [NumPipes-1:0] bl_queue_o,
  input  logic     [NumPipes-1:0] op_valid_i,
  input  deq_op_t  [NumPipes-1:0] op_i,
  output logic     [NumPipes-1:0] op_ready_o,
  output logic     [NumPipes-1:0] rsp_valid_o,
  output deq_rsp_t [NumPipes-1:0] rsp_o,

  // Read path
  output logic [NumPipes-1:0] seg_valid_o,
  output seg_t [NumPipes-1:0] seg_o,
  input  logic [NumPipes-1:0] seg_ready_i,

  // Free stack access to the link memory, one port per channel group
  input  logic         [StackPorts-1:0] lnk_aux_req_valid_i,
  input  lnk_aux_req_t [StackPorts-1:0] lnk_aux_req_i,
  output logic         [StackPorts-1:0] lnk_aux_req_ready_o,
  output logic         [StackPorts-1:0] lnk_aux_rsp_valid_o,
  output lnk_aux_rsp_t [StackPorts-1:0] lnk_aux_rsp_o,

  // Containment ops per egress pipe, faults found on queue state
  input  logic         [         NumPipes-1:0] ctl_valid_i,
  input  qm_ctl_t      [         NumPipes-1:0] ctl_i,
  output logic         [         NumPipes-1:0] ctl_ready_o,
  output logic         [         NumPipes-1:0] ctl_done_valid_o,
  output qm_ctl_done_t [         NumPipes-1:0] ctl_done_o,
  output logic                                 cause_valid_o,
  output qm_cause_t                            cause_o,
  input  logic                                 cause_ready_i,
  output logic         [EnqFifoCountWidth-1:0] enq_waiting_o,
  output logic         [                  1:0] enq_issued_o,
  output logic         [                  1:0] enq_linked_o,

  // Audit marks per pipe: walks, releases
  output logic  [NumPipes-1:0] walk_mark_valid_o,
  output node_t [NumPipes-1:0] walk_mark_node_o,
  output logic  [NumPipes-1:0] rel_mark_valid_o,
  output node_t [NumPipes-1:0] rel_mark_node_o,

  // Scrub of one lane's copies of a queue's tail state and drain epoch
  input  logic   scrub_tail_valid_i,
  input  queue_t scrub_tail_queue_i,
  input  logic   scrub_tail_lane_i,
  output logic   scrub_tail_ready_o,

  // Scrub of the head state per pipe
  input  logic [NumPipes-1:0]                     scrub_head_valid_i,
  input  logic [NumPipes-1:0][PipeQueueWidth-1:0] scrub_head_index_i,
  output logic [NumPipes-1:0]                     scrub_head_ready_o,

  // Scrub
  input  logic                 scrub_req_valid_i,
  input  node_t                scrub_req_node_i,
  output logic                 scrub_req_ready_o,
  output logic  [EnqLanes-1:0] unwritten_valid_o,
  output node_t [EnqLanes-1:0] unwritten_node_o,

  output logic      init_done_o,
  output logic      err_valid_o,
  output err_evt_t  err_o,
  output evt_lost_t err_lost_o
);

  localparam int unsigned ErrSources = LinkErrSources + TailErrSources + NumPipes;
  localparam int unsigned ErrDepth = 16;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  logic                tail_init_done;
  logic [NumPipes-1:0] deq_init_done;

  logic     [EnqLanes-1:0] tail_rd_en;
  queue_t   [EnqLanes-1:0] tail_rd_queue;
  logic     [EnqLanes-1:0] tail_rd_valid;
  qm_tail_t [EnqLanes-1:0] tail_rd_tail;
  epoch_t   [EnqLanes-1:0] tail_rd_epoch;
  logic     [EnqLanes-1:0] tail_rd_bad;
  logic     [EnqLanes-1:0] tail_wr_en;
  queue_t   [EnqLanes-1:0] tail_wr_queue;
  qm_tail_t [EnqLanes-1:0] tail_wr_tail;

  logic        [EnqLanes-1:0] link_wr_valid;
  qm_link_wr_t [EnqLanes-1:0] link_wr;
  logic                       link_wr_ready;

  logic         [  EnqLanes-1:0] lnk_cnt_valid;
  qm_lnk_cnt_t  [  EnqLanes-1:0] lnk_cnt;
  qm_inflight_t [QmInflight-1:0] inflight;

  logic        [NumPipes-1:0] drain_valid;
  qm_drain_t   [NumPipes-1:0] drain;
  logic        [NumPipes-1:0] lnk_rd_valid;
  node_t       [NumPipes-1:0] lnk_rd_node;
  logic        [NumPipes-1:0] lnk_rd_ready;
  logic        [NumPipes-1:0] lnk_rsp_valid;
  qm_lnk_rsp_t [NumPipes-1:0] lnk_rsp;

  logic      [  NumPipes-1:0]                deq_commit_ready;
  evt_lost_t [  NumPipes-1:0]                deq_err_lost;
  logic      [  NumPipes-1:0][DeqCauses-1:0] deq_cause_valid;
  qm_cause_t [  NumPipes-1:0][DeqCauses-1:0] deq_cause;
  logic      [ErrSources-1:0]                src_err_valid;
  err_evt_t  [ErrSources-1:0]                src_err;

  assign init_done_o = tail_init_done && (&deq_init_done);

  // ---------------------------------------------------------------------------
  // Enqueue side
  // ---------------------------------------------------------------------------
  ctm_qm_enq u_enq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_done_i     (init_done_o),
    .enq_valid_i     (enq_valid_i),
    .enq_i           (enq_i),
    .enq_ready_o     (enq_ready_o),
    .node_ret_valid_o(node_ret_valid_o),
    .node_ret_o      (node_ret_o),
    .alloc_valid_i   (alloc_valid_i),
    .alloc_node_i    (alloc_node_i),
    .alloc_take_o    (alloc_take_o),
    .plan_valid_o    (plan_valid_o),
    .plan_o          (plan_o),
    .plan_ready_i    (plan_ready_i),
    .commit_valid_i  (commit_valid_i),
    .tail_rd_en_o    (tail_rd_en),
    .tail_rd_queue_o (tail_rd_queue),
    .tail_rd_valid_i (tail_rd_valid),
    .tail_rd_tail_i  (tail_rd_tail),
    .tail_rd_epoch_i (tail_rd_epoch),
    .tail_rd_bad_i   (tail_rd_bad),
    .tail_wr_en_o    (tail_wr_en),
    .tail_wr_queue_o (tail_wr_queue),
    .tail_wr_tail_o  (tail_wr_tail),
    .link_wr_valid_o (link_wr_valid),
    .link_wr_o       (link_wr),
    .link_wr_ready_i (link_wr_ready),
    .lnk_cnt_valid_o (lnk_cnt_valid),
    .lnk_cnt_o       (lnk_cnt),
    .inflight_o      (inflight),
    .waiting_o       (enq_waiting_o),
    .issued_o        (enq_issued_o),
    .unwritten_o     (unwritten_valid_o),
    .unwritten_node_o(unwritten_node_o)
  );

  ctm_qm_tail u_tail (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_done_o  (tail_init_done),
    .rd_en_i      (tail_rd_en),
    .rd_queue_i   (tail_rd_queue),
    .rd_valid_o   (tail_rd_valid),
    .rd_tail_o    (tail_rd_tail),
    .rd_epoch_o   (tail_rd_epoch),
    .rd_bad_o     (tail_rd_bad),
    .wr_en_i      (tail_wr_en),
    .wr_queue_i   (tail_wr_queue),
    .wr_tail_i    (tail_wr_tail),
    .drain_valid_i(drain_valid),
    .drain_i      (drain),
    .scrub_valid_i(scrub_tail_valid_i),
    .scrub_queue_i(scrub_tail_queue_i),
    .scrub_lane_i (scrub_tail_lane_i),
    .scrub_ready_o(scrub_tail_ready_o),
    .err_valid_o  (src_err_valid[LinkErrSources+:TailErrSources]),
    .err_o        (src_err[LinkErrSources+:TailErrSources])
  );

  ctm_qm_link u_link (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .wr_valid_i       (link_wr_valid),
    .wr_i             (link_wr),
    .wr_ready_o       (link_wr_ready),
    .rd_valid_i       (lnk_rd_valid),
    .rd_node_i        (lnk_rd_node),
    .rd_ready_o       (lnk_rd_ready),
    .rsp_valid_o      (lnk_rsp_valid),
    .rsp_o            (lnk_rsp),
    .aux_req_valid_i  (lnk_aux_req_valid_i),
    .aux_req_i        (lnk_aux_req_i),
    .aux_req_ready_o  (lnk_aux_req_ready_o),
    .aux_rsp_valid_o  (lnk_aux_rsp_valid_o),
    .aux_rsp_o        (lnk_aux_rsp_o),
    .scrub_req_valid_i(scrub_req_valid_i),
    .scrub_req_node_i (scrub_req_node_i),
    .scrub_req_ready_o(scrub_req_ready_o),
    .err_valid_o      (src_err_valid[0+:LinkErrSources]),
    .err_o            (src_err[0+:LinkErrSources])
  );

  // ---------------------------------------------------------------------------
  // Dequeue side, one per egress pipe
  // ---------------------------------------------------------------------------
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_deq
    ctm_qm_deq #(
      .Pipe(pipe)
    ) u_deq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .commit_valid_i   (commit_valid_i),
      .commit_i         (commit_i),
      .lnk_cnt_valid_i  (lnk_cnt_valid),
      .lnk_cnt_i        (lnk_cnt),
      .enq_inflight_i   (inflight),
      .commit_ready_o   (deq_commit_ready[pipe]),
      .drain_valid_o    (drain_valid[pipe]),
      .drain_o          (drain[pipe]),
      .lnk_rd_valid_o   (lnk_rd_valid[pipe]),
      .lnk_rd_node_o    (lnk_rd_node[pipe]),
      .lnk_rd_ready_i   (lnk_rd_ready[pipe]),
      .lnk_rsp_valid_i  (lnk_rsp_valid[pipe]),
      .lnk_rsp_i        (lnk_rsp[pipe]),
      .bl_valid_o       (bl_valid_o[pipe]),
      .bl_queue_o       (bl_queue_o[pipe]),
      .op_valid_i       (op_valid_i[pipe]),
      .op_i             (op_i[pipe]),
      .op_ready_o       (op_ready_o[pipe]),
      .rsp_valid_o      (rsp_valid_o[pipe]),
      .rsp_o            (rsp_o[pipe]),
      .ctl_valid_i      (ctl_valid_i[pipe]),
      .ctl_i            (ctl_i[pipe]),
      .ctl_ready_o      (ctl_ready_o[pipe]),
      .ctl_done_valid_o (ctl_done_valid_o[pipe]),
      .ctl_done_o       (ctl_done_o[pipe]),
      .cause_valid_o    (deq_cause_valid[pipe]),
      .cause_o          (deq_cause[pipe]),
      .scrub_valid_i    (scrub_head_valid_i[pipe]),
      .scrub_index_i    (scrub_head_index_i[pipe]),
      .scrub_ready_o    (scrub_head_ready_o[pipe]),
      .walk_mark_valid_o(walk_mark_valid_o[pipe]),
      .walk_mark_node_o (walk_mark_node_o[pipe]),
      .rel_mark_valid_o (rel_mark_valid_o[pipe]),
      .rel_mark_node_o  (rel_mark_node_o[pipe]),
      .seg_valid_o      (seg_valid_o[pipe]),
      .seg_o            (seg_o[pipe]),
      .seg_ready_i      (seg_ready_i[pipe]),
      .init_done_o      (deq_init_done[pipe]),
      .err_valid_o      (src_err_valid[LinkErrSources+TailErrSources+pipe]),
      .err_o            (src_err[LinkErrSources+TailErrSources+pipe]),
      .err_lost_o       (deq_err_lost[pipe])
    );
  end

  assign enq_linked_o = 2'(lnk_cnt_valid[0]) + 2'(lnk_cnt_valid[1]);

  // Both pipes see every commit, so both must have room
  assign commit_ready_o = &deq_commit_ready;

  // ---------------------------------------------------------------------------
  // Quarantine causes: dequeue faults and double errors in tail state
  // ---------------------------------------------------------------------------
  localparam int unsigned CauseSources = NumPipes * DeqCauses + TailErrSources;

  logic                         cause_lost;
  logic                         cause_lost_q;
  logic      [CauseSources-1:0] cause_valid;
  qm_cause_t [CauseSources-1:0] cause;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      for (int unsigned source = 0; source < DeqCauses; source++) begin
        cause_valid[pipe*DeqCauses+source] = deq_cause_valid[pipe][source];
        cause[pipe*DeqCauses+source]       = deq_cause[pipe][source];
      end
    end
    for (int unsigned source = 0; source < TailErrSources; source++) begin
      cause_valid[NumPipes * DeqCauses + source] =
        src_err_valid[LinkErrSources + source] &&
        (src_err[LinkErrSources + source].code == ErrEccDouble);
      cause[NumPipes*DeqCauses+source].queue = src_err[LinkErrSources+source].queue;
      cause[NumPipes*DeqCauses+source].code = ErrEccDouble;
    end
  end

  ctm_qm_cause_merge #(
    .NumSources(CauseSources),
    .Depth     (2)
  ) u_cause_merge (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(cause_valid),
    .cause_i(cause),
    .valid_o(cause_valid_o),
    .cause_o(cause_o),
    .ready_i(cause_ready_i),
    .lost_o (cause_lost)
  );

  // ---------------------------------------------------------------------------
  // Error events, one per clock
  // ---------------------------------------------------------------------------
  logic [$clog2(ErrSources + 1)-1:0] merge_lost;

  ctm_evt_queue #(
    .Pushes(ErrSources),
    .Depth (ErrDepth)
  ) u_evt_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(src_err_valid),
    .push_evt_i  (src_err),
    .pop_valid_o (err_valid_o),
    .pop_evt_o   (err_o),
    .pop_ready_i (1'b1),
    .lost_o      (merge_lost)
  );

  // A quarantine cause refused by the cause merge is counted with the events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_lost_q <= 1'b0;
    end else begin
      cause_lost_q <= cause_lost;
    end
  end

  assign err_lost_o = evt_lost_t'(merge_lost) + deq_err_lost[0] + deq_err_lost[1] +
                      evt_lost_t'(cause_lost_q);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(qm_no_enq_before_init, !init_done_o |-> (enq_valid_i == '0))
  `CTM_COVER(qm_err_lost, merge_lost != '0)
  `CTM_ASSERT_KNOWN(qm_err_valid_known, err_valid_o)
  `CTM_ASSERT_KNOWN(qm_init_done_known, init_done_o)

endmodule
