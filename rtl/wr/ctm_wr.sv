// =============================================================================
// ctm_wr.sv : write path, front ends, channels and commit ROB
// =============================================================================

`include "ctm_assert.svh"

module ctm_wr
  import ctm_pkg::*;
  import ctm_wr_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic       [     NumPipes-1:0] plan_valid_i,
  input  wr_plan_t   [     NumPipes-1:0] plan_i,
  output logic       [     NumPipes-1:0] plan_ready_o,
  output logic       [     NumPipes-1:0] stg_rd_en_o,
  output stg_line_t  [     NumPipes-1:0] stg_rd_line_o,
  input  line_t      [     NumPipes-1:0] stg_rd_data_i,
  input  logic       [     NumPipes-1:0] stg_rd_err_i,
  output logic       [     NumPipes-1:0] stg_done_o,
  output logic       [     NumPipes-1:0] commit_valid_o,
  output commit_t    [     NumPipes-1:0] commit_o,
  input  logic                           commit_ready_i,
  input  logic       [     NumPipes-1:0] clear_valid_i,
  input  node_t      [     NumPipes-1:0] clear_node_i,
  output poison_wr_t [PoisonWrLanes-1:0] poison_wr_o,
  output logic       [  NumChannels-1:0] chan_busy_o,
  output logic       [  NumChannels-1:0] aw_valid_o,
  output axi_a_t     [  NumChannels-1:0] aw_o,
  input  logic       [  NumChannels-1:0] aw_ready_i,
  output logic       [  NumChannels-1:0] w_valid_o,
  output axi_w_t     [  NumChannels-1:0] w_o,
  input  logic       [  NumChannels-1:0] w_ready_i,
  input  logic       [  NumChannels-1:0] b_valid_i,
  input  axi_b_t     [  NumChannels-1:0] b_i,
  output logic       [  NumChannels-1:0] b_ready_o,
  output logic                           err_valid_o,
  output err_evt_t                       err_o,
  output evt_lost_t                      err_lost_o
);

  // ---------------------------------------------------------------------------
  // Front ends
  // ---------------------------------------------------------------------------
  logic         [NumPipes-1:0] req_valid;
  chan_t        [NumPipes-1:0] req_chan;
  wr_burst_t    [NumPipes-1:0] req;
  logic         [NumPipes-1:0] grant;
  logic         [NumPipes-1:0] line_valid;
  chan_t        [NumPipes-1:0] line_chan;
  wr_line_t     [NumPipes-1:0] line;
  logic         [NumPipes-1:0] init_valid;
  wr_rob_init_t [NumPipes-1:0] init;
  logic         [NumPipes-1:0] bad_valid;
  commit_tag_t  [NumPipes-1:0] bad_tag;

  logic [NumChannels-1:0][NumPipes-1:0] chan_grant;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_front
    ctm_wr_front u_front (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .plan_valid_i (plan_valid_i[pipe]),
      .plan_i       (plan_i[pipe]),
      .plan_ready_o (plan_ready_o[pipe]),
      .stg_rd_en_o  (stg_rd_en_o[pipe]),
      .stg_rd_line_o(stg_rd_line_o[pipe]),
      .stg_rd_data_i(stg_rd_data_i[pipe]),
      .stg_rd_err_i (stg_rd_err_i[pipe]),
      .stg_done_o   (stg_done_o[pipe]),
      .req_valid_o  (req_valid[pipe]),
      .req_chan_o   (req_chan[pipe]),
      .req_o        (req[pipe]),
      .grant_i      (grant[pipe]),
      .line_valid_o (line_valid[pipe]),
      .line_chan_o  (line_chan[pipe]),
      .line_o       (line[pipe]),
      .init_valid_o (init_valid[pipe]),
      .init_o       (init[pipe]),
      .bad_valid_o  (bad_valid[pipe]),
      .bad_tag_o    (bad_tag[pipe])
    );

    assign grant[pipe] = chan_grant[req_chan[pipe]][pipe];
  end

  // ---------------------------------------------------------------------------
  // Channel back ends
  // ---------------------------------------------------------------------------
  logic      [NumChannels-1:0] rsp_valid;
  wr_bresp_t [NumChannels-1:0] rsp;
  logic      [NumChannels-1:0] rsp_pop;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    logic [NumPipes-1:0] chan_req_valid;
    logic [NumPipes-1:0] chan_line_valid;

    for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_sel
      assign chan_req_valid[pipe]  = req_valid[pipe] && (req_chan[pipe] == chan_t'(chan));
      assign chan_line_valid[pipe] = line_valid[pipe] && (line_chan[pipe] == chan_t'(chan));
    end

    ctm_wr_chan u_chan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (chan_req_valid),
      .req_i       (req),
      .grant_o     (chan_grant[chan]),
      .line_valid_i(chan_line_valid),
      .line_i      (line),
      .aw_valid_o  (aw_valid_o[chan]),
      .aw_o        (aw_o[chan]),
      .aw_ready_i  (aw_ready_i[chan]),
      .w_valid_o   (w_valid_o[chan]),
      .w_o         (w_o[chan]),
      .w_ready_i   (w_ready_i[chan]),
      .b_valid_i   (b_valid_i[chan]),
      .b_i         (b_i[chan]),
      .b_ready_o   (b_ready_o[chan]),
      .rsp_valid_o (rsp_valid[chan]),
      .rsp_o       (rsp[chan]),
      .rsp_pop_i   (rsp_pop[chan]),
      .busy_o      (chan_busy_o[chan])
    );
  end

  // ---------------------------------------------------------------------------
  // Response funnel, two per clock
  // ---------------------------------------------------------------------------
  logic      [RespLanes-1:0][NumChannels-1:0] lane_grant;
  chan_t     [RespLanes-1:0]                  lane_idx;
  logic      [RespLanes-1:0]                  lane_any;
  logic      [RespLanes-1:0]                  lane_valid_q;
  wr_bresp_t [RespLanes-1:0]                  lane_rsp_q;

  ctm_rr_arb #(
    .NumReq(NumChannels)
  ) u_rsp_arb0 (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (rsp_valid),
    .advance_i    (1'b1),
    .grant_o      (lane_grant[0]),
    .grant_idx_o  (lane_idx[0]),
    .grant_valid_o(lane_any[0])
  );

  ctm_rr_arb #(
    .NumReq(NumChannels)
  ) u_rsp_arb1 (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (rsp_valid & ~lane_grant[0]),
    .advance_i    (1'b1),
    .grant_o      (lane_grant[1]),
    .grant_idx_o  (lane_idx[1]),
    .grant_valid_o(lane_any[1])
  );

  assign rsp_pop = lane_grant[0] | lane_grant[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      lane_rsp_q   <= '0;
    end else begin
      for (int unsigned lane = 0; lane < RespLanes; lane++) begin
        lane_valid_q[lane] <= lane_any[lane];
        lane_rsp_q[lane]   <= rsp[lane_idx[lane]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit ROB
  // ---------------------------------------------------------------------------
  logic     set_valid;
  node_t    set_node;
  slot_t    set_slot;
  logic     set_done;
  logic     rob_err_valid;
  err_evt_t rob_err;

  ctm_wr_rob u_rob (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_valid_i  (init_valid),
    .init_i        (init),
    .bad_valid_i   (bad_valid),
    .bad_tag_i     (bad_tag),
    .rsp_valid_i   (lane_valid_q),
    .rsp_i         (lane_rsp_q),
    .commit_valid_o(commit_valid_o),
    .commit_o      (commit_o),
    .commit_ready_i(commit_ready_i),
    .set_valid_o   (set_valid),
    .set_node_o    (set_node),
    .set_slot_o    (set_slot),
    .set_done_i    (set_done),
    .err_valid_o   (rob_err_valid),
    .err_o         (rob_err)
  );

  // ---------------------------------------------------------------------------
  // Slot poison bits
  // ---------------------------------------------------------------------------
  logic     poison_err_valid;
  err_evt_t poison_err;

  ctm_wr_poison u_poison (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_valid_i(clear_valid_i),
    .clear_node_i (clear_node_i),
    .set_valid_i  (set_valid),
    .set_node_i   (set_node),
    .set_slot_i   (set_slot),
    .set_done_o   (set_done),
    .wr_o         (poison_wr_o),
    .err_valid_o  (poison_err_valid),
    .err_o        (poison_err)
  );

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  logic [1:0] evt_lost;

  ctm_evt_queue #(
    .Pushes(2),
    .Depth (2)
  ) u_evt_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i({poison_err_valid, rob_err_valid}),
    .push_evt_i  ({poison_err, rob_err}),
    .pop_valid_o (err_valid_o),
    .pop_evt_o   (err_o),
    .pop_ready_i (1'b1),
    .lost_o      (evt_lost)
  );

  assign err_lost_o = evt_lost_t'(evt_lost);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(wr_rsp_lanes_disjoint, (lane_grant[0] & lane_grant[1]) == '0)
  `CTM_ASSERT(wr_plan_valid_held, plan_valid_i[0] && !plan_ready_o[0] |=> plan_valid_i[0])
  `CTM_ASSERT(wr_plan_valid_held1, plan_valid_i[1] && !plan_ready_o[1] |=> plan_valid_i[1])

endmodule
