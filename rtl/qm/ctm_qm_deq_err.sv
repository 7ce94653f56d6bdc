// =============================================================================
// ctm_qm_deq_err.sv : dequeue error events of one pipe
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_deq_err
  import ctm_pkg::*;
#(
  parameter int unsigned Sources = 4
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic      [Sources-1:0] new_valid_i,
  input  err_evt_t  [Sources-1:0] new_evt_i,
  output logic                    err_valid_o,
  output err_evt_t                err_o,
  output evt_lost_t               lost_o
);

  localparam int unsigned Depth = 4;

  logic [$clog2(Sources + 1)-1:0] lost;

  // Sources report at most one event per op or response, so a loss needs
  // several faults within a few clocks
  ctm_evt_queue #(
    .Pushes(Sources),
    .Depth (Depth)
  ) u_evt_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(new_valid_i),
    .push_evt_i  (new_evt_i),
    .pop_valid_o (err_valid_o),
    .pop_evt_o   (err_o),
    .pop_ready_i (1'b1),
    .lost_o      (lost)
  );

  assign lost_o = evt_lost_t'(lost);

  `CTM_COVER(deq_err_lost, lost != '0)

endmodule
