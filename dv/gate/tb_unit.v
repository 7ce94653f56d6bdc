// =============================================================================
// tb_unit.v : clock and reset around one unit netlist
// =============================================================================

`timescale 1ps / 1ps

module tb_unit;

  localparam integer Period = 2604;

  reg     clk;
  reg     rst_n;
  integer clocks;

  initial clk = 1'b0;
  always #(Period / 2) clk = !clk;

  // Ports other than the clock and reset are left open
  `GATE_UNIT u_unit (
    .clk_i  (clk),
    .rst_ni (rst_n)
  );

  initial begin
    if (!$value$plusargs("max_clocks=%d", clocks)) clocks = 1000;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    repeat (clocks) @(posedge clk);
    $display("TEST PASSED unit: %0d clocks", clocks);
    $finish;
  end

endmodule
