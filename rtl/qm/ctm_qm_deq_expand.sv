// =============================================================================
// ctm_qm_deq_expand.sv : node layout and packet charges
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_deq_expand
  import ctm_pkg::*;
  import ctm_qm_deq_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        valid_i,
  input  logic        load_i,
  input  node_t       node_i,
  input  slot_pos_t   base_i,
  input  head_entry_t entry_i,
  input  logic        advance_i,
  output node_ctx_t   ctx_o
);

  // ---------------------------------------------------------------------------
  // Stage 1: layout and bytes per cell
  // ---------------------------------------------------------------------------
  logic         [           RecipWidth-1:0] recip;
  logic         [RecipWidth+RatioWidth-1:0] ratio_product;
  logic         [            RatioFrac-1:0] ratio_unused;
  ratio_t                                   ratio;
  node_t                                    node_q;
  slot_pos_t                                base_q;
  head_entry_t                              entry_q;
  node_layout_t                             layout_q;
  ratio_t                                   ratio_q;

  ctm_qm_charge_table u_table (
    .cells_i(entry_i.body.cum_cells[5:0]),
    .recip_o(recip)
  );

  // Bytes per cell in 8.8 fixed point; fewer than 256 bytes per cell always
  assign ratio_product = RatioWidth'(entry_i.body.cum_bytes) * recip;
  assign ratio_unused = ratio_product[RatioFrac-1:0];
  assign ratio = (ratio_product[RecipWidth+RatioWidth-1 -: RecipWidth - RatioFrac] != '0) ?
                 '1 : ratio_product[RecipWidth-RatioFrac +: RatioWidth];

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      node_q <= node_i;
      base_q <= base_i;
      entry_q <= entry_i;
      layout_q <= node_layout(
          entry_i.body.ami,
          entry_i.body.fill,
          entry_i.body.cum_cells,
          entry_i.body.last_beats,
          base_i
      );
      ratio_q <= ratio;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: charge per possible packet start
  // ---------------------------------------------------------------------------
  charge_t [SlotsPerNode-1:0] charge;

  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerNode; slot++) begin
      logic [CellWidth+RatioWidth-1:0] product;
      product      = CellWidth'(layout_q.cells[slot]) * ratio_q +
                     (CellWidth + RatioWidth)'(1 << (RatioFrac - 1));
      charge[slot] = charge_t'(product >> RatioFrac);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      ctx_o.node   <= node_q;
      ctx_o.base   <= base_q;
      ctx_o.entry  <= entry_q;
      ctx_o.layout <= layout_q;
      ctx_o.charge <= charge;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // A node holds at most seven single-buffer packets and one jumbo packet
  `CTM_ASSERT(expand_cells_in_table,
              (valid_i && load_i) |-> (entry_i.body.cum_cells < CumCellsWidth'(TableCells)))

endmodule
