// =============================================================================
// ctm_adm_ram.sv : banked SECDED counter RAM with a parallel clear
// =============================================================================

`include "ctm_assert.svh"

module ctm_adm_ram
  import ctm_adm_pkg::*;
#(
  parameter  int unsigned Entries    = 16384,
  parameter  int unsigned Width      = 32,
  localparam int unsigned IndexWidth = $clog2(Entries)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  wr_en_i,
  input  logic [IndexWidth-1:0] wr_index_i,
  input  logic [     Width-1:0] wr_data_i,
  input  logic                  rd_en_i,
  input  logic [IndexWidth-1:0] rd_index_i,
  output logic [     Width-1:0] rd_data_o,
  output logic                  err_single_o,
  output logic                  err_double_o,
  output logic [IndexWidth-1:0] err_index_o,
  output logic                  init_done_o
);

  // Rows of at most InitRows words, cleared together after reset. The all-zero
  // word is a codeword, so the clear needs no encoder.
  localparam int unsigned Banks = (Entries > InitRows) ? Entries / InitRows : 1;
  localparam int unsigned Rows = Entries / Banks;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned CodeWidth = Width + ctm_secded_pkg::parity_width(Width) + 1;

  logic                  sweep_busy;
  logic                  sweep_done;
  logic [  RowWidth-1:0] sweep_row;
  logic [ BankWidth-1:0] rd_bank_q;
  logic                  rd_valid_q;
  logic [IndexWidth-1:0] rd_index_q;
  logic [ CodeWidth-1:0] wr_code;
  logic [ CodeWidth-1:0] rd_code;
  logic                  single;
  logic                  double;

  ctm_init_sweep #(
    .Rows(Rows)
  ) u_sweep (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .busy_o(sweep_busy),
    .done_o(sweep_done),
    .row_o (sweep_row)
  );

  assign init_done_o = sweep_done;

  ctm_secded_enc #(
    .DataWidth(Width)
  ) u_enc (
    .data_i(wr_data_i),
    .code_o(wr_code)
  );

  logic [Banks-1:0][CodeWidth-1:0] bank_code;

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
      .Depth(Rows),
      .Width(CodeWidth)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (sweep_busy || (wr_en_i && wr_hit)),
      .wr_addr_i(sweep_busy ? sweep_row : wr_row),
      .wr_data_i(sweep_busy ? '0 : wr_code),
      .rd_en_i  (rd_en_i && rd_hit),
      .rd_addr_i(rd_row),
      .rd_data_o(bank_code[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_bank_q  <= (Banks > 1) ? BankWidth'(rd_index_i) : '0;
      rd_index_q <= rd_index_i;
    end
  end

  // Corrected on read; the word itself is mended by the owner's next write
  assign rd_code = bank_code[rd_bank_q];

  ctm_secded_dec #(
    .DataWidth(Width)
  ) u_dec (
    .code_i      (rd_code),
    .data_o      (rd_data_o),
    .err_single_o(single),
    .err_double_o(double)
  );

  assign err_single_o = rd_valid_q && single;
  assign err_double_o = rd_valid_q && double;
  assign err_index_o  = rd_index_q;

  `CTM_ASSERT(adm_ram_idle_in_init, sweep_busy |-> !(wr_en_i || rd_en_i))

endmodule
