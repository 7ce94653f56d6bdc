// =============================================================================
// ctm_adm_ram.sv : banked counter RAM with a parallel clear
// =============================================================================

`include "ctm_assert.svh"

module ctm_adm_ram
  import ctm_adm_pkg::*;
#(
  parameter int unsigned Entries = 16384,
  parameter int unsigned Width   = 32,
  localparam int unsigned IndexWidth = $clog2(Entries)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  wr_en_i,
  input  logic [IndexWidth-1:0] wr_index_i,
  input  logic [Width-1:0]      wr_data_i,
  input  logic                  rd_en_i,
  input  logic [IndexWidth-1:0] rd_index_i,
  output logic [Width-1:0]      rd_data_o,
  output logic                  init_done_o
);

  // Rows of at most InitRows words, cleared together after reset
  localparam int unsigned Banks     = (Entries > InitRows) ? Entries / InitRows : 1;
  localparam int unsigned Rows      = Entries / Banks;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned RowWidth  = (Rows > 1) ? $clog2(Rows) : 1;

  logic                init_q;
  logic [RowWidth-1:0] init_row_q;
  logic [BankWidth-1:0] rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_row_q <= '0;
    end else if (init_q) begin
      init_row_q <= init_row_q + RowWidth'(1);
      if (init_row_q == RowWidth'(Rows - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  logic [Banks-1:0][Width-1:0] bank_data;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic                wr_hit;
    logic                rd_hit;
    logic [RowWidth-1:0] wr_row;
    logic [RowWidth-1:0] rd_row;

    if (Banks > 1) begin : g_split
      assign wr_hit = (wr_index_i[BankWidth-1:0] == BankWidth'(bank));
      assign rd_hit = (rd_index_i[BankWidth-1:0] == BankWidth'(bank));
      assign wr_row = wr_index_i[IndexWidth-1:BankWidth];
      assign rd_row = rd_index_i[IndexWidth-1:BankWidth];
    end else begin : g_single
      assign wr_hit = 1'b1;
      assign rd_hit = 1'b1;
      assign wr_row = wr_index_i;
      assign rd_row = rd_index_i;
    end

    ctm_ram_1r1w #(
      .Depth (Rows),
      .Width (Width)
    ) u_ram (
      .clk_i     (clk_i),
      .wr_en_i   (init_q || (wr_en_i && wr_hit)),
      .wr_addr_i (init_q ? init_row_q : wr_row),
      .wr_data_i (init_q ? '0 : wr_data_i),
      .rd_en_i   (rd_en_i && rd_hit),
      .rd_addr_i (rd_row),
      .rd_data_o (bank_data[bank])
    );
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_bank_q <= (Banks > 1) ? rd_index_i[BankWidth-1:0] : '0;
    end
  end

  assign rd_data_o = bank_data[rd_bank_q];

  `CTM_ASSERT(adm_ram_idle_in_init, init_q |-> !(wr_en_i || rd_en_i))

endmodule
