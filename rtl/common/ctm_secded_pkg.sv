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
    int unsigned position;
    int unsigned count;
    position = 3;
    count    = 0;
    while (1) begin
      if ((position & (position - 1)) != 0) begin
        if (count == bit_index) begin
          return position;
        end
        count++;
      end
      position++;
    end
    return position;
  endfunction

endpackage
