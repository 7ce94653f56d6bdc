// =============================================================================
// tb_bufm_repair.sv : broken free-bitmap words and their audit repair
// =============================================================================

`timescale 1ns / 1ps

module tb_bufm_repair;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  localparam int Watchdog   = 400_000;
  localparam int SweepLimit = 20_000;
  localparam int Chan       = 5;
  localparam int WordBits   = ctm_bufm_pkg::WordBits;
  localparam int WordShift  = ctm_bufm_pkg::WordBitWidth;
  localparam int ReadySlack = ctm_bufm_pkg::ReadyDepth + NumPipes;
  localparam int MarkPorts  = ctm_bufm_pkg::AuditMarks;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [NumPipes-1:0]     alloc_valid;
  node_t [NumPipes-1:0]    alloc_node;
  logic [NumPipes-1:0]     alloc_take = '0;
  logic [NumPipes-1:0]     free_valid = '0;
  node_t [NumPipes-1:0]    free_node = '0;
  logic [NumPipes-1:0]     free_ready;
  node_count_t             free_nodes;
  logic                    lnk_req_valid;
  lnk_aux_req_t            lnk_req;
  logic                    audit_start = 1'b0;
  logic [MarkPorts-1:0]    mark_valid = '0;
  node_t [MarkPorts-1:0]   mark_node = '0;
  logic                    audit_sweep = 1'b0;
  logic                    audit_busy;
  logic                    sweep_done;
  node_count_t             returned;
  logic                    conflict_valid;
  node_t                   conflict_node;
  logic [NumChannels-1:0]  stack_lost;
  logic [15:0]             rebuilds;
  logic                    peek_valid = 1'b0;
  node_t                   peek_node = '0;
  logic                    peek_ready;
  logic                    peek_rsp_valid;
  ctm_bufm_pkg::word_t     peek_used;
  logic                    peek_error;
  logic                    init_done;
  logic                    err_valid;
  err_evt_t                err;
  evt_lost_t               err_lost;

  ctm_bufm dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .alloc_valid_o          (alloc_valid),
    .alloc_node_o           (alloc_node),
    .alloc_take_i           (alloc_take),
    .free_valid_i           (free_valid),
    .free_node_i            (free_node),
    .free_ready_o           (free_ready),
    .chan_busy_i            ('0),
    .free_nodes_o           (free_nodes),
    .lnk_req_valid_o        (lnk_req_valid),
    .lnk_req_o              (lnk_req),
    .lnk_req_ready_i        (1'b1),
    .lnk_rsp_valid_i        (1'b0),
    .lnk_rsp_i              ('0),
    .audit_start_i          (audit_start),
    .audit_mark_valid_i     (mark_valid),
    .audit_mark_node_i      (mark_node),
    .audit_sweep_i          (audit_sweep),
    .audit_busy_o           (audit_busy),
    .audit_sweep_done_o     (sweep_done),
    .audit_returned_o       (returned),
    .audit_conflict_valid_o (conflict_valid),
    .audit_conflict_node_o  (conflict_node),
    .stack_lost_o           (stack_lost),
    .stack_rebuilds_o       (rebuilds),
    .peek_valid_i           (peek_valid),
    .peek_node_i            (peek_node),
    .peek_ready_o           (peek_ready),
    .peek_rsp_valid_o       (peek_rsp_valid),
    .peek_used_o            (peek_used),
    .peek_error_o           (peek_error),
    .init_done_o            (init_done),
    .err_valid_o            (err_valid),
    .err_o                  (err),
    .err_lost_o             (err_lost)
  );

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int    errors = 0;
  int    cycle = 0;
  string first_error = "";

  function automatic void fail(string message);
    if (errors == 0) first_error = message;
    errors++;
    if (errors <= 12) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Model: nodes held by the bench, nodes freed and not yet back in the lists
  // ---------------------------------------------------------------------------
  bit    owned [NumNodes];
  bit    stuck [NumNodes];
  node_t owned_list [$];
  int    owned_in_chan [NumChannels];
  int    stuck_in_chan [NumChannels];
  int    max_index [NumChannels];
  bit    chan_lost [NumChannels];

  function automatic node_t word_node(int word, int bit_index);
    return {chan_t'(Chan), node_index_t'(word * WordBits + bit_index)};
  endfunction

  function automatic int word_of(node_t node);
    return int'(node_index(node)) >> WordShift;
  endfunction

  function automatic void own(node_t node);
    int chan;
    chan = node_chan(node);
    if (owned[node]) fail($sformatf("node %0h allocated while held", node));
    if (stuck[node]) fail($sformatf("node %0h allocated before its return", node));
    owned[node] = 1'b1;
    owned_list.push_back(node);
    owned_in_chan[chan]++;
    if (int'(node_index(node)) > max_index[chan]) max_index[chan] = int'(node_index(node));
  endfunction

  function automatic void disown(node_t node);
    foreach (owned_list[pos]) begin
      if (owned_list[pos] == node) begin
        owned_list.delete(pos);
        break;
      end
    end
    owned[node] = 1'b0;
    owned_in_chan[node_chan(node)]--;
  endfunction

  function automatic void set_stuck(node_t node);
    stuck[node] = 1'b1;
    stuck_in_chan[node_chan(node)]++;
  endfunction

  function automatic void clear_stuck();
    foreach (stuck[node]) stuck[node] = 1'b0;
    foreach (stuck_in_chan[chan]) stuck_in_chan[chan] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected events and conflicts
  // ---------------------------------------------------------------------------
  // Double-bit events are allowed on the broken words, and every loss must be
  // announced by the phase with the first node of its word.
  bit    broken_word [ctm_bufm_pkg::BitmapWords];
  int    doubles_seen [ctm_bufm_pkg::BitmapWords];
  node_t loss_expect [$];
  int    losses_seen;
  bit    conflict_expect [node_t];
  int    conflicts_seen;

  function automatic void check_event(err_evt_t event_in);
    int chan;
    int word;
    chan = node_chan(event_in.node);
    word = word_of(event_in.node);
    if (event_in.unit != UnitBufm) begin
      fail($sformatf("event of unit %0d", event_in.unit));
    end else if (event_in.code == ErrEccDouble && chan == Chan && broken_word[word]) begin
      doubles_seen[word]++;
    end else if (event_in.code == ErrStackLost && loss_expect.size() != 0 &&
                 event_in.node == loss_expect[0]) begin
      void'(loss_expect.pop_front());
      chan_lost[chan] = 1'b1;
      losses_seen++;
    end else begin
      fail($sformatf("unexpected event code %0d node %0h", event_in.code, event_in.node));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  int    take_percent;
  int    free_percent;
  node_t free_script [$];
  node_t mark_script [$];

  // Bitmap peeks: the take is seen at the rising edge, the answer at the next
  // falling edge
  bit                  peek_taken;
  bit                  peek_answered;
  logic                peek_answer_error;
  ctm_bufm_pkg::word_t peek_answer_used;

  always @(posedge clk) begin
    if (rst_n && peek_valid && peek_ready) peek_taken = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // One clock: check the outputs, then drive the inputs of the next edge
  // ---------------------------------------------------------------------------
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > Watchdog) begin
      $display("TEST FAILED bufm_repair: watchdog");
      $finish;
    end
    if (!rst_n) return;

    // Outputs of the last edge
    if (err_valid) check_event(err);
    if (err_lost != '0) fail($sformatf("%0d events lost", err_lost));
    if (conflict_valid) begin
      if (conflict_expect.exists(conflict_node)) begin
        conflict_expect.delete(conflict_node);
        conflicts_seen++;
      end else begin
        fail($sformatf("conflict reported for node %0h", conflict_node));
      end
    end
    if (peek_rsp_valid) begin
      peek_answered     = 1'b1;
      peek_answer_error = peek_error;
      peek_answer_used  = peek_used;
    end
    if (lnk_req_valid) fail("link-memory stack request with the whole channel on chip");
    if (peek_taken) begin
      peek_valid = 1'b0;
      peek_taken = 1'b0;
    end

    // Takes, in the clock a slot shows its node
    for (int slot = 0; slot < NumPipes; slot++) begin
      alloc_take[slot] = alloc_valid[slot] && ($urandom_range(99) < take_percent);
      if (alloc_take[slot]) own(alloc_node[slot]);
    end

    // Frees go out only where the registered ready takes them at the next edge
    for (int lane = 0; lane < NumPipes; lane++) begin
      free_valid[lane] = 1'b0;
      if (!free_ready[lane]) continue;
      if (free_script.size() != 0) begin
        free_valid[lane] = 1'b1;
        free_node[lane]  = free_script.pop_front();
      end else if ((owned_list.size() != 0) && ($urandom_range(99) < free_percent)) begin
        node_t node;
        node = owned_list[$urandom_range(owned_list.size() - 1)];
        if (!(alloc_take[0] && alloc_node[0] == node) && !(alloc_take[1] && alloc_node[1] == node)) begin
          disown(node);
          free_valid[lane] = 1'b1;
          free_node[lane]  = node;
        end
      end
    end

    // Marks, at most one per channel in a clock, so no mark queue overflows
    begin
      bit used_chan [NumChannels];
      foreach (used_chan[chan]) used_chan[chan] = 1'b0;
      mark_valid = '0;
      for (int port = 0; port < MarkPorts && mark_script.size() != 0; port++) begin
        if (used_chan[node_chan(mark_script[0])]) break;
        used_chan[node_chan(mark_script[0])] = 1'b1;
        mark_valid[port] = 1'b1;
        mark_node[port]  = mark_script.pop_front();
      end
    end
  endtask

  task automatic idle(int clocks);
    repeat (clocks) step();
  endtask

  task automatic pulse_start();
    step();
    audit_start = 1'b1;
    step();
    audit_start = 1'b0;
  endtask

  task automatic drain_frees();
    while (free_script.size() != 0) step();
    idle(12);
  endtask

  // FreeNodes against the model, with traffic stopped. A lost channel keeps
  // up to its ready list and the slots it had filled.
  task automatic check_free(string where);
    int low;
    int lost_count;
    take_percent = 0;
    free_percent = 0;
    idle(40);
    low        = 0;
    lost_count = 0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (chan_lost[chan]) begin
        lost_count++;
      end else begin
        low += int'(NodesPerChan) - owned_in_chan[chan] - stuck_in_chan[chan];
      end
    end
    if (int'(free_nodes) < low || int'(free_nodes) > low + lost_count * ReadySlack) begin
      fail($sformatf("%s: FreeNodes %0d, model %0d to %0d", where, free_nodes, low,
                     low + lost_count * ReadySlack));
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (stack_lost[chan] != chan_lost[chan]) begin
        fail($sformatf("%s: channel %0d lost %0d, model %0d", where, chan, stack_lost[chan],
                       chan_lost[chan]));
      end
    end
    if (loss_expect.size() != 0) begin
      fail($sformatf("%s: loss of %0h not reported", where, loss_expect[0]));
      loss_expect.delete();
    end
  endtask

  // One peek of a word of the channel. A good word must show exactly the
  // nodes the bench holds.
  task automatic peek_check(string where, int word, bit broken);
    int start;
    peek_answered = 1'b0;
    peek_node     = word_node(word, 0);
    peek_valid    = 1'b1;
    start         = cycle;
    while (!peek_answered && cycle - start < 200) step();
    if (!peek_answered) begin
      fail($sformatf("%s: no answer to the peek of word %0d", where, word));
      peek_valid = 1'b0;
      return;
    end
    if (broken && (!peek_answer_error || peek_answer_used != '0)) begin
      fail($sformatf("%s: peek of broken word %0d answers error %0d used %h", where, word,
                     peek_answer_error, peek_answer_used));
    end
    if (!broken) begin
      if (peek_answer_error) fail($sformatf("%s: peek of word %0d answers an error", where, word));
      for (int bit_index = 0; bit_index < WordBits; bit_index++) begin
        if (peek_answer_used[bit_index] != owned[word_node(word, bit_index)]) begin
          fail($sformatf("%s: peek shows node %0h used %0d, held %0d", where,
                         word_node(word, bit_index), peek_answer_used[bit_index],
                         owned[word_node(word, bit_index)]));
        end
      end
    end
  endtask

  // Two bits of copy 0 flipped in both read replicas, so both lanes read the
  // error until the word is written again
  task automatic break_word(int word);
    dut.g_chan[Chan].u_chan.u_bitmap.g_owner[0].g_reader[0].u_ram.mem_q[word][3] ^= 1'b1;
    dut.g_chan[Chan].u_chan.u_bitmap.g_owner[0].g_reader[0].u_ram.mem_q[word][70] ^= 1'b1;
    dut.g_chan[Chan].u_chan.u_bitmap.g_owner[0].g_reader[1].u_ram.mem_q[word][3] ^= 1'b1;
    dut.g_chan[Chan].u_chan.u_bitmap.g_owner[0].g_reader[1].u_ram.mem_q[word][70] ^= 1'b1;
    broken_word[word] = 1'b1;
  endtask

  function automatic node_t held_in(int word, int skip = 0);
    for (int bit_index = WordBits - 1; bit_index >= 0; bit_index--) begin
      if (owned[word_node(word, bit_index)]) begin
        if (skip == 0) return word_node(word, bit_index);
        skip--;
      end
    end
    return '1;
  endfunction

  function automatic bit listed(node_t node, node_t nodes [$]);
    foreach (nodes[pos]) begin
      if (nodes[pos] == node) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Marks of every held node but the given ones, which follow one at a time
  task automatic mark_held(node_t last [$]);
    node_t snapshot [$];
    foreach (owned_list[pos]) begin
      if (!listed(owned_list[pos], last)) snapshot.push_back(owned_list[pos]);
    end
    snapshot.shuffle();
    foreach (snapshot[pos]) mark_script.push_back(snapshot[pos]);
    while (mark_script.size() != 0) step();
    idle(8);
    foreach (last[pos]) begin
      mark_script.push_back(last[pos]);
      idle(16);
    end
  endtask

  task automatic sweep(string name);
    int clocks;
    step();
    audit_sweep = 1'b1;
    step();
    audit_sweep = 1'b0;
    clocks = 0;
    while (!sweep_done && clocks < SweepLimit) begin
      step();
      clocks++;
    end
    if (!sweep_done) fail($sformatf("%s: sweep not done after %0d clocks", name, clocks));
    $display("[%0d] %s: sweep of %0d clocks returned %0d nodes", cycle, name, clocks, returned);
    idle(8);
    if (audit_busy) fail($sformatf("%s: audit busy after the sweep", name));
  endtask

  // Audit with every held node marked, then a sweep with nothing moving
  task automatic audit(string name);
    node_t none [$];
    take_percent = 0;
    free_percent = 0;
    idle(20);
    pulse_start();
    idle(3);
    mark_held(none);
    sweep(name);
  endtask

  task automatic reset_phase();
    rst_n = 1'b0;
    foreach (owned[node]) begin
      owned[node] = 1'b0;
      stuck[node] = 1'b0;
    end
    owned_list.delete();
    free_script.delete();
    mark_script.delete();
    loss_expect.delete();
    conflict_expect.delete();
    foreach (owned_in_chan[chan]) begin
      owned_in_chan[chan] = 0;
      stuck_in_chan[chan] = 0;
      max_index[chan]     = -1;
      chan_lost[chan]     = 1'b0;
    end
    foreach (broken_word[word]) begin
      broken_word[word]  = 1'b0;
      doubles_seen[word] = 0;
    end
    take_percent = 0;
    free_percent = 0;
    free_valid   = '0;
    alloc_take   = '0;
    mark_valid   = '0;
    peek_valid   = 1'b0;
    peek_taken   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) step();
  endtask

  // Every node of the channel up to the given index is taken
  task automatic fill_to(int index);
    take_percent = 100;
    while (max_index[Chan] < index) step();
    take_percent = 0;
    idle(40);
  endtask

  // ---------------------------------------------------------------------------
  // Two broken words of one channel, the second found while the first waits
  // ---------------------------------------------------------------------------
  // The first word is repaired by the first audit. A second word above it
  // is found by the step of that rebuild, which ends in a new loss; one below
  // it is passed over, so the rebuild completes without its nodes and the
  // next free of one of them loses the channel. The next audit repairs it.
  task automatic phase_two_words(string name, int first, int second);
    node_t       early [$];
    node_t       node;
    int          rebuilds_before;
    int          losses_before;
    node_count_t free_before;

    reset_phase();
    fill_to(2 * WordBits + 8);

    // Frees while both words are good return their nodes to the lists
    for (int k = 0; k < 6; k++) begin
      node = held_in(first, 2 * k);
      disown(node);
      free_script.push_back(node);
    end
    drain_frees();
    check_free($sformatf("%s: before the errors", name));

    // The first word: a free reads the error and the channel is lost
    losses_before = losses_seen;
    break_word(first);
    node = held_in(first);
    disown(node);
    loss_expect.push_back(word_node(first, 0));
    free_script.push_back(node);
    drain_frees();
    check_free($sformatf("%s: first word broken", name));
    peek_check(name, first, 1'b1);
    peek_check(name, 2, 1'b0);

    // The second word: refused, not remembered, and no second loss
    break_word(second);
    node = held_in(second);
    disown(node);
    set_stuck(node);
    free_script.push_back(node);
    drain_frees();
    check_free($sformatf("%s: second word broken", name));
    peek_check(name, second, 1'b1);
    if (losses_seen != losses_before + 1) begin
      fail($sformatf("%s: %0d losses after two broken words", name, losses_seen - losses_before));
    end

    // First audit
    rebuilds_before = int'(rebuilds);
    if (second > first) loss_expect.push_back(word_node(second, 0));
    audit($sformatf("%s: first audit", name));
    if (second > first) begin
      check_free($sformatf("%s: lost again after the first audit", name));
      if (int'(rebuilds) != rebuilds_before) fail($sformatf("%s: rebuild counted", name));
    end else begin
      chan_lost[Chan] = 1'b0;
      check_free($sformatf("%s: rebuilt without the second word", name));
      if (int'(rebuilds) != rebuilds_before + 1) fail($sformatf("%s: no rebuild counted", name));
      peek_check(name, first, 1'b0);

      // The next free in the second word loses the channel again
      node = held_in(second);
      disown(node);
      loss_expect.push_back(word_node(second, 0));
      free_script.push_back(node);
      drain_frees();
      check_free($sformatf("%s: later free in the second word", name));
    end
    if (doubles_seen[second] == 0) fail($sformatf("%s: no event on the second word", name));

    // Second audit: the second word is repaired and every node is back
    rebuilds_before = int'(rebuilds);
    losses_before   = losses_seen;
    free_before     = free_nodes;
    audit($sformatf("%s: second audit", name));
    clear_stuck();
    chan_lost[Chan]     = 1'b0;
    broken_word[first]  = 1'b0;
    broken_word[second] = 1'b0;
    check_free($sformatf("%s: second word repaired", name));
    if (int'(free_nodes) != int'(NumNodes) - owned_list.size()) begin
      fail($sformatf("%s: FreeNodes %0d, %0d held", name, free_nodes, owned_list.size()));
    end
    if (int'(free_nodes) != int'(free_before) + int'(returned)) begin
      fail($sformatf("%s: FreeNodes rose by %0d, returned %0d", name,
                     int'(free_nodes) - int'(free_before), returned));
    end
    if (int'(rebuilds) != rebuilds_before + 1 || losses_seen != losses_before) begin
      fail($sformatf("%s: %0d rebuilds and %0d losses in the second audit", name,
                     int'(rebuilds) - rebuilds_before, losses_seen - losses_before));
    end
    peek_check(name, first, 1'b0);
    peek_check(name, second, 1'b0);

    // Traffic over the repaired words
    take_percent = 60;
    free_percent = 50;
    idle(3000);
    check_free($sformatf("%s: traffic after the repairs", name));
    if (int'(free_nodes) != int'(NumNodes) - owned_list.size()) begin
      fail($sformatf("%s: FreeNodes %0d after traffic, %0d held", name, free_nodes,
                     owned_list.size()));
    end
    $display("[%0d] %s: double-bit events %0d and %0d, FreeNodes %0d", cycle, name,
             doubles_seen[first], doubles_seen[second], free_nodes);
  endtask

  // ---------------------------------------------------------------------------
  // Stray frees of held nodes in a broken word, then their marks
  // ---------------------------------------------------------------------------
  // Each stray free is refused and remembered as freed. The mark that follows
  // must report the conflict and keep the node used through the repair, so
  // that the node is never handed out while it is held.
  task automatic phase_stray_free();
    node_t       node;
    node_t       stray [$];
    int          idle_clocks;
    int          rebuilds_before;

    reset_phase();
    fill_to(WordBits + 8);
    break_word(0);

    node = held_in(0);
    disown(node);
    loss_expect.push_back(word_node(0, 0));
    free_script.push_back(node);
    drain_frees();
    peek_check("stray free", 0, 1'b1);

    // One stray free before the audit, one after its start
    stray.push_back(held_in(0, 3));
    stray.push_back(held_in(0, 9));
    free_script.push_back(stray[0]);
    drain_frees();
    check_free("stray free: before the audit");
    conflict_expect[stray[0]] = 1'b1;
    conflict_expect[stray[1]] = 1'b1;

    take_percent = 0;
    free_percent = 0;
    idle(20);
    pulse_start();
    idle(3);
    free_script.push_back(stray[1]);
    drain_frees();
    mark_held(stray);
    rebuilds_before = int'(rebuilds);
    sweep("stray free");
    idle(8);
    if (conflict_expect.size() != 0) begin
      foreach (conflict_expect[missing]) begin
        fail($sformatf("stray free: no conflict for node %0h", missing));
      end
      conflict_expect.delete();
    end
    chan_lost[Chan] = 1'b0;
    broken_word[0]  = 1'b0;
    check_free("stray free: repaired");
    if (int'(free_nodes) != int'(NumNodes) - owned_list.size()) begin
      fail($sformatf("stray free: FreeNodes %0d, %0d held", free_nodes, owned_list.size()));
    end
    if (int'(rebuilds) != rebuilds_before + 1) fail("stray free: no rebuild counted");
    peek_check("stray free", 0, 1'b0);

    // Every free node is taken: a held node handed out fails the take
    take_percent = 100;
    idle_clocks  = 0;
    while (idle_clocks < 64) begin
      step();
      idle_clocks = (alloc_valid == '0) ? idle_clocks + 1 : 0;
    end
    take_percent = 0;
    idle(40);
    if (owned_list.size() != int'(NumNodes) || free_nodes != '0) begin
      fail($sformatf("stray free: %0d nodes taken, FreeNodes %0d", owned_list.size(),
                     free_nodes));
    end

    // The owners free them, the stray nodes among them, and all come back
    while (owned_list.size() != 0) begin
      node = owned_list.pop_front();
      owned[node] = 1'b0;
      owned_in_chan[node_chan(node)]--;
      free_script.push_back(node);
    end
    drain_frees();
    check_free("stray free: every node freed");
    $display("[%0d] stray free: %0d conflicts, double-bit events %0d", cycle, conflicts_seen,
             doubles_seen[0]);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    phase_two_words("second word above", 0, 1);
    phase_two_words("second word below", 1, 0);
    phase_stray_free();
    idle(20);
    if (errors == 0) begin
      $display("TEST PASSED bufm_repair");
    end else begin
      $display("TEST FAILED bufm_repair: %s", first_error);
    end
    $finish;
  end

endmodule
