// =============================================================================
// tb_ram_macro.sv : RAM wrappers tiled from platform macros
// =============================================================================

module tb_ram_macro;

  localparam int unsigned Checks = 8;

  logic              clk;
  logic [Checks-1:0] done;
  int                errors [Checks];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Shapes
  // ---------------------------------------------------------------------------
  // Wide and shallow, deep with a partial last row, the two production
  // single-port shapes, one odd single-port shape, one array small enough
  // to stay in flops, and the one shape that takes the 256 by 256 macro.
  tb_ram_macro_1r1w #(.Depth (16),    .Width (1024)) u_wide    (.clk_i (clk), .done_o (done[0]), .errors_o (errors[0]));
  tb_ram_macro_1r1w #(.Depth (1000),  .Width (20))   u_partial (.clk_i (clk), .done_o (done[1]), .errors_o (errors[1]));
  tb_ram_macro_1r1w #(.Depth (32768), .Width (120))  u_link    (.clk_i (clk), .done_o (done[2]), .errors_o (errors[2]));
  tb_ram_macro_1rw  #(.Depth (8192),  .Width (266))  u_bank_s  (.clk_i (clk), .done_o (done[3]), .errors_o (errors[3]));
  tb_ram_macro_1rw  #(.Depth (16384), .Width (266))  u_bank_p  (.clk_i (clk), .done_o (done[4]), .errors_o (errors[4]));
  tb_ram_macro_1rw  #(.Depth (300),   .Width (50))   u_odd     (.clk_i (clk), .done_o (done[5]), .errors_o (errors[5]));
  tb_ram_macro_1r1w #(.Depth (64),    .Width (8))    u_flops   (.clk_i (clk), .done_o (done[6]), .errors_o (errors[6]));
  tb_ram_macro_1rw  #(.Depth (256),   .Width (256))  u_square  (.clk_i (clk), .done_o (done[7]), .errors_o (errors[7]));

  // ---------------------------------------------------------------------------
  // Tile choice
  // ---------------------------------------------------------------------------
  // Expected tiles worked out by hand from the platform macro areas
  int failures;

  task automatic check_tiles(string name, int unsigned kind, int unsigned rows,
                             int unsigned columns, int unsigned want_kind,
                             int unsigned want_rows, int unsigned want_columns);
    $display("%s: kind %0d, %0d x %0d tiles", name, kind, rows, columns);
    if ((kind != want_kind) || (rows != want_rows) || (columns != want_columns)) begin
      $display("ERROR %s: expected kind %0d, %0d x %0d tiles", name, want_kind, want_rows,
               want_columns);
      failures++;
    end
  endtask

  initial begin
    failures = 0;
    check_tiles("wide 16x1024", u_wide.u_dut.g_macro.u_tiles.Kind, u_wide.u_dut.g_macro.u_tiles.Rows,
                u_wide.u_dut.g_macro.u_tiles.Columns, 0, 1, 23);
    check_tiles("partial 1000x20", u_partial.u_dut.g_macro.u_tiles.Kind, u_partial.u_dut.g_macro.u_tiles.Rows,
                u_partial.u_dut.g_macro.u_tiles.Columns, 2, 8, 1);
    check_tiles("link 32768x120", u_link.u_dut.g_macro.u_tiles.Kind, u_link.u_dut.g_macro.u_tiles.Rows,
                u_link.u_dut.g_macro.u_tiles.Columns, 2, 256, 2);
    check_tiles("bank 8192x266", u_bank_s.u_dut.g_macro.u_tiles.Kind, u_bank_s.u_dut.g_macro.u_tiles.Rows,
                u_bank_s.u_dut.g_macro.u_tiles.Columns, 3, 4, 7);
    check_tiles("bank 16384x266", u_bank_p.u_dut.g_macro.u_tiles.Kind, u_bank_p.u_dut.g_macro.u_tiles.Rows,
                u_bank_p.u_dut.g_macro.u_tiles.Columns, 3, 8, 7);
    check_tiles("square 256x256", u_square.u_dut.g_macro.u_tiles.Kind, u_square.u_dut.g_macro.u_tiles.Rows,
                u_square.u_dut.g_macro.u_tiles.Columns, 4, 1, 1);

    wait (&done);
    for (int unsigned check = 0; check < Checks; check++) begin
      failures += errors[check];
    end
    if (failures == 0) begin
      $display("TEST PASSED ram_macro");
    end else begin
      $display("TEST FAILED ram_macro: %0d mismatches", failures);
    end
    $finish;
  end

  initial begin
    #40000000;
    $display("TEST FAILED ram_macro: watchdog");
    $finish;
  end

endmodule
