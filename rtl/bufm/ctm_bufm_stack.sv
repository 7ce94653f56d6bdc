// =============================================================================
// ctm_bufm_stack.sv : free-stack requests to link memory
// =============================================================================

`include "ctm_assert.svh"

module ctm_bufm_stack
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Channel requests
  input  logic        [NumChannels-1:0] spill_req_i,
  input  logic        [NumChannels-1:0] refill_req_i,
  input  node_index_t [NumChannels-1:0] top_i,
  input  node_index_t [NumChannels-1:0] spill_index_i,
  output logic        [NumChannels-1:0] grant_o,
  output logic        [NumChannels-1:0] rsp_valid_o,

  // Link memory
  output logic         lnk_req_valid_o,
  output lnk_aux_req_t lnk_req_o,
  input  logic         lnk_req_ready_i,
  input  logic         lnk_rsp_valid_i
);

  // ---------------------------------------------------------------------------
  // Free stack requests, one per clock over all channels
  // ---------------------------------------------------------------------------
  // The round-robin grant is registered and used in the next clock, so the
  // requests of 16 channels never reach a cache count in the clock they are
  // raised. The granted channel checks its own request again when the grant
  // is used, and a grant whose request has gone lapses.
  logic         [NumChannels-1:0] stack_req;
  logic         [NumChannels-1:0] stack_pick;
  logic                           stack_pick_valid;
  chan_t                          stack_pick_chan;
  logic         [NumChannels-1:0] stack_grant_q;
  chan_t                          stack_chan_q;
  logic                           stack_grant_valid_q;
  logic                           stack_load;
  logic                           stack_spill;
  logic                           stack_refill;
  logic                           stack_go;
  logic                           lnk_load;
  logic                           lnk_req_valid_q;
  lnk_aux_req_t                   lnk_req_q;
  logic                           pend_full;
  logic         [    ChanWidth:0] pend_count;
  logic                           pend_empty;
  chan_t                          pend_chan;
  chan_t                          stack_last_q;

  assign stack_req    = spill_req_i | refill_req_i;
  assign lnk_load     = !lnk_req_valid_q || lnk_req_ready_i;
  assign stack_spill  = spill_req_i[stack_chan_q];
  assign stack_refill = refill_req_i[stack_chan_q];
  assign stack_go     = stack_grant_valid_q && lnk_load && (stack_spill || stack_refill);
  assign stack_load   = !stack_grant_valid_q || lnk_load;
  assign grant_o      = (stack_grant_valid_q && lnk_load) ? stack_grant_q : '0;

  // Round robin from the channel after the last grant
  always_comb begin
    stack_pick       = '0;
    stack_pick_chan  = '0;
    stack_pick_valid = 1'b0;
    for (int unsigned offset = 1; offset <= NumChannels; offset++) begin
      chan_t candidate;
      candidate = stack_last_q + chan_t'(offset);
      if (!stack_pick_valid && stack_req[candidate]) begin
        stack_pick_valid      = 1'b1;
        stack_pick_chan       = candidate;
        stack_pick[candidate] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stack_grant_valid_q <= 1'b0;
      stack_grant_q       <= '0;
      stack_chan_q        <= '0;
      stack_last_q        <= chan_t'(NumChannels - 1);
    end else if (stack_load) begin
      stack_grant_valid_q <= stack_pick_valid;
      stack_grant_q       <= stack_pick;
      stack_chan_q        <= stack_pick_chan;
      if (stack_pick_valid) begin
        stack_last_q <= stack_pick_chan;
      end
    end
  end

  // Link request of the grant in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lnk_req_valid_q <= 1'b0;
    end else if (lnk_load) begin
      lnk_req_valid_q <= stack_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stack_go) begin
      lnk_req_q.write <= stack_spill;
      if (stack_spill) begin
        lnk_req_q.node <= {stack_chan_q, spill_index_i[stack_chan_q]};
        lnk_req_q.next <= {stack_chan_q, top_i[stack_chan_q]};
      end else begin
        lnk_req_q.node <= {stack_chan_q, top_i[stack_chan_q]};
        lnk_req_q.next <= '0;
      end
    end
  end

  assign lnk_req_valid_o = lnk_req_valid_q;
  assign lnk_req_o       = lnk_req_q;

  // Pop reads in flight, in request order. A channel has at most one, so the
  // queue never fills.
  ctm_fifo #(
    .Depth(NumChannels),
    .Width(ChanWidth)
  ) u_pend (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (stack_go && stack_refill),
    .push_data_i(stack_chan_q),
    .full_o     (pend_full),
    .pop_i      (lnk_rsp_valid_i),
    .pop_data_o (pend_chan),
    .empty_o    (pend_empty),
    .count_o    (pend_count)
  );

  always_comb begin
    rsp_valid_o            = '0;
    rsp_valid_o[pend_chan] = lnk_rsp_valid_i;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic lnk_req_stall;

  assign lnk_req_stall = lnk_req_valid_o && !lnk_req_ready_i;

  `CTM_ASSERT(bufm_lnk_hold, lnk_req_stall |=> lnk_req_valid_o && $stable(lnk_req_o))
  `CTM_ASSERT(bufm_rsp_expected, lnk_rsp_valid_i |-> !pend_empty)
  `CTM_ASSERT(bufm_pend_room, !pend_full || !stack_go || !stack_refill)
  `CTM_ASSERT(bufm_stack_grant_onehot, $onehot0(stack_grant_q))
  `CTM_ASSERT(bufm_stack_grant_chan, !stack_grant_valid_q || stack_grant_q[stack_chan_q])
  `CTM_COVER(bufm_stack_grant_lapsed, stack_grant_valid_q && lnk_load && !stack_go)
  `CTM_COVER(bufm_pend_many, pend_count > (ChanWidth + 1)'(1))

endmodule
