// =============================================================================
// ctm_sch_ecc_ram.sv : scheduler RAM with SECDED
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_ecc_ram #(
  parameter  int unsigned Depth     = 512,
  parameter  int unsigned DataWidth = 16,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CodeWidth = DataWidth + ctm_secded_pkg::parity_width(DataWidth) + 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                 wr_en_i,
  input logic [AddrWidth-1:0] wr_addr_i,
  input logic [DataWidth-1:0] wr_data_i,

  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [DataWidth-1:0] rd_data_o,
  output logic                 rd_single_o,
  output logic                 rd_double_o
);

  logic [CodeWidth-1:0] wr_code;
  logic [CodeWidth-1:0] rd_code;

  ctm_secded_enc #(
    .DataWidth(DataWidth)
  ) u_enc (
    .data_i(wr_data_i),
    .code_o(wr_code)
  );

  ctm_ram_1r1w #(
    .Depth(Depth),
    .Width(CodeWidth)
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (wr_en_i),
    .wr_addr_i(wr_addr_i),
    .wr_data_i(wr_code),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_addr_i),
    .rd_data_o(rd_code)
  );

  // Decoded from the registered RAM output; users register the result
  ctm_secded_dec #(
    .DataWidth(DataWidth)
  ) u_dec (
    .code_i      (rd_code),
    .data_o      (rd_data_o),
    .err_single_o(rd_single_o),
    .err_double_o(rd_double_o)
  );

  `CTM_ASSERT(ecc_kinds_exclusive, !(rd_single_o && rd_double_o))

endmodule
