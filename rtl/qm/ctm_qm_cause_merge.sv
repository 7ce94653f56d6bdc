// =============================================================================
// ctm_qm_cause_merge.sv : quarantine causes merged onto one stream
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_cause_merge
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
#(
  parameter int unsigned NumSources = 4,
  parameter int unsigned Depth      = 2
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic      [NumSources-1:0] valid_i,
  input  qm_cause_t [NumSources-1:0] cause_i,
  output logic                       valid_o,
  output qm_cause_t                  cause_o,
  input  logic                       ready_i,
  output logic                       lost_o
);

  localparam int unsigned IdxWidth = (NumSources > 1) ? $clog2(NumSources) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic      [NumSources-1:0] full;
  logic      [NumSources-1:0] empty;
  logic      [NumSources-1:0] push;
  logic      [NumSources-1:0] pop;
  logic      [NumSources-1:0] lost;
  qm_cause_t [NumSources-1:0] head;
  logic      [NumSources-1:0] grant;
  logic      [  IdxWidth-1:0] grant_idx;
  logic                       grant_valid;

  // Source queues
  for (genvar source = 0; source < NumSources; source++) begin : g_source
    // verilator lint_off UNUSEDSIGNAL
    logic [CountWidth-1:0] count;
    // verilator lint_on UNUSEDSIGNAL

    assign pop[source]  = grant[source] && ready_i;
    assign push[source] = valid_i[source] && (!full[source] || pop[source]);
    assign lost[source] = valid_i[source] && !push[source];

    ctm_fifo #(
      .Depth(Depth),
      .Width($bits(qm_cause_t))
    ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push[source]),
      .push_data_i(cause_i[source]),
      .full_o     (full[source]),
      .pop_i      (pop[source]),
      .pop_data_o (head[source]),
      .empty_o    (empty[source]),
      .count_o    (count)
    );
  end

  // One cause per clock
  ctm_rr_arb #(
    .NumReq(NumSources)
  ) u_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (~empty),
    .advance_i    (ready_i),
    .grant_o      (grant),
    .grant_idx_o  (grant_idx),
    .grant_valid_o(grant_valid)
  );

  assign valid_o = grant_valid;
  assign cause_o = head[grant_idx];
  assign lost_o  = |lost;

  `CTM_ASSERT(cause_merge_hold, (valid_o && !ready_i) |=> valid_o)
  `CTM_COVER(cause_merge_lost, lost_o)

endmodule
