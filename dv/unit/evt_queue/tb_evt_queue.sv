// =============================================================================
// tb_evt_queue.sv : event queue unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_evt_queue;

  localparam int unsigned Cases    = 8;
  localparam int unsigned Watchdog = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  initial begin
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
  end

  logic [Cases-1:0] done;
  int               errors      [Cases];
  int               pushed      [Cases];
  int               popped      [Cases];
  int               lost        [Cases];
  int               lost_clocks [Cases];
  int               bursts      [Cases];

  // ---------------------------------------------------------------------------
  // Cases: the sizes the units use, stalled and free-running outputs
  // ---------------------------------------------------------------------------
  tb_evt_queue_case #(.Pushes(5),  .Depth(8), .StallShare(0))  u_case_0 (
    .clk_i(clk), .rst_ni(rst_n), .done_o(done[0]), .errors_o(errors[0]), .pushed_o(pushed[0]),
    .popped_o(popped[0]), .lost_o(lost[0]), .lost_clocks_o(lost_clocks[0]), .bursts_o(bursts[0]));
  tb_evt_queue_case #(.Pushes(11), .Depth(8), .StallShare(40)) u_case_1 (
    .clk_i(clk), .rst_ni(rst_n), .done_o(done[1]), .errors_o(errors[1]), .pushed_o(pushed[1]),
    .popped_o(popped[1]), .lost_o(lost[1]), .lost_clocks_o(lost_clocks[1]), .bursts_o(bursts[1]));
  tb_evt_queue_case #(.Pushes(2),  .Depth(2), .StallShare(30)) u_case_2 (
    .clk_i(clk), .rst_ni(rst_n), .done_o(done[2]), .errors_o(errors[2]), .pushed_o(pushed[2]),
    .popped_o(popped[2]), .lost_o(lost[2]), .lost_clocks_o(lost_clocks[2]), .bursts_o(bursts[2]));
  tb_evt_queue_case #(.Pushes(6),  .Depth(4), .StallShare(0))  u_case_3 (
    .clk_i(clk), .rst_ni(rst_n), .done_o(done[3]), .errors_o(errors[3]), .pushed_o(pushed[3]),
    .popped_o(popped[3]), .lost_o(lost[3]), .lost_clocks_o(lost_clocks[3]), .bursts_o(bursts[3]));
  tb_evt_queue_case #(.Pushes(1),  .Depth(2), .StallShare(50)) u_case_4 (
    .clk_i(clk), .rst_ni(rst_n), .done_o(done[4]), .errors_o(errors[4]), .pushed_o(pushed[4]),
    .popped_o(popped[4]), .lost_o(lost[4]), .lost_clocks_o(lost_clocks[4]), .bursts_o(bursts[4]));

  // Several pops per clock, and every entry shown as in the mark queues
  tb_evt_queue_case #(.Pushes(5), .Pops(2), .Depth(8), .StallShare(30)) u_case_5 (
    .clk_i(clk), .rst_ni(rst_n), .done_o(done[5]), .errors_o(errors[5]), .pushed_o(pushed[5]),
    .popped_o(popped[5]), .lost_o(lost[5]), .lost_clocks_o(lost_clocks[5]), .bursts_o(bursts[5]));
  tb_evt_queue_case #(.Pushes(5), .Pops(8), .Depth(8), .StallShare(40)) u_case_6 (
    .clk_i(clk), .rst_ni(rst_n), .done_o(done[6]), .errors_o(errors[6]), .pushed_o(pushed[6]),
    .popped_o(popped[6]), .lost_o(lost[6]), .lost_clocks_o(lost_clocks[6]), .bursts_o(bursts[6]));
  tb_evt_queue_case #(.Pushes(3), .Pops(4), .Depth(4), .StallShare(40)) u_case_7 (
    .clk_i(clk), .rst_ni(rst_n), .done_o(done[7]), .errors_o(errors[7]), .pushed_o(pushed[7]),
    .popped_o(popped[7]), .lost_o(lost[7]), .lost_clocks_o(lost_clocks[7]), .bursts_o(bursts[7]));

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  initial begin
    int total;
    fork
      wait (&done);
      begin
        repeat (Watchdog) @(posedge clk);
        $display("TEST FAILED evt_queue: watchdog");
        $finish;
      end
    join_any
    total = 0;
    for (int unsigned index = 0; index < Cases; index++) begin
      $display("case %0d: pushed %0d popped %0d lost %0d in %0d clocks, %0d bursts, %0d errors",
               index, pushed[index], popped[index], lost[index], lost_clocks[index],
               bursts[index], errors[index]);
      total += errors[index];
      if ((lost_clocks[index] == 0) || (bursts[index] == 0)) begin
        $display("ERROR case %0d never lost an event or never burst", index);
        total++;
      end
    end
    if (total == 0) begin
      $display("TEST PASSED evt_queue");
    end else begin
      $display("TEST FAILED evt_queue: %0d errors", total);
    end
    $finish;
  end

endmodule
