// =============================================================================
// tb_ram_macro_1r1w.sv : random check of one mapped 1R1W wrapper
// =============================================================================

module tb_ram_macro_1r1w #(
  parameter int unsigned Depth = 16,
  parameter int unsigned Width = 1024,
  parameter int unsigned Cycles = 20000
) (
  input  logic clk_i,
  output logic done_o,
  output int   errors_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [Width-1:0]     wr_data;
  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [Width-1:0]     rd_data;

  ctm_ram_1r1w #(
    .Depth (Depth),
    .Width (Width)
  ) u_dut (
    .clk_i     (clk_i),
    .wr_en_i   (wr_en),
    .wr_addr_i (wr_addr),
    .wr_data_i (wr_data),
    .rd_en_i   (rd_en),
    .rd_addr_i (rd_addr),
    .rd_data_o (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Reference and stimulus
  // ---------------------------------------------------------------------------
  // Words never written read as unknown in the tiles, so the reference
  // writes every word first and then runs random traffic.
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
    wr_en          = 1'b0;
    rd_en          = 1'b0;
    wr_addr        = '0;
    rd_addr        = '0;
    wr_data        = '0;

    // Fill
    for (int unsigned address = 0; address < Depth; address++) begin
      @(negedge clk_i);
      wr_en          = 1'b1;
      wr_addr        = AddrWidth'(address);
      wr_data        = random_word();
      model[address] = wr_data;
    end

    // Random reads and writes, both on one address at times
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (expected_valid && (rd_data !== expected)) begin
        if (errors_o < 5) begin
          $display("ERROR 1r1w %0dx%0d cycle %0d: read %h, expected %h", Depth, Width, cycle,
                   rd_data, expected);
        end
        errors_o++;
      end
      wr_en   = ($urandom % 2) == 0;
      rd_en   = ($urandom % 3) != 0;
      wr_addr = AddrWidth'($urandom % Depth);
      rd_addr = (($urandom % 4) == 0) ? wr_addr : AddrWidth'($urandom % Depth);
      wr_data = random_word();
      if (rd_en) begin
        expected       = model[rd_addr];
        expected_valid = 1'b1;
      end
      if (wr_en) begin
        model[wr_addr] = wr_data;
      end
    end

    @(negedge clk_i);
    wr_en  = 1'b0;
    rd_en  = 1'b0;
    done_o = 1'b1;
  end

endmodule
