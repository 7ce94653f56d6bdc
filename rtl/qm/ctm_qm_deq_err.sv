// =============================================================================
// ctm_qm_deq_err.sv : dequeue error events, one slot per source
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_deq_err
  import ctm_pkg::*;
#(
  parameter int unsigned Sources = 4
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic     [Sources-1:0] new_valid_i,
  input  err_evt_t [Sources-1:0] new_evt_i,
  output logic                  err_valid_o,
  output err_evt_t              err_o,
  output logic                  lost_o
);

  localparam int unsigned IdxWidth = (Sources > 1) ? $clog2(Sources) : 1;

  logic [Sources-1:0]  pend_q;
  err_evt_t            pend_evt_q [Sources];
  logic [Sources-1:0]  grant;
  logic [IdxWidth-1:0] grant_idx;
  logic                grant_valid;
  logic [Sources-1:0]  drop;

  ctm_rr_arb #(
    .NumReq (Sources)
  ) u_arb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (pend_q),
    .advance_i     (1'b1),
    .grant_o       (grant),
    .grant_idx_o   (grant_idx),
    .grant_valid_o (grant_valid)
  );

  // An event that finds its source's slot still full is dropped and counted;
  // sources report at most one event per op or response, so this needs
  // several faults within a few clocks.
  always_comb begin
    for (int unsigned src = 0; src < Sources; src++) begin
      drop[src] = new_valid_i[src] && pend_q[src] && !grant[src];
    end
  end

  assign lost_o = (drop != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q      <= '0;
      err_valid_o <= 1'b0;
    end else begin
      for (int unsigned src = 0; src < Sources; src++) begin
        if (new_valid_i[src] && (!pend_q[src] || grant[src])) begin
          pend_q[src] <= 1'b1;
        end else if (grant[src]) begin
          pend_q[src] <= 1'b0;
        end
      end
      err_valid_o <= grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned src = 0; src < Sources; src++) begin
      if (new_valid_i[src] && (!pend_q[src] || grant[src])) begin
        pend_evt_q[src] <= new_evt_i[src];
      end
    end
    err_o <= pend_evt_q[grant_idx];
  end

  `CTM_ASSERT_KNOWN(deq_err_valid_known, err_valid_o)
  `CTM_COVER(deq_err_lost, lost_o)

endmodule
