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

  output logic      err_valid_o,
  output err_evt_t  err_o,
  output evt_lost_t err_lost_o
);

  localparam int unsigned Depth = 4;

  logic [$clog2(Sources + 1)-1:0] lost;

  ctm_evt_queue #(
    .Pushes(Sources),
    .Depth (Depth)
  ) u_evt_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(valid_i),
    .push_evt_i  (evt_i),
    .pop_valid_o (err_valid_o),
    .pop_evt_o   (err_o),
    .pop_ready_i (1'b1),
    .lost_o      (lost)
  );

  assign err_lost_o = evt_lost_t'(lost);

  `CTM_COVER(err_lost, lost != '0)

endmodule
