// =============================================================================
// ctm_sch_inflight.sv : issued dequeue operations awaiting response
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_inflight
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic          push_i,
  input sch_inflight_t push_entry_i,

  input  logic                pop_i,
  output logic                head_valid_o,
  output sch_inflight_t       head_o,
  output logic                head_recheck_o,
  output sch_inflight_count_t count_o,

  input  logic            lookup_i,
  input  sch_pipe_queue_t lookup_queue_i,
  output logic            lookup_hit_o
);

  typedef logic [InflightWidth-1:0] ptr_t;

  sch_inflight_t entry_q[InflightDepth];
  logic [InflightDepth-1:0] valid_d, valid_q;
  logic [InflightDepth-1:0] recheck_d, recheck_q;
  logic                [InflightDepth-1:0] match;
  ptr_t                                    wr_ptr_q;
  ptr_t                                    rd_ptr_q;
  sch_inflight_count_t                     count_q;

  // ---------------------------------------------------------------------------
  // Queue lookup
  // ---------------------------------------------------------------------------
  // A backlog event that meets its queue's operation marks the entry, so the
  // response can keep the queue active even when it reports empty.
  always_comb begin
    for (int unsigned entry = 0; entry < InflightDepth; entry++) begin
      match[entry] = lookup_i && valid_q[entry] && (entry_q[entry].queue == lookup_queue_i);
    end
  end

  assign lookup_hit_o = |match;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  always_comb begin
    valid_d   = valid_q;
    recheck_d = recheck_q | match;
    if (pop_i) begin
      valid_d[rd_ptr_q] = 1'b0;
    end
    if (push_i) begin
      valid_d[wr_ptr_q]   = 1'b1;
      recheck_d[wr_ptr_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      recheck_q <= '0;
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      count_q   <= '0;
    end else begin
      valid_q   <= valid_d;
      recheck_q <= recheck_d;
      wr_ptr_q  <= wr_ptr_q + ptr_t'(push_i);
      rd_ptr_q  <= rd_ptr_q + ptr_t'(pop_i);
      count_q   <= count_q + sch_inflight_count_t'(push_i) - sch_inflight_count_t'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[wr_ptr_q] <= push_entry_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign head_valid_o   = valid_q[rd_ptr_q];
  assign head_o         = entry_q[rd_ptr_q];
  assign head_recheck_o = recheck_q[rd_ptr_q] || match[rd_ptr_q];
  assign count_o        = count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic push_duplicate;

  always_comb begin
    push_duplicate = 1'b0;
    for (int unsigned entry = 0; entry < InflightDepth; entry++) begin
      if (valid_q[entry] && !(pop_i && (ptr_t'(entry) == rd_ptr_q)) &&
          (entry_q[entry].queue == push_entry_i.queue)) begin
        push_duplicate = 1'b1;
      end
    end
  end

  `CTM_ASSERT(inflight_one_op_per_queue, push_i |-> !push_duplicate)
  `CTM_ASSERT(inflight_no_overflow,
              push_i |-> (!valid_q[wr_ptr_q] || pop_i && (wr_ptr_q == rd_ptr_q)))
  `CTM_ASSERT(inflight_no_underflow, pop_i |-> head_valid_o)
  `CTM_ASSERT(inflight_count_match, count_q == sch_inflight_count_t'($countones(valid_q)))
  `CTM_ASSERT(inflight_single_match, $onehot0(match))

endmodule
