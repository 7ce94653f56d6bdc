// =============================================================================
// tb_ram_macro_1rw.sv : random check of one mapped single-port wrapper
// =============================================================================

module tb_ram_macro_1rw #(
  parameter int unsigned Depth = 8192,
  parameter int unsigned Width = 266,
  parameter int unsigned Cycles = 20000
) (
  input  logic clk_i,
  output logic done_o,
  output int   errors_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 en;
  logic                 wr;
  logic [AddrWidth-1:0] addr;
  logic [Width-1:0]     wr_data;
  logic [Width-1:0]     rd_data;

  ctm_ram_1rw #(
    .Depth (Depth),
    .Width (Width)
  ) u_dut (
    .clk_i     (clk_i),
    .en_i      (en),
    .wr_i      (wr),
    .addr_i    (addr),
    .wr_data_i (wr_data),
    .rd_data_o (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Reference and stimulus
  // ---------------------------------------------------------------------------
  logic [Width-1:0] model    [Depth];
  logic [Width-1:0] expected;
  logic             expected_valid;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  initial begin
    errors_o       = 0;
    done_o         = 1'b0;
    expected_valid = 1'b0;
    en             = 1'b0;
    wr             = 1'b0;
    addr           = '0;
    wr_data        = '0;

    // Fill
    for (int unsigned address = 0; address < Depth; address++) begin
      @(negedge clk_i);
      en             = 1'b1;
      wr             = 1'b1;
      addr           = AddrWidth'(address);
      wr_data        = random_word();
      model[address] = wr_data;
    end

    // Random reads, writes and idle clocks; the output holds through the last two
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (expected_valid && (rd_data !== expected)) begin
        if (errors_o < 5) begin
          $display("ERROR 1rw %0dx%0d cycle %0d: read %h, expected %h", Depth, Width, cycle,
                   rd_data, expected);
        end
        errors_o++;
      end
      en      = ($urandom % 4) != 0;
      wr      = ($urandom % 2) == 0;
      addr    = AddrWidth'($urandom % Depth);
      wr_data = random_word();
      if (en && wr) begin
        model[addr] = wr_data;
      end else if (en) begin
        expected       = model[addr];
        expected_valid = 1'b1;
      end
    end

    @(negedge clk_i);
    en     = 1'b0;
    done_o = 1'b1;
  end

endmodule
