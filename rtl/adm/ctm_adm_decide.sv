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

  // Pool updates
  input  depth_op_t    [NumPipes-1:0]   rel_i,
  input  logic         [NumPipes-1:0]   ret_valid_i,
  input  node_res_t    [NumPipes-1:0]   ret_i,
  input  node_count_t                   free_nodes_i,

  output logic         [NumPipes-1:0]   accept_o,
  output drop_reason_e [NumPipes-1:0]   reason_o,
  output logic                          count_err_o
);

  // The decision of a clock depends on the two decisions of the clock before,
  // which are known only at its start. Every test is therefore prepared one
  // clock early for each outcome of those two (and, for lane 1, of lane 0 in
  // the same clock), and the decision only selects and compares.
  localparam int unsigned Variants   = 8;
  localparam int unsigned ShiftWidth = 5;

  typedef logic signed [ShiftWidth-1:0] shift_t;

  typedef struct packed {
    logic    min_ok;
    scaled_t lhs_buffers;
    scaled_t lhs_nodes;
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

      shift_buffers_d[lane] = shift_t'(s3_i[lane].cls.alpha_log2);
      shift_nodes_d[lane]   = shift_t'(s3_i[lane].cls.alpha_log2) + shift_t'(SlotWidth);
      min_level             = scaled_t'(s3_i[lane].cls.reserved_min);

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

  logic [NumPipes-1:0] node_ok;
  logic                node_ok_after;
  logic [NumPipes-1:0] shared_ok;
  logic                shared_ok_after;
  test_t               lane0_test;
  test_t               lane1_test;
  test_t               lane1_test_after;
  scaled_t [NumPipes-1:0] rhs_buffers;
  scaled_t [NumPipes-1:0] rhs_nodes;
  logic [1:0]          previous;
  scaled_t             avail_scaled;

  assign previous     = {last_i[1].accept, last_i[0].accept};
  assign avail_scaled = avail_q[AvailWidth-1] ? '0 : scaled_t'(avail_q);

  always_comb begin
    lane0_test       = test_q[0][{1'b0, previous}];
    lane1_test       = test_q[1][{1'b0, previous}];
    lane1_test_after = test_q[1][{1'b1, previous}];

    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      rhs_buffers[lane] = shift_right_side(free_buffers_q, shift_buffers_q[lane]);
      rhs_nodes[lane]   = shift_right_side(avail_scaled, shift_nodes_q[lane]);
    end

    node_ok[0]   = (need_q[0][0] <= avail_q);
    shared_ok[0] = lane0_test.min_ok ||
                   ((lane0_test.lhs_buffers <= rhs_buffers[0]) &&
                    (lane0_test.lhs_nodes <= rhs_nodes[0]) && !avail_q[AvailWidth-1]);
    node_ok[1]   = (need_q[1][0] <= avail_q);
    shared_ok[1] = lane1_test.min_ok ||
                   ((lane1_test.lhs_buffers <= rhs_buffers[1]) &&
                    (lane1_test.lhs_nodes <= rhs_nodes[1]) && !avail_q[AvailWidth-1]);
    node_ok_after   = (need_q[1][1] <= avail_q);
    shared_ok_after = lane1_test_after.min_ok ||
                         ((lane1_test_after.lhs_buffers <= rhs_buffers[1]) &&
                          (lane1_test_after.lhs_nodes <= rhs_nodes[1]) &&
                          !avail_q[AvailWidth-1]);

    accept_o[0] = s4_i[0].valid && node_ok[0] && shared_ok[0];
    if (accept_o[0]) begin
      accept_o[1] = s4_i[1].valid && node_ok_after && shared_ok_after;
      reason_o[1] = !node_ok_after ? DropNodes : DropShared;
    end else begin
      accept_o[1] = s4_i[1].valid && node_ok[1] && shared_ok[1];
      reason_o[1] = !node_ok[1] ? DropNodes : DropShared;
    end
    reason_o[0] = !node_ok[0] ? DropNodes : DropShared;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      if (accept_o[lane]) begin
        reason_o[lane] = DropNone;
      end
    end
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
      if (rel_i[lane].valid) begin
        free_buffers_base = free_buffers_base + scaled_t'(rel_i[lane].cells);
      end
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
      free_buffers_q <= free_buffers_next[accept_o];
      reserved_q     <= reserved_next[accept_o];
      avail_q        <= avail_next[accept_o];
      count_err_o    <= (free_buffers_q > scaled_t'(TotalBuffers)) || reserved_q[AvailWidth-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(decide_buffers_range, free_buffers_q <= scaled_t'(TotalBuffers))
  `CTM_ASSERT(decide_reserved_range, !reserved_q[AvailWidth-1])
  `CTM_ASSERT(decide_accept_valid, (accept_o[0] -> s4_i[0].valid) && (accept_o[1] -> s4_i[1].valid))

endmodule
