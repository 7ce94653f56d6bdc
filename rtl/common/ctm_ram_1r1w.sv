// =============================================================================
// ctm_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module ctm_ram_1r1w #(
  parameter int unsigned Depth = 512,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [Width-1:0]     wr_data_i,
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [Width-1:0]     rd_data_o
);

  // Read data appears one clock after rd_en_i and holds until the next read.
  // A read of the address being written in the same clock returns the old word.
  // The array keeps its name at this level for testbench fault injection.
  logic [Width-1:0] mem_q [Depth];

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Arrays above MacroMinBits are tiled from the platform's register files
  // when CTM_RAM_MACROS is defined. The tile kind of least total area is
  // chosen, from the platform's figures in units of 0.01 um2.
  localparam int unsigned MacroMinBits = 4096;
  localparam int unsigned MacroKinds   = 3;

  typedef int unsigned macro_table_t[MacroKinds];

  localparam macro_table_t MacroDepth = '{32, 64, 128};
  localparam macro_table_t MacroWidth = '{46, 64, 64};
  localparam macro_table_t MacroArea  = '{8241, 22932, 27519};

  function automatic int unsigned macro_pick();
    int unsigned best      = 0;
    int unsigned best_area = '1;
    for (int unsigned kind = 0; kind < MacroKinds; kind++) begin
      int unsigned tiles;
      tiles = ((Depth + MacroDepth[kind] - 1) / MacroDepth[kind]) *
              ((Width + MacroWidth[kind] - 1) / MacroWidth[kind]);
      if (tiles * MacroArea[kind] < best_area) begin
        best      = kind;
        best_area = tiles * MacroArea[kind];
      end
    end
    return best;
  endfunction

`ifdef CTM_RAM_MACROS
  localparam bit MacrosOn = 1'b1;
`else
  localparam bit MacrosOn = 1'b0;
`endif
  localparam bit UseMacro = MacrosOn && ((Depth * Width) > MacroMinBits);

  if (UseMacro) begin : g_macro
    // -------------------------------------------------------------------------
    // Tiled register files
    // -------------------------------------------------------------------------
    localparam int unsigned Kind          = macro_pick();
    localparam int unsigned TileDepth     = MacroDepth[Kind];
    localparam int unsigned TileWidth     = MacroWidth[Kind];
    localparam int unsigned Rows          = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns       = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned RowWidth      = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideWidth     = Columns * TileWidth;

    typedef logic [TileAddrWidth-1:0] tile_addr_t;
    typedef logic [RowWidth-1:0]      row_t;
    typedef logic [WideWidth-1:0]     wide_t;

    tile_addr_t         wr_tile_addr;
    tile_addr_t         rd_tile_addr;
    row_t               wr_row;
    row_t               rd_row;
    row_t               rd_row_q;
    wide_t              wr_wide;
    wide_t [Rows-1:0]   rd_wide;

    assign wr_tile_addr = tile_addr_t'(wr_addr_i);
    assign rd_tile_addr = tile_addr_t'(rd_addr_i);
    assign wr_row       = (Rows > 1) ? row_t'(wr_addr_i >> TileAddrWidth) : '0;
    assign rd_row       = (Rows > 1) ? row_t'(rd_addr_i >> TileAddrWidth) : '0;
    assign wr_wide      = wide_t'(wr_data_i);

    // Row of the last read, so the output holds with the tile outputs
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data_o = rd_wide[rd_row_q][Width-1:0];

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic wr_sel;
      logic rd_sel;

      assign wr_sel = wr_en_i && (wr_row == row_t'(row));
      assign rd_sel = rd_en_i && (rd_row == row_t'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [TileWidth-1:0] tile_wr_data;
        logic [TileWidth-1:0] tile_rd_data;

        assign tile_wr_data = wr_wide[column*TileWidth+:TileWidth];
        assign rd_wide[row][column*TileWidth+:TileWidth] = tile_rd_data;

        if (Kind == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk      (clk_i),
            .wclk      (clk_i),
            .rdata_out (tile_rd_data),
            .wen_in    (wr_sel),
            .ren_in    (rd_sel),
            .raddr_in  (rd_tile_addr),
            .waddr_in  (wr_tile_addr),
            .wdata_in  (tile_wr_data),
            .wmask_in  ('1)
          );
        end else if (Kind == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk      (clk_i),
            .wclk      (clk_i),
            .rdata_out (tile_rd_data),
            .wen_in    (wr_sel),
            .ren_in    (rd_sel),
            .raddr_in  (rd_tile_addr),
            .waddr_in  (wr_tile_addr),
            .wdata_in  (tile_wr_data),
            .wmask_in  ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk      (clk_i),
            .wclk      (clk_i),
            .rdata_out (tile_rd_data),
            .wen_in    (wr_sel),
            .ren_in    (rd_sel),
            .raddr_in  (rd_tile_addr),
            .waddr_in  (wr_tile_addr),
            .wdata_in  (tile_wr_data),
            .wmask_in  ('1)
          );
        end
      end
    end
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
