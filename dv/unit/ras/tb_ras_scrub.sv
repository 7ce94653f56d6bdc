// =============================================================================
// tb_ras_scrub.sv : scrub walker order, pacing and round length
// =============================================================================

`timescale 1ns / 1ps

module tb_ras_scrub (
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   errors_o
);

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  localparam int HeadRows  = NumQueues / NumPipes;
  localparam int TailSteps = 2 * NumQueues;
  localparam int Walkers   = NumPipes + 2;
  localparam int Longest   = (NumNodes > TailSteps) ? NumNodes : TailSteps;

  logic                                    enable;
  logic [15:0]                             interval;
  logic                                    link_valid;
  node_t                                   link_node;
  logic                                    link_ready;
  logic [NumPipes-1:0]                     head_valid;
  logic [NumPipes-1:0][PipeQueueWidth-1:0] head_index;
  logic [NumPipes-1:0]                     head_ready;
  logic                                    tail_valid;
  queue_t                                  tail_queue;
  logic                                    tail_lane;
  logic                                    tail_ready;
  logic [31:0]                             passes;

  ctm_ras_scrub u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_done_i  (1'b1),
    .enable_i     (enable),
    .interval_i   (interval),
    .link_valid_o (link_valid),
    .link_node_o  (link_node),
    .link_ready_i (link_ready),
    .head_valid_o (head_valid),
    .head_index_o (head_index),
    .head_ready_i (head_ready),
    .tail_valid_o (tail_valid),
    .tail_queue_o (tail_queue),
    .tail_lane_o  (tail_lane),
    .tail_ready_i (tail_ready),
    .passes_o     (passes)
  );

  // ---------------------------------------------------------------------------
  // Visit record of the running round
  // ---------------------------------------------------------------------------
  int    errors = 0;
  int    ready_pct = 100;
  int    cycle = 0;
  int    link_seen [];
  int    head_seen [];
  int    tail_seen [];
  int    takes [Walkers];
  int    last_take [Walkers];
  int    min_gap [Walkers];
  int    idle_valid [Walkers];

  assign errors_o = errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("[scrub %0d] ERROR %s", cycle, message);
  endfunction

  function automatic void clear_round();
    link_seen = new[NumNodes];
    tail_seen = new[TailSteps];
    head_seen = new[NumPipes * HeadRows];
    foreach (takes[walker]) begin
      takes[walker]      = 0;
      last_take[walker]  = -1;
      min_gap[walker]    = 1 << 30;
      idle_valid[walker] = 0;
    end
  endfunction

  function automatic void note_take(int walker);
    if (last_take[walker] >= 0 && cycle - last_take[walker] < min_gap[walker]) begin
      min_gap[walker] = cycle - last_take[walker];
    end
    last_take[walker] = cycle;
    takes[walker]++;
  endfunction

  // Every visit counts once; a second visit in one round is an error at the end
  always @(posedge clk_i) begin
    int head_row;
    int tail_step;
    if (rst_ni) begin
      cycle++;
      if (link_valid && link_ready) begin
        link_seen[link_node]++;
        note_take(0);
      end
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (head_valid[pipe] && head_ready[pipe]) begin
          head_row = pipe * HeadRows + head_index[pipe];
          head_seen[head_row]++;
          note_take(1 + pipe);
        end
      end
      if (tail_valid && tail_ready) begin
        tail_step = 2 * int'(tail_queue) + int'(tail_lane);
        tail_seen[tail_step]++;
        note_take(Walkers - 1);
      end
    end
  end

  always @(negedge clk_i) begin
    link_ready = ($urandom_range(0, 99) < ready_pct);
    head_ready = {($urandom_range(0, 99) < ready_pct), ($urandom_range(0, 99) < ready_pct)};
    tail_ready = ($urandom_range(0, 99) < ready_pct);
  end

  function automatic void check_round(string name);
    int missed;
    int doubled;
    missed  = 0;
    doubled = 0;
    foreach (link_seen[node]) begin
      missed  += (link_seen[node] == 0);
      doubled += (link_seen[node] > 1);
    end
    foreach (tail_seen[step]) begin
      missed  += (tail_seen[step] == 0);
      doubled += (tail_seen[step] > 1);
    end
    foreach (head_seen[row]) begin
      missed  += (head_seen[row] == 0);
      doubled += (head_seen[row] > 1);
    end
    if (missed != 0 || doubled != 0) begin
      fail($sformatf("%s: %0d words skipped, %0d read twice in one round", name, missed, doubled));
    end
  endfunction

  task automatic wait_pass(int limit, output int clocks);
    int start;
    int passes_start;
    start  = cycle;
    passes_start = passes;
    while (passes == passes_start && cycle - start < limit) @(posedge clk_i);
    clocks = cycle - start;
    if (passes == passes_start) fail($sformatf("no round end within %0d clocks", limit));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int clocks;

    done_o   = 1'b0;
    enable   = 1'b0;
    interval = '0;
    clear_round();
    wait (rst_ni);
    repeat (10) @(posedge clk_i);

    // Interval 0 and every slot idle: one read per clock per RAM
    @(negedge clk_i);
    enable = 1'b1;
    wait_pass(4 * Longest, clocks);
    clear_round();
    wait_pass(4 * Longest, clocks);
    check_round("interval 0");
    for (int walker = 0; walker < Walkers; walker++) begin
      if (min_gap[walker] != 1) fail($sformatf("walker %0d left a dead clock", walker));
    end
    if (clocks > Longest + 4) begin
      fail($sformatf("round of %0d clocks, %0d expected", clocks, Longest + 2));
    end
    $display("scrub: round of %0d clocks at interval 0 (%0d nodes, %0d tail reads)", clocks,
             NumNodes, TailSteps);

    // Ports busy at random: still every word exactly once
    ready_pct = 30;
    wait_pass(20 * Longest, clocks);
    clear_round();
    wait_pass(20 * Longest, clocks);
    check_round("busy ports");

    // Interval 3: a read every third clock per RAM
    ready_pct = 100;
    @(negedge clk_i);
    interval = 16'd3;
    wait_pass(8 * Longest, clocks);
    clear_round();
    wait_pass(8 * Longest, clocks);
    check_round("interval 3");
    for (int walker = 0; walker < Walkers; walker++) begin
      if (min_gap[walker] != 3) fail($sformatf("walker %0d gap %0d at interval 3", walker,
                                               min_gap[walker]));
    end

    // Disabled: requests stop once the one shown is taken
    @(negedge clk_i);
    enable   = 1'b0;
    interval = '0;
    repeat (10) @(posedge clk_i);
    if (link_valid || tail_valid || (head_valid != '0)) fail("requests while disabled");

    $display("scrub: %0d rounds, %0d errors", passes, errors);
    done_o = 1'b1;
  end

endmodule
