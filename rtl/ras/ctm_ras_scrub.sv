// =============================================================================
// ctm_ras_scrub.sv : scrub walkers for the queue state RAMs
// =============================================================================

`include "ctm_assert.svh"

module ctm_ras_scrub
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::WordBits;
  import ctm_bufm_pkg::WordBitWidth;
  import ctm_bufm_pkg::word_t;
  import ctm_qm_enq_pkg::EnqLanes;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        init_done_i,
  input logic        enable_i,
  input logic [15:0] interval_i,

  output logic  peek_valid_o,
  output node_t peek_node_o,
  input  logic  peek_ready_i,
  input  logic  peek_rsp_valid_i,
  input  word_t peek_used_i,
  input  logic  peek_error_i,

  input logic  [EnqLanes-1:0] unwritten_valid_i,
  input node_t [EnqLanes-1:0] unwritten_node_i,

  output logic  link_valid_o,
  output node_t link_node_o,
  input  logic  link_ready_i,

  output logic [NumPipes-1:0]                     head_valid_o,
  output logic [NumPipes-1:0][PipeQueueWidth-1:0] head_index_o,
  input  logic [NumPipes-1:0]                     head_ready_i,

  output logic   tail_valid_o,
  output queue_t tail_queue_o,
  output logic   tail_lane_o,
  input  logic   tail_ready_i,

  output logic [31:0] passes_o
);

  // Walkers: link memory, head state of each pipe, tail state and epoch
  localparam int unsigned Walkers = NumPipes + 2;
  localparam int unsigned WalkLink = 0;
  localparam int unsigned WalkHead = 1;
  localparam int unsigned WalkTail = NumPipes + 1;
  localparam int unsigned HeadRows = NumQueues / NumPipes;

  localparam int unsigned LinkWords = NumNodes / WordBits;
  localparam int unsigned LinkWordWidth = NodeWidth - WordBitWidth;

  typedef logic [PipeQueueWidth-1:0] head_row_t;
  typedef logic [QueueWidth:0] tail_step_t;
  typedef logic [LinkWordWidth-1:0] link_word_t;
  typedef logic [WordBitWidth-1:0] word_bit_t;

  logic [Walkers-1:0] valid_q;
  logic [Walkers-1:0] done_q;
  logic               round_end;

  // ---------------------------------------------------------------------------
  // Link walker: used nodes only
  // ---------------------------------------------------------------------------
  // Free bitmap words of the next nodes are read ahead, up to PeekDepth of
  // them, while the used nodes of the current word are read from link
  // memory, so a run of free words costs about a clock each.
  localparam int unsigned PeekDepth = 8;
  localparam int unsigned PeekPtrWidth = $clog2(PeekDepth);
  localparam int unsigned PeekCountWidth = $clog2(PeekDepth + 1);

  typedef logic [PeekPtrWidth-1:0] peek_ptr_t;
  typedef logic [PeekCountWidth-1:0] peek_count_t;

  link_word_t                  peek_word_q;
  logic                        peek_all_q;
  link_word_t  [PeekDepth-1:0] ahead_word_q;
  word_t       [PeekDepth-1:0] ahead_used_q;
  logic        [PeekDepth-1:0] ahead_full_q;
  peek_ptr_t                   ahead_alloc_q;
  peek_ptr_t                   ahead_fill_q;
  peek_ptr_t                   ahead_head_q;
  peek_count_t                 ahead_count_q;
  link_word_t                  cur_word_q;
  word_t                       cur_used_q;
  word_bit_t                   cur_bit_q;
  logic                        cur_any_q;
  word_t                       cur_rest;
  word_t                       cur_left;
  word_t                       next_used;
  word_bit_t                   rest_bit;
  word_bit_t                   next_bit;
  word_t                       answer_used;
  logic        [ EnqLanes-1:0] answer_hit;
  logic                        peek_take;
  logic                        ahead_pop;
  logic                        link_take;
  logic                        link_finished;

  function automatic word_bit_t lowest_bit(word_t word);
    word_bit_t index;
    index = '0;
    for (int bit_index = WordBits - 1; bit_index >= 0; bit_index--) begin
      if (word[bit_index]) begin
        index = word_bit_t'(bit_index);
      end
    end
    return index;
  endfunction

  // Link memory is not cleared at reset, so a node taken and not yet written
  // must not be read. Such a node was taken at least seven clocks before an
  // answer that shows it used, so it is listed by the enqueue by then and
  // is dropped from the answer here. A bitmap word with a double-bit error
  // cannot tell which nodes are used, so it is skipped for the round.
  always_comb begin
    answer_used = peek_error_i ? '0 : peek_used_i;
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      answer_hit[lane] = unwritten_valid_i[lane] &&
                         (link_word_t'(unwritten_node_i[lane] >> WordBitWidth) ==
                          ahead_word_q[ahead_fill_q]);
      if (answer_hit[lane]) begin
        answer_used[word_bit_t'(unwritten_node_i[lane])] = 1'b0;
      end
    end
  end

  // The next node is found a clock ahead for each outcome, so the request
  // comes from flops and the handshake only selects
  assign cur_rest  = cur_used_q & ~(word_t'(1) << cur_bit_q);
  assign next_used = ahead_used_q[ahead_head_q];
  assign rest_bit  = lowest_bit(cur_rest);
  assign next_bit  = lowest_bit(next_used);

  assign peek_valid_o  = enable_i && init_done_i && !done_q[WalkLink] && !peek_all_q &&
                         (ahead_count_q < peek_count_t'(PeekDepth));
  assign peek_node_o = {peek_word_q, word_bit_t'(0)};
  assign peek_take = peek_valid_o && peek_ready_i;
  assign link_valid_o = valid_q[WalkLink] && cur_any_q;
  assign link_node_o = {cur_word_q, cur_bit_q};
  assign link_take = link_valid_o && link_ready_i;
  assign cur_left = link_take ? cur_rest : cur_used_q;
  assign ahead_pop = (cur_left == '0) && ahead_full_q[ahead_head_q];
  assign link_finished = !done_q[WalkLink] && peek_all_q && (ahead_count_q == '0) &&
                         (cur_left == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_word_q   <= '0;
      peek_all_q    <= 1'b0;
      ahead_full_q  <= '0;
      ahead_alloc_q <= '0;
      ahead_fill_q  <= '0;
      ahead_head_q  <= '0;
      ahead_count_q <= '0;
      cur_word_q    <= '0;
      cur_used_q    <= '0;
      cur_bit_q     <= '0;
      cur_any_q     <= 1'b0;
    end else begin
      if (peek_take) begin
        peek_word_q   <= peek_word_q + link_word_t'(1);
        peek_all_q    <= (peek_word_q == link_word_t'(LinkWords - 1));
        ahead_alloc_q <= ahead_alloc_q + peek_ptr_t'(1);
      end else if (round_end) begin
        peek_all_q <= 1'b0;
      end
      if (peek_rsp_valid_i) begin
        ahead_full_q[ahead_fill_q] <= 1'b1;
        ahead_fill_q               <= ahead_fill_q + peek_ptr_t'(1);
      end
      if (ahead_pop) begin
        ahead_full_q[ahead_head_q] <= 1'b0;
        ahead_head_q               <= ahead_head_q + peek_ptr_t'(1);
        cur_word_q                 <= ahead_word_q[ahead_head_q];
        cur_used_q                 <= next_used;
        cur_bit_q                  <= next_bit;
        cur_any_q                  <= (next_used != '0);
      end else begin
        cur_used_q <= cur_left;
        if (link_take) begin
          cur_bit_q <= rest_bit;
          cur_any_q <= (cur_rest != '0);
        end
      end
      ahead_count_q <= ahead_count_q + peek_count_t'(peek_take) - peek_count_t'(ahead_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (peek_take) begin
      ahead_word_q[ahead_alloc_q] <= peek_word_q;
    end
    if (peek_rsp_valid_i) begin
      ahead_used_q[ahead_fill_q] <= answer_used;
    end
  end

  // ---------------------------------------------------------------------------
  // Position of the other walkers
  // ---------------------------------------------------------------------------
  head_row_t  [NumPipes-1:0] head_row_q;
  tail_step_t                tail_step_q;
  logic       [ Walkers-1:0] take;
  logic       [ Walkers-1:0] last;

  always_comb begin
    take[WalkLink] = link_take;
    last[WalkLink] = 1'b0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      take[WalkHead+pipe] = head_valid_o[pipe] && head_ready_i[pipe];
      last[WalkHead+pipe] = (head_row_q[pipe] == head_row_t'(HeadRows - 1));
    end
    take[WalkTail] = tail_valid_o && tail_ready_i;
    last[WalkTail] = (tail_step_q == '1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_row_q  <= '0;
      tail_step_q <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (take[WalkHead+pipe]) begin
          head_row_q[pipe] <= last[WalkHead+pipe] ? '0 : head_row_q[pipe] + head_row_t'(1);
        end
      end
      if (take[WalkTail]) begin
        tail_step_q <= tail_step_q + tail_step_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pacing and round end
  // ---------------------------------------------------------------------------
  // A walker keeps its request up between reads when the interval is 0 or 1,
  // so each RAM can take a scrub read in every idle slot. A walker that has
  // finished its RAM waits for the others, and the round ends when all have.
  logic [Walkers-1:0][15:0] wait_q;
  logic                     back_to_back;
  logic [       31:0]       passes_q;

  assign back_to_back = (interval_i <= 16'd1);
  assign round_end    = &done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      done_q   <= '0;
      wait_q   <= '0;
      passes_q <= '0;
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (take[walker]) begin
          valid_q[walker] <= enable_i && back_to_back && !last[walker];
          wait_q[walker]  <= back_to_back ? '0 : interval_i - 16'd2;
          done_q[walker]  <= last[walker];
        end else if ((walker == WalkLink) && link_finished) begin
          valid_q[walker] <= 1'b0;
          done_q[walker]  <= 1'b1;
        end else if (round_end) begin
          done_q[walker] <= 1'b0;
        end else if (!valid_q[walker] && !done_q[walker]) begin
          if (wait_q[walker] != '0) begin
            wait_q[walker] <= wait_q[walker] - 16'd1;
          end else if (enable_i && init_done_i) begin
            valid_q[walker] <= 1'b1;
          end
        end
      end
      if (round_end && (passes_q != '1)) begin
        passes_q <= passes_q + 32'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  assign tail_valid_o = valid_q[WalkTail];
  assign tail_queue_o = queue_t'(tail_step_q >> 1);
  assign tail_lane_o  = tail_step_q[0];
  assign passes_o     = passes_q;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      head_valid_o[pipe] = valid_q[WalkHead+pipe];
      head_index_o[pipe] = head_row_q[pipe];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic                link_stall;
  logic                tail_stall;
  logic                peek_stall;
  logic [NumPipes-1:0] head_stall;

  assign link_stall = link_valid_o && !link_ready_i;
  assign tail_stall = tail_valid_o && !tail_ready_i;
  assign peek_stall = peek_valid_o && !peek_ready_i;
  assign head_stall = head_valid_o & ~head_ready_i;

  `CTM_ASSERT(scrub_link_hold, link_stall |=> (link_valid_o && $stable(link_node_o)))
  `CTM_ASSERT(scrub_tail_hold, tail_stall |=> tail_valid_o && $stable({tail_queue_o, tail_lane_o}))
  `CTM_ASSERT(scrub_head_hold0, head_stall[0] |=> (head_valid_o[0] && $stable(head_index_o[0])))
  `CTM_ASSERT(scrub_head_hold1, head_stall[1] |=> (head_valid_o[1] && $stable(head_index_o[1])))
  `CTM_ASSERT(scrub_done_idle, (done_q & valid_q) == '0)
  `CTM_ASSERT(scrub_peek_hold, peek_stall |=> (peek_valid_o && $stable(peek_node_o)))
  `CTM_ASSERT(scrub_peek_expected, peek_rsp_valid_i |-> !ahead_full_q[ahead_fill_q])
  `CTM_ASSERT(scrub_peek_bound, ahead_count_q <= peek_count_t'(PeekDepth))
  `CTM_ASSERT(scrub_link_used, link_valid_o |-> cur_used_q[cur_bit_q])
  `CTM_ASSERT(scrub_link_lowest, (cur_used_q & ((word_t'(1) << cur_bit_q) - word_t'(1))) == '0)
  `CTM_ASSERT(scrub_link_any, cur_any_q == (cur_used_q != '0))
  `CTM_COVER(scrub_round, round_end)
  `CTM_COVER(scrub_unwritten_skip,
             peek_rsp_valid_i && !peek_error_i && (answer_used != peek_used_i))
  `CTM_COVER(scrub_bitmap_error_skip, peek_rsp_valid_i && peek_error_i)

  // A node listed as unwritten when its answer arrives is never stored as used
  logic      [EnqLanes-1:0] check_q;
  peek_ptr_t                check_slot_q;
  word_bit_t [EnqLanes-1:0] check_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
    end else begin
      check_q <= peek_rsp_valid_i ? answer_hit : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    check_slot_q <= ahead_fill_q;
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      check_bit_q[lane] <= word_bit_t'(unwritten_node_i[lane]);
    end
  end

  for (genvar lane = 0; lane < EnqLanes; lane++) begin : g_unwritten_chk
    `CTM_ASSERT(scrub_link_unwritten,
                check_q[lane] |-> !ahead_used_q[check_slot_q][check_bit_q[lane]])
  end

endmodule
