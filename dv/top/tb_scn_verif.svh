// =============================================================================
// tb_scn_verif.svh : fresh bitmap scrub, stack drain rate, rebuild sweeps
// =============================================================================

  localparam int unsigned FreshWarmup     = 3000;
  localparam int unsigned FreshRounds     = 2;
  localparam int unsigned FreshRoundLimit = 300000;

  localparam int unsigned RateOpenChans   = 6;
  localparam int unsigned RateReadLatency = 40;
  localparam int unsigned RateRamp        = 1500;
  localparam int unsigned RateNearFull    = 64;
  localparam int unsigned RateSettle      = 100;
  localparam int unsigned RateTail        = 150;
  localparam int unsigned RateMinWindow   = 1000;
  localparam int unsigned RateMinPast     = 1000;
  localparam real         RateTolerance   = 0.01;

  // ---------------------------------------------------------------------------
  // Node use and on-chip stack levels
  // ---------------------------------------------------------------------------
  // A node never taken since reset still holds the link entry the RAM powered
  // up with. The on-chip stack counts tell when frees start to pass into the
  // link-memory stacks.
  bit          node_used [TotalNodes];
  longint      chan_takes [NumChannels];
  int unsigned onchip_count [NumChannels];
  longint      past_frees [NumChannels];
  bit          past_watch = 1'b0;

