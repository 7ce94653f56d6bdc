// =============================================================================
// ctm_sram_err.sv : bank group error events onto one log source
// =============================================================================

`include "ctm_assert.svh"

module ctm_sram_err
  import ctm_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic      [NumChannels-1:0] chan_valid_i,
  input  err_evt_t  [NumChannels-1:0] chan_evt_i,
  output logic      [NumChannels-1:0] chan_take_o,
  input  logic      [NumChannels-1:0] chan_lost_i,
  output logic                        err_valid_o,
  output err_evt_t                    err_o,
  output evt_lost_t                   err_lost_o
);

  // ---------------------------------------------------------------------------
  // Lowest waiting channel first
  // ---------------------------------------------------------------------------
  logic  [NumChannels-1:0] take;
  chan_t                   pick;

  always_comb begin
    take = '0;
    pick = '0;
    for (int chan = NumChannels - 1; chan >= 0; chan--) begin
      if (chan_valid_i[chan]) begin
        take       = '0;
        take[chan] = 1'b1;
        pick       = chan_t'(chan);
      end
    end
  end

  assign chan_take_o = take;

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  logic     valid_q;
  err_evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= (take != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take != '0) begin
      evt_q <= chan_evt_i[pick];
    end
  end

  assign err_valid_o = valid_q;
  assign err_o       = evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_lost_o <= '0;
    end else begin
      err_lost_o <= evt_lost_t'($countones(chan_lost_i));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(sram_err_one_take, $onehot0(take))
  `CTM_ASSERT(sram_err_take_waiting, (take & ~chan_valid_i) == '0)
  `CTM_ASSERT_KNOWN(sram_err_valid_known, err_valid_o)

endmodule
