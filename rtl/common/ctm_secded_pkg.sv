// =============================================================================
// ctm_secded_pkg.sv : extended Hamming code positions
// =============================================================================

package ctm_secded_pkg;

  function automatic int unsigned parity_width(int unsigned data_width);
    int unsigned width;
    width = 1;
    while ((1 << width) < data_width + width + 1) begin
      width++;
    end
    return width;
  endfunction

  // Hamming position of data bit i: the i-th position that is not a power of two
  function automatic int unsigned data_position(int unsigned bit_index);
    int unsigned powers;
    powers = 2;
    while ((1 << powers) <= bit_index + 1 + powers) begin
      powers++;
    end
    return bit_index + 1 + powers;
  endfunction

endpackage