`ifndef TOP_LOOP
  always @(posedge clk)
    for (int slot = 0; slot < NumPipes; slot++)
      if (rst_n && u_nodes.alloc_take[slot] === 1'b1) begin
        node_used[u_nodes.alloc_node[slot]] = 1'b1;
        chan_takes[node_chan(u_nodes.alloc_node[slot])]++;
      end

  for (genvar c = 0; c < NumChannels; c++) begin : g_stack_watch
    always @(posedge clk) begin
      onchip_count[c] = int'(dut.u_core.u_bufm.g_chan[c].u_chan.g_local.u_local.count_q);
      if (past_watch && onchip_count[c] >= ctm_bufm_pkg::LocalStackDepth)
        for (int lane = 0; lane < NumPipes; lane++)
          if (u_nodes.free_valid[lane] === 1'b1 && u_nodes.free_ready[lane] === 1'b1 &&
              node_chan(u_nodes.free_node[lane]) == chan_t'(c))
            past_frees[c]++;
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Scrub of a broken bitmap word of fresh nodes
  // ---------------------------------------------------------------------------
  // First node of a word whose nodes were never taken, preferring one next to
  // a word in use, so that the channel's allocations may reach it. Returns -1
  // when every word has been used.
  function automatic longint fresh_word(output bit beside_used);
    longint found;
    found       = -1;
    beside_used = 0;
`ifndef TOP_LOOP
    for (int unsigned first = 0; first < TotalNodes; first += BitmapWordNodes) begin
      bit fresh;
      bit near;
      fresh = 1'b1;
      for (int unsigned node = first; node < first + BitmapWordNodes; node++)
        if (node_used[node] || !u_nodes.is_free(node_t'(node))) fresh = 1'b0;
      if (!fresh) continue;
      near = 1'b0;
      if (first % NodesPerChan != 0)
        for (int unsigned node = first - BitmapWordNodes; node < first; node++)
          if (node_used[node]) near = 1'b1;
      if (found < 0 || (near && !beside_used)) begin
        found       = first;
        beside_used = near;
      end
      if (beside_used) break;
    end
`endif
    return found;
  endfunction

  // Entries allowed around a broken bitmap word: the free-node manager's
  // double-bit errors on nodes of the word and its channel loss. A peek of
  // the word logs nothing, so a double-bit error of another unit that names
  // the word's first node comes from the peek. A check-bit event of any
  // other node of the word is a link entry the walker should have skipped.
  logic [31:0] fresh_lost_seen = '0;

  task automatic fresh_log_check(longint first, string where, output logic [31:0] status);
    logic [31:0] lost;
    logic [31:0] node;
    logic [63:0] entries[$];
    int unsigned false_events;
    int unsigned peek_events;
    log_take(entries, status, lost);
    false_events = 0;
    peek_events  = 0;
    foreach (entries[i]) begin
      node = entries[i][63:32];
      if (entries[i][31:28] == ErrEccDouble && entries[i][27:24] != UnitFreeNodes &&
          node == first)
        peek_events++;
      else if (entries[i][31:28] inside {ErrEccSingle, ErrEccDouble} &&
               entries[i][27:24] != UnitFreeNodes && node >= first &&
               node < first + BitmapWordNodes)
        false_events++;
      else if (entries[i][31:28] == ErrEccDouble && node >= first &&
               node < first + BitmapWordNodes)
        continue;
      else if (entries[i][31:28] == ErrStackLost && entries[i][27:24] == UnitFreeNodes &&
               node == first)
        continue;
      else
        model.fail($sformatf("%s: unexpected error log entry 0x%016h", where, entries[i]));
    end
    if (peek_events != 0)
      model.fail($sformatf("%s: %0d double-bit errors of the scrubber logged for the broken word",
                           where, peek_events));
    if (false_events != 0)
      model.fail($sformatf("%s: %0d check-bit events logged for link entries of the broken word",
                           where, false_events));
    if (lost != fresh_lost_seen)
      model.fail($sformatf("%s: LostEvents went from 0x%08h to 0x%08h, so the log is incomplete",
                           where, fresh_lost_seen, lost));
    fresh_lost_seen = lost;
  endtask

  // A word of nodes never taken since reset takes a double-bit error while
  // traffic runs, and the scrubber then walks at Scrub 0 for two whole rounds.
  // The link entries of such nodes hold whatever the RAM powered up with, so
  // the link walker must skip the word and log no check-bit event for its
  // nodes, and no corrected word may be written back (EccCorr stays 0). The
  // peek of the word logs no event and does not lose the channel, so when the
  // traffic never met the word, IrqStatus shows no code 2. Once the traffic
  // has left, the audit that follows the channel's loss must repair the word
  // and bring FreeNodes back to every node.
  task automatic run_scrub_fresh_bitmap();
    int unsigned queues[$];
    int unsigned chan;
    int unsigned returned;
    longint      first;
    longint      start;
    bit          beside_used;
    logic [31:0] passes;
    logic [31:0] data;
    logic [31:0] free_before;
    logic [31:0] free_after;
    logic [31:0] uncorrected;
    logic [31:0] status;
`ifdef TOP_LOOP
    model.fail("scrub_fresh_bitmap needs the design's free-node manager");
`else
    watchdog = cycle + 1000000;

    // Frames of two buffers or more keep the read bursts of build D unshared,
    // so that the scrubber alone is under test
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < 64; i++) queues.push_back(make_queue(p, i % NumClasses, 150 + i));
    traffic_on('{0, 1, 2, 3}, 0.5, '{257, 1500}, FreshRounds * FreshRoundLimit, queues);
    wait_clocks(FreshWarmup);

    first = fresh_word(beside_used);
    if (first < 0) begin
      model.fail("no bitmap word of nodes never taken");
      return;
    end
    chan = int'(node_chan(node_t'(first)));
    $display("[%0d] word at node 0x%0h of channel %0d, all nodes fresh, %s", cycle, first, chan,
             beside_used ? "beside a word in use" : "away from the words in use");
    flip_bitmap_double(first);

    // Two whole rounds at the fastest setting beside the traffic
    apb_write(RegScrub, 32'h0);
    apb_write(RegCtrl, 32'h1);
    apb_read(RegScrubPasses, passes);
    start = cycle;
    do begin
      wait_clocks(256);
      apb_read(RegScrubPasses, data);
    end while (data < passes + FreshRounds && cycle - start < FreshRounds * FreshRoundLimit);
    $display("[%0d] %0d scrub rounds in %0d clocks", cycle, data - passes, cycle - start);
    if (data < passes + FreshRounds)
      model.fail($sformatf("ScrubPasses rose by %0d in %0d clocks", data - passes, cycle - start));
    for (int p = 0; p < NumPorts; p++) model.gen[p].stop_cycle = cycle;
    apb_write(RegCtrl, 32'h0);
    drain();

    apb_read(RegEccCorrected, data);
    $display("[%0d] after the scrub: EccCorr %0d", cycle, data);
    if (data != 0)
      model.fail($sformatf("EccCorr reads %0d, so corrected words were written back", data));
    apb_read(RegEccUncorr, uncorrected);
    $display("[%0d] after the scrub: EccUncorr %0d", cycle, uncorrected);
    fresh_log_check(first, "after the scrub", status);

    // The audit after the channel's loss repairs the word. When the traffic
    // never met the word, only the peek found its error and the channel is
    // not lost, so the first sweep meets it after its audit began and leaves
    // the channel lost.
    apb_read(RegStackLost, data);
    $display("[%0d] StackLost 0x%08h before the audits", cycle, data);
    if (data != 0 && data != (32'h1 << chan))
      model.fail($sformatf("StackLost reads 0x%08h, only channel %0d may be lost", data, chan));
    if (!data[chan] && status[ErrEccDouble])
      model.fail($sformatf("a peek of the broken word logged code 2: IrqStatus 0x%08h, EccUncorr %0d",
                           status, uncorrected));
    if (!data[chan]) begin
      audit_once(returned);
      apb_read(RegStackLost, data);
      $display("[%0d] first audit returned %0d, StackLost 0x%08h", cycle, returned, data);
      if (data != (32'h1 << chan))
        model.fail($sformatf("StackLost reads 0x%08h after the sweep met the word, channel %0d lost expected",
                             data, chan));
    end
    read_free_settled(free_before);
    audit_once(returned);
    read_free_settled(free_after);
    $display("[%0d] repair: audit returned %0d, FreeNodes %0d before and %0d after", cycle,
             returned, free_before, free_after);
    if (free_before + returned != free_after)
      model.fail($sformatf("the audit returned %0d nodes, FreeNodes rose by %0d", returned,
                           free_after - free_before));
    if (free_after != TotalNodes)
      model.fail($sformatf("FreeNodes reads %0d after the repair, %0d nodes exist", free_after,
                           TotalNodes));
    bitmap_repaired("after the repair");
    fresh_log_check(first, "after the audits", status);

    // The repaired channel carries traffic again
    traffic_on('{0, 1, 2, 3}, 0.7, '{257, 1500}, 4000, queues);
    drain();
`endif
  endtask

  // ---------------------------------------------------------------------------
  // Drain of one-frame queues past the on-chip free stacks
  // ---------------------------------------------------------------------------
  // With every class paused, each ingress port sends one 64-byte frame at line
  // rate to each of the 4,096 queues of the opposite pipe's port, so every
  // frame takes a node of its own. Sixteen thousand frames would fill only
  // half of the on-chip stacks of sixteen channels, so ten channels are kept
  // out of allocation first, as lost channels, and the nodes of the other six
  // outnumber what their caches and on-chip stacks hold. The classes then
  // resume and the queues drain at line rate with no new traffic. Window A
  // runs while every free still lands on chip, window B once every stack of
  // the six is full, so its frees are pushed to the link-memory stacks. Each
  // port must carry in B at least 99 % of its Gb/s in A. The memory answers
  // reads in 40 clocks, because at 300 the read bursts of six channels bound
  // the drain below one node per clock and the stacks would never be the
  // limit.
  //
  // A channel is lost by two flipped bits in a bitmap word of fresh nodes,
  // which the sweep of an audit meets after the audit has begun, so the
  // channel stays lost until the next audit repairs the word (interface
  // specification, sections 11.3 and 11.5). Memory stalls cannot do the same,
  // because the channel choice evens out the takes once the stall ends.
  task automatic stack_log_clear(string where);
    logic [31:0] status;
    logic [31:0] lost;
    logic [63:0] entries[$];
    log_take(entries, status, lost);
    foreach (entries[i])
      if (!(entries[i][31:28] inside {ErrEccDouble, ErrStackLost}) ||
          entries[i][27:24] != UnitFreeNodes ||
          node_chan(node_t'(entries[i][32 +: NodeWidth])) >= NumChannels - RateOpenChans)
        model.fail($sformatf("%s: unexpected error log entry 0x%016h", where, entries[i]));
  endtask

  function automatic bit drain_low(longint base[NumPorts], int unsigned per_port);
    for (int p = 0; p < NumPorts; p++)
      if (longint'(per_port) - (egress_pkts[p] - base[p]) < RateTail) return 1;
    return 0;
  endfunction

  function automatic int unsigned open_stack_low();
    int unsigned low;
    low = ~0;
    for (int c = NumChannels - RateOpenChans; c < NumChannels; c++)
      if (onchip_count[c] < low) low = onchip_count[c];
    return low;
  endfunction

  function automatic int unsigned open_stack_high();
    int unsigned high;
    high = 0;
    for (int c = NumChannels - RateOpenChans; c < NumChannels; c++)
      if (onchip_count[c] > high) high = onchip_count[c];
    return high;
  endfunction

  task automatic run_stack_rate_64();
`ifndef TOP_D
    model.fail("stack_rate_64 needs the link-memory stacks of build D");
`elsif TOP_PNR
    model.fail("stack_rate_64 needs the link-memory stacks of build D");
`else
    int unsigned queues[NumPorts][$];
    int unsigned per_port;
    int unsigned depth;
    int unsigned capacity;
    longint      overflow;
    longint      base[NumPorts];
    longint      wire_start[NumPorts];
    longint      wire_a[NumPorts];
    longint      wire_b[NumPorts];
    longint      pkts_a;
    longint      pkts_b;
    longint      past_start;
    longint      past_b;
    longint      a_start;
    longint      a_stop;
    longint      b_start;
    longint      b_stop;
    longint      start;
    real         due;
    real         rate_a;
    real         rate_b;
    int unsigned returned;
    logic [31:0] data;
    logic [31:0] free_nodes;

    watchdog = cycle + 1000000;
    depth    = ctm_bufm_pkg::LocalStackDepth;
    capacity = depth + ctm_bufm_pkg::CacheDepth;
    per_port = NumClasses << QueueIndexWidth;
    $display("on-chip stack %0d nodes, cache %0d, %0d of %0d channels allocate during the fill",
             depth, ctm_bufm_pkg::CacheDepth, RateOpenChans, NumChannels);
    model.rd_latency = RateReadLatency;

    // Ten channels lost
    for (int c = 0; c < NumChannels - RateOpenChans; c++)
      flip_bitmap_double(longint'(c) * NodesPerChan + NodesPerChan - BitmapWordNodes);
    audit_once(returned);
    apb_read(RegStackLost, data);
    $display("[%0d] audit over the flipped words: StackLost 0x%08h", cycle, data);
    if (data != (32'h1 << (NumChannels - RateOpenChans)) - 1) begin
      model.fail($sformatf("StackLost reads 0x%08h, channels 0 to %0d lost expected", data,
                           NumChannels - RateOpenChans - 1));
      return;
    end
    stack_log_clear("channel losses");

    // Fill with every class paused
    pfc_pause = '1;
    model.set_pause('1);
    foreach (chan_takes[c]) chan_takes[c] = 0;
    start = cycle + 20;
    for (int p = 0; p < NumPorts; p++) begin
      for (int cls = 0; cls < NumClasses; cls++)
        for (int i = 0; i < (1 << QueueIndexWidth); i++)
          queues[p].push_back(make_queue(p ^ 2, cls, i));
      queues[p].shuffle();
      due = real'(start);
      for (int i = 0; i < queues[p].size(); i++) begin
        model.send(64, queues[p][i], p, ErrKindNone, longint'(due));
        due += real'(64 + WireOverhead) / PortBytesPerClock;
      end
    end

    wait_ingress_idle();
    wait_clocks(2000);
    overflow = 0;
    for (int c = 0; c < NumChannels; c++) begin
      $display("channel %2d: %0d nodes taken in the fill, %0d on the on-chip stack", c,
               chan_takes[c], onchip_count[c]);
      if (c >= NumChannels - RateOpenChans && chan_takes[c] > capacity)
        overflow += chan_takes[c] - capacity;
    end
    $display("[%0d] fill done: %0d nodes held, %0d beyond the caches and on-chip stacks of the six",
             cycle, u_nodes.held_count(), overflow);
    if (overflow < RateMinPast) begin
      model.fail($sformatf("only %0d nodes of the six channels lie beyond their on-chip stacks, %0d needed",
                           overflow, RateMinPast));
      pfc_pause = '0;
      model.set_pause('0);
      drain();
      return;
    end

    // Drain with no new traffic
    foreach (base[p]) base[p] = egress_pkts[p];
    foreach (past_frees[c]) past_frees[c] = 0;
    past_watch = 1;
    pfc_pause  = '0;
    model.set_pause('0);
    wait_clocks(RateRamp);

    // Window A: every free lands on chip
    a_start = cycle;
    foreach (wire_start[p]) wire_start[p] = egress_wire[p];
    pkts_a = egress_pkts[0] + egress_pkts[1] + egress_pkts[2] + egress_pkts[3];
    while (open_stack_high() + RateNearFull < depth && !drain_low(base, per_port))
      @(posedge clk);
    a_stop = cycle;
    foreach (wire_a[p]) wire_a[p] = egress_wire[p] - wire_start[p];
    pkts_a = egress_pkts[0] + egress_pkts[1] + egress_pkts[2] + egress_pkts[3] - pkts_a;

    // Window B: every stack of the open channels is full
    while (open_stack_low() < depth && !drain_low(base, per_port)) @(posedge clk);
    wait_clocks(RateSettle);
    b_start = cycle;
    foreach (wire_start[p]) wire_start[p] = egress_wire[p];
    pkts_b     = egress_pkts[0] + egress_pkts[1] + egress_pkts[2] + egress_pkts[3];
    past_start = 0;
    foreach (past_frees[c]) past_start += past_frees[c];
    while (!drain_low(base, per_port)) @(posedge clk);
    b_stop = cycle;
    foreach (wire_b[p]) wire_b[p] = egress_wire[p] - wire_start[p];
    pkts_b = egress_pkts[0] + egress_pkts[1] + egress_pkts[2] + egress_pkts[3] - pkts_b;
    past_b = -past_start;
    foreach (past_frees[c]) past_b += past_frees[c];
    past_watch = 0;

    $display("[%0d] window A: %0d clocks from %0d, %0d packets, %0.3f per clock", cycle,
             a_stop - a_start, a_start, pkts_a, real'(pkts_a) / real'((a_stop > a_start) ? a_stop - a_start : 1));
    $display("[%0d] window B: %0d clocks from %0d, %0d packets, %0.3f per clock, %0d frees into channels with a full on-chip stack",
             cycle, b_stop - b_start, b_start, pkts_b,
             real'(pkts_b) / real'((b_stop > b_start) ? b_stop - b_start : 1), past_b);
    if (a_stop - a_start < RateMinWindow || b_stop - b_start < RateMinWindow) begin
      model.fail($sformatf("windows of %0d and %0d clocks, at least %0d each needed",
                           a_stop - a_start, b_stop - b_start, RateMinWindow));
    end else begin
      if (past_b < RateMinPast)
        model.fail($sformatf("%0d frees into full on-chip stacks in window B, at least %0d needed",
                             past_b, RateMinPast));
      for (int p = 0; p < NumPorts; p++) begin
        rate_a = iso_gbps(wire_a[p], a_stop - a_start);
        rate_b = iso_gbps(wire_b[p], b_stop - b_start);
        $display("port %0d: %6.2f Gb/s wire with the frees on chip, %6.2f past the on-chip stacks (%0.2f %%)",
                 p, rate_a, rate_b, 100.0 * (rate_b - rate_a) / rate_a);
        if (rate_b < (1.0 - RateTolerance) * rate_a)
          model.fail($sformatf("port %0d carried %5.2f Gb/s past the on-chip stacks against %5.2f on chip",
                               p, rate_b, rate_a));
      end
    end
    drain();

    // The next audit repairs the ten words and rebuilds their channels
    audit_once(returned);
    read_free_settled(free_nodes);
    apb_read(RegStackLost, data);
    $display("[%0d] repair: audit returned %0d, FreeNodes %0d, StackLost 0x%08h", cycle, returned,
             free_nodes, data);
    if (data != '0) model.fail($sformatf("StackLost reads 0x%08h after the repair", data));
    if (free_nodes != TotalNodes)
      model.fail($sformatf("FreeNodes reads %0d after the repair, %0d nodes exist", free_nodes,
                           TotalNodes));
    apb_read(RegRebuilds, data);
    if (data != NumChannels - RateOpenChans)
      model.fail($sformatf("Rebuilds reads %0d, %0d expected", data, NumChannels - RateOpenChans));
    stack_log_clear("after the repair");
`endif
  endtask

  // ---------------------------------------------------------------------------
  // Rebuild sweeps beside release marks and frees
  // ---------------------------------------------------------------------------
  localparam int unsigned StrayRounds      = 2;
  localparam int unsigned StrayLostChans   = 4;
  localparam int unsigned StrayFlipEntries = 4;
  localparam int unsigned StrayFillClocks  = 3000;
  localparam int unsigned StrayDrainClocks = 3000;
  localparam int unsigned StrayLossLimit   = 20000;
  localparam int unsigned StrayNearClocks  = 8;
  localparam real         StrayFlowLoad    = 0.7;
  localparam real         StrayFillLoad    = 0.9;

  int unsigned            stack_hit_count = 0;
  logic [NumChannels-1:0] stack_hit_mask  = '0;
  int unsigned            stack_hit_top [NumChannels];

`ifndef TOP_LOOP
  // Two bits flipped in each of the top entries of the on-chip stacks of the
  // masked channels. The newest push may still sit in the stack's write
  // register, so several entries are flipped to be sure one is in the RAM.
  for (genvar c = 0; c < NumChannels; c++) begin : g_stack_flip
    always @(stack_hit_count)
      if (stack_hit_mask[c]) begin
        stack_hit_top[c] = int'(dut.u_core.u_bufm.g_chan[c].u_chan.g_local.u_local.count_q);
        for (int entry = int'(stack_hit_top[c]) - int'(StrayFlipEntries);
             entry < int'(stack_hit_top[c]); entry++)
          if (entry >= 0) begin
            dut.u_core.u_bufm.g_chan[c].u_chan.g_local.u_local.u_ram.mem_q[entry][0] ^= 1'b1;
            dut.u_core.u_bufm.g_chan[c].u_chan.g_local.u_local.u_ram.mem_q[entry][4] ^= 1'b1;
          end
      end
  end

  // Clocks from the last audit mark of a node to its free, for the frees that
  // reach a lost channel while the sweep runs
  longint      stray_mark_at [TotalNodes];
  int unsigned stray_mark_audit [TotalNodes];
  bit          stray_sweeping = 1'b0;
  longint      stray_lost_frees = 0;
  longint      stray_gap_count [5];

  always @(posedge clk) begin
    if (rst_n && u_nodes.audit_running) begin
      for (int port = 0; port < AuditMarkPorts; port++)
        if (u_nodes.mark_valid[port] === 1'b1) begin
          stray_mark_at[u_nodes.mark_node[port]]    = cycle;
          stray_mark_audit[u_nodes.mark_node[port]] = u_nodes.audits;
        end
      for (int lane = 0; lane < NumPipes; lane++)
        if (stray_sweeping && u_nodes.free_valid[lane] === 1'b1 &&
            u_nodes.free_ready[lane] === 1'b1 && u_nodes.lost[node_chan(u_nodes.free_node[lane])]) begin
          node_t  node;
          longint gap;
          node = u_nodes.free_node[lane];
          stray_lost_frees++;
          if (stray_mark_audit[node] == u_nodes.audits && stray_mark_at[node] > 0) begin
            gap = cycle - stray_mark_at[node];
            if (gap == 0) stray_gap_count[0]++;
            else if (gap <= 2) stray_gap_count[1]++;
            else if (gap <= StrayNearClocks) stray_gap_count[2]++;
            else if (gap <= 64) stray_gap_count[3]++;
            else stray_gap_count[4]++;
          end
        end
    end
    if (rst_n && dut.u_core.u_bufm.audit_sweep_i === 1'b1) stray_sweeping = 1'b1;
    if (rst_n && u_nodes.sweep_done === 1'b1) stray_sweeping = 1'b0;
  end

  // Nodes that the checker holds free in the bitmap and out of the lists, on
  // channels that are not lost
  function automatic int unsigned stray_unlisted(output longint first);
    int unsigned count;
    count = 0;
    first = -1;
    for (int unsigned node = 0; node < TotalNodes; node++)
      if (u_nodes.state_q[node].name() == "NodeStranded" && !u_nodes.lost[node_chan(node_t'(node))]) begin
        if (first < 0) first = node;
        count++;
      end
    return count;
  endfunction
`endif

  task automatic stray_log_check(int unsigned round, logic [NumChannels-1:0] lost_mask);
    logic [31:0] status;
    logic [31:0] lost;
    logic [63:0] entries[$];
    int unsigned losses;
    log_take(entries, status, lost);
    losses = 0;
    foreach (entries[i])
      if (entries[i][31:28] == ErrStackLost && entries[i][27:24] == UnitFreeNodes &&
          node_index(node_t'(entries[i][32 +: NodeWidth])) == 0 &&
          lost_mask[node_chan(node_t'(entries[i][32 +: NodeWidth]))])
        losses++;
      else
        model.fail($sformatf("round %0d: unexpected error log entry 0x%016h", round, entries[i]));
    if (losses != $countones(lost_mask))
      model.fail($sformatf("round %0d: %0d stack losses logged, %0d channels lost", round, losses,
                           $countones(lost_mask)));
  endtask

  // Audits whose sweeps rebuild lost channels while released backlogs free
  // their nodes. Each round flips the top entries of four channels' on-chip
  // stacks and fills paused classes with one-node packets beside short
  // queues that keep flowing, so allocation pops the flipped entries and the
  // four channels lose their lists holding many nodes of the backlog. An
  // audit then walks every queue, and the backlog is released when the sweep
  // starts, so the frees of those nodes, each marked by its release record,
  // reach the lost channels while the sweep rebuilds them. After the sweep
  // every free node of a rebuilt channel must be listed. With the traffic
  // stopped, one more audit must leave FreeNodes at every node.
  task automatic run_rebuild_stray_mark();
`ifdef TOP_LOOP
    model.fail("rebuild_stray_mark needs the design's free-node manager");
`else
    int unsigned            rounds;
    int unsigned            flowing[$];
    int unsigned            backlog[$];
    int unsigned            both[$];
    int unsigned            returned;
    int unsigned            rebuilds;
    int unsigned            unlisted;
    logic [NumGroups-1:0]   paused;
    logic [NumChannels-1:0] targets;
    logic [NumChannels-1:0] lost_mask;
    logic [31:0]            data;
    logic [31:0]            done;
    logic [31:0]            free_before;
    logic [31:0]            free_after;
    longint                 first;
    longint                 start;
    longint                 sweep_at;
    longint                 frees_before;

    if (!$value$plusargs("stray_rounds=%d", rounds)) rounds = StrayRounds;
    watchdog = cycle + 250000 * rounds + 400000;

    // Short queues on classes 0 to 3 and a backlog on classes 4 to 7
    for (int p = 0; p < NumPorts; p++)
      for (int cls = 0; cls < NumClasses / 2; cls++)
        for (int i = 0; i < 32; i++) flowing.push_back(make_queue(p, cls, 3 * i + cls));
    for (int p = 0; p < NumPorts; p++)
      for (int cls = NumClasses / 2; cls < NumClasses; cls++)
        for (int i = 0; i < 128; i++) backlog.push_back(make_queue(p, cls, 200 + i));
    both = {flowing, backlog};
    paused = '0;
    for (int p = 0; p < NumPorts; p++)
      for (int cls = NumClasses / 2; cls < NumClasses; cls++) paused[p * NumClasses + cls] = 1'b1;

    // Nodes on every on-chip stack, pushed by the drain of a paused backlog
    pfc_pause = paused;
    model.set_pause(paused);
    traffic_on('{0, 1, 2, 3}, StrayFillLoad, '{64}, StrayFillClocks, both);
    wait_clocks(StrayFillClocks);
    traffic_on('{0, 1, 2, 3}, StrayFlowLoad, '{64}, rounds * 150000, flowing);
    pfc_pause = '0;
    model.set_pause('0);
    wait_clocks(StrayDrainClocks);
    apb_read(RegRebuilds, data);
    rebuilds = data[15:0];

    for (int unsigned round = 0; round < rounds; round++) begin
      // Flipped stack entries, popped by the fill of the paused backlog
      targets = '0;
      for (int j = 0; j < StrayLostChans; j++) begin
        int unsigned chan;
        chan = (round * StrayLostChans + j * 5) % NumChannels;
        if (onchip_count[chan] > StrayFlipEntries) targets[chan] = 1'b1;
        else $display("[%0d] round %0d: channel %0d skipped, %0d nodes on its on-chip stack", cycle,
                      round, chan, onchip_count[chan]);
      end
      stack_hit_mask = targets;
      @(negedge clk);
      stack_hit_count++;
      @(posedge clk);
      pfc_pause = paused;
      model.set_pause(paused);
      for (int p = 0; p < NumPorts; p++) begin
        model.gen[p].queues = both;
        model.gen[p].load   = StrayFillLoad;
      end
      wait_clocks(StrayFillClocks);
      for (int p = 0; p < NumPorts; p++) begin
        model.gen[p].queues = flowing;
        model.gen[p].load   = StrayFlowLoad;
      end
      start = cycle;
      do begin
        wait_clocks(50);
        apb_read(RegStackLost, data);
      end while ((data & targets) != targets && cycle - start < StrayLossLimit);
      lost_mask = data[NumChannels-1:0];
      $display("[%0d] round %0d: stack entries flipped in channels 0x%04h, StackLost 0x%04h, %0d nodes held",
               cycle, round, targets, lost_mask, u_nodes.held_count());
      if (lost_mask != targets)
        model.fail($sformatf("round %0d: StackLost reads 0x%04h, channels 0x%04h flipped", round,
                             lost_mask, targets));

      // The backlog drains while the sweep rebuilds the lost channels
      apb_read(RegAuditStatus, done);
      start        = cycle;
      frees_before = stray_lost_frees;
      apb_write(RegAuditCtrl, 32'h1);
      while (!stray_sweeping && cycle - start < AuditLimit) @(posedge clk);
      sweep_at  = cycle;
      pfc_pause = '0;
      model.set_pause('0);
      do begin
        wait_clocks(64);
        apb_read(RegAuditStatus, data);
      end while ((data[0] || data[31:16] == done[31:16]) && cycle - start < AuditLimit);
      if (data[0] || data[31:16] == done[31:16])
        model.fail($sformatf("round %0d: audit did not complete in %0d clocks", round, AuditLimit));
      wait_clocks(32);
      unlisted = stray_unlisted(first);
      $display("[%0d] round %0d: walk %0d clocks, sweep done after %0d, %0d frees into lost channels during it, %0d unlisted",
               cycle, round, sweep_at - start, cycle - sweep_at, stray_lost_frees - frees_before,
               unlisted);
      if (unlisted != 0)
        model.fail($sformatf("round %0d: %0d free nodes of rebuilt channels left out of the lists, first node 0x%0h (channel %0d)",
                             round, unlisted, first, node_chan(node_t'(first))));
      apb_read(RegStackLost, data);
      if (data != 0)
        model.fail($sformatf("round %0d: StackLost reads 0x%08h after the sweep", round, data));
      apb_read(RegRebuilds, data);
      rebuilds += $countones(lost_mask);
      if (data[15:0] != rebuilds)
        model.fail($sformatf("round %0d: Rebuilds reads %0d, %0d expected", round, data[15:0],
                             rebuilds));
      stray_log_check(round, lost_mask);
      wait_clocks(StrayDrainClocks);
    end

    $display("frees into lost channels during their sweeps: %0d; after a mark of the node in 0 clocks %0d, 1 to 2 %0d, 3 to %0d %0d, up to 64 %0d, more %0d",
             stray_lost_frees, stray_gap_count[0], stray_gap_count[1], StrayNearClocks,
             stray_gap_count[2], stray_gap_count[3], stray_gap_count[4]);

    // With the traffic stopped, one sweep restores FreeNodes
    for (int p = 0; p < NumPorts; p++) model.gen[p].stop_cycle = cycle;
    pfc_pause = '0;
    model.set_pause('0);
    drain();
    read_free_settled(free_before);
    audit_once(returned);
    read_free_settled(free_after);
    unlisted = stray_unlisted(first);
    $display("[%0d] final audit: FreeNodes %0d before, %0d returned, %0d after, %0d nodes out of the lists",
             cycle, free_before, returned, free_after, unlisted);
    if (free_after != TotalNodes)
      model.fail($sformatf("FreeNodes reads %0d after the final audit, %0d nodes exist", free_after,
                           TotalNodes));
    if (free_before + returned != free_after)
      model.fail($sformatf("the final audit returned %0d nodes, FreeNodes rose by %0d", returned,
                           free_after - free_before));
    if (unlisted != 0)
      model.fail($sformatf("%0d free nodes out of the lists after the final audit, first node 0x%0h",
                           unlisted, first));
    apb_read(RegStackLost, data);
    if (data != 0) model.fail($sformatf("StackLost reads 0x%08h at the end", data));
`endif
  endtask
