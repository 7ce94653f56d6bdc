// =============================================================================
// ctm_ras_scrub.sv : scrub walkers for the queue state RAMs
// =============================================================================

`include "ctm_assert.svh"

module ctm_ras_scrub
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic                                    init_done_i,
  input  logic                                    enable_i,
  input  logic [15:0]                             interval_i,

  output logic                                    link_valid_o,
  output node_t                                   link_node_o,
  input  logic                                    link_ready_i,

  output logic [NumPipes-1:0]                     head_valid_o,
  output logic [NumPipes-1:0][PipeQueueWidth-1:0] head_index_o,
  input  logic [NumPipes-1:0]                     head_ready_i,

  output logic                                    tail_valid_o,
  output queue_t                                  tail_queue_o,
  output logic                                    tail_lane_o,
  input  logic                                    tail_ready_i,

  output logic [31:0]                             passes_o
);

  // Walkers: link memory, head state of each pipe, tail state and epoch
  localparam int unsigned Walkers  = NumPipes + 2;
  localparam int unsigned WalkLink = 0;
  localparam int unsigned WalkHead = 1;
  localparam int unsigned WalkTail = NumPipes + 1;
  localparam int unsigned HeadRows = NumQueues / NumPipes;

  typedef logic [PipeQueueWidth-1:0] head_row_t;
  typedef logic [QueueWidth:0]       tail_step_t;

  // ---------------------------------------------------------------------------
  // Position of each walker
  // ---------------------------------------------------------------------------
  node_t                      link_node_q;
  head_row_t [NumPipes-1:0]   head_row_q;
  tail_step_t                 tail_step_q;
  logic      [Walkers-1:0]    take;
  logic      [Walkers-1:0]    last;

  always_comb begin
    take[WalkLink] = link_valid_o && link_ready_i;
    last[WalkLink] = (link_node_q == '1);
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      take[WalkHead + pipe] = head_valid_o[pipe] && head_ready_i[pipe];
      last[WalkHead + pipe] = (head_row_q[pipe] == head_row_t'(HeadRows - 1));
    end
    take[WalkTail] = tail_valid_o && tail_ready_i;
    last[WalkTail] = (tail_step_q == '1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_node_q <= '0;
      head_row_q  <= '0;
      tail_step_q <= '0;
    end else begin
      if (take[WalkLink]) begin
        link_node_q <= link_node_q + node_t'(1);
      end
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (take[WalkHead + pipe]) begin
          head_row_q[pipe] <= last[WalkHead + pipe] ? '0 : head_row_q[pipe] + head_row_t'(1);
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
  logic [Walkers-1:0]       valid_q;
  logic [Walkers-1:0]       done_q;
  logic [Walkers-1:0][15:0] wait_q;
  logic                     back_to_back;
  logic                     round_end;
  logic [31:0]              passes_q;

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
  assign link_valid_o = valid_q[WalkLink];
  assign link_node_o  = link_node_q;
  assign tail_valid_o = valid_q[WalkTail];
  assign tail_queue_o = queue_t'(tail_step_q >> 1);
  assign tail_lane_o  = tail_step_q[0];
  assign passes_o     = passes_q;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      head_valid_o[pipe] = valid_q[WalkHead + pipe];
      head_index_o[pipe] = head_row_q[pipe];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(scrub_link_hold, (link_valid_o && !link_ready_i) |=>
                               (link_valid_o && $stable(link_node_o)))
  `CTM_ASSERT(scrub_tail_hold, (tail_valid_o && !tail_ready_i) |=>
                               (tail_valid_o && $stable(tail_queue_o) && $stable(tail_lane_o)))
  `CTM_ASSERT(scrub_head_hold0, (head_valid_o[0] && !head_ready_i[0]) |=>
                                (head_valid_o[0] && $stable(head_index_o[0])))
  `CTM_ASSERT(scrub_head_hold1, (head_valid_o[1] && !head_ready_i[1]) |=>
                                (head_valid_o[1] && $stable(head_index_o[1])))
  `CTM_ASSERT(scrub_done_idle, (done_q & valid_q) == '0)
  `CTM_COVER(scrub_round, round_end)

endmodule
