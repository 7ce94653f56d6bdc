// =============================================================================
// ctm_secded_dec.sv : extended Hamming decoder, corrects one, detects two
// =============================================================================

module ctm_secded_dec #(
  parameter  int unsigned DataWidth   = 64,
  localparam int unsigned ParityWidth = ctm_secded_pkg::parity_width(DataWidth),
  localparam int unsigned CodeWidth   = DataWidth + ParityWidth + 1
) (
  input  logic [CodeWidth-1:0] code_i,
  output logic [DataWidth-1:0] data_o,
  output logic                 err_single_o,
  output logic                 err_double_o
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

  logic [  DataWidth-1:0] data_raw;
  logic [ParityWidth-1:0] parity_raw;
  logic [ParityWidth-1:0] syndrome;
  logic                   overall_bad;

  assign data_raw   = code_i[DataWidth-1:0];
  assign parity_raw = code_i[DataWidth+:ParityWidth];

  always_comb begin
    syndrome = parity_raw;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      syndrome ^= data_raw[bit_index] ? Positions[bit_index] : '0;
    end
    overall_bad = ^code_i;
  end

  // Correct a data bit only on a single error; a flipped check bit leaves the
  // data alone.
  always_comb begin
    data_o = data_raw;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (overall_bad && syndrome == Positions[bit_index]) begin
        data_o[bit_index] = ~data_raw[bit_index];
      end
    end
  end

  assign err_single_o = overall_bad;
  assign err_double_o = !overall_bad && (syndrome != '0);

endmodule
