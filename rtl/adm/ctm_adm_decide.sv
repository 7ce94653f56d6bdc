// =============================================================================
// ctm_adm_decide.sv : threshold tests and in-order admission decision
// =============================================================================

`include "ctm_assert.svh"

module ctm_adm_decide
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_adm_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Pair one clock before the decision, with its depth so far
  input  adm_stage_t   [NumPipes-1:0]   s3_i,
  input  depth_t       [NumPipes-1:0]   s3_depth_i,

  // Decisions of the previous clock
  input  adm_hist_t    [NumPipes-1:0]   last_i,

  // Pair being decided
  input  adm_stage_t   [NumPipes-1:0]   s4_i,
  input  quar_t                         quar_i,
  input  prob_t        [NumPipes-1:0]   random_i,
  input  depth_t       [NumGroups-1:0]  head_used_i,

  // Pool updates
  input  depth_t       [NumPipes-1:0]   buf_ret_i,
  input  logic         [NumPipes-1:0]   ret_valid_i,
  input  node_res_t    [NumPipes-1:0]   ret_i,
  input  node_count_t                   free_nodes_i,

  output adm_verdict_t [NumPipes-1:0]   verdict_o,
  output avail_t                        avail_o,
  output logic                          count_err_o
);

  // The decision of a clock depends on the two decisions of the clock before,
  // which are known only at its start. Every test is therefore prepared one
  // clock early for each outcome of those two (and, for lane 1, of lane 0 in
  // the same clock), and the decision only selects and compares.
  localparam int unsigned Variants   = 8;
  localparam int unsigned ShiftWidth = 5;

  typedef logic signed [ShiftWidth-1:0] shift_t;
  typedef logic signed [DepthWidth:0]   excess_t;

  typedef struct packed {
    logic    min_ok;
    scaled_t lhs_buffers;
    scaled_t lhs_nodes;
    logic    ecn_never;
    logic    ecn_always;
    prob_t   ecn_prob;
  } test_t;

  // ---------------------------------------------------------------------------
  // Preparation, one clock before the decision
  // ---------------------------------------------------------------------------
  test_t  [NumPipes-1:0][Variants-1:0] test_d;
  test_t  [NumPipes-1:0][Variants-1:0] test_q;
  shift_t [NumPipes-1:0]               shift_buffers_d;
  shift_t [NumPipes-1:0]               shift_nodes_d;
  shift_t [NumPipes-1:0]               shift_buffers_q;
  shift_t [NumPipes-1:0]               shift_nodes_q;
  avail_t [NumPipes-1:0][1:0]          need_d;
  avail_t [NumPipes-1:0][1:0]          need_q;

  function automatic scaled_t shift_left(scaled_t value, shift_t amount);
    return (amount < 0) ? (value << (-amount)) : value;
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      depth_t  base;
      scaled_t min_level;
      avail_t  need;
      avail_t  lane0_nodes;
      scaled_t lane0_cells;
      excess_t ecn_min;
      excess_t ecn_span;

      shift_buffers_d[lane] = shift_t'(s3_i[lane].cls.alpha_log2);
      shift_nodes_d[lane]   = shift_t'(s3_i[lane].cls.alpha_log2) + shift_t'(SlotWidth);
      min_level             = scaled_t'(s3_i[lane].cls.reserved_min);
      ecn_min               = excess_t'(s3_i[lane].ecn.min_thresh);
      ecn_span              = excess_t'(1) << s3_i[lane].ecn.ramp_log2;

      // Depth including every charge decided up to the last clock
      base = s3_depth_i[lane];
      for (int unsigned other = 0; other < NumPipes; other++) begin
        if (last_i[other].accept && last_i[other].queue == s3_i[lane].req.queue) begin
          base = base + depth_t'(last_i[other].cells);
        end
      end

      need = avail_t'(pkt_node_reserve(s3_i[lane].req.cells));
      if (!s3_i[lane].lossless) begin
        need = need + avail_t'(s3_i[lane].reserve);
      end
      lane0_nodes        = avail_t'(pkt_node_reserve(s3_i[0].req.cells));
      lane0_cells        = scaled_t'(s3_i[0].req.cells);
      need_d[lane][0]    = need;
      need_d[lane][1]    = need + lane0_nodes;

      for (int unsigned variant = 0; variant < Variants; variant++) begin
        depth_t  depth;
        scaled_t extra_buffers;
        scaled_t extra_nodes;
        excess_t excess;
        depth = base;
        // Variant bit 0 and 1: the pair now being decided charges its cells
        for (int unsigned other = 0; other < NumPipes; other++) begin
          if (variant[other] && s4_i[other].req.queue == s3_i[lane].req.queue) begin
            depth = depth + depth_t'(s4_i[other].req.cells);
          end
        end
        // Variant bit 2, lane 1 only: lane 0 of the same clock was accepted
        extra_buffers = '0;
        extra_nodes   = '0;
        if (lane == 1 && variant[2]) begin
          if (s3_i[0].req.queue == s3_i[lane].req.queue) begin
            depth = depth + depth_t'(s3_i[0].req.cells);
          end
          extra_buffers = (shift_buffers_d[lane] < 0) ? lane0_cells :
                          (lane0_cells << shift_buffers_d[lane]);
          extra_nodes   = (shift_nodes_d[lane] < 0) ? scaled_t'(lane0_nodes) :
                          (scaled_t'(lane0_nodes) << shift_nodes_d[lane]);
        end
        test_d[lane][variant].min_ok      = scaled_t'(depth) <= min_level;
        test_d[lane][variant].lhs_buffers = shift_left(scaled_t'(depth), shift_buffers_d[lane]) +
                                            extra_buffers;
        test_d[lane][variant].lhs_nodes   = shift_left(scaled_t'(depth), shift_nodes_d[lane]) +
                                            extra_nodes;

        // Mark level of the ECN ramp, as a fraction of 2^16
        excess = excess_t'(depth) - ecn_min;
        test_d[lane][variant].ecn_never  = (excess <= 0);
        test_d[lane][variant].ecn_always = (excess >= ecn_span);
        test_d[lane][variant].ecn_prob   = prob_t'(excess << (ProbWidth -
                                                              32'(s3_i[lane].ecn.ramp_log2)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    test_q          <= test_d;
    shift_buffers_q <= shift_buffers_d;
    shift_nodes_q   <= shift_nodes_d;
    need_q          <= need_d;
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  // Free buffers and unreserved free nodes after every earlier decision
  scaled_t free_buffers_q;
  avail_t  avail_q;
  avail_t  reserved_q;

  function automatic scaled_t shift_right_side(scaled_t value, shift_t amount);
    return (amount > 0) ? (value << amount) : value;
  endfunction

  // One lane's outcome, in the order of the admission rules
  function automatic adm_verdict_t judge(logic valid, logic lossless, logic held,
                                         logic node_ok, logic min_ok, logic pool_ok,
                                         logic fit, logic mark_ok);
    adm_verdict_t verdict;
    verdict = '0;
    if (held) begin
      verdict.reason = DropQuarantine;
    end else if (!node_ok) begin
      verdict.reason        = DropNodes;
      verdict.lossless_drop = lossless;
    end else if (min_ok) begin
      verdict.accept = 1'b1;
      verdict.kind   = ChargeReserve;
    end else if (pool_ok) begin
      verdict.accept = 1'b1;
      verdict.kind   = ChargeShared;
    end else if (lossless && fit) begin
      verdict.accept = 1'b1;
      verdict.kind   = ChargeHeadroom;
    end else if (lossless) begin
      verdict.reason        = DropHeadroom;
      verdict.lossless_drop = 1'b1;
    end else begin
      verdict.reason = DropShared;
    end
    if (!valid) begin
      verdict = '0;
    end
    verdict.mark = verdict.accept && mark_ok;
    return verdict;
  endfunction

  // A packet that may be marked, at the level of one test variant
  function automatic logic mark_test(logic capable, logic below, logic above, prob_t level,
                                     prob_t random);
    return capable && !below && (above || (random < level));
  endfunction

  test_t   [NumPipes-1:0]  chosen;
  test_t                   lane1_after;
  scaled_t [NumPipes-1:0]  rhs_buffers;
  scaled_t [NumPipes-1:0]  rhs_nodes;
  logic    [1:0]           previous;
  scaled_t                 avail_scaled;
  group_t  [NumPipes-1:0]  group;
  logic    [NumPipes-1:0]  quarantined;
  logic    [NumPipes-1:0]  head_fit;
  logic                    head_fit_after;
  logic    [NumPipes-1:0]  accept;

  assign previous     = {last_i[1].accept, last_i[0].accept};
  assign avail_scaled = avail_q[AvailWidth-1] ? '0 : scaled_t'(avail_q);

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      excess_t room;
      group[lane]       = ingress_group(s4_i[lane].req.queue, s4_i[lane].req.in_port);
      rhs_buffers[lane] = shift_right_side(free_buffers_q, shift_buffers_q[lane]);
      rhs_nodes[lane]   = shift_right_side(avail_scaled, shift_nodes_q[lane]);
      chosen[lane]      = test_q[lane][{1'b0, previous}];
      quarantined[lane] = s4_i[lane].quarantined;
      if (quar_i.valid && quar_i.queue == s4_i[lane].req.queue) begin
        quarantined[lane] = quar_i.set;
      end
      room = excess_t'(s4_i[lane].headroom) - excess_t'(head_used_i[group[lane]]);
      head_fit[lane] = excess_t'(s4_i[lane].req.cells) <= room;
      if (lane == 1) begin
        head_fit_after = excess_t'(s4_i[1].req.cells) + excess_t'(s4_i[0].req.cells) <= room;
      end
    end
    lane1_after = test_q[1][{1'b1, previous}];
  end

  // Lane 1 is judged for both outcomes of lane 0, then one is selected
  logic         [NumPipes-1:0] shared_ok;
  logic                        shared_ok_after;
  adm_verdict_t                lane1_alone;
  adm_verdict_t                lane1_behind;
  logic         [NumPipes-1:0] markable;
  logic         [NumPipes-1:0] mark;
  logic                        mark_behind;
  logic                        lane1_fit_behind;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      shared_ok[lane] = (chosen[lane].lhs_buffers <= rhs_buffers[lane]) &&
                        (chosen[lane].lhs_nodes <= rhs_nodes[lane]) && !avail_q[AvailWidth-1];
    end
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      markable[lane] = s4_i[lane].req.ect && s4_i[lane].ecn.enable;
    end
    shared_ok_after = (lane1_after.lhs_buffers <= rhs_buffers[1]) &&
                      (lane1_after.lhs_nodes <= rhs_nodes[1]) && !avail_q[AvailWidth-1];

    mark[0]        = mark_test(markable[0], chosen[0].ecn_never, chosen[0].ecn_always,
                               chosen[0].ecn_prob, random_i[0]);
    mark[1]        = mark_test(markable[1], chosen[1].ecn_never, chosen[1].ecn_always,
                               chosen[1].ecn_prob, random_i[1]);
    mark_behind    = mark_test(markable[1], lane1_after.ecn_never, lane1_after.ecn_always,
                               lane1_after.ecn_prob, random_i[1]);

    verdict_o[0] = judge(s4_i[0].valid, s4_i[0].lossless, quarantined[0],
                         need_q[0][0] <= avail_q, chosen[0].min_ok, shared_ok[0], head_fit[0],
                         mark[0]);

    lane1_fit_behind = (verdict_o[0].kind == ChargeHeadroom && group[0] == group[1]) ?
                       head_fit_after : head_fit[1];
    lane1_alone      = judge(s4_i[1].valid, s4_i[1].lossless, quarantined[1],
                             need_q[1][0] <= avail_q, chosen[1].min_ok, shared_ok[1],
                             head_fit[1], mark[1]);
    lane1_behind     = judge(s4_i[1].valid, s4_i[1].lossless, quarantined[1],
                             need_q[1][1] <= avail_q, lane1_after.min_ok, shared_ok_after,
                             lane1_fit_behind, mark_behind);
    verdict_o[1]     = verdict_o[0].accept ? lane1_behind : lane1_alone;

    accept = {verdict_o[1].accept, verdict_o[0].accept};
  end

  // ---------------------------------------------------------------------------
  // Pool state, each outcome prepared beside the decision
  // ---------------------------------------------------------------------------
  scaled_t free_buffers_base;
  avail_t  reserved_base;
  avail_t  avail_base;
  scaled_t [3:0] free_buffers_next;
  avail_t  [3:0] reserved_next;
  avail_t  [3:0] avail_next;

  always_comb begin
    scaled_t cells0;
    scaled_t cells1;
    avail_t  nodes0;
    avail_t  nodes1;
    avail_t  returned;
    cells0   = scaled_t'(s4_i[0].req.cells);
    cells1   = scaled_t'(s4_i[1].req.cells);
    nodes0   = avail_t'(pkt_node_reserve(s4_i[0].req.cells));
    nodes1   = avail_t'(pkt_node_reserve(s4_i[1].req.cells));
    returned = '0;
    free_buffers_base = free_buffers_q;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      free_buffers_base = free_buffers_base + scaled_t'(buf_ret_i[lane]);
      if (ret_valid_i[lane]) begin
        returned = returned + avail_t'(ret_i[lane]);
      end
    end
    reserved_base = reserved_q - returned;
    avail_base    = avail_t'(free_nodes_i) - reserved_base;

    free_buffers_next[0] = free_buffers_base;
    free_buffers_next[1] = free_buffers_base - cells0;
    free_buffers_next[2] = free_buffers_base - cells1;
    free_buffers_next[3] = free_buffers_base - cells0 - cells1;
    reserved_next[0]     = reserved_base;
    reserved_next[1]     = reserved_base + nodes0;
    reserved_next[2]     = reserved_base + nodes1;
    reserved_next[3]     = reserved_base + nodes0 + nodes1;
    avail_next[0]        = avail_base;
    avail_next[1]        = avail_base - nodes0;
    avail_next[2]        = avail_base - nodes1;
    avail_next[3]        = avail_base - nodes0 - nodes1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_buffers_q <= scaled_t'(TotalBuffers);
      reserved_q     <= '0;
      avail_q        <= '0;
      count_err_o    <= 1'b0;
    end else begin
      free_buffers_q <= free_buffers_next[accept];
      reserved_q     <= reserved_next[accept];
      avail_q        <= avail_next[accept];
      count_err_o    <= (free_buffers_q > scaled_t'(TotalBuffers)) || reserved_q[AvailWidth-1];
    end
  end

  assign avail_o = avail_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(decide_buffers_range, free_buffers_q <= scaled_t'(TotalBuffers))
  `CTM_ASSERT(decide_reserved_range, !reserved_q[AvailWidth-1])
  `CTM_ASSERT(decide_accept_valid, (accept[0] -> s4_i[0].valid) && (accept[1] -> s4_i[1].valid))
  `CTM_ASSERT(decide_mark_accepted, (verdict_o[0].mark -> accept[0]) &&
                                    (verdict_o[1].mark -> accept[1]))
  `CTM_COVER(decide_cover_head_pair, accept[0] && verdict_o[0].kind == ChargeHeadroom &&
                                     s4_i[1].valid && group[0] == group[1])
  `CTM_COVER(decide_cover_mark, verdict_o[0].mark || verdict_o[1].mark)

endmodule
