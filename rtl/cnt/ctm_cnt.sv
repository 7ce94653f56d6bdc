// =============================================================================
// ctm_cnt.sv : per-queue enqueue, drop and mark counters
// =============================================================================

`include "ctm_assert.svh"

module ctm_cnt
  import ctm_pkg::*;
  import ctm_cnt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Admission outcomes, one per decision lane
  input cnt_evt_t [NumPipes-1:0] evt_i,

  // Indirect access from the register file
  input  logic            req_valid_i,
  input  tab_req_t        req_i,
  output logic            req_ready_o,
  output logic            rsp_valid_o,
  output logic     [63:0] rsp_o,

  output logic      init_done_o,
  output logic      err_valid_o,
  output err_evt_t  err_o,
  output evt_lost_t err_lost_o
);

  localparam int unsigned NumSources = NumPipes * NumSlots;
  localparam int unsigned RestartedBit = 63;

  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------
  logic sweep_busy;
  logic sweep_done;
  row_t sweep_row;

  ctm_init_sweep #(
    .Rows(BankRows)
  ) u_sweep (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .busy_o(sweep_busy),
    .done_o(sweep_done),
    .row_o (sweep_row)
  );

  assign init_done_o = sweep_done;

  // ---------------------------------------------------------------------------
  // Admission outcomes
  // ---------------------------------------------------------------------------
  cnt_evt_t [NumPipes-1:0] evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Software access
  // ---------------------------------------------------------------------------
  logic                                    busy_q;
  tab_id_e                                 table_q;
  queue_t                                  queue_q;
  logic                                    clear_q;
  logic    [NumPipes-1:0]                  pending_q;
  logic    [NumPipes-1:0]                  got_q;
  logic    [NumPipes-1:0][MaxCntWidth-1:0] part_q;
  logic    [NumPipes-1:0]                  restarted_q;
  logic                                    rsp_valid_q;
  logic    [        63:0]                  rsp_q;

  logic      [   NumPipes-1:0] access_issue;
  logic      [   NumPipes-1:0] result_valid;
  cnt_word_t [   NumPipes-1:0] result;
  logic                        accept;
  logic                        finish;
  logic      [MaxCntWidth-1:0] sum;

  assign req_ready_o = sweep_done && !busy_q;
  assign accept      = req_valid_i && req_ready_o;
  assign finish      = busy_q && (pending_q == '0) && (got_q == '1);
  assign sum         = (part_q[0] + part_q[1]) & field_mask(table_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      table_q     <= TabQuantum;
      queue_q     <= '0;
      clear_q     <= 1'b0;
      pending_q   <= '0;
      got_q       <= '0;
      part_q      <= '0;
      restarted_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= 1'b0;

      // Tables other than the counters answer zero at once
      if (accept) begin
        busy_q      <= 1'b1;
        table_q     <= req_i.table_id;
        queue_q     <= queue_t'(req_i.index);
        clear_q     <= req_i.write;
        part_q      <= '0;
        restarted_q <= '0;
        if (is_counter_table(req_i.table_id)) begin
          pending_q <= '1;
          got_q     <= '0;
        end else begin
          pending_q <= '0;
          got_q     <= '1;
        end
      end

      // Lanes
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        if (access_issue[lane]) begin
          pending_q[lane] <= 1'b0;
        end
        if (result_valid[lane]) begin
          got_q[lane]       <= 1'b1;
          part_q[lane]      <= word_field(result[lane], table_q);
          restarted_q[lane] <= result[lane].restarted;
        end
      end

      // Sum of the lane copies
      if (finish) begin
        busy_q      <= 1'b0;
        rsp_valid_q <= 1'b1;
        rsp_q       <= '0;
        if (!clear_q) begin
          rsp_q[MaxCntWidth-1:0] <= sum;
          rsp_q[RestartedBit]    <= |restarted_q;
        end
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // ---------------------------------------------------------------------------
  // Lane copies
  // ---------------------------------------------------------------------------
  logic     [NumPipes-1:0][NumSlots-1:0] lane_err_valid;
  err_evt_t [NumPipes-1:0][NumSlots-1:0] lane_err;

  for (genvar lane = 0; lane < NumPipes; lane++) begin : g_lane
    ctm_cnt_lane u_lane (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sweep_busy_i  (sweep_busy),
      .sweep_row_i   (sweep_row),
      .evt_i         (evt_q[lane]),
      .access_valid_i(pending_q[lane]),
      .access_clear_i(clear_q),
      .access_queue_i(queue_q),
      .access_issue_o(access_issue[lane]),
      .result_valid_o(result_valid[lane]),
      .result_o      (result[lane]),
      .err_valid_o   (lane_err_valid[lane]),
      .err_o         (lane_err[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  localparam int unsigned EventDepth = 4;

  logic [$clog2(NumSources + 1)-1:0] lost;

  ctm_evt_queue #(
    .Pushes(NumSources),
    .Depth (EventDepth)
  ) u_evt_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(lane_err_valid),
    .push_evt_i  (lane_err),
    .pop_valid_o (err_valid_o),
    .pop_evt_o   (err_o),
    .pop_ready_i (1'b1),
    .lost_o      (lost)
  );

  assign err_lost_o = evt_lost_t'(lost);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(cnt_req_hold, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  `CTM_ASSERT(cnt_result_expected, result_valid != '0 |-> busy_q)
  `CTM_ASSERT(cnt_result_once, (result_valid & got_q) == '0)
  `CTM_ASSERT(cnt_issue_before_result, (result_valid & pending_q) == '0)
  `CTM_ASSERT(cnt_no_access_in_sweep, sweep_busy |-> !busy_q)
  `CTM_ASSERT_KNOWN(cnt_rsp_known, rsp_valid_o)

endmodule
