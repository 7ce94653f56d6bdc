// =============================================================================
// ctm_sch_err.sv : error events of one pipe, one out per clock
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_err
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
#(
  parameter int unsigned Sources = 6
) (
  input logic clk_i,
  input logic rst_ni,

  input logic     [Sources-1:0] valid_i,
  input err_evt_t [Sources-1:0] evt_i,

  output logic     err_valid_o,
  output err_evt_t err_o
);

  // ---------------------------------------------------------------------------
  // One waiting event per source
  // ---------------------------------------------------------------------------
  // Events are rare, so each source holds one and the lowest source goes out
  // first. An event that meets a full slot that is not leaving is counted lost.
  logic     [Sources-1:0] wait_q;
  err_evt_t [Sources-1:0] wait_evt_q;
  logic     [Sources-1:0] pick;
  logic     [       15:0] lost_q;
  logic                   lost;

  always_comb begin
    pick = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      if (wait_q[source] && (pick == '0)) begin
        pick[source] = 1'b1;
      end
    end
    lost = |(valid_i & wait_q & ~pick);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= '0;
      lost_q      <= '0;
      err_valid_o <= 1'b0;
    end else begin
      wait_q      <= (wait_q & ~pick) | valid_i;
      err_valid_o <= |pick;
      if (lost && (lost_q != '1)) begin
        lost_q <= lost_q + 16'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < Sources; source++) begin
      if (valid_i[source] && (!wait_q[source] || pick[source])) begin
        wait_evt_q[source] <= evt_i[source];
      end
      if (pick[source]) begin
        err_o <= wait_evt_q[source];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(err_pick_one, $onehot0(pick))
  `CTM_COVER(err_lost, lost_q != '0)
  `CTM_ASSERT_KNOWN(err_valid_known, err_valid_o)

endmodule
