// =============================================================================
// ctm_adm_decide.sv : threshold tests and in-order admission decision
// =============================================================================

`include "ctm_assert.svh"

module ctm_adm_decide
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_adm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Pair two clocks before the decision, with its depth so far
  input adm_stage_t [NumPipes-1:0] s3_i,
  input depth_t     [NumPipes-1:0] s3_depth_i,
  input small_t     [NumPipes-1:0] s3_forward_i,

  // Decisions of the previous clock
  input adm_hist_t [NumPipes-1:0] last_i,

  // Pair one clock before the decision, and the pair being decided
  input adm_stage_t [ NumPipes-1:0] s4_i,
  input adm_stage_t [ NumPipes-1:0] s5_i,
  input quar_t                      quar_i,
  input prob_t      [ NumPipes-1:0] random_i,
  input depth_t     [NumGroups-1:0] head_used_i,

  // Pool updates
  input depth_t      [NumPipes-1:0] buf_ret_i,
  input logic        [NumPipes-1:0] ret_valid_i,
  input node_res_t   [NumPipes-1:0] ret_i,
  input node_count_t                free_nodes_i,

  output adm_verdict_t [NumPipes-1:0] verdict_o,
  output avail_t                      avail_o,
  output logic                        count_err_o
);

  // A decision depends on the decisions of the two clocks before it, and lane
  // 1 also on lane 0 of its own clock. Those charges are added as variants, a
  // clock ahead of the stage that selects them, and every threshold is moved
  // to the side of the compare that is known early. Each stage then holds one
  // wide add or compare behind a select.
  localparam int unsigned Variants = 8;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned LevelWidth = 18;

  typedef logic signed [ShiftWidth-1:0] shift_t;
  typedef logic signed [DepthWidth:0] excess_t;
  typedef logic signed [LevelWidth-1:0] level_t;

  // Thresholds of one variant less the cells it adds to the depth. The ECN
  // high level is the last depth that is not always marked.
  typedef struct packed {
    level_t  min_level;
    level_t  ecn_low;
    level_t  ecn_high;
    prob_t   ecn_offset;
    scaled_t add_buffers;
    scaled_t add_nodes;
  } offset_t;

  typedef struct packed {
    logic    min_ok;
    scaled_t lhs_buffers;
    scaled_t lhs_nodes;
    logic    ecn_never;
    logic    ecn_always;
    prob_t   ecn_prob;
  } test_t;

  function automatic small_t matched(queue_t queue, logic valid, queue_t other_queue,
                                     cells_t other_cells);
    return (valid && other_queue == queue) ? small_t'(other_cells) : '0;
  endfunction

  function automatic shift_t buffer_shift(logic signed [3:0] alpha_log2);
    return shift_t'(alpha_log2);
  endfunction

  function automatic shift_t node_shift(logic signed [3:0] alpha_log2);
    return shift_t'(alpha_log2) + shift_t'(SlotWidth);
  endfunction

  // Left side of the shared test, scaled when alpha is below one
  function automatic scaled_t shift_left(scaled_t value, shift_t amount);
    return (amount < 0) ? (value << (-amount)) : value;
  endfunction

  // Right side of the shared test, scaled when alpha is above one
  function automatic scaled_t shift_right_side(scaled_t value, shift_t amount);
    return (amount > 0) ? (value << amount) : value;
  endfunction

  function automatic logic at_most(depth_t value, level_t level);
    return excess_t'($signed({1'b0, value})) <= excess_t'(level);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage A, two clocks before the decision
  // ---------------------------------------------------------------------------
  // The depth is prepared for each outcome of the pair decided now (s5), and
  // the thresholds for each outcome of the next pair (s4) and of lane 0.
  depth_t  [NumPipes-1:0][         3:0] depth_d;
  depth_t  [NumPipes-1:0][         3:0] depth_q;
  offset_t [NumPipes-1:0][Variants-1:0] offset_d;
  offset_t [NumPipes-1:0][Variants-1:0] offset_q;
  avail_t  [NumPipes-1:0][         1:0] need_d;
  avail_t  [NumPipes-1:0][         1:0] need_a_q;
  level_t  [NumPipes-1:0][         3:0] room_d;
  level_t  [NumPipes-1:0][         3:0] room_a_q;
  level_t  [         3:0]               room_after_d;
  level_t  [         3:0]               room_after_a_q;
  group_t  [NumPipes-1:0]               s4_group;

  always_comb begin
    for (int unsigned other = 0; other < NumPipes; other++) begin
      s4_group[other] = ingress_group(s4_i[other].req.queue, s4_i[other].req.in_port);
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      queue_t  queue;
      group_t  own_group;
      small_t  forward;
      shift_t  shift_buffers;
      shift_t  shift_nodes;
      avail_t  need;
      avail_t  lane0_nodes;
      scaled_t lane0_cells;
      scaled_t extra_buffers;
      scaled_t extra_nodes;
      level_t  ecn_span;

      queue         = s3_i[lane].req.queue;
      own_group     = ingress_group(queue, s3_i[lane].req.in_port);
      shift_buffers = buffer_shift(s3_i[lane].cls.alpha_log2);
      shift_nodes   = node_shift(s3_i[lane].cls.alpha_log2);
      ecn_span      = level_t'(1) << s3_i[lane].ecn.ramp_log2;

      // Charges of the previous clock
      forward = s3_forward_i[lane];
      for (int unsigned other = 0; other < NumPipes; other++) begin
        forward = forward +
            matched(queue, last_i[other].accept, last_i[other].queue, last_i[other].cells);
      end

      // Depth for each outcome of the pair decided now
      for (int unsigned variant = 0; variant < 4; variant++) begin
        small_t added;
        added = forward;
        for (int unsigned other = 0; other < NumPipes; other++) begin
          added = added + matched(queue, variant[other] && s5_i[other].valid, s5_i[other].req.queue,
                                  s5_i[other].req.cells);
        end
        depth_d[lane][variant] = s3_depth_i[lane] + depth_t'(added);
      end

      // Pool taken by lane 0 of the same clock
      lane0_nodes = avail_t'(pkt_node_reserve(s3_i[0].req.cells));
      lane0_cells = scaled_t'(s3_i[0].req.cells);
      extra_buffers = (shift_buffers < 0) ? lane0_cells : (lane0_cells << shift_buffers);
      extra_nodes   = (shift_nodes < 0) ? scaled_t'(lane0_nodes) :
                      (scaled_t'(lane0_nodes) << shift_nodes);

      // Thresholds for each outcome of the next pair and of lane 0
      for (int unsigned variant = 0; variant < Variants; variant++) begin
        small_t added;
        added = '0;
        for (int unsigned other = 0; other < NumPipes; other++) begin
          added = added + matched(queue, variant[other] && s4_i[other].valid, s4_i[other].req.queue,
                                  s4_i[other].req.cells);
        end
        if (lane == 1 && variant[2]) begin
          added = added + matched(queue, s3_i[0].valid, s3_i[0].req.queue, s3_i[0].req.cells);
        end
        offset_d[lane][variant].min_level = level_t'(s3_i[lane].cls.reserved_min) - level_t'(added);
        offset_d[lane][variant].ecn_low = level_t'(s3_i[lane].ecn.min_thresh) - level_t'(added);
        offset_d[lane][variant].ecn_high   = level_t'(s3_i[lane].ecn.min_thresh) + ecn_span -
                                             level_t'(added) - level_t'(1);
        offset_d[lane][variant].ecn_offset = prob_t'(added) - s3_i[lane].ecn.min_thresh;
        offset_d[lane][variant].add_buffers = shift_left(scaled_t'(added), shift_buffers);
        offset_d[lane][variant].add_nodes = shift_left(scaled_t'(added), shift_nodes);
        if (lane == 1 && variant[2]) begin
          offset_d[lane][variant].add_buffers = shift_left(scaled_t'(added), shift_buffers) +
              extra_buffers;
          offset_d[lane][variant].add_nodes = shift_left(scaled_t'(added), shift_nodes) +
              extra_nodes;
        end
      end

      // Node credits
      need = avail_t'(pkt_node_reserve(s3_i[lane].req.cells));
      if (!s3_i[lane].lossless) begin
        need = need + avail_t'(s3_i[lane].reserve);
      end
      need_d[lane][0] = need;
      need_d[lane][1] = need + lane0_nodes;

      // Headroom left for the packet, for each headroom outcome of the next pair
      for (int unsigned variant = 0; variant < 4; variant++) begin
        level_t room;
        room = level_t'(s3_i[lane].headroom) - level_t'(s3_i[lane].req.cells);
        for (int unsigned other = 0; other < NumPipes; other++) begin
          if (variant[other] && s4_group[other] == own_group) begin
            room = room - level_t'(s4_i[other].req.cells);
          end
        end
        room_d[lane][variant] = room;
        if (lane == 1) begin
          room_after_d[variant] = room - level_t'(s3_i[0].req.cells);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    depth_q        <= depth_d;
    offset_q       <= offset_d;
    need_a_q       <= need_d;
    room_a_q       <= room_d;
    room_after_a_q <= room_after_d;
  end

  // ---------------------------------------------------------------------------
  // Stage B, one clock before the decision
  // ---------------------------------------------------------------------------
  test_t   [NumPipes-1:0][Variants-1:0] test_d;
  test_t   [NumPipes-1:0][Variants-1:0] test_q;
  avail_t  [NumPipes-1:0][         1:0] need_q;
  level_t  [NumPipes-1:0][         3:0] room_q;
  level_t  [         3:0]               room_after_q;
  scaled_t [         3:0]               pair_cells_d;
  scaled_t [         3:0]               pair_cells_q;
  avail_t  [         3:0]               pair_nodes_d;
  avail_t  [         3:0]               pair_nodes_q;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      depth_t depth;
      shift_t shift_buffers;
      shift_t shift_nodes;
      depth         = depth_q[lane][{last_i[1].accept, last_i[0].accept}];
      shift_buffers = buffer_shift(s4_i[lane].cls.alpha_log2);
      shift_nodes   = node_shift(s4_i[lane].cls.alpha_log2);
      for (int unsigned variant = 0; variant < Variants; variant++) begin
        offset_t offset;
        offset = offset_q[lane][variant];
        test_d[lane][variant].min_ok = at_most(depth, offset.min_level);
        test_d[lane][variant].lhs_buffers = shift_left(scaled_t'(depth), shift_buffers) +
            offset.add_buffers;
        test_d[lane][variant].lhs_nodes = shift_left(scaled_t'(depth), shift_nodes) +
            offset.add_nodes;

        // Mark level of the ECN ramp, as a fraction of 2^16
        test_d[lane][variant].ecn_never = at_most(depth, offset.ecn_low);
        test_d[lane][variant].ecn_always = !at_most(depth, offset.ecn_high);
        test_d[lane][variant].ecn_prob   = (prob_t'(depth) + offset.ecn_offset) <<
                                           (ProbWidth - 32'(s4_i[lane].ecn.ramp_log2));
      end
    end

    // Pool taken by each outcome of this pair, which is decided next
    pair_cells_d[0] = '0;
    pair_cells_d[1] = scaled_t'(s4_i[0].req.cells);
    pair_cells_d[2] = scaled_t'(s4_i[1].req.cells);
    pair_cells_d[3] = scaled_t'(s4_i[0].req.cells) + scaled_t'(s4_i[1].req.cells);
    pair_nodes_d[0] = '0;
    pair_nodes_d[1] = avail_t'(pkt_node_reserve(s4_i[0].req.cells));
    pair_nodes_d[2] = avail_t'(pkt_node_reserve(s4_i[1].req.cells));
    pair_nodes_d[3] = avail_t'(pkt_node_reserve(s4_i[0].req.cells)) +
        avail_t'(pkt_node_reserve(s4_i[1].req.cells));
  end

  always_ff @(posedge clk_i) begin
    test_q       <= test_d;
    need_q       <= need_a_q;
    room_q       <= room_a_q;
    room_after_q <= room_after_a_q;
    pair_cells_q <= pair_cells_d;
    pair_nodes_q <= pair_nodes_d;
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  // Free buffers and unreserved free nodes after every earlier decision
  scaled_t free_buffers_q;
  avail_t  avail_q;
  avail_t  reserved_q;

  // One lane's outcome, in the order of the admission rules
  function automatic adm_verdict_t judge(logic valid, logic lossless, logic held, logic node_ok,
                                         logic min_ok, logic pool_ok, logic fit, logic mark_ok);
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

  test_t   [NumPipes-1:0] chosen;
  test_t                  lane1_after;
  scaled_t [NumPipes-1:0] rhs_buffers;
  scaled_t [NumPipes-1:0] rhs_nodes;
  logic    [         1:0] previous;
  logic    [         1:0] previous_head;
  scaled_t                avail_scaled;
  group_t  [NumPipes-1:0] group;
  logic    [NumPipes-1:0] quarantined;
  logic    [NumPipes-1:0] head_fit;
  logic                   head_fit_after;
  logic    [NumPipes-1:0] accept;

  assign previous      = {last_i[1].accept, last_i[0].accept};
  assign previous_head = {last_i[1].headroom, last_i[0].headroom};
  assign avail_scaled  = avail_q[AvailWidth-1] ? '0 : scaled_t'(avail_q);

  // Group usage holds the headroom charges up to two clocks back, and the
  // previous clock's are taken from the prepared room
  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      group[lane] = ingress_group(s5_i[lane].req.queue, s5_i[lane].req.in_port);
      rhs_buffers[lane] = shift_right_side(free_buffers_q, buffer_shift(s5_i[lane].cls.alpha_log2));
      rhs_nodes[lane] = shift_right_side(avail_scaled, node_shift(s5_i[lane].cls.alpha_log2));
      chosen[lane] = test_q[lane][{1'b0, previous}];
      quarantined[lane] = s5_i[lane].quarantined;
      if (quar_i.valid && quar_i.queue == s5_i[lane].req.queue) begin
        quarantined[lane] = quar_i.set;
      end
      head_fit[lane] = at_most(head_used_i[group[lane]], room_q[lane][previous_head]);
    end
    head_fit_after = at_most(head_used_i[group[1]], room_after_q[previous_head]);
    lane1_after    = test_q[1][{1'b1, previous}];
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
      markable[lane] = s5_i[lane].req.ect && s5_i[lane].ecn.enable;
    end
    shared_ok_after = (lane1_after.lhs_buffers <= rhs_buffers[1]) &&
                      (lane1_after.lhs_nodes <= rhs_nodes[1]) && !avail_q[AvailWidth-1];

    mark[0] = mark_test(markable[0], chosen[0].ecn_never, chosen[0].ecn_always, chosen[0].ecn_prob,
                        random_i[0]);
    mark[1] = mark_test(markable[1], chosen[1].ecn_never, chosen[1].ecn_always, chosen[1].ecn_prob,
                        random_i[1]);
    mark_behind = mark_test(markable[1], lane1_after.ecn_never, lane1_after.ecn_always,
                            lane1_after.ecn_prob, random_i[1]);

    verdict_o[0] = judge(
      s5_i[0].valid,
      s5_i[0].lossless,
      quarantined[0],
      need_q[0][0] <= avail_q,
      chosen[0].min_ok,
      shared_ok[0],
      head_fit[0],
      mark[0]
    );

    lane1_fit_behind = (verdict_o[0].kind == ChargeHeadroom && group[0] == group[1]) ?
                       head_fit_after : head_fit[1];
    lane1_alone = judge(
      s5_i[1].valid,
      s5_i[1].lossless,
      quarantined[1],
      need_q[1][0] <= avail_q,
      chosen[1].min_ok,
      shared_ok[1],
      head_fit[1],
      mark[1]
    );
    lane1_behind = judge(
      s5_i[1].valid,
      s5_i[1].lossless,
      quarantined[1],
      need_q[1][1] <= avail_q,
      lane1_after.min_ok,
      shared_ok_after,
      lane1_fit_behind,
      mark_behind
    );
    verdict_o[1] = verdict_o[0].accept ? lane1_behind : lane1_alone;

    accept = {verdict_o[1].accept, verdict_o[0].accept};
  end

  // ---------------------------------------------------------------------------
  // Pool state, each outcome prepared beside the decision
  // ---------------------------------------------------------------------------
  // Returns are summed a clock early, so each outcome is two adds deep
  depth_t            ret_buffers_q;
  avail_t            returned_q;
  node_count_t       free_nodes_q;
  scaled_t     [3:0] free_buffers_next;
  avail_t      [3:0] reserved_next;
  avail_t      [3:0] avail_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_buffers_q <= '0;
      returned_q    <= '0;
      free_nodes_q  <= '0;
    end else begin
      ret_buffers_q <= buf_ret_i[0] + buf_ret_i[1];
      returned_q    <= (ret_valid_i[0] ? avail_t'(ret_i[0]) : '0) +
                       (ret_valid_i[1] ? avail_t'(ret_i[1]) : '0);
      free_nodes_q <= free_nodes_i;
    end
  end

  always_comb begin
    for (int unsigned outcome = 0; outcome < 4; outcome++) begin
      free_buffers_next[outcome] = free_buffers_q +
                                   (scaled_t'(ret_buffers_q) - pair_cells_q[outcome]);
      reserved_next[outcome] = reserved_q + (pair_nodes_q[outcome] - returned_q);
      avail_next[outcome]        = (avail_t'(free_nodes_q) + returned_q) -
                                   (reserved_q + pair_nodes_q[outcome]);
    end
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
  `CTM_ASSERT(decide_accept_valid, (accept[0] -> s5_i[0].valid) && (accept[1] -> s5_i[1].valid))
  `CTM_ASSERT(decide_mark_accepted,
              (verdict_o[0].mark -> accept[0]) && (verdict_o[1].mark -> accept[1]))
  `CTM_ASSERT(decide_head_history,
              (last_i[0].headroom -> last_i[0].accept) && (last_i[1].headroom -> last_i[1].accept))
  `CTM_COVER(
      decide_cover_head_pair,
      accept[0] && verdict_o[0].kind == ChargeHeadroom && s5_i[1].valid && group[0] == group[1])
  `CTM_COVER(decide_cover_head_forward, (|previous_head) && s5_i[0].valid && s5_i[0].lossless)
  `CTM_COVER(decide_cover_mark, verdict_o[0].mark || verdict_o[1].mark)

endmodule
