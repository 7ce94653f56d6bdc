// =============================================================================
// ctm_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

module ctm_ram_1rw #(
  parameter int unsigned Depth = 512,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 en_i,
  input  logic                 wr_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wr_data_i,
  output logic [Width-1:0]     rd_data_o
);

  // Read data appears one clock after a read and holds through writes.
  // The array keeps its name at this level for testbench fault injection.
  logic [Width-1:0] mem_q [Depth];

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Arrays above MacroMinBits are tiled from the platform's single-port RAMs
  // when CTM_RAM_MACROS is defined. The tile kind of least total area is
  // chosen, from the platform's figures in units of 0.01 um2.
  localparam int unsigned MacroMinBits = 4096;
  localparam int unsigned MacroKinds   = 5;

  typedef int unsigned macro_table_t[MacroKinds];

  localparam macro_table_t MacroDepth = '{64, 256, 128, 2048, 256};
  localparam macro_table_t MacroWidth = '{28, 32, 64, 39, 256};
  localparam macro_table_t MacroArea  = '{7525, 34399, 34399, 335386, 275188};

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
    // Tiled single-port RAMs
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

    tile_addr_t         tile_addr;
    row_t               row_sel;
    row_t               rd_row_q;
    wide_t              wr_wide;
    wide_t [Rows-1:0]   rd_wide;

    assign tile_addr = tile_addr_t'(addr_i);
    assign row_sel   = (Rows > 1) ? row_t'(addr_i >> TileAddrWidth) : '0;
    assign wr_wide   = wide_t'(wr_data_i);

    // Row of the last read, so the output holds with the tile outputs
    always_ff @(posedge clk_i) begin
      if (en_i && !wr_i) begin
        rd_row_q <= row_sel;
      end
    end

    assign rd_data_o = rd_wide[rd_row_q][Width-1:0];

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic ce;

      assign ce = en_i && (row_sel == row_t'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [TileWidth-1:0] tile_wr_data;
        logic [TileWidth-1:0] tile_rd_data;

        assign tile_wr_data = wr_wide[column*TileWidth+:TileWidth];
        assign rd_wide[row][column*TileWidth+:TileWidth] = tile_rd_data;

        if (Kind == 0) begin : g_64x28
          fakeram7_64x28 u_macro (
            .clk     (clk_i),
            .ce_in   (ce),
            .we_in   (wr_i),
            .addr_in (tile_addr),
            .wd_in   (tile_wr_data),
            .rd_out  (tile_rd_data)
          );
        end else if (Kind == 1) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk     (clk_i),
            .ce_in   (ce),
            .we_in   (wr_i),
            .addr_in (tile_addr),
            .wd_in   (tile_wr_data),
            .rd_out  (tile_rd_data)
          );
        end else if (Kind == 2) begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk     (clk_i),
            .ce_in   (ce),
            .we_in   (wr_i),
            .addr_in (tile_addr),
            .wd_in   (tile_wr_data),
            .rd_out  (tile_rd_data)
          );
        end else if (Kind == 3) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk     (clk_i),
            .ce_in   (ce),
            .we_in   (wr_i),
            .addr_in (tile_addr),
            .wd_in   (tile_wr_data),
            .rd_out  (tile_rd_data)
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk     (clk_i),
            .ce_in   (ce),
            .we_in   (wr_i),
            .addr_in (tile_addr),
            .wd_in   (tile_wr_data),
            .rd_out  (tile_rd_data)
          );
        end
      end
    end
  end else begin : g_flops
    // -------------------------------------------------------------------------
    // Inferred array
    // -------------------------------------------------------------------------
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (wr_i) begin
          mem_q[addr_i] <= wr_data_i;
        end else begin
          rd_data_o <= mem_q[addr_i];
        end
      end
    end
  end

endmodule
