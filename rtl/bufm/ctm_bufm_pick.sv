// =============================================================================
// ctm_bufm_pick.sv : two most-free eligible channels
// =============================================================================

`include "ctm_assert.svh"

module ctm_bufm_pick
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  chan_count_t [NumChannels-1:0] count_i,
  input  logic        [NumChannels-1:0] eligible_i,
  output logic                          first_valid_o,
  output chan_t                         first_o,
  output logic                          second_valid_o,
  output chan_t                         second_o
);

  // ---------------------------------------------------------------------------
  // Ranking from the previous clock's counts
  // ---------------------------------------------------------------------------
  // ahead_q[c][d] is set when channel d ranks prior channel c: more free
  // nodes, or as many and a lower number. The order is total, so the first
  // eligible channel is the one with no eligible channel ahead of it.
  logic [NumChannels-1:0][NumChannels-1:0] ahead_d;
  logic [NumChannels-1:0][NumChannels-1:0] ahead_q;

  always_comb begin
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      for (int unsigned other = 0; other < NumChannels; other++) begin
        if (other == chan) begin
          ahead_d[chan][other] = 1'b0;
        end else if (other < chan) begin
          ahead_d[chan][other] = (count_i[other] >= count_i[chan]);
        end else begin
          ahead_d[chan][other] = (count_i[other] > count_i[chan]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned chan = 0; chan < NumChannels; chan++) begin
        for (int unsigned other = 0; other < NumChannels; other++) begin
          ahead_q[chan][other] <= (other < chan);
        end
      end
    end else begin
      ahead_q <= ahead_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  logic [NumChannels-1:0] is_first;
  logic [NumChannels-1:0] is_second;

  always_comb begin
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      logic [NumChannels-1:0] prior;
      prior = ahead_q[chan] & eligible_i;
      is_first[chan] = eligible_i[chan] && (prior == '0);
      is_second[chan] = eligible_i[chan] && (prior != '0) &&
                        ((prior & (prior - NumChannels'(1))) == '0);
    end
  end

  always_comb begin
    first_o  = '0;
    second_o = '0;
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      first_o |= is_first[chan] ? chan_t'(chan) : '0;
      second_o |= is_second[chan] ? chan_t'(chan) : '0;
    end
  end

  assign first_valid_o  = |is_first;
  assign second_valid_o = |is_second;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(pick_first_onehot, $onehot0(is_first))
  `CTM_ASSERT(pick_second_onehot, $onehot0(is_second))
  `CTM_ASSERT(pick_distinct, second_valid_o |-> (first_valid_o && first_o != second_o))
  `CTM_ASSERT(pick_some_when_eligible, (eligible_i != '0) |-> first_valid_o)

endmodule
