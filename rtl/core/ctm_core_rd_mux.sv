// =============================================================================
// ctm_core_rd_mux.sv : read channels shared by the two pipes
// =============================================================================

`include "ctm_assert.svh"

module ctm_core_rd_mux
  import ctm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Read ports of the pipes
  input  logic   [NumPipes-1:0][NumChannels-1:0] pipe_ar_valid_i,
  input  axi_a_t [NumPipes-1:0][NumChannels-1:0] pipe_ar_i,
  output logic   [NumPipes-1:0][NumChannels-1:0] pipe_ar_ready_o,
  output logic   [NumPipes-1:0][NumChannels-1:0] pipe_r_valid_o,
  input  logic   [NumPipes-1:0][NumChannels-1:0] pipe_r_ready_i,

  // Memory channels
  output logic   [NumChannels-1:0] ar_valid_o,
  output axi_a_t [NumChannels-1:0] ar_o,
  input  logic   [NumChannels-1:0] ar_ready_i,
  input  logic   [NumChannels-1:0] r_valid_i,
  input  pipe_t  [NumChannels-1:0] r_pipe_i,
  output logic   [NumChannels-1:0] r_ready_o
);

  // Read address arbitration and read data return by the pipe bit of the ID
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_rd_chan
    logic  [NumPipes-1:0] ar_grant;
    logic                 ar_grant_idx;
    logic                 ar_grant_valid;
    logic                 ar_hold_q;
    logic                 ar_hold_idx_q;
    logic                 ar_idx;
    pipe_t                r_pipe;

    ctm_rr_arb #(
      .NumReq(NumPipes)
    ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        ({pipe_ar_valid_i[1][chan], pipe_ar_valid_i[0][chan]}),
      .advance_i    (ar_ready_i[chan] && (ar_idx == ar_grant_idx)),
      .grant_o      (ar_grant),
      .grant_idx_o  (ar_grant_idx),
      .grant_valid_o(ar_grant_valid)
    );

    // A presented AR keeps the port until it is taken, so a request of the
    // other pipe that gains priority meanwhile cannot change the payload
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ar_hold_q     <= 1'b0;
        ar_hold_idx_q <= 1'b0;
      end else begin
        ar_hold_q     <= ar_valid_o[chan] && !ar_ready_i[chan];
        ar_hold_idx_q <= ar_idx;
      end
    end

    assign ar_idx                   = ar_hold_q ? ar_hold_idx_q : ar_grant_idx;
    assign ar_valid_o[chan]         = ar_hold_q || ar_grant_valid;
    assign ar_o[chan]               = pipe_ar_i[ar_idx][chan];
    assign pipe_ar_ready_o[0][chan] = ar_valid_o[chan] && (ar_idx == 1'b0) && ar_ready_i[chan];
    assign pipe_ar_ready_o[1][chan] = ar_valid_o[chan] && (ar_idx == 1'b1) && ar_ready_i[chan];

    `CTM_ASSERT(core_ar_stable,
                ar_valid_o[chan] && !ar_ready_i[chan] |=> ar_valid_o[chan] && $stable(ar_o[chan]))
    `CTM_ASSERT(core_ar_held_valid, ar_hold_q |-> pipe_ar_valid_i[ar_hold_idx_q][chan])
    `CTM_ASSERT(core_ar_grant_index, ar_grant_valid |-> ar_grant[ar_grant_idx])

    assign r_pipe                  = r_pipe_i[chan];
    assign pipe_r_valid_o[0][chan] = r_valid_i[chan] && (r_pipe == 1'b0);
    assign pipe_r_valid_o[1][chan] = r_valid_i[chan] && (r_pipe == 1'b1);
    assign r_ready_o[chan]         = pipe_r_ready_i[r_pipe][chan];
  end

endmodule
