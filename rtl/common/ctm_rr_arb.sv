// =============================================================================
// ctm_rr_arb.sv : round-robin arbiter, one grant per clock
// =============================================================================

`include "ctm_assert.svh"

module ctm_rr_arb #(
  parameter  int unsigned NumReq   = 4,
  localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [  NumReq-1:0] req_i,
  input  logic                advance_i,
  output logic [  NumReq-1:0] grant_o,
  output logic [IdxWidth-1:0] grant_idx_o,
  output logic                grant_valid_o
);

  // Priority starts just above the last granted requester and only moves
  // when the grant is taken.
  logic [IdxWidth-1:0] last_q;

  always_comb begin
    grant_o       = '0;
    grant_idx_o   = '0;
    grant_valid_o = 1'b0;
    for (int unsigned offset = 1; offset <= NumReq; offset++) begin
      int unsigned candidate;
      // One subtraction wraps the sum, because last_q stays below NumReq
      candidate = int'(last_q) + offset;
      if (candidate >= NumReq) begin
        candidate = candidate - NumReq;
      end
      if (!grant_valid_o && req_i[candidate]) begin
        grant_valid_o      = 1'b1;
        grant_idx_o        = IdxWidth'(candidate);
        grant_o[candidate] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IdxWidth'(NumReq - 1);
    end else if (advance_i && grant_valid_o) begin
      last_q <= grant_idx_o;
    end
  end

  `CTM_ASSERT(rr_onehot, $onehot0(grant_o))
  `CTM_ASSERT(rr_grant_requested, (grant_o & ~req_i) == '0)
  `CTM_ASSERT(rr_last_in_range, 32'(last_q) < NumReq)

endmodule
