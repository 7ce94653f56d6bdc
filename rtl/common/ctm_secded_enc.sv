// =============================================================================
// ctm_secded_enc.sv : extended Hamming encoder
// =============================================================================

module ctm_secded_enc #(
  parameter  int unsigned DataWidth   = 64,
  localparam int unsigned ParityWidth = ctm_secded_pkg::parity_width(DataWidth),
  localparam int unsigned CodeWidth   = DataWidth + ParityWidth + 1
) (
  input  logic [DataWidth-1:0] data_i,
  output logic [CodeWidth-1:0] code_o
);

  typedef logic [DataWidth-1:0][ParityWidth-1:0] positions_t;

  function automatic positions_t position_table();
    positions_t table_value;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      table_value[bit_index] = ParityWidth'(ctm_secded_pkg::data_position(bit_index));
    end
    return table_value;
  endfunction

  localparam positions_t Positions = position_table();

  logic [ParityWidth-1:0] parity;
  logic                   overall;

  always_comb begin
    parity = '0;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      parity ^= data_i[bit_index] ? Positions[bit_index] : '0;
    end
    overall = ^{data_i, parity};
  end

  assign code_o = {overall, parity, data_i};

endmodule
