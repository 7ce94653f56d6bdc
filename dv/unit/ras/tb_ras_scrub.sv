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
  import ctm_bufm_pkg::WordBits;
  import ctm_bufm_pkg::word_t;

  localparam int HeadRows  = NumQueues / NumPipes;
  localparam int TailSteps = 2 * NumQueues;
  localparam int Walkers   = NumPipes + 2;
  localparam int Longest   = (NumNodes > TailSteps) ? NumNodes : TailSteps;
  localparam int PeekDelay = 4;

  logic                                    enable;
  logic [15:0]                             interval;
  logic                                    peek_valid;
  node_t                                   peek_node;
  logic                                    peek_ready;
  logic                                    peek_rsp_valid;
  word_t                                   peek_used;
  logic                                    peek_error;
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
    .peek_valid_o     (peek_valid),
    .peek_node_o      (peek_node),
    .peek_ready_i     (peek_ready),
    .peek_rsp_valid_i (peek_rsp_valid),
    .peek_used_i      (peek_used),
    .peek_error_i     (peek_error),
    .unwritten_valid_i ('0),
    .unwritten_node_i  ('0),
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
  bit    used_map [NumNodes];
  bit    broken_map [NumNodes / WordBits];
  int    used_count;

  // ---------------------------------------------------------------------------
  // Free bitmap: one word per peek, in order, a fixed time later. A word with
  // a double-bit error answers every node used with the error flag.
  // ---------------------------------------------------------------------------
  logic  [PeekDelay-1:0] peek_pipe_valid;
  node_t [PeekDelay-1:0] peek_pipe_node;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_pipe_valid <= '0;
    end else begin
      peek_pipe_valid <= {peek_pipe_valid[PeekDelay-2:0], peek_valid && peek_ready};
      peek_pipe_node  <= {peek_pipe_node[PeekDelay-2:0], peek_node};
    end
  end

  always_comb begin
    peek_rsp_valid = peek_pipe_valid[PeekDelay-1];
    peek_error     = broken_map[int'(peek_pipe_node[PeekDelay-1]) / WordBits];
    peek_used      = '0;
    for (int bit_index = 0; bit_index < WordBits; bit_index++) begin
      peek_used[bit_index] = used_map[int'(peek_pipe_node[PeekDelay-1]) + bit_index] ||
                             peek_error;
    end
  end

  // A node counts for the link walk when it is used in a good word
  function automatic bit walked(int node);
    return used_map[node] && !broken_map[node / WordBits];
  endfunction

  function automatic void fill_map(int percent);
    used_count = 0;
    foreach (used_map[node]) begin
      used_map[node] = ($urandom_range(0, 99) < percent);
      used_count += used_map[node];
    end
  endfunction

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
    peek_ready = ($urandom_range(0, 99) < ready_pct);
    head_ready = {($urandom_range(0, 99) < ready_pct), ($urandom_range(0, 99) < ready_pct)};
    tail_ready = ($urandom_range(0, 99) < ready_pct);
  end

  function automatic void check_round(string name);
    int missed;
    int doubled;
    missed  = 0;
    doubled = 0;
    foreach (link_seen[node]) begin
      missed  += (link_seen[node] == 0) && walked(node);
      doubled += (link_seen[node] > 1);
      if (link_seen[node] != 0 && !walked(node)) begin
        fail($sformatf("%s: %s node %0h read", name,
                       broken_map[node / WordBits] ? "broken word's" : "free", node));
      end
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
    fill_map(100);
    @(negedge clk_i);
    enable = 1'b1;
    wait_pass(4 * Longest, clocks);
    clear_round();
    wait_pass(4 * Longest, clocks);
    check_round("interval 0");
    for (int walker = 0; walker < Walkers; walker++) begin
      if (min_gap[walker] != 1) fail($sformatf("walker %0d left a dead clock", walker));
    end
    if (clocks > Longest + PeekDelay + 8) begin
      fail($sformatf("round of %0d clocks, %0d expected", clocks, Longest + PeekDelay + 2));
    end
    $display("scrub: round of %0d clocks at interval 0 (%0d nodes, %0d tail reads)", clocks,
             NumNodes, TailSteps);

    // Ports busy at random and a third of the nodes in use: every used node
    // exactly once and no free one
    fill_map(33);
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

    // No node in use: the link walk costs a clock per bitmap word
    fill_map(0);
    wait_pass(8 * Longest, clocks);
    clear_round();
    @(negedge clk_i);
    interval = '0;
    wait_pass(8 * Longest, clocks);
    check_round("no node in use");
    begin
      int start;
      start = cycle;
      while (!u_dut.done_q[0] && cycle - start < 4 * Longest) @(posedge clk_i);
      if (cycle - start > NumNodes / WordBits + 16) begin
        fail($sformatf("link walk over %0d free words took %0d clocks", NumNodes / WordBits,
                       cycle - start));
      end
      $display("scrub: link walk of %0d clocks with every node free", cycle - start);
    end

    // Three bitmap words with a double-bit error among used nodes: their
    // words are skipped for the round, every other used node is read
    fill_map(50);
    broken_map[1] = 1'b1;
    broken_map[NumNodes / WordBits / 2] = 1'b1;
    broken_map[NumNodes / WordBits - 1] = 1'b1;
    wait_pass(4 * Longest, clocks);
    clear_round();
    wait_pass(4 * Longest, clocks);
    check_round("broken bitmap words");
    foreach (broken_map[word]) broken_map[word] = 1'b0;

    // Disabled: requests stop once the one shown is taken
    @(negedge clk_i);
    enable   = 1'b0;
    interval = '0;
    repeat (10) @(posedge clk_i);
    if (link_valid || tail_valid || peek_valid || (head_valid != '0)) begin
      fail("requests while disabled");
    end

    $display("scrub: %0d rounds, %0d errors", passes, errors);
    done_o = 1'b1;
  end

endmodule
