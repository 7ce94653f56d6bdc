// =============================================================================
// tb_scn_contain.svh : bitmap repair, quarantine retry and scrub scenarios
// =============================================================================

  localparam int unsigned BitmapWordNodes = 64;
  localparam int unsigned QuarTableSize   = 6;
  localparam int unsigned SevenQueues     = 7;
  localparam int unsigned FillPackets     = 24;
  localparam int unsigned UnitFreeNodes   = 3;
  localparam int unsigned UnitQueueMgr    = 4;
  localparam int unsigned UnitScheduler   = 10;
  localparam int unsigned UnitContain     = 11;

  int unsigned bitmap_hit_count = 0;
  int unsigned bitmap_hit_chan;
  int unsigned bitmap_hit_row;

`ifndef TOP_LOOP
  // ---------------------------------------------------------------------------
  // Double-bit error in one free-bitmap word
  // ---------------------------------------------------------------------------
  // The stored word is the exclusive OR of the two lane copies, so both read
  // copies of lane 0 take the same two flips and lane 1 is left alone.
  for (genvar c = 0; c < NumChannels; c++) begin : g_bitmap_double
    always @(bitmap_hit_count)
      if (bitmap_hit_chan == c) begin
        dut.u_core.u_bufm.g_chan[c].u_chan.u_bitmap.g_owner[0].g_reader[0].u_ram.mem_q[bitmap_hit_row][0] ^= 1'b1;
        dut.u_core.u_bufm.g_chan[c].u_chan.u_bitmap.g_owner[0].g_reader[0].u_ram.mem_q[bitmap_hit_row][1] ^= 1'b1;
        dut.u_core.u_bufm.g_chan[c].u_chan.u_bitmap.g_owner[0].g_reader[1].u_ram.mem_q[bitmap_hit_row][0] ^= 1'b1;
        dut.u_core.u_bufm.g_chan[c].u_chan.u_bitmap.g_owner[0].g_reader[1].u_ram.mem_q[bitmap_hit_row][1] ^= 1'b1;
      end
  end

  function automatic int unsigned bitmap_rows();
    return $size(dut.u_core.u_bufm.g_chan[0].u_chan.u_bitmap.g_owner[0].g_reader[0].u_ram.mem_q);
  endfunction
`endif

  task automatic flip_bitmap_double(longint first_node);
    bitmap_hit_chan = int'(node_chan(node_t'(first_node)));
    bitmap_hit_row  = int'(node_index(node_t'(first_node))) / BitmapWordNodes;
    @(negedge clk);
    bitmap_hit_count++;
    @(posedge clk);
    $display("[%0d] two bits flipped in bitmap word %0d of channel %0d (nodes 0x%0h to 0x%0h)",
             cycle, bitmap_hit_row, bitmap_hit_chan, first_node, first_node + BitmapWordNodes - 1);
  endtask

  // ---------------------------------------------------------------------------
  // Shared steps
  // ---------------------------------------------------------------------------
  // Empties the error log into a list of {node, code and unit} words and
  // clears the status bits, so the common end checks see an empty log
  task automatic log_take(output logic [63:0] entries[$], output logic [31:0] status,
                          output logic [31:0] lost);
    logic [31:0] count;
    logic [31:0] low;
    logic [31:0] high;
    entries.delete();
    apb_read(RegErrCount, count);
    for (int i = 0; i < int'(count[7:0]); i++) begin
      apb_read(RegErrLog0, low);
      apb_read(RegErrLog1, high);
      entries.push_back({high, low});
      apb_write(RegErrPop, 32'd1);
    end
    apb_read(RegIrqStatus, status);
    apb_read(RegLostEvents, lost);
    apb_write(RegIrqStatus, 32'hFFFF_FFFF);
    model.expected_errors.delete();
    $display("[%0d] error log held %0d entries, IrqStatus 0x%08h, LostEvents 0x%08h", cycle,
             entries.size(), status, lost);
  endtask

  function automatic int unsigned log_count(logic [63:0] entries[$], int unsigned code,
                                            int unsigned unit);
    int unsigned count;
    count = 0;
    foreach (entries[i]) if (entries[i][31:28] == code && entries[i][27:24] == unit) count++;
    return count;
  endfunction

  // Waits for every packet of the queues not listed to leave or be called a drop
  task automatic wait_others_left(int unsigned skip[$]);
    longint start;
    bit     busy;
    wait_ingress_idle();
    start = cycle;
    do begin
      wait_clocks(32);
      busy = 0;
      foreach (model.expect_q[q]) begin
        bit listed;
        listed = 0;
        foreach (skip[s]) if (skip[s] == q) listed = 1;
        if (!listed && !model.contain.holds(q))
          foreach (model.expect_q[q].items[i])
            if (model.expect_q[q].items[i].verdict == VerdictAdmit) busy = 1;
      end
    end while (busy && cycle - start < StuckLimit);
    if (busy) model.fail("packets of running queues still held after the traffic stopped");
    wait_clocks(300);
  endtask

  // Quarantine table: the queues that hold an entry and those flushed
  task automatic quar_table(output int unsigned queues[$], output int unsigned flushed[$]);
    logic [31:0] data;
    queues.delete();
    flushed.delete();
    for (int i = 0; i < QuarTableSize; i++) begin
      apb_read(RegQuarEntry + 4 * i, data);
      if (data[31]) queues.push_back(data[15:0]);
      if (data[31] && data[30]) flushed.push_back(data[15:0]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Double-bit error in a free-bitmap word
  // ---------------------------------------------------------------------------
  // Churns the free lists, then fills one paused queue beside the traffic
  task automatic bitmap_fill(output int unsigned queue, output int unsigned queues[$]);
    logic [NumGroups-1:0] pause;
    queue = make_queue(1, 2, 7);
    pause = '0;
    pause[queue >> QueueIndexWidth] = 1'b1;
    pfc_pause = pause;
    model.set_pause(pause);
    other_queues(NumPorts, queue >> QueueIndexWidth, 130, queues);
    traffic_on('{0, 1, 2, 3}, 0.6, '{64, 257, 1500}, 3000, queues);
    wait_clocks(1500);
    for (int i = 0; i < FillPackets; i++) model.send(1500, queue, i % NumPorts);
    wait_ingress_idle();
    wait_clocks(400);
  endtask

  // Every log entry is a double-bit error or a channel loss of the free-node
  // manager for a node of the word, and a loss names the word's first node
  task automatic bitmap_log_check(longint first, int unsigned losses);
    logic [31:0] status;
    logic [31:0] lost;
    logic [63:0] entries[$];
    log_take(entries, status, lost);
    if (log_count(entries, ErrEccDouble, UnitFreeNodes) == 0)
      model.fail("no double-bit error of the free-node manager was logged");
    if (log_count(entries, ErrStackLost, UnitFreeNodes) != losses)
      model.fail($sformatf("%0d channel losses logged, %0d expected",
                           log_count(entries, ErrStackLost, UnitFreeNodes), losses));
    foreach (entries[i]) begin
      if (!(entries[i][31:28] inside {ErrEccDouble, ErrStackLost}) ||
          entries[i][27:24] != UnitFreeNodes)
        model.fail($sformatf("unexpected error log entry 0x%016h", entries[i]));
      else if (entries[i][63:32] < first || entries[i][63:32] >= first + BitmapWordNodes)
        model.fail($sformatf("log entry 0x%016h names a node outside the flipped word",
                             entries[i]));
      else if (entries[i][31:28] == ErrStackLost && entries[i][63:32] != first)
        model.fail($sformatf("log entry 0x%016h does not name the word's first node",
                             entries[i]));
    end
    if (!status[ErrEccDouble]) model.fail($sformatf("IrqStatus 0x%08h lacks code 2", status));
  endtask

  // After the repair: no node out of the lists, the channel rebuilt once, and
  // FreeNodes at every node that is not held
  task automatic bitmap_repaired(string where);
    logic [31:0] free_nodes;
    logic [31:0] data;
`ifndef TOP_LOOP
    read_free_settled(free_nodes);
    $display("[%0d] %s: FreeNodes %0d, %0d nodes held", cycle, where, free_nodes,
             u_nodes.held_count());
    if (u_nodes.lost_count() != 0)
      model.fail($sformatf("%s: %0d nodes still out of the lists", where, u_nodes.lost_count()));
    if (free_nodes != TotalNodes - u_nodes.held_count())
      model.fail($sformatf("%s: FreeNodes reads %0d, %0d nodes are not held", where, free_nodes,
                           TotalNodes - u_nodes.held_count()));
    apb_read(RegStackLost, data);
    if (data != 0) model.fail($sformatf("%s: StackLost reads 0x%08h", where, data));
    apb_read(RegRebuilds, data);
    if (data != 1) model.fail($sformatf("%s: Rebuilds reads %0d", where, data));
`endif
  endtask

  // A paused queue is filled under traffic, and a bitmap word that holds one
  // of its nodes, free nodes and nodes of the running traffic takes two
  // flipped bits. Traffic runs on, so frees and allocation checks meet the
  // word and its channel is lost. Once the running queues are empty, one
  // audit must repair the word, rebuild the channel, return every node left
  // out of the lists, keep the paused queue's node in use, and bring
  // FreeNodes to every node but the queue's.
  task automatic run_bitmap_double();
    int unsigned          queue;
    int unsigned          queues[$];
    int unsigned          chan;
    int unsigned          free_nodes;
    int unsigned          other_nodes;
    int unsigned          lost_before;
    int unsigned          held;
    int unsigned          returned;
    longint               first;
    logic [31:0]          free_before;
    logic [31:0]          free_after;
    logic [31:0]          data;
`ifdef TOP_LOOP
    model.fail("bitmap_double needs the design's free-node manager");
`else
    if (bitmap_rows() != NodesPerChan / BitmapWordNodes)
      model.fail($sformatf("%0d bitmap rows per channel, %0d words expected", bitmap_rows(),
                           NodesPerChan / BitmapWordNodes));

    bitmap_fill(queue, queues);

    // Flip a mixed word while traffic runs
    traffic_on('{0, 1, 2, 3}, 0.7, '{64, 257, 1500, 9216}, 6000, queues);
    wait_clocks(800);
    first = u_nodes.mixed_word(queue_t'(queue), free_nodes, other_nodes);
    if (first < 0) begin
      model.fail("no bitmap word holds both a node of the paused queue and a free node");
      return;
    end
    chan = int'(node_chan(node_t'(first)));
    $display("[%0d] word at node 0x%0h: %0d free, %0d of other queues or in flight", cycle, first,
             free_nodes, other_nodes);
    flip_bitmap_double(first);
    wait_others_left('{queue});

    lost_before = u_nodes.lost_count();
    held        = u_nodes.held_count();
    apb_read(RegStackLost, data);
    $display("[%0d] before the audit: %0d nodes out of the lists, %0d held, StackLost 0x%08h",
             cycle, lost_before, held, data);
    if (data != (32'h1 << chan))
      model.fail($sformatf("StackLost reads 0x%08h, channel %0d lost expected", data, chan));
    apb_read(RegEccUncorr, data);
    if (data == 0) model.fail("EccUncorr stayed 0 after the bitmap flip");
    if (lost_before == 0) model.fail("no free or allocation check met the flipped word");

    // One audit with the traffic stopped and the queue still paused
    read_free_settled(free_before);
    audit_once(returned);
    read_free_settled(free_after);
    $display("[%0d] audit returned %0d, FreeNodes %0d before and %0d after, %0d nodes held",
             cycle, returned, free_before, free_after, u_nodes.held_count());
    if (free_before + returned != free_after)
      model.fail($sformatf("the audit returned %0d nodes, FreeNodes rose by %0d", returned,
                           free_after - free_before));
    bitmap_repaired("after the audit");

    // The repaired word serves frees and allocation again
    pfc_pause = '0;
    model.set_pause('0);
    traffic_on('{0, 1, 2, 3}, 0.7, '{64, 257, 1500}, 4000, queues);
    drain();

    apb_read(RegQuarStatus, data);
    if (data[2:0] != 0) model.fail($sformatf("QuarStatus reads 0x%08h after a bitmap error", data));
    bitmap_log_check(first, 1);
`endif
  endtask

  // The same word is flipped with the traffic stopped, just after an audit
  // has started, so the audit's own walk meets it first. The marks made
  // before the error are lost with the word, so that audit must leave the
  // channel lost, and the next audit must repair it.
  task automatic run_bitmap_double_late();
    int unsigned queue;
    int unsigned queues[$];
    int unsigned chan;
    int unsigned free_nodes;
    int unsigned other_nodes;
    int unsigned done;
    int unsigned returned;
    longint      first;
    longint      start;
    logic [31:0] data;
`ifdef TOP_LOOP
    model.fail("bitmap_double_late needs the design's free-node manager");
`else
    bitmap_fill(queue, queues);
    wait_others_left('{queue});
    first = u_nodes.mixed_word(queue_t'(queue), free_nodes, other_nodes);
    if (first < 0) begin
      model.fail("no bitmap word holds both a node of the paused queue and a free node");
      return;
    end
    chan = int'(node_chan(node_t'(first)));

    // Flip once the audit has begun, then let it end
    apb_read(RegAuditStatus, data);
    done = data[31:16];
    apb_write(RegAuditCtrl, 32'h1);
    do apb_read(RegAuditCtrl, data); while (data[0]);
    flip_bitmap_double(first);
    start = cycle;
    do begin
      wait_clocks(64);
      apb_read(RegAuditStatus, data);
    end while ((data[0] || data[31:16] == done) && cycle - start < AuditLimit);
    apb_read(RegStackLost, data);
    $display("[%0d] after the audit that met the error: StackLost 0x%08h, %0d nodes out of the lists",
             cycle, data, u_nodes.lost_count());
    if (data != (32'h1 << chan))
      model.fail($sformatf("StackLost reads 0x%08h, channel %0d lost expected", data, chan));

    // The next audit repairs the word
    audit_once(returned);
    $display("[%0d] second audit returned %0d", cycle, returned);
    bitmap_repaired("after the second audit");
    pfc_pause = '0;
    model.set_pause('0);
    traffic_on('{0, 1, 2, 3}, 0.7, '{64, 257, 1500}, 4000, queues);
    drain();
    bitmap_log_check(first, u_nodes.losses_seen());
`endif
  endtask

  // ---------------------------------------------------------------------------
  // Seven quarantines against a table of six
  // ---------------------------------------------------------------------------
  // Seven paused queues each take a double-bit error in the middle of their
  // chain. Once resumed, six are quarantined and flushed, and the seventh is
  // refused. Releasing the six frees the table, so the seventh must be
  // quarantined and flushed without a port flush. Traffic of other queues
  // runs throughout, and one audit afterwards restores FreeNodes.
  task automatic run_quar_seven();
    int unsigned          seven[$];
    int unsigned          queues[$];
    int unsigned          listed[$];
    int unsigned          flushed[$];
    int                   refused;
    link_write_t          targets[$];
    logic [NumGroups-1:0] pause;
    logic [31:0]          data;
    logic [31:0]          status;
    logic [31:0]          lost;
    logic [31:0]          entry;
    logic [63:0]          entries[$];
    longint               start;
    int unsigned          without_entry;

    seven = '{make_queue(0, 1, 21), make_queue(0, 5, 22), make_queue(1, 2, 23),
              make_queue(1, 6, 24), make_queue(2, 3, 25), make_queue(3, 0, 26),
              make_queue(3, 4, 27)};
    pause = '0;
    foreach (seven[i]) begin
      pause[seven[i] >> QueueIndexWidth] = 1'b1;
      model.contain.hold(seven[i], 1);
    end
    pfc_pause = pause;
    model.set_pause(pause);

    // Each queue alone while its link writes are recorded
    foreach (seven[i]) begin
      link_writes.delete();
      link_watch = 1;
      for (int n = 0; n < FillPackets; n++) model.send(1500, seven[i], (i + n) % NumPorts);
      wait_ingress_idle();
      wait_clocks(400);
      link_watch = 0;
      if (link_writes.size() < 4) begin
        model.fail($sformatf("too few link writes recorded for queue 0x%04h", seven[i]));
        return;
      end
      targets.push_back(link_writes[link_writes.size() / 2]);
    end
    foreach (targets[i]) flip_link_double(targets[i]);

    // Other groups of every port run beside them
    for (int p = 0; p < NumPorts; p++)
      for (int c = 0; c < NumClasses; c++)
        if (!pause[p * NumClasses + c]) queues.push_back(make_queue(p, c, 140 + 3 * c + p));
    traffic_on('{0, 1, 2, 3}, 0.5, '{64, 257, 1500}, 12000, queues);
    wait_clocks(200);
    pfc_pause = '0;
    model.set_pause('0);

    // Six entries flushed and one cause refused
    start = cycle;
    forever begin
      wait_clocks(64);
      apb_read(RegQuarStatus, status);
      quar_table(listed, flushed);
      if ((status[2:0] == QuarTableSize && flushed.size() == QuarTableSize && status[31:16] != 0) ||
          cycle - start > QuarLimit)
        break;
    end
    $display("[%0d] QuarStatus 0x%08h, %0d entries flushed", cycle, status, flushed.size());
    if (status[2:0] != QuarTableSize || flushed.size() != QuarTableSize || status[31:16] == 0) begin
      model.fail($sformatf("six flushed entries and a refusal expected, QuarStatus 0x%08h", status));
      return;
    end
    refused = -1;
    foreach (seven[i]) if (!(seven[i] inside {listed})) refused = seven[i];
    foreach (listed[i])
      if (!(listed[i] inside {seven}))
        model.fail($sformatf("queue 0x%04h holds a quarantine entry", listed[i]));
    if (refused < 0) begin
      model.fail("every planted queue holds an entry, one refusal expected");
      return;
    end
    $display("[%0d] queue 0x%04h was refused a quarantine entry", cycle, refused);

    // The first release hands its entry to the waiting queue
    apb_write(RegQuarRelease, listed[0]);
    model.contain.release_queue(model, listed[0]);
    wait_clocks(32);
    quar_table(listed, flushed);
    $display("[%0d] after one release %0d entries are in use", cycle, listed.size());
    if (!(refused inside {listed})) begin
      model.fail($sformatf("queue 0x%04h did not take the released entry", refused));
      return;
    end
    wait_quarantined(refused, 1, entry);
    $display("[%0d] waiting queue: QuarEntry 0x%08h", cycle, entry);
    if (entry[31] && entry[27:24] != ErrEccDouble)
      model.fail($sformatf("QuarEntry 0x%08h does not give cause code 2", entry));
    apb_read(RegPortFlush, data);
    if (data != 0) model.fail($sformatf("PortFlush reads 0x%08h", data));
    apb_read(RegQuarStatus, status);
    if (status[31:16] != 1)
      model.fail($sformatf("QuarStatus reads 0x%08h, one refusal expected", status));
    quar_table(listed, flushed);
    foreach (listed[i]) begin
      apb_write(RegQuarRelease, listed[i]);
      model.contain.release_queue(model, listed[i]);
    end
    drain();

    $display("[%0d] quarantined queues: %0d packets left, %0d with error EOP, %0d flushed", cycle,
             model.contain.left, model.contain.err_eops, model.contain.flushed);
    apb_read(RegQuarStatus, data);
    if (data[2:0] != 0) model.fail($sformatf("QuarStatus reads 0x%08h after the releases", data));
    apb_read(RegEccUncorr, data);
    if (data < SevenQueues) model.fail($sformatf("EccUncorr reads %0d after seven flips", data));
    audit_restores("after the seven flushes");

    // Counts are exact only while the log had room
    log_take(entries, status, lost);
    if (lost[15:0] == 0 && log_count(entries, ErrEccDouble, UnitQueueMgr) < SevenQueues)
      model.fail($sformatf("%0d double-bit errors of the queue manager logged, %0d planted",
                           log_count(entries, ErrEccDouble, UnitQueueMgr), SevenQueues));
    if (lost[15:0] == 0 && log_count(entries, ErrQuarantine, UnitContain) < SevenQueues)
      model.fail($sformatf("%0d quarantines logged, %0d planted",
                           log_count(entries, ErrQuarantine, UnitContain), SevenQueues));
    without_entry = 0;
    foreach (entries[i]) begin
      if (!(entries[i][31:28] inside {ErrEccDouble, ErrQuarantine}))
        model.fail($sformatf("unexpected error log entry 0x%016h", entries[i]));
      if (entries[i][31:28] == ErrQuarantine && entries[i][32 +: NodeWidth] == '1) without_entry++;
    end
    if (lost[15:0] == 0 && without_entry != 1)
      model.fail($sformatf("%0d quarantines logged without an entry, one expected", without_entry));
  endtask

  // ---------------------------------------------------------------------------
  // Scrub walk beside a held enqueue
  // ---------------------------------------------------------------------------
  // From reset, so that most nodes taken have never been written and their
  // link entries hold whatever the RAM powered up with. The scrubber runs at
  // Scrub 0 while line-rate traffic to fresh queues takes nodes. In build D
  // every memory channel stops its write and read handshakes for 400 clocks
  // in every 600, so write plans back up and the enqueue waits between the
  // take of a successor node and its link write. No check-bit event may be
  // logged and no packet may change. The node checker counts the scrub peeks
  // that showed such a node used, and build D requires one at least, so that
  // the run reaches the case. Build S has no port that holds its write path.
  task automatic run_scrub_enq_stall();
    int unsigned queues[$];
    logic [31:0] data;
    logic [31:0] passes;
    longint      clocks;
    clocks = 8400;
    apb_write(RegScrub, 32'h0);
    apb_write(RegCtrl, 32'h1);
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < 64; i++) queues.push_back(make_queue(p, i % NumClasses, 200 + i));
    traffic_on('{0, 1, 2, 3}, 1.0, '{257, 1500, 9216}, clocks, queues);
`ifndef TOP_S
    for (int phase = 0; phase < clocks / 600; phase++) begin
      wait_clocks(200);
      model.stalled_chans = NumChannels;
      wait_clocks(400);
      model.stalled_chans = 0;
    end
`endif
    drain();
    apb_write(RegCtrl, 32'h0);
    apb_read(RegScrubPasses, passes);
`ifndef TOP_LOOP
    $display("[%0d] %0d scrub rounds, %0d link entries first written over seven clocks after their take (longest %0d), %0d shown used by a peek before their write",
             cycle, passes, u_nodes.late_link_count(), u_nodes.longest_link_wait(),
             u_nodes.unwritten_peeks());
`ifndef TOP_S
    if (u_nodes.unwritten_peeks() == 0)
      model.fail("no scrub peek showed a taken node before its link write");
`endif
`endif
    apb_read(RegEccCorrected, data);
    if (data != 0) model.fail($sformatf("EccCorr reads %0d with no bit flipped", data));
    apb_read(RegEccUncorr, data);
    if (data != 0) model.fail($sformatf("EccUncorr reads %0d with no bit flipped", data));
    apb_read(RegQuarStatus, data);
    if (data != 0) model.fail($sformatf("QuarStatus reads 0x%08h with no bit flipped", data));
    ras_log_check('{}, '{});
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler events beyond its pipe queues
  // ---------------------------------------------------------------------------
  // Every row of every scheduler RAM holds a single-bit error, and 64-byte
  // frames at line rate reach 1,024 fresh queues per port, so each service
  // reads several flipped rows. The events of a pipe outrun its queue of
  // four, so LostEvents bits 31:16 must count, and every logged entry must be
  // a corrected error of the scheduler. No packet may change.
  task automatic run_sched_lost_events();
    int unsigned queues[$];
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] lost;
    logic [63:0] entries[$];
    flip_rows("sched");
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < 1024; i++) queues.push_back(make_queue(p, i % NumClasses, 300 + i / NumClasses));
    traffic_on('{0, 1, 2, 3}, 1.0, '{64}, 4000, queues);
    drain();

    log_take(entries, status, lost);
    apb_read(RegEccCorrected, data);
    $display("[%0d] EccCorr %0d", cycle, data);
    if (data == 0) model.fail("EccCorr stayed 0 with every scheduler row flipped");
    if (lost[31:16] == 0)
      model.fail($sformatf("LostEvents reads 0x%08h, scheduler events beyond its queues expected",
                           lost));
    if (log_count(entries, ErrEccSingle, UnitScheduler) == 0)
      model.fail("no corrected error of the scheduler was logged");
    foreach (entries[i])
      if (entries[i][31:28] != ErrEccSingle || entries[i][27:24] != UnitScheduler)
        model.fail($sformatf("unexpected error log entry 0x%016h", entries[i]));
    if (!status[ErrEccSingle]) model.fail($sformatf("IrqStatus 0x%08h lacks code 1", status));
    apb_read(RegEccUncorr, data);
    if (data != 0) model.fail($sformatf("EccUncorr reads %0d after single flips", data));
    apb_read(RegQuarStatus, data);
    if (data != 0) model.fail($sformatf("QuarStatus reads 0x%08h after single flips", data));
  endtask
