// =============================================================================
// ctm_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module ctm_ram_1r1w
  import ctm_ram_macro_pkg::*;
#(
  parameter  int unsigned Depth     = 512,
  parameter  int unsigned Width     = 64,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [    Width-1:0] wr_data_i,
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [    Width-1:0] rd_data_o
);

  // Read data appears one clock after rd_en_i and holds until the next read.
  // A read of the address being written in the same clock returns the old word.
  // The array keeps its name at this level for testbench fault injection.
  logic [Width-1:0] mem_q[Depth];

  // Arrays above MacroMinBits are tiled from the platform's register files
  // when CTM_RAM_MACROS is defined, with the tile kind of least total area
  localparam bit UseMacro = macro_use(Depth, Width);

  if (UseMacro) begin : g_macro
    ctm_ram_tiles #(
      .Family(FamilyRegfile),
      .Depth (Depth),
      .Width (Width)
    ) u_tiles (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_data_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_data_o)
    );
  end else begin : g_flops
    // -------------------------------------------------------------------------
    // Inferred array
    // -------------------------------------------------------------------------
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end

endmodule
