// =============================================================================
// ctm_ras.sv : error log, interrupt, scrub, quarantine and audit
// =============================================================================

`include "ctm_assert.svh"

module ctm_ras
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,
  input logic init_done_i,

  // Error events, one per unit, and events lost before the log
  input  logic      [NumErrSources-1:0] err_valid_i,
  input  err_evt_t  [NumErrSources-1:0] err_i,
  input  evt_lost_t [NumErrSources-1:0] err_lost_i,
  output logic                          evt_valid_o,
  output err_evt_t                      evt_o,

  // Software requests and status
  input  ras_req_t    req_i,
  output ras_status_t status_o,

  // Queue manager: faults, containment ops, enqueue progress, marks
  input  logic                                 cause_valid_i,
  input  qm_cause_t                            cause_i,
  output logic                                 cause_ready_o,
  output logic         [         NumPipes-1:0] ctl_valid_o,
  output qm_ctl_t      [         NumPipes-1:0] ctl_o,
  input  logic         [         NumPipes-1:0] ctl_ready_i,
  input  logic         [         NumPipes-1:0] ctl_done_valid_i,
  input  qm_ctl_done_t [         NumPipes-1:0] ctl_done_i,
  input  logic                                 enq_ready_i,
  input  logic         [EnqFifoCountWidth-1:0] enq_waiting_i,
  input  logic         [                  1:0] enq_issued_i,
  input  logic         [                  1:0] enq_linked_i,
  input  logic         [                  1:0] commits_i,
  input  logic         [         NumPipes-1:0] walk_mark_valid_i,
  input  node_t        [         NumPipes-1:0] walk_mark_node_i,
  input  logic         [         NumPipes-1:0] rel_mark_valid_i,
  input  node_t        [         NumPipes-1:0] rel_mark_node_i,

  // Markers leaving the egress pipes
  input logic    [NumPipes-1:0] marker_valid_i,
  input marker_t [NumPipes-1:0] marker_i,

  // Admission
  output quar_t      quar_o,
  output flush_ret_t flush_ret_o,
  input  logic       flush_ret_ready_i,

  // Free-node manager audit
  output logic                             audit_start_o,
  output logic        [AuditMarkPorts-1:0] audit_mark_valid_o,
  output node_t       [AuditMarkPorts-1:0] audit_mark_node_o,
  output logic                             audit_sweep_o,
  input  logic                             audit_busy_i,
  input  logic                             audit_sweep_done_i,
  input  node_count_t                      audit_returned_i,
  input  logic                             audit_conflict_valid_i,
  input  node_t                            audit_conflict_node_i,

  // Scrub reads of the free bitmap, link memory, head state, tail state and
  // drain epoch
  output logic                                                   scrub_peek_valid_o,
  output node_t                                                  scrub_peek_node_o,
  input  logic                                                   scrub_peek_ready_i,
  input  logic                                                   scrub_peek_rsp_valid_i,
  input  ctm_bufm_pkg::word_t                                    scrub_peek_used_i,
  input  logic                                                   scrub_peek_error_i,
  input  logic                [EnqLanes-1:0]                     unwritten_valid_i,
  input  node_t               [EnqLanes-1:0]                     unwritten_node_i,
  output logic                                                   scrub_req_valid_o,
  output node_t                                                  scrub_req_node_o,
  input  logic                                                   scrub_req_ready_i,
  output logic                [NumPipes-1:0]                     scrub_head_valid_o,
  output logic                [NumPipes-1:0][PipeQueueWidth-1:0] scrub_head_index_o,
  input  logic                [NumPipes-1:0]                     scrub_head_ready_i,
  output logic                                                   scrub_tail_valid_o,
  output queue_t                                                 scrub_tail_queue_o,
  output logic                                                   scrub_tail_lane_o,
  input  logic                                                   scrub_tail_ready_i,

  // Log and interrupt registers
  output logic     [ 7:0] log_count_o,
  output err_evt_t        log_head_o,
  input  logic            log_pop_i,
  output logic     [31:0] irq_status_o,
  input  logic     [31:0] irq_clear_i,
  input  logic     [31:0] irq_enable_i,
  output logic     [31:0] ecc_corrected_o,
  output logic            irq_o
);

  localparam int unsigned LogDepth = 32;
  localparam int unsigned LogPtrWidth = 5;
  localparam int unsigned LogCountWidth = 6;
  localparam int unsigned DropCountWidth = 16;
  localparam int unsigned SourceWidth = $clog2(NumErrSources + 1);

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------
  // The rank of each event among the events of its clock and their total are
  // found here, a clock ahead of the log write, so the write enables depend
  // only on flops.
  logic     [NumErrSources-1:0]                  evt_valid_q;
  err_evt_t [NumErrSources-1:0]                  evt_q;
  logic     [NumErrSources-1:0][SourceWidth-1:0] evt_rank;
  logic     [NumErrSources-1:0][SourceWidth-1:0] evt_rank_q;
  logic     [  SourceWidth-1:0]                  evt_total;
  logic     [  SourceWidth-1:0]                  evt_total_q;

  always_comb begin
    evt_total = '0;
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      evt_rank[source] = evt_total;
      evt_total        = evt_total + SourceWidth'(err_valid_i[source]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= '0;
      evt_total_q <= '0;
    end else begin
      evt_valid_q <= err_valid_i;
      evt_total_q <= evt_total;
    end
  end

  always_ff @(posedge clk_i) begin
    evt_q      <= err_i;
    evt_rank_q <= evt_rank;
  end

  // ---------------------------------------------------------------------------
  // Error log, every event of a clock in unit order
  // ---------------------------------------------------------------------------
  err_evt_t [      LogDepth-1:0] log_q;
  logic     [   LogPtrWidth-1:0] log_head_q;
  logic     [   LogPtrWidth-1:0] log_tail_q;
  logic     [ LogCountWidth-1:0] log_count_q;
  logic     [ LogCountWidth-1:0] log_space_q;
  logic     [DropCountWidth-1:0] log_drop_q;
  logic                          log_pop;
  logic     [ NumErrSources-1:0] log_take;
  logic     [ LogCountWidth-1:0] log_pushes;
  logic     [   SourceWidth-1:0] log_drops;
  logic     [DropCountWidth-1:0] log_drop_sum;

  assign log_pop = log_pop_i && (log_count_q != '0);

  // Free entries are kept in a register of their own beside the count
  always_comb begin
    if (LogCountWidth'(evt_total_q) <= log_space_q) begin
      log_pushes = LogCountWidth'(evt_total_q);
      log_drops  = '0;
    end else begin
      log_pushes = log_space_q;
      log_drops  = evt_total_q - SourceWidth'(log_space_q);
    end
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      log_take[source] = evt_valid_q[source] && (LogCountWidth'(evt_rank_q[source]) < log_space_q);
    end
  end

  assign log_drop_sum = log_drop_q + DropCountWidth'(log_drops);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_head_q  <= '0;
      log_tail_q  <= '0;
      log_count_q <= '0;
      log_space_q <= LogCountWidth'(LogDepth);
      log_drop_q  <= '0;
    end else begin
      log_head_q  <= log_head_q + LogPtrWidth'(log_pop);
      log_tail_q  <= log_tail_q + LogPtrWidth'(log_pushes);
      log_count_q <= log_count_q + log_pushes - LogCountWidth'(log_pop);
      log_space_q <= log_space_q - log_pushes + LogCountWidth'(log_pop);
      if (log_drops != '0) begin
        log_drop_q <= (log_drop_sum < log_drop_q) ? '1 : log_drop_sum;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      if (log_take[source]) begin
        log_q[log_tail_q+LogPtrWidth'(evt_rank_q[source])] <= evt_q[source];
      end
    end
  end

  assign log_count_o = 8'(log_count_q);
  assign log_head_o  = (log_count_q != '0) ? log_q[log_head_q] : '0;

  // ---------------------------------------------------------------------------
  // Interrupt status, one bit per error code
  // ---------------------------------------------------------------------------
  logic [31:0] irq_status_q;
  logic [31:0] irq_set;
  logic        irq_q;

  always_comb begin
    irq_set = '0;
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      if (evt_valid_q[source]) begin
        irq_set[5'(evt_q[source].code)] = 1'b1;
      end
    end
  end

  // A new event wins over a clear in the same clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear_i) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_i);
    end
  end

  assign irq_status_o = irq_status_q;
  assign irq_o        = irq_q;

  // ---------------------------------------------------------------------------
  // Corrected single-bit errors, saturating
  // ---------------------------------------------------------------------------
  logic [           31:0] ecc_count_q;
  logic [SourceWidth-1:0] ecc_new;

  always_comb begin
    ecc_new = '0;
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      if (evt_valid_q[source] && evt_q[source].code == ErrEccSingle) begin
        ecc_new = ecc_new + SourceWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_count_q <= '0;
    end else if (ecc_new != '0) begin
      ecc_count_q <= ((ecc_count_q + 32'(ecc_new)) < ecc_count_q) ? '1 : ecc_count_q + 32'(ecc_new);
    end
  end

  assign ecc_corrected_o = ecc_count_q;

  // ---------------------------------------------------------------------------
  // Scrub
  // ---------------------------------------------------------------------------
  logic [31:0] scrub_passes;

  ctm_ras_scrub u_scrub (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .init_done_i      (init_done_i),
    .enable_i         (cfg_i.scrub_enable),
    .interval_i       (cfg_i.scrub_interval),
    .peek_valid_o     (scrub_peek_valid_o),
    .peek_node_o      (scrub_peek_node_o),
    .peek_ready_i     (scrub_peek_ready_i),
    .peek_rsp_valid_i (scrub_peek_rsp_valid_i),
    .peek_used_i      (scrub_peek_used_i),
    .peek_error_i     (scrub_peek_error_i),
    .unwritten_valid_i(unwritten_valid_i),
    .unwritten_node_i (unwritten_node_i),
    .link_valid_o     (scrub_req_valid_o),
    .link_node_o      (scrub_req_node_o),
    .link_ready_i     (scrub_req_ready_i),
    .head_valid_o     (scrub_head_valid_o),
    .head_index_o     (scrub_head_index_o),
    .head_ready_i     (scrub_head_ready_i),
    .tail_valid_o     (scrub_tail_valid_o),
    .tail_queue_o     (scrub_tail_queue_o),
    .tail_lane_o      (scrub_tail_lane_o),
    .tail_ready_i     (scrub_tail_ready_i),
    .passes_o         (scrub_passes)
  );

  // ---------------------------------------------------------------------------
  // Uncorrected errors and events lost in the units, saturating
  // ---------------------------------------------------------------------------
  localparam int unsigned LostSumWidth = EvtLostWidth + $clog2(NumErrSources + 1);

  logic      [             31:0] uncorr_q;
  logic      [  SourceWidth-1:0] uncorr_new;
  evt_lost_t [NumErrSources-1:0] unit_lost_in_q;
  logic      [ LostSumWidth-1:0] unit_lost_sum;
  logic      [             16:0] unit_lost_next;
  logic      [             15:0] unit_lost_q;
  logic                          conflict_lost;

  always_comb begin
    uncorr_new = '0;
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      if (evt_valid_q[source] && evt_q[source].code == ErrEccDouble) begin
        uncorr_new = uncorr_new + SourceWidth'(1);
      end
    end
  end

  // Unit counts are registered with the events, then summed and added
  always_comb begin
    unit_lost_sum = LostSumWidth'(conflict_lost);
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      unit_lost_sum = unit_lost_sum + LostSumWidth'(unit_lost_in_q[source]);
    end
    unit_lost_next = 17'(unit_lost_q) + 17'(unit_lost_sum);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorr_q       <= '0;
      unit_lost_in_q <= '0;
      unit_lost_q    <= '0;
    end else begin
      if (uncorr_new != '0) begin
        uncorr_q <= ((uncorr_q + 32'(uncorr_new)) < uncorr_q) ? '1 : uncorr_q + 32'(uncorr_new);
      end
      unit_lost_in_q <= err_lost_i;
      unit_lost_q    <= unit_lost_next[16] ? '1 : unit_lost_next[15:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Quarantine, flush and audit
  // ---------------------------------------------------------------------------
  logic                   flush_busy;
  logic                   flush_pending;
  logic                   audit_busy;
  logic                   conflict_valid;
  queue_t                 conflict_queue;
  logic    [NumPipes-1:0] quar_ctl_valid;
  qm_ctl_t [NumPipes-1:0] quar_ctl;
  logic    [NumPipes-1:0] quar_ctl_ready;
  logic    [NumPipes-1:0] audit_ctl_valid;
  qm_ctl_t [NumPipes-1:0] audit_ctl;
  logic    [NumPipes-1:0] audit_ctl_ready;
  logic    [NumPipes-1:0] audit_sel;
  logic    [NumPipes-1:0] audit_hold_q;
  logic    [NumPipes-1:0] quar_hold_q;

  ctm_ras_quar u_quar (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cause_valid_i    (cause_valid_i),
    .cause_i          (cause_i),
    .cause_ready_o    (cause_ready_o),
    .conflict_valid_i (conflict_valid),
    .conflict_queue_i (conflict_queue),
    .conflict_lost_o  (conflict_lost),
    .release_valid_i  (req_i.release_valid),
    .release_queue_i  (req_i.release_queue),
    .port_flush_i     (req_i.port_flush),
    .enq_ready_i      (enq_ready_i),
    .enq_waiting_i    (enq_waiting_i),
    .enq_issued_i     (enq_issued_i),
    .audit_busy_i     (audit_busy),
    .flush_busy_o     (flush_busy),
    .flush_pending_o  (flush_pending),
    .ctl_valid_o      (quar_ctl_valid),
    .ctl_o            (quar_ctl),
    .ctl_ready_i      (quar_ctl_ready),
    .done_valid_i     (ctl_done_valid_i),
    .done_i           (ctl_done_i),
    .marker_valid_i   (marker_valid_i),
    .marker_i         (marker_i),
    .quar_o           (quar_o),
    .flush_ret_o      (flush_ret_o),
    .flush_ret_ready_i(flush_ret_ready_i),
    .evt_valid_o      (evt_valid_o),
    .evt_o            (evt_o),
    .entry_o          (status_o.quar_entry),
    .used_o           (status_o.quar_used),
    .refused_o        (status_o.quar_refused),
    .port_busy_o      (status_o.port_flush_busy)
  );

  ctm_ras_audit #(
    .Marks(AuditMarkPorts)
  ) u_audit (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .init_done_i          (init_done_i),
    .start_i              (req_i.audit_start),
    .periodic_i           (req_i.audit_periodic),
    .period_i             (req_i.audit_period),
    .flush_busy_i         (flush_busy),
    .flush_pending_i      (flush_pending),
    .busy_o               (audit_busy),
    .enq_issued_i         (enq_issued_i),
    .enq_linked_i         (enq_linked_i),
    .commits_i            (commits_i),
    .ctl_valid_o          (audit_ctl_valid),
    .ctl_o                (audit_ctl),
    .ctl_ready_i          (audit_ctl_ready),
    .done_valid_i         (ctl_done_valid_i),
    .done_i               (ctl_done_i),
    .marker_valid_i       (marker_valid_i),
    .marker_i             (marker_i),
    .walk_mark_valid_i    (walk_mark_valid_i),
    .walk_mark_node_i     (walk_mark_node_i),
    .rel_mark_valid_i     (rel_mark_valid_i),
    .rel_mark_node_i      (rel_mark_node_i),
    .bufm_start_o         (audit_start_o),
    .bufm_mark_valid_o    (audit_mark_valid_o),
    .bufm_mark_node_o     (audit_mark_node_o),
    .bufm_sweep_o         (audit_sweep_o),
    .bufm_busy_i          (audit_busy_i),
    .bufm_sweep_done_i    (audit_sweep_done_i),
    .bufm_returned_i      (audit_returned_i),
    .bufm_conflict_valid_i(audit_conflict_valid_i),
    .bufm_conflict_node_i (audit_conflict_node_i),
    .conflict_valid_o     (conflict_valid),
    .conflict_queue_o     (conflict_queue),
    .requested_o          (status_o.audit_requested),
    .held_o               (status_o.audit_held),
    .count_o              (status_o.audit_count),
    .returned_o           (status_o.audit_returned)
  );

  // Containment ops go first unless an audit op is already shown to the pipe;
  // an op shown and not taken stays until taken.
  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      audit_sel[pipe]       = audit_ctl_valid[pipe] &&
                              (audit_hold_q[pipe] || (!quar_ctl_valid[pipe] && !quar_hold_q[pipe]));
      ctl_valid_o[pipe] = audit_sel[pipe] || quar_ctl_valid[pipe];
      ctl_o[pipe] = audit_sel[pipe] ? audit_ctl[pipe] : quar_ctl[pipe];
      audit_ctl_ready[pipe] = audit_sel[pipe] && ctl_ready_i[pipe];
      quar_ctl_ready[pipe] = !audit_sel[pipe] && ctl_ready_i[pipe];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      audit_hold_q <= '0;
      quar_hold_q  <= '0;
    end else begin
      audit_hold_q <= audit_sel & ~ctl_ready_i;
      quar_hold_q  <= quar_ctl_valid & ~audit_sel & ~ctl_ready_i;
    end
  end

  assign status_o.audit_busy      = audit_busy;
  assign status_o.lost_log        = log_drop_q;
  assign status_o.lost_unit       = unit_lost_q;
  assign status_o.ecc_uncorrected = uncorr_q;
  assign status_o.scrub_passes    = scrub_passes;

  logic unused_cfg;
  // Only the scrub fields are used here; the rest of the configuration is
  // folded so that fields added for other units need no change in this file
  assign unused_cfg = ^cfg_i;

  `CTM_ASSERT(ras_audit_ctl_held0,
              (ctl_valid_o[0] && !ctl_ready_i[0]) |=> (ctl_valid_o[0] && $stable(ctl_o[0])))
  `CTM_ASSERT(ras_audit_ctl_held1,
              (ctl_valid_o[1] && !ctl_ready_i[1]) |=> (ctl_valid_o[1] && $stable(ctl_o[1])))

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(ras_log_bound, log_count_q <= LogCountWidth'(LogDepth))
  `CTM_ASSERT(ras_log_space, (log_count_q + log_space_q) == LogCountWidth'(LogDepth))
  `CTM_ASSERT(ras_log_tail, log_tail_q == (log_head_q + LogPtrWidth'(log_count_q)))
  `CTM_ASSERT(ras_irq_level, irq_o == $past(|(irq_status_q & irq_enable_i)))
  `CTM_COVER(ras_log_overflow, log_drops != '0)

endmodule
