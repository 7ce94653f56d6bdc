// =============================================================================
// ctm_ram_tiles.sv : RAM array tiled from platform macros
// =============================================================================

`include "ctm_assert.svh"

module ctm_ram_tiles
  import ctm_ram_macro_pkg::*;
#(
  parameter  macro_family_e Family    = FamilyRegfile,
  parameter  int unsigned   Depth     = 512,
  parameter  int unsigned   Width     = 64,
  localparam int unsigned   AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [    Width-1:0] wr_data_i,
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [    Width-1:0] rd_data_o
);

  // ---------------------------------------------------------------------------
  // Tile geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned Kind = macro_pick(Family, Depth, Width);
  localparam macro_t Tile = macro_info(Family, Kind);
  localparam int unsigned TileDepth = Tile.depth;
  localparam int unsigned TileWidth = Tile.width;
  localparam int unsigned Rows = tile_count(Depth, TileDepth);
  localparam int unsigned Columns = tile_count(Width, TileWidth);
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned WideWidth = Columns * TileWidth;

  typedef logic [TileAddrWidth-1:0] tile_addr_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [WideWidth-1:0] wide_t;

  tile_addr_t            wr_tile_addr;
  tile_addr_t            rd_tile_addr;
  row_t                  wr_row;
  row_t                  rd_row;
  row_t                  rd_row_q;
  wide_t                 wr_wide;
  wide_t      [Rows-1:0] rd_wide;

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

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  // A single-port RAM has one address, so the caller gives the same address
  // on both sides and never reads and writes in one clock.
  for (genvar row = 0; row < Rows; row++) begin : g_row
    logic wr_sel;
    logic rd_sel;

    assign wr_sel = wr_en_i && (wr_row == row_t'(row));
    assign rd_sel = rd_en_i && (rd_row == row_t'(row));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      logic [TileWidth-1:0] tile_wr_data;
      logic [TileWidth-1:0] tile_rd_data;

      assign tile_wr_data                              = wr_wide[column*TileWidth+:TileWidth];
      assign rd_wide[row][column*TileWidth+:TileWidth] = tile_rd_data;

      if (Family == FamilyRegfile) begin : g_regfile
        if (Kind == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .rdata_out(tile_rd_data),
            .wen_in   (wr_sel),
            .ren_in   (rd_sel),
            .raddr_in (rd_tile_addr),
            .waddr_in (wr_tile_addr),
            .wdata_in (tile_wr_data),
            .wmask_in ('1)
          );
        end else if (Kind == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .rdata_out(tile_rd_data),
            .wen_in   (wr_sel),
            .ren_in   (rd_sel),
            .raddr_in (rd_tile_addr),
            .waddr_in (wr_tile_addr),
            .wdata_in (tile_wr_data),
            .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .rdata_out(tile_rd_data),
            .wen_in   (wr_sel),
            .ren_in   (rd_sel),
            .raddr_in (rd_tile_addr),
            .waddr_in (wr_tile_addr),
            .wdata_in (tile_wr_data),
            .wmask_in ('1)
          );
        end
      end else begin : g_ram
        if (Kind == 0) begin : g_64x28
          fakeram7_64x28 u_macro (
            .clk    (clk_i),
            .ce_in  (wr_sel || rd_sel),
            .we_in  (wr_en_i),
            .addr_in(wr_tile_addr),
            .wd_in  (tile_wr_data),
            .rd_out (tile_rd_data)
          );
        end else if (Kind == 1) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (wr_sel || rd_sel),
            .we_in  (wr_en_i),
            .addr_in(wr_tile_addr),
            .wd_in  (tile_wr_data),
            .rd_out (tile_rd_data)
          );
        end else if (Kind == 2) begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (wr_sel || rd_sel),
            .we_in  (wr_en_i),
            .addr_in(wr_tile_addr),
            .wd_in  (tile_wr_data),
            .rd_out (tile_rd_data)
          );
        end else if (Kind == 3) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (wr_sel || rd_sel),
            .we_in  (wr_en_i),
            .addr_in(wr_tile_addr),
            .wd_in  (tile_wr_data),
            .rd_out (tile_rd_data)
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (wr_sel || rd_sel),
            .we_in  (wr_en_i),
            .addr_in(wr_tile_addr),
            .wd_in  (tile_wr_data),
            .rd_out (tile_rd_data)
          );
        end
      end
    end
  end

  `CTM_ASSERT(ram_tiles_one_port, (Family == FamilyRegfile) || !(wr_en_i && rd_en_i), clk_i, 1'b1)
  `CTM_ASSERT(ram_tiles_one_addr,
              (Family == FamilyRegfile) || !rd_en_i || (rd_addr_i == wr_addr_i), clk_i, 1'b1)

endmodule
