// =============================================================================
// ctm_egr_poison.sv : one copy of the slot poison bits
// =============================================================================

`include "ctm_assert.svh"

module ctm_egr_poison
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input poison_wr_t [PoisonWrLanes-1:0] wr_i,

  input  logic         rd_en_i,
  input  node_t        rd_node_i,
  output poison_code_t rd_code_o
);

  // ---------------------------------------------------------------------------
  // Banks, one per channel
  // ---------------------------------------------------------------------------
  poison_code_t [NumChannels-1:0] bank_rd;
  chan_t                          rd_chan_q;

  logic [NumChannels-1:0][PoisonWrLanes-1:0] lane_hit;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_bank
    logic         wr_en;
    node_index_t  wr_index;
    poison_code_t wr_code;

    always_comb begin
      wr_en    = 1'b0;
      wr_index = '0;
      wr_code  = '0;
      for (int unsigned lane = 0; lane < PoisonWrLanes; lane++) begin
        lane_hit[chan][lane] = wr_i[lane].valid && (node_chan(wr_i[lane].node) == chan_t'(chan));
        if (lane_hit[chan][lane]) begin
          wr_en    = 1'b1;
          wr_index = node_index(wr_i[lane].node);
          wr_code  = wr_i[lane].code;
        end
      end
    end

    ctm_ram_1r1w #(
      .Depth(NodesPerChan),
      .Width(PoisonCodeWidth)
    ) u_bits (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_index),
      .wr_data_i(wr_code),
      .rd_en_i  (rd_en_i && (node_chan(rd_node_i) == chan_t'(chan))),
      .rd_addr_i(node_index(rd_node_i)),
      .rd_data_o(bank_rd[chan])
    );

    `CTM_ASSERT(poison_one_write_per_bank, $onehot0(lane_hit[chan]))
  end

  // The bank's read data holds until its next read, so the channel is kept
  // with it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_chan_q <= '0;
    end else if (rd_en_i) begin
      rd_chan_q <= node_chan(rd_node_i);
    end
  end

  assign rd_code_o = bank_rd[rd_chan_q];

  `CTM_ASSERT_KNOWN(poison_rd_en_known, rd_en_i)

endmodule
