// =============================================================================
// tb_scn_sched.svh : fair sharing, class weights and shaper scenarios
// =============================================================================

  localparam int unsigned FairPktsA     = 14000;
  localparam int unsigned FairPktsB     = 8000;
  localparam int unsigned FairWindow    = 20000;
  localparam real         ShareTol      = 0.02;
  localparam int unsigned WeightWindow  = 8000;
  localparam int unsigned ShapeWarmup   = 20000;
  localparam int unsigned ShapeWindow   = 1000000;
  localparam real         ShapeTol      = 0.01;
  localparam int unsigned TabQuantum    = 0;

  // ---------------------------------------------------------------------------
  // Egress bytes per queue and per group
  // ---------------------------------------------------------------------------
  longint      pkt_bytes[NumPipes];
  longint      group_wire[NumGroups];
  longint      share_bytes[int unsigned];
  longint      share_pkts[int unsigned];
  bit          share_watch[int unsigned];
  int unsigned share_limit;
  int unsigned share_count;

  initial begin
    for (int pipe = 0; pipe < NumPipes; pipe++) pkt_bytes[pipe] = 0;
    for (int g = 0; g < NumGroups; g++) group_wire[g] = 0;
    share_limit = 0;
    share_count = 0;
  end

  always @(posedge clk) begin
    int unsigned queue;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (partner_live && m_tvalid[pipe] === 1'b1 && m_tready[pipe] === 1'b1) begin
        pkt_bytes[pipe] += $countones(m_tkeep[pipe]);
        if (m_tlast[pipe] === 1'b1) begin
          queue = m_tuser[pipe][QueueWidth-1:0];
          group_wire[queue >> QueueIndexWidth] += pkt_bytes[pipe] + WireOverhead;
          if (share_watch.exists(queue) && share_count < share_limit) begin
            share_bytes[queue] += pkt_bytes[pipe];
            share_pkts[queue]++;
            share_count++;
          end
          pkt_bytes[pipe] = 0;
        end
      end
    end
  end

  task automatic share_start(int unsigned queues[$], int unsigned limit);
    share_watch.delete();
    share_bytes.delete();
    share_pkts.delete();
    foreach (queues[i]) begin
      share_watch[queues[i]] = 1;
      share_bytes[queues[i]] = 0;
      share_pkts[queues[i]]  = 0;
    end
    share_count = 0;
    share_limit = limit;
  endtask

  task automatic share_wait(longint timeout);
    longint start;
    start = cycle;
    while (share_count < share_limit && cycle - start < timeout) @(posedge clk);
    if (share_count < share_limit)
      model.fail($sformatf("%0d of %0d packets left the watched queues in %0d clocks",
                           share_count, share_limit, timeout));
  endtask

  task automatic wait_ingress_idle();
    while (!model.generators_done() || g_pipe[0].u_src.current != null ||
           g_pipe[1].u_src.current != null)
      @(posedge clk);
  endtask

  task automatic tab_write(int unsigned table_id, int unsigned index, logic [31:0] data);
    logic [31:0] status;
    apb_write(RegTabWdata, data);
    apb_write(RegTabCtrl, 32'hC000_0000 | (table_id << 24) | index);
    do apb_read(RegTabCtrl, status); while (status[31]);
  endtask

  function automatic void check_share(string what, longint bytes, longint total, real expected);
    real share;
    share = real'(bytes) / real'(total);
    $display("[%0d] %s: %0d of %0d bytes, share %7.4f, expected %7.4f (%6.2f %%)", cycle, what,
             bytes, total, share, expected, 100.0 * (share / expected - 1.0));
    if (share > expected * (1.0 + ShareTol) || share < expected * (1.0 - ShareTol))
      model.fail($sformatf("%s took a byte share of %6.4f, %6.4f expected within 2 %%", what,
                           share, expected));
  endfunction

  // ---------------------------------------------------------------------------
  // Two equal-weight queues, 65 and 128-byte packets
  // ---------------------------------------------------------------------------
  // Both queues are filled while their class is paused and then served
  // together, so both stay backlogged over the whole window.
  task automatic run_fair_share();
    int unsigned qa;
    int unsigned qb;
    int unsigned group;
    int unsigned sent_a;
    longint      total;
    logic [NumGroups-1:0] pause;

    qa    = make_queue(0, 3, 10);
    qb    = make_queue(0, 3, 11);
    group = qa >> QueueIndexWidth;
    pause = '0;
    pause[group] = 1'b1;
    pfc_pause = pause;
    model.set_pause(pause);

    for (int i = 0; i < FairPktsA; i++) model.send(65, qa, i % 2);
    for (int i = 0; i < FairPktsB; i++) model.send(128, qb, 2 + i % 2);
    wait_ingress_idle();
    wait_clocks(500);
    sent_a = model.accepted;
    $display("[%0d] %0d packets queued, %0d dropped", cycle, model.accepted, model.dropped);

    share_start('{qa, qb}, FairWindow);
    pfc_pause = '0;
    model.set_pause('0);
    share_wait(400000);
    total = share_bytes[qa] + share_bytes[qb];
    $display("[%0d] first %0d packets: %0d of 65 bytes, %0d of 128 bytes", cycle, share_count,
             share_pkts[qa], share_pkts[qb]);
    if (share_pkts[qa] >= FairPktsA || share_pkts[qb] >= FairPktsB)
      model.fail("a queue ran empty inside the window");
    check_share("65-byte queue", share_bytes[qa], total, 0.5);
    check_share("128-byte queue", share_bytes[qb], total, 0.5);
    drain();
    if (model.received != FairPktsA + FairPktsB)
      model.fail($sformatf("%0d packets left, %0d sent", model.received, FairPktsA + FairPktsB));
  endtask

  // ---------------------------------------------------------------------------
  // Class weights 1:4:16 on one port
  // ---------------------------------------------------------------------------
  task automatic run_weights();
    int unsigned weights[$] = '{1, 4, 16};
    int unsigned counts[$]  = '{700, 2000, 7000};
    int unsigned queues[$];
    longint      total;
    logic [NumGroups-1:0] pause;

    pause = '0;
    foreach (weights[c]) begin
      queues.push_back(make_queue(1, c, 20 + c));
      apb_write(RegClassCfg + 4 * (NumClasses + c), weights[c] << 8);
      pause[NumClasses + c] = 1'b1;
    end
    commit_config();
    pfc_pause = pause;
    model.set_pause(pause);

    foreach (counts[c])
      for (int i = 0; i < counts[c]; i++) model.send(128, queues[c], (c + i) % NumPorts);
    wait_ingress_idle();
    wait_clocks(500);

    share_start(queues, WeightWindow);
    pfc_pause = '0;
    model.set_pause('0);
    share_wait(400000);
    total = 0;
    foreach (queues[c]) total += share_bytes[queues[c]];
    foreach (queues[c]) begin
      if (share_pkts[queues[c]] >= counts[c])
        model.fail($sformatf("class %0d ran empty inside the window", c));
      check_share($sformatf("class %0d weight %0d", c, weights[c]), share_bytes[queues[c]], total,
                  weight_share(weights, c));
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Shapers
  // ---------------------------------------------------------------------------
  // Class 1 of port 0 at 1 Gb/s with a 512-byte quantum and a 1 KB burst, class
  // 4 of port 1 at 25 Gb/s, and port 2 at 99 Gb/s. Each is offered more than
  // its rate for the whole window.
  task automatic run_shaper();
    int unsigned slow_group;
    int unsigned mid_group;
    int unsigned slow_queue;
    int unsigned fields[3];
    longint      start[3];
    longint      passed[3];
    real         expected;
    string       names[3] = '{"class 1 of port 0", "class 4 of port 1", "port 2"};
    longint      window;

    window = ShapeWindow;
    if ($test$plusargs("short")) window = 100000;
    watchdog   = cycle + ShapeWarmup + window + 400000;
    slow_queue = make_queue(0, 1, 7);
    slow_group = 1;
    mid_group  = NumClasses + 4;
    fields     = '{shaper_field(1.0), shaper_field(25.0), shaper_field(99.0)};
    tab_write(TabQuantum, slow_queue, 512);
    apb_write(RegShapeRate + 8 * slow_group, fields[0]);
    apb_write(RegShapeRate + 8 * slow_group + 4, 1024);
    apb_write(RegShapeRate + 8 * mid_group, fields[1]);
    apb_write(RegPortRate + 8 * 2, fields[2]);
    commit_config();

    model.gen[0].queues = '{slow_queue};
    model.gen[0].sizes  = '{240};
    model.gen[0].load   = 0.015;
    model.gen[1].queues = '{make_queue(1, 4, 8)};
    model.gen[1].sizes  = '{1500};
    model.gen[1].load   = 0.3;
    for (int p = 2; p < NumPorts; p++) begin
      model.gen[p].sizes = '{1500};
      model.gen[p].load  = (p == 2) ? 1.0 : 0.06;
      for (int c = 0; c < 4; c++) model.gen[p].queues.push_back(make_queue(2, c, 40 + c));
    end
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].stop_cycle = cycle + ShapeWarmup + window;
      model.gen[p].next_due   = real'(cycle);
    end

    wait_clocks(ShapeWarmup);
    start = '{group_wire[slow_group], group_wire[mid_group], egress_wire[2]};
    wait_clocks(window);
    passed = '{group_wire[slow_group] - start[0], group_wire[mid_group] - start[1],
              egress_wire[2] - start[2]};
    for (int s = 0; s < 3; s++) begin
      expected = shaper_bytes(fields[s], window);
      $display("[%0d] %s: %0d wire bytes in %0d clocks, %0.0f expected (%6.3f %%), %6.3f Gb/s",
               cycle, names[s], passed[s], window, expected, 100.0 * (real'(passed[s]) / expected - 1.0),
               real'(passed[s]) * 8.0 / (real'(window) * ClockNs));
      if (real'(passed[s]) > expected * (1.0 + ShapeTol) ||
          real'(passed[s]) < expected * (1.0 - ShapeTol))
        model.fail($sformatf("%s passed %0d wire bytes, %0.0f expected within 1 %%", names[s],
                             passed[s], expected));
    end

    // Shapers off to empty the backlog
    apb_write(RegShapeRate + 8 * slow_group, 0);
    apb_write(RegShapeRate + 8 * mid_group, 0);
    apb_write(RegPortRate + 8 * 2, 0);
    commit_config();
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Shadowed registers
  // ---------------------------------------------------------------------------
  // Writes a 1 to Commit. Tests that only need their settings in force
  // tolerate a block without the register and say so.
  task automatic commit_config(bit strict = 0);
    logic [31:0] unused;
    logic        err;
    apb_access(1'b1, RegCommit, 32'h1, unused, err);
    if (err && strict) model.fail("the Commit write returned pslverr");
    else if (err) $display("[%0d] Commit is not mapped, settings applied as written", cycle);
  endtask

  // A class shaper is written during traffic. Until the commit the class runs
  // at the offered rate, with Commit bit 1 set and the shadow copy read back,
  // and after it the class runs at the new rate.
  localparam int unsigned ShadowPhase = 40000;

  task automatic run_shadow();
    int unsigned group;
    int unsigned field;
    logic [31:0] data;
    longint      mark;
    real         rate_old;
    real         rate_new;
    real         expected;

    group = 5;
    field = shaper_field(5.0);
    model.gen[0].enable     = 1;
    model.gen[0].load       = 0.2;
    model.gen[0].sizes      = '{1500};
    model.gen[0].queues     = '{make_queue(0, 5, 3), make_queue(0, 5, 4)};
    model.gen[0].stop_cycle = cycle + 2 * ShadowPhase + 2000;
    model.gen[0].next_due   = real'(cycle);
    wait_clocks(2000);

    apb_write(RegShapeRate + 8 * group, field);
    apb_read(RegShapeRate + 8 * group, data);
    if (data[21:0] != field)
      model.fail($sformatf("ShapeRate reads 0x%08h, the shadow copy 0x%06h expected", data, field));
    apb_read(RegCommit, data);
    if (data[1:0] != 2'b10)
      model.fail($sformatf("Commit reads 0x%08h with a write pending, bit 1 expected", data));
    mark = group_wire[group];
    wait_clocks(ShadowPhase / 2);
    rate_old = real'(group_wire[group] - mark) * 8.0 / (real'(ShadowPhase / 2) * ClockNs);

    commit_config(1);
    apb_read(RegCommit, data);
    if (data[1:0] != 2'b00)
      model.fail($sformatf("Commit reads 0x%08h after the commit, 0 expected", data));
    wait_clocks(2000);
    mark = group_wire[group];
    wait_clocks(ShadowPhase);
    rate_new = real'(group_wire[group] - mark) * 8.0 / (real'(ShadowPhase) * ClockNs);
    expected = shaper_bytes(field, ShadowPhase) * 8.0 / (real'(ShadowPhase) * ClockNs);
    $display("[%0d] class 5 of port 0: %6.2f Gb/s before the commit, %6.2f after, %6.2f expected",
             cycle, rate_old, rate_new, expected);
    if (rate_old < 15.0)
      model.fail($sformatf("the class ran at %5.2f Gb/s before the commit, the 20 offered expected",
                           rate_old));
    if (rate_new > expected * 1.02 || rate_new < expected * 0.98)
      model.fail($sformatf("the class ran at %5.2f Gb/s after the commit, %5.2f expected",
                           rate_new, expected));
    apb_write(RegShapeRate + 8 * group, 0);
    commit_config(1);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Per-queue counters
  // ---------------------------------------------------------------------------
  localparam int unsigned TabEnqPkts   = 8;
  localparam int unsigned TabEnqBytes  = 9;
  localparam int unsigned TabDropPkts  = 10;
  localparam int unsigned TabDropBytes = 11;
  localparam int unsigned TabEcnPkts   = 12;

  longint left_pkts[int unsigned];
  longint left_bytes[int unsigned];
  longint left_ecn[int unsigned];
  longint left_run[NumPipes];

  initial for (int pipe = 0; pipe < NumPipes; pipe++) left_run[pipe] = 0;

  always @(posedge clk) begin
    int unsigned queue;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (partner_live && m_tvalid[pipe] === 1'b1 && m_tready[pipe] === 1'b1) begin
        left_run[pipe] += $countones(m_tkeep[pipe]);
        if (m_tlast[pipe] === 1'b1) begin
          queue = m_tuser[pipe][QueueWidth-1:0];
          if (!left_pkts.exists(queue)) begin
            left_pkts[queue]  = 0;
            left_bytes[queue] = 0;
            left_ecn[queue]   = 0;
          end
          left_pkts[queue]++;
          left_bytes[queue] += left_run[pipe];
          if (m_tuser[pipe][QueueWidth]) left_ecn[queue]++;
          left_run[pipe] = 0;
        end
      end
    end
  end

  task automatic tab_read(int unsigned table_id, int unsigned index, output longint value,
                          output bit restarted);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    apb_write(RegTabCtrl, 32'h8000_0000 | (table_id << 24) | index);
    do apb_read(RegTabCtrl, status); while (status[31]);
    apb_read(RegTabRdata, low);
    apb_read(RegTabRdataHi, high);
    value     = {12'b0, high[19:0], low};
    restarted = high[31];
  endtask

  // Packets of both pipes end together on one paused queue whose threshold
  // is low, so both pipes drop and mark on it in the same clocks. Expected
  // counts come from the packets sent and the packets seen leaving.
  task automatic run_counters();
    int unsigned queues[$];
    int unsigned hot;
    int unsigned group;
    int unsigned tables[5] = '{TabEnqPkts, TabEnqBytes, TabDropPkts, TabDropBytes, TabEcnPkts};
    string       names[5]  = '{"CntEnqPkts", "CntEnqBytes", "CntDropPkts", "CntDropBytes",
                               "CntEcnPkts"};
    longint      expected[5];
    longint      value;
    bit          restarted;
    int unsigned same_clock;
    tb_pkt       pkt;
    tb_pkt       pair[2];
    logic [NumGroups-1:0] pause;
    longint      due;

    hot   = make_queue(2, 6, 33);
    group = hot >> QueueIndexWidth;
    queues = '{hot, make_queue(1, 6, 34), make_queue(3, 2, 35), make_queue(0, 0, 36)};
    apb_write(RegClassCfg + 4 * group, 32'h0000_0108);
    apb_write(RegEcnCfg + 4 * group, 32'h8005_0020);
    commit_config();
    pause = '0;
    pause[group] = 1'b1;
    pfc_pause = pause;
    model.set_pause(pause);

    // Pairs from ingress ports 0 and 2, one per pipe, with equal length and time
    due = cycle + 20;
    for (int i = 0; i < 240; i++) begin
      for (int k = 0; k < 2; k++) begin
        pair[k] = model.make(257, hot, 2 * k);
        pair[k].ect = (i % 5) != 4;
        model.push(pair[k], due);
      end
      due += 24;
    end
    for (int i = 0; i < 60; i++) begin
      pkt = model.make(64 + 23 * i, queues[1 + i % 3], 1 + 2 * (i % 2));
      pkt.ect = 1;
      model.push(pkt, cycle + 20 + 90 * i);
    end
    wait_ingress_idle();
    wait_clocks(500);
    pfc_pause = '0;
    model.set_pause('0);
    drain();

    same_clock = 0;
    foreach (model.by_id[id])
      foreach (model.by_id[other])
        if (other > id && model.by_id[id].queue == hot && model.by_id[other].queue == hot &&
            model.by_id[id].eop_cycle == model.by_id[other].eop_cycle &&
            model.by_id[id].pipe != model.by_id[other].pipe)
          same_clock++;
    $display("[%0d] %0d pairs of packets ended on both pipes in one clock to queue 0x%04h", cycle,
             same_clock, hot);
    if (same_clock == 0) model.fail("no two packets of both pipes ended in one clock");

    foreach (queues[i]) begin
      expected = '{0, 0, 0, 0, 0};
      foreach (model.by_id[id]) begin
        pkt = model.by_id[id];
        if (pkt.queue == queues[i] && pkt.err_kind == ErrKindNone && pkt.eop_cycle > 0) begin
          expected[2]++;
          expected[3] += pkt.length;
        end
      end
      if (left_pkts.exists(queues[i])) begin
        expected[0] = left_pkts[queues[i]];
        expected[1] = left_bytes[queues[i]];
        expected[4] = left_ecn[queues[i]];
      end
      expected[2] -= expected[0];
      expected[3] -= expected[1];
      for (int t = 0; t < 5; t++) begin
        tab_read(tables[t], queues[i], value, restarted);
        $display("[%0d] queue 0x%04h %-12s %0d, expected %0d", cycle, queues[i], names[t], value,
                 expected[t]);
        if (value != expected[t] || restarted)
          model.fail($sformatf("queue 0x%04h %s reads %0d (restarted %0b), %0d expected",
                               queues[i], names[t], value, restarted, expected[t]));
      end
    end
    if (left_pkts[hot] == 0 || left_ecn[hot] == 0) model.fail("the hot queue passed no marked packet");
  endtask

  // ---------------------------------------------------------------------------
  // Egress order per port
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned queue;
    int unsigned id;
    int unsigned length;
    bit          ecn;
    longint      cycle;
  } egress_rec_t;

  egress_rec_t order_log[NumPorts][$];
  int unsigned order_run[NumPipes];
  int unsigned order_id[NumPipes];
  bit          order_first[NumPipes];

  initial for (int pipe = 0; pipe < NumPipes; pipe++) order_first[pipe] = 1;

  always @(posedge clk) begin
    int unsigned index;
    egress_rec_t rec;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (partner_live && m_tvalid[pipe] === 1'b1 && m_tready[pipe] === 1'b1) begin
        if (order_first[pipe]) begin
          order_run[pipe] = 0;
          if (!word_decode(m_tdata[pipe][63:0], order_id[pipe], index)) order_id[pipe] = 0;
        end
        order_run[pipe] += $countones(m_tkeep[pipe]);
        order_first[pipe] = m_tlast[pipe] === 1'b1;
        if (m_tlast[pipe] === 1'b1) begin
          rec = '{queue: m_tuser[pipe][QueueWidth-1:0], id: order_id[pipe], length: order_run[pipe],
                  ecn: m_tuser[pipe][QueueWidth], cycle: cycle};
          order_log[m_tdest[pipe]].push_back(rec);
        end
      end
    end
  end

  // Lengths of the runs of one queue among the packets of its port, from an
  // entry of the port's log on
  function automatic void queue_runs(int unsigned port, int unsigned queue, int unsigned from,
                                     output int unsigned runs[$], output int unsigned ahead);
    int unsigned length;
    runs.delete();
    ahead = 0;
    length = 0;
    for (int i = from; i < order_log[port].size(); i++) begin
      if (order_log[port][i].queue == queue) begin
        length++;
      end else begin
        if (length != 0) runs.push_back(length);
        if (runs.size() == 0 && length == 0) ahead++;
        length = 0;
      end
    end
    if (length != 0) runs.push_back(length);
  endfunction

  function automatic string runs_text(int unsigned runs[$]);
    string text;
    text = "";
    foreach (runs[i]) text = {text, $sformatf("%s%0d", (i == 0) ? "" : " ", runs[i])};
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Deficit corrections after a queue has left the round
  // ---------------------------------------------------------------------------
  // Queue A holds seven 1-byte packets and one large packet that starts in
  // the same node, so the large packet is charged far below its length and
  // its correction is large and positive. A's quantum fits the small packets
  // but not the large one, so the large packet is served alone in a later
  // round by a service that finds A empty, and its correction returns after
  // A has left. Queue B of the same class carries 1,500-byte packets with a
  // 30,000-byte quantum, whose turns fill the pause cap so that A's next
  // service waits until B's packets, and so the small packets before them,
  // have returned their corrections. The deficit that A keeps then sets how
  // many packets A takes in its first turn when it joins again.
  localparam int unsigned DwrrSmallPkts = 7;
  localparam int unsigned DwrrQuantumB  = 30000;
  localparam int unsigned DwrrLengthB   = 1500;
  localparam int unsigned DwrrRejoin    = 40;
  localparam int unsigned DwrrIdle      = 20000;
  localparam int unsigned DwrrTurnSlack = 240;

  tb_dwrr dwrr;

  task automatic run_dwrr_correction(bit idle, bit check_turns = 0);
    int unsigned qa;
    int unsigned qb;
    int unsigned group;
    int unsigned big;
    int unsigned quantum_a;
    int unsigned rejoin_length;
    int unsigned count_b;
    int unsigned from;
    int unsigned runs[$];
    int unsigned ahead;
    int unsigned expected_runs[$];
    int unsigned first;
    int unsigned second;
    int unsigned start_b;
    int unsigned turn_b;
    int unsigned run_b;
    int unsigned short_runs;
    int          taken;
    int unsigned rounds;
    tb_pkt       pkts_a[$];
    tb_pkt       pkts_b[$];
    tb_pkt       left_a[$];
    tb_pkt       pkt;
    logic [NumGroups-1:0] pause;

    dwrr          = new();
    qa            = make_queue(0, 2, 5);
    qb            = make_queue(0, 2, 6);
    op_trace_queues = '{qa, qb};
    group         = qa >> QueueIndexWidth;
    big           = idle ? 9216 : 2032;
    quantum_a     = idle ? 1768 : 1032;
    rejoin_length = idle ? 240 : 64;
    count_b       = idle ? 200 : 160;
    tab_write(TabQuantum, qa, quantum_a);
    tab_write(TabQuantum, qb, DwrrQuantumB);
    dwrr.set_quantum(qa, quantum_a);
    dwrr.set_quantum(qb, DwrrQuantumB);

    // Fill while paused, A first so that it leads the round
    pause = '0;
    pause[group] = 1'b1;
    pfc_pause = pause;
    model.set_pause(pause);
    for (int i = 0; i < DwrrSmallPkts; i++) pkts_a.push_back(model.make(1, qa, 0));
    pkts_a.push_back(model.make(big, qa, 0));
    foreach (pkts_a[i]) model.push(pkts_a[i]);
    wait_ingress_idle();
    wait_clocks(200);
    for (int i = 0; i < count_b; i++) pkts_b.push_back(model.make(DwrrLengthB, qb, 2));
    foreach (pkts_b[i]) model.push(pkts_b[i]);
    wait_ingress_idle();
    wait_clocks(500);
    dwrr.place(pkts_a);
    dwrr.place(pkts_b);

    // Rounds of A until it empties. The corrections of each turn are back
    // before A's next service, so they are applied between rounds.
    left_a = pkts_a;
    rounds = 0;
    while (left_a.size() != 0 && rounds < 20) begin
      dwrr.add_quantum(qa);
      taken = dwrr.serve(qa, left_a);
      if (taken < 0) begin
        model.fail($sformatf("the model cannot call A's turn in round %0d: %s", rounds,
                             dwrr.describe(qa)));
        break;
      end
      if (taken != 0) expected_runs.push_back(taken);
      for (int i = 0; i < taken; i++) begin
        pkt = left_a.pop_front();
        dwrr.correct(qa, pkt);
      end
      rounds++;
    end
    $display("[%0d] large packet charged %0d to %0d for %0d bytes, A keeps %s", cycle,
             dwrr.charge_lo[pkts_a[DwrrSmallPkts].id], dwrr.charge_hi[pkts_a[DwrrSmallPkts].id],
             big, dwrr.describe(qa));

    if (!idle) model.sink_stall_pct = 50;
    from = order_log[0].size();
    start_b = from;
    pfc_pause = '0;
    model.set_pause('0);
    while (!pkts_a[DwrrSmallPkts].left) @(posedge clk);
    queue_runs(0, qa, from, runs, ahead);
    $display("[%0d] A left the round in %0d rounds, runs of A %s, %0d expected", cycle, rounds,
             runs_text(runs), runs_text(expected_runs));
    if (runs_text(runs) != runs_text(expected_runs))
      model.fail($sformatf("A was served in runs of %s packets, %s expected", runs_text(runs),
                           runs_text(expected_runs)));

    // Rejoin: soon after leaving while B is still backlogged, or after an
    // idle spell with B refilled before A
    if (idle) begin
      drain();
      model.sink_stall_pct = 0;
      wait_clocks(DwrrIdle);
      pfc_pause = pause;
      model.set_pause(pause);
      pkts_b.delete();
      for (int i = 0; i < count_b; i++) pkts_b.push_back(model.make(DwrrLengthB, qb, 2));
      foreach (pkts_b[i]) model.push(pkts_b[i]);
      wait_ingress_idle();
      wait_clocks(200);
    end else begin
      wait_clocks(400);
    end
    pkts_a.delete();
    for (int i = 0; i < DwrrRejoin; i++) pkts_a.push_back(model.make(rejoin_length, qa, 0));
    dwrr.place(pkts_a);
    from = order_log[0].size();
    foreach (pkts_a[i]) model.push(pkts_a[i]);
    if (idle) begin
      wait_ingress_idle();
      wait_clocks(500);
      pfc_pause = '0;
      model.set_pause('0);
    end

    // The first turns after the rejoin. A turn that ends a round and the
    // queue's turn that starts the next show as one run at the port, so the
    // first run is the first turn that serves anything, alone or with the
    // turn after it.
    left_a  = pkts_a;
    first   = 0;
    second  = 0;
    for (int r = 0; r < 8 && second == 0; r++) begin
      dwrr.add_quantum(qa);
      taken = dwrr.serve(qa, left_a);
      if (taken < 0) begin
        model.fail($sformatf("the model cannot call A's turn %0d after the rejoin: %s", r,
                             dwrr.describe(qa)));
        break;
      end
      for (int i = 0; i < taken; i++) begin
        pkt = left_a.pop_front();
        dwrr.correct(qa, pkt);
      end
      if (taken != 0 && first == 0) first = taken;
      else if (taken != 0) second = taken;
    end
    drain();
    model.sink_stall_pct = 0;
    queue_runs(0, qa, from, runs, ahead);
    $display("[%0d] after the rejoin: %0d packets of B before A, runs of A %s, first run %0d or %0d expected",
             cycle, ahead, runs_text(runs), first, first + second);
    if (runs.size() == 0 || (runs[0] != first && runs[0] != first + second))
      model.fail($sformatf("A's first run after the rejoin has %0d packets, %0d or %0d expected",
                           (runs.size() == 0) ? 0 : runs[0], first, first + second));
    if (runs.size() < 2)
      model.fail("A did not reach a second turn while B was backlogged");
    foreach (dwrr.trace[i]) $display("  model: %s", dwrr.trace[i]);

    // A turn is served as consecutive services, so a run of B between two
    // runs of A holds at least one whole turn of B. B's corrections can take
    // up to one byte per buffer of each packet of a turn from its quantum.
    if (check_turns) begin
      turn_b     = (DwrrQuantumB - DwrrTurnSlack) / dwrr.charge_hi[pkts_b[0].id];
      short_runs = 0;
      run_b      = 0;
      for (int i = start_b; i < order_log[0].size(); i++) begin
        if (order_log[0][i].queue == qb) begin
          run_b++;
        end else begin
          if (run_b != 0 && run_b < turn_b && i > run_b + start_b) begin
            short_runs++;
            model.fail($sformatf("B left %0d packets between runs of A at clock %0d, one turn is %0d",
                                 run_b, order_log[0][i].cycle, turn_b));
          end
          run_b = 0;
        end
      end
      $display("[%0d] %0d runs of B between runs of A were shorter than one turn of %0d packets",
               cycle, short_runs, turn_b);
    end
    if (op_trace)
      foreach (order_log[0][i])
        $display("  egress %0d: queue 0x%04h pkt %0d len %0d at %0d", i, order_log[0][i].queue,
                 order_log[0][i].id, order_log[0][i].length, order_log[0][i].cycle);
  endtask

  // ---------------------------------------------------------------------------
  // One class shaper over many queues
  // ---------------------------------------------------------------------------
  // Class 3 of port 0 at 1 Gb/s with eight queues of 64-byte frames, offered
  // 2 Gb/s so that every queue stays backlogged through the window.
  localparam int unsigned ShapeQueues = 8;

  task automatic run_shaper_many_queues();
    int unsigned group;
    int unsigned field;
    longint      start;
    longint      passed;
    longint      window;
    real         expected;

    window   = ShapeWindow;
    if ($test$plusargs("short")) window = 100000;
    watchdog = cycle + ShapeWarmup + window + 400000;
    group    = 3;
    field    = shaper_field(1.0);
    apb_write(RegShapeRate + 8 * group, field);
    commit_config(1);

    model.gen[0].sizes = '{64};
    model.gen[0].load  = 0.02;
    for (int i = 0; i < ShapeQueues; i++) model.gen[0].queues.push_back(make_queue(0, 3, 50 + i));
    model.gen[0].enable     = 1;
    model.gen[0].stop_cycle = cycle + ShapeWarmup + window;
    model.gen[0].next_due   = real'(cycle);

    wait_clocks(ShapeWarmup);
    start = group_wire[group];
    wait_clocks(window);
    passed   = group_wire[group] - start;
    expected = shaper_bytes(field, window);
    $display("[%0d] class 3 of port 0, %0d queues: %0d wire bytes in %0d clocks, %0.0f expected (%6.3f %%), %6.4f Gb/s",
             cycle, ShapeQueues, passed, window, expected,
             100.0 * (real'(passed) / expected - 1.0),
             real'(passed) * 8.0 / (real'(window) * ClockNs));
    if (real'(passed) > expected * (1.0 + ShapeTol) || real'(passed) < expected * (1.0 - ShapeTol))
      model.fail($sformatf("the class passed %0d wire bytes, %0.0f expected within 1 %%", passed,
                           expected));

    apb_write(RegShapeRate + 8 * group, 0);
    commit_config(1);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Backlog events behind operations in flight
  // ---------------------------------------------------------------------------
  // The event buffer shows neither at the ports nor in a register, so the
  // test watches the dequeue unit of pipe 0 at its own ports: the operation
  // handshake, the commits and the backlog events it sends. A queue holds an
  // event behind its operation from a commit that arrives after the operation
  // was accepted until the response. Such a span counts as confirmed when the
  // queue's next event leaves after the response and before any later commit
  // or operation of the queue.
  localparam int unsigned BacklogQueues    = 96;
  localparam int unsigned BacklogWaves     = 3;
  localparam int unsigned BacklogLag       = 24;
  localparam int unsigned BacklogLagStep   = 8;
  localparam int unsigned BacklogOpQueue   = 16;
  localparam int unsigned BacklogTracked   = 32;
  localparam int unsigned BacklogChainPkts = 4096;
  localparam int unsigned BacklogTrickle   = 8;
  localparam int unsigned BacklogQuiet     = 64;
  localparam int unsigned BacklogSettle    = 400;
  localparam longint      BacklogTimeout   = 80000;

  typedef struct {
    int unsigned queue;
    longint      from;
    longint      closed;
    bit          confirmed;
  } bl_span_t;

  bit          bl_watch;
  longint      bl_accepted[int unsigned];
  longint      bl_committed[int unsigned];
  int unsigned bl_pending[int unsigned];
  bl_span_t    bl_spans[$];
  longint      bl_last_rsp;
  int unsigned bl_held_max;
  longint      bl_held_at;
  int unsigned bl_flight_max;
  int unsigned bl_early;
  longint      bl_pipe1_pkts;

  initial begin
    bl_watch      = 0;
    bl_held_max   = 0;
    bl_flight_max = 0;
    bl_early      = 0;
    bl_last_rsp   = 0;
    bl_pipe1_pkts = 0;
  end

  function automatic bit pipe0_queue(int unsigned queue);
    return (queue >> (ClassWidth + QueueIndexWidth + 1)) == 0;
  endfunction

`ifndef TOP_LOOP
  always @(posedge clk) begin
    int unsigned queue;
    if (bl_watch) begin
      // Responses close the spans of their queues
      if (dut.u_core.rsp_valid[0]) begin
        queue = dut.u_core.rsp[0].queue;
        if (bl_committed.exists(queue)) begin
          bl_pending[queue] = bl_spans.size();
          bl_spans.push_back('{queue: queue, from: bl_committed[queue], closed: cycle,
                               confirmed: 1'b0});
          bl_committed.delete(queue);
        end
        bl_accepted.delete(queue);
        bl_last_rsp = cycle;
      end

      // Accepted operations
      if (dut.u_core.op_valid[0] && dut.u_core.op_ready[0]) begin
        queue = dut.u_core.op[0].queue;
        bl_accepted[queue] = cycle;
        bl_pending.delete(queue);
      end

      // Commits, both lanes
      for (int lane = 0; lane < NumPipes; lane++) begin
        if (dut.u_core.u_qm.g_deq[0].u_deq.commit_valid_i[lane]) begin
          queue = dut.u_core.u_qm.g_deq[0].u_deq.commit_i[lane].queue;
          if (pipe0_queue(queue)) begin
            if (bl_accepted.exists(queue) && bl_accepted[queue] < cycle &&
                !bl_committed.exists(queue))
              bl_committed[queue] = cycle;
            bl_pending.delete(queue);
          end
        end
      end

      // Events sent
      if (dut.u_core.u_qm.g_deq[0].u_deq.bl_valid_o) begin
        queue = dut.u_core.u_qm.g_deq[0].u_deq.bl_queue_o;
        if (bl_pending.exists(queue)) begin
          bl_spans[bl_pending[queue]].confirmed = 1'b1;
          bl_pending.delete(queue);
        end
        if (bl_committed.exists(queue) && bl_committed[queue] < cycle) bl_early++;
      end

      if (bl_committed.num() > bl_held_max) begin
        bl_held_max = bl_committed.num();
        bl_held_at  = cycle;
      end
      if (bl_accepted.num() > bl_flight_max) bl_flight_max = bl_accepted.num();

      if (m_tvalid[1] === 1'b1 && m_tready[1] === 1'b1 && m_tlast[1] === 1'b1) bl_pipe1_pkts++;
    end
  end
`endif

  // Most confirmed spans open in one clock
  function automatic int unsigned bl_confirmed_max();
    int unsigned best;
    int unsigned count;
    best = 0;
    foreach (bl_spans[i]) begin
      if (!bl_spans[i].confirmed) continue;
      count = 0;
      foreach (bl_spans[k])
        if (bl_spans[k].confirmed && bl_spans[k].from <= bl_spans[i].from &&
            bl_spans[k].closed > bl_spans[i].from)
          count++;
      if (count > best) best = count;
    end
    return best;
  endfunction

  function automatic void bl_reset();
    bl_accepted.delete();
    bl_committed.delete();
    bl_pending.delete();
    bl_spans.delete();
    bl_held_max   = 0;
    bl_flight_max = 0;
    bl_early      = 0;
  endfunction

  task automatic run_backlog_events_32();
    int unsigned queues[$];
    int unsigned fresh[$];
    int unsigned long_queue;
    int unsigned next_fresh;
    int unsigned held_queues[$];
    int unsigned hold_flight;
    int unsigned waves_held;
    int unsigned waves_flight;
    int unsigned waves_confirmed;
    int unsigned hold_confirmed;
    longint      hold_start;
    longint      hold_end;
    longint      pipe1_start;
    longint      wire1_start;
    longint      limit;
    real         pipe1_gbps;
    tb_pkt       pkts[$];
    tb_pkt       seconds[$];
    tb_pkt       pkt;
    longint      due;
    logic [31:0] data;
    logic [NumGroups-1:0] pause;

    // -------------------------------------------------------------------------
    // Phase 1: waves of fresh queues with traffic flowing
    // -------------------------------------------------------------------------
    // The queues space their packets 24 to 80 clocks apart, so that some land
    // while the operation for the packet before is in flight.
    for (int i = 0; i < BacklogQueues; i++)
      queues.push_back(make_queue(i % 2, (i / 2) % NumClasses, 200 + i));
    model.gen[2].sizes  = '{64, 1500};
    model.gen[2].load   = 0.8;
    model.gen[2].enable = 1;
    for (int i = 0; i < 40; i++)
      model.gen[2].queues.push_back(make_queue(2 + i % 2, i % NumClasses, 300 + i));
    model.gen[2].stop_cycle = cycle + 2000;
    model.gen[2].next_due   = real'(cycle);

    bl_watch = 1;
    due = cycle + 20;
    for (int w = 0; w < BacklogWaves; w++)
      foreach (queues[i]) begin
        pkts.push_back(model.make(64, queues[i], i % NumPorts));
        model.push(pkts[pkts.size()-1],
                   due + (BacklogLag + BacklogLagStep * (i % 8)) * w + i / 2);
      end
    drain();
    waves_held      = bl_held_max;
    waves_flight    = bl_flight_max;
    waves_confirmed = bl_confirmed_max();
    $display("[%0d] waves: at most %0d operations in flight on pipe 0, at most %0d queues with a commit during their operation (clock %0d), %0d of them confirmed by a later event, %0d events sent during the operation",
             cycle, waves_flight, waves_held, bl_held_at, waves_confirmed, bl_early);

    // -------------------------------------------------------------------------
    // Phase 2: the executor held by an audit walk
    // -------------------------------------------------------------------------
    // A long chain on a paused queue holds the pipe's executor while the audit
    // walks it. Fresh queues of the pipe trickle in until the op queue is full
    // and no response has come for a while, and then every queue with an
    // operation in flight takes a second packet, which commits during it.
    bl_reset();
    long_queue = make_queue(0, 0, 0);
    pause      = '0;
    pause[long_queue >> QueueIndexWidth] = 1'b1;
    pfc_pause = pause;
    model.set_pause(pause);
    for (int i = 0; i < BacklogChainPkts; i++) model.send(1500, long_queue, i % NumPorts);
    wait_ingress_idle();
    wait_clocks(500);

    for (int port = 0; port < 2; port++)
      for (int cls = 0; cls < NumClasses; cls++)
        if (port != 0 || cls != 0)
          for (int i = 0; i < 256; i++) fresh.push_back(make_queue(port, cls, 400 + i));
    model.gen[2].queues.delete();
    for (int i = 0; i < 40; i++)
      model.gen[2].queues.push_back(make_queue(2 + i % 2, i % NumClasses, 300 + i));
    model.gen[2].load       = 0.5;
    model.gen[2].stop_cycle = cycle + BacklogTimeout + 4000;
    model.gen[2].next_due   = real'(cycle);

    apb_write(RegAuditCtrl, 32'h1);
    limit       = cycle + BacklogTimeout;
    next_fresh  = 0;
    hold_start  = 0;
    hold_flight = 0;
    while (cycle < limit && hold_start == 0) begin
      model.push(model.make(64, fresh[next_fresh % fresh.size()], next_fresh % 2), cycle);
      next_fresh++;
      wait_clocks(BacklogTrickle);
      if (bl_accepted.num() >= BacklogOpQueue && cycle - bl_last_rsp >= BacklogQuiet)
        hold_start = cycle;
    end
    if (hold_start == 0) begin
      model.gen[2].stop_cycle = cycle;
      model.fail($sformatf("the executor was not seen held within %0d clocks of the audit start",
                           BacklogTimeout));
    end else begin
      pipe1_start = bl_pipe1_pkts;
      wire1_start = egress_wire[2] + egress_wire[3];
      hold_flight = bl_accepted.num();
      foreach (bl_accepted[queue]) held_queues.push_back(queue);
      foreach (held_queues[i]) begin
        pkt = model.make(64, held_queues[i], i % NumPorts);
        seconds.push_back(pkt);
        model.push(pkt, cycle);
      end
      $display("[%0d] executor held: %0d operations in flight, %0d fresh queues sent, second packets to each",
               cycle, bl_accepted.num(), next_fresh);
      while (bl_last_rsp < hold_start && cycle < limit) @(posedge clk);
      hold_end = cycle;
      model.gen[2].stop_cycle = cycle;
      pipe1_gbps = real'(egress_wire[2] + egress_wire[3] - wire1_start) * 8.0 /
                   (real'(hold_end - hold_start + 1) * ClockNs);
      $display("[%0d] held from clock %0d to %0d, pipe 1 sent %0d packets meanwhile (%6.2f Gb/s, %6.2f offered)",
               cycle, hold_start, hold_end, bl_pipe1_pkts - pipe1_start, pipe1_gbps,
               100.0 * model.gen[2].load);
      if (hold_end - hold_start < BacklogSettle)
        model.fail($sformatf("the executor was held for only %0d clocks", hold_end - hold_start));
      if (pipe1_gbps < 0.5 * 100.0 * model.gen[2].load)
        model.fail($sformatf("pipe 1 sent %5.2f Gb/s while pipe 0 held its events", pipe1_gbps));
    end

    pfc_pause = '0;
    model.set_pause('0);
    drain();
    bl_watch = 0;
    hold_confirmed = bl_confirmed_max();
    do begin
      wait_clocks(100);
      apb_read(RegAuditStatus, data);
    end while (data[0] && cycle < limit + 200000);
    $display("[%0d] executor held: at most %0d operations in flight, at most %0d queues with a commit during their operation (clock %0d), %0d confirmed by a later event, %0d events sent during the operation",
             cycle, bl_flight_max, bl_held_max, bl_held_at, hold_confirmed, bl_early);

    // Checks
    if (data[0]) model.fail("the audit did not finish");
    if (hold_flight < BacklogOpQueue)
      model.fail($sformatf("%0d operations in flight while the executor was held, at least %0d expected",
                           hold_flight, BacklogOpQueue));
    if (bl_held_max < hold_flight)
      model.fail($sformatf("at most %0d queues held an event behind their operation, %0d required",
                           bl_held_max, hold_flight));
    if (bl_flight_max > BacklogTracked || waves_flight > BacklogTracked)
      model.fail($sformatf("%0d operations in flight on one pipe, %0d are tracked",
                           (bl_flight_max > waves_flight) ? bl_flight_max : waves_flight,
                           BacklogTracked));
    foreach (seconds[i])
      if (!seconds[i].left) model.fail($sformatf("second packet %0d did not leave", seconds[i].id));
  endtask

  // Operations and responses of the watched queues (+op_trace)
  int unsigned op_trace_queues[$];
  bit          op_trace;

  initial op_trace = $test$plusargs("op_trace");

`ifndef TOP_LOOP
  always @(posedge clk) begin
    if (op_trace && op_trace_queues.size() != 0) begin
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        foreach (op_trace_queues[i]) begin
          if (dut.u_core.op_valid[pipe] && dut.u_core.op_ready[pipe] &&
              dut.u_core.op[pipe].queue == op_trace_queues[i])
            $display("[%0d] op queue 0x%04h word 0x%0h", cycle, op_trace_queues[i],
                     dut.u_core.op[pipe]);
          if (dut.u_core.rsp_valid[pipe] && dut.u_core.rsp[pipe].queue == op_trace_queues[i])
            $display("[%0d] rsp queue 0x%04h packets %0d empty %0d fit_stop %0d", cycle,
                     op_trace_queues[i], dut.u_core.rsp[pipe].packets, dut.u_core.rsp[pipe].empty,
                     dut.u_core.rsp[pipe].fit_stop);
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Rate window of spread_64
  // ---------------------------------------------------------------------------
  // The window counts the packets that leave inside it, so a port's figure is
  // what it was offered in the window plus its backlog at the start less its
  // backlog at the end. The backlog is every admitted packet that has ended at
  // ingress and not yet left, taken from the scoreboard after the run.
  function automatic int unsigned backlog_at(int unsigned port, longint point);
    int unsigned count;
    tb_pkt       pkt;
    count = 0;
    foreach (model.by_id[id]) begin
      pkt = model.by_id[id];
      if ((pkt.queue >> (ClassWidth + QueueIndexWidth)) == port && pkt.eop_cycle > 0 &&
          pkt.eop_cycle < point && pkt.verdict != VerdictDrop && (!pkt.left || pkt.left_cycle >= point))
        count++;
    end
    return count;
  endfunction

  function automatic void report_spread_window();
    int unsigned start_backlog;
    int unsigned end_backlog;
    int unsigned peak;
    int unsigned level;
    longint      peak_at;
    longint      step;
    longint      latency;
    longint      latency_max;
    int unsigned latency_pkts;
    tb_pkt       pkt;
    step = (model.meas_stop - model.meas_start) / 16;
    for (int port = 0; port < NumPorts; port++) begin
      start_backlog = backlog_at(port, model.meas_start);
      end_backlog   = backlog_at(port, model.meas_stop);
      peak          = 0;
      peak_at       = 0;
      for (longint point = model.meas_start; point <= model.meas_stop; point += step) begin
        level = backlog_at(port, point);
        if (level > peak) begin
          peak    = level;
          peak_at = point;
        end
      end
      latency      = 0;
      latency_max  = 0;
      latency_pkts = 0;
      foreach (model.by_id[id]) begin
        pkt = model.by_id[id];
        if ((pkt.queue >> (ClassWidth + QueueIndexWidth)) == port && pkt.left &&
            pkt.eop_cycle >= model.meas_start && pkt.eop_cycle < model.meas_stop) begin
          latency += pkt.left_cycle - pkt.eop_cycle;
          if (pkt.left_cycle - pkt.eop_cycle > latency_max) latency_max = pkt.left_cycle - pkt.eop_cycle;
          latency_pkts++;
        end
      end
      $display("port %0d window: %0d offered, %0d left, backlog %0d at the start and %0d at the end, peak %0d at clock %0d, last beat to egress %0.1f clocks on average and %0d at most",
               port, model.in_pkts[port ^ 2], model.port_pkts[port], start_backlog, end_backlog,
               peak, peak_at, real'(latency) / real'((latency_pkts > 0) ? latency_pkts : 1),
               latency_max);
    end
  endfunction

  final if (test_name == "spread_64" && model != null && model.meas_stop > 0) report_spread_window();

  // ---------------------------------------------------------------------------
  // Shaped port beside a backlogged port
  // ---------------------------------------------------------------------------
  // Port 0 is shaped to 45 Gb/s and offered 46 Gb/s of 64-byte frames over
  // its 4,096 queues, so nearly every service carries one packet. Port 1 of
  // the same pipe is offered 200 Gb/s of 64-byte frames over 64 queues with a
  // quantum of one frame, so it has a queue ready in every clock and its
  // services stay one packet long. Port 1 drops what it cannot send, and
  // alpha_log2 -8 keeps its backlog to a fifth of the nodes. The pipe
  // alternates its service starts between the two ports, so port 1 must
  // take at least as many packets as port 0.
  localparam real         BesideRate     = 45.0;
  localparam real         BesideOffer    = 46.0;
  localparam int unsigned BesideQueues1  = 64;
  localparam int unsigned BesideQuantum1 = 64;

  task automatic run_shaper_port_beside_backlog();
    int unsigned field;
    longint      window;
    longint      start[2];
    longint      passed[2];
    longint      start_pkts[2];
    longint      passed_pkts[2];
    real         expected;
    real         gbps[2];

    // A window of 5 x 10^4 clocks fell 2.8 % short with seed 3
    window = ShapeWindow;
    if ($test$plusargs("short")) window = 100000;
    watchdog = cycle + ShapeWarmup + window + 600000;
    field    = shaper_field(BesideRate);
    apb_write(RegPortRate + 8 * 0, field);
    for (int cls = 0; cls < NumClasses; cls++)
      apb_write(RegClassCfg + 4 * (NumClasses + cls), 32'h0000_0108);
    commit_config(1);
    for (int i = 0; i < BesideQueues1; i++)
      tab_write(TabQuantum, make_queue(1, i % NumClasses, 600 + i), BesideQuantum1);

    // Port 0 from ingress port 2, port 1 from ingress ports 0 and 1
    model.gen[2].sizes = '{64};
    model.gen[2].load  = BesideOffer / 100.0;
    for (int cls = 0; cls < NumClasses; cls++)
      for (int i = 0; i < (1 << QueueIndexWidth); i++)
        model.gen[2].queues.push_back(make_queue(0, cls, i));
    for (int p = 0; p < 2; p++) begin
      model.gen[p].sizes = '{64};
      model.gen[p].load  = 1.0;
      for (int i = 0; i < BesideQueues1; i++)
        model.gen[p].queues.push_back(make_queue(1, i % NumClasses, 600 + i));
    end
    for (int p = 0; p < 3; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].stop_cycle = cycle + ShapeWarmup + window;
      model.gen[p].next_due   = real'(cycle);
    end

    wait_clocks(ShapeWarmup);
    model.meas_start = cycle;
    model.meas_stop  = cycle + window;
    start      = '{egress_wire[0], egress_wire[1]};
    start_pkts = '{egress_pkts[0], egress_pkts[1]};
    wait_clocks(window);
    passed      = '{egress_wire[0] - start[0], egress_wire[1] - start[1]};
    passed_pkts = '{egress_pkts[0] - start_pkts[0], egress_pkts[1] - start_pkts[1]};
    expected = shaper_bytes(field, window);
    for (int p = 0; p < 2; p++) gbps[p] = real'(passed[p]) * 8.0 / (real'(window) * ClockNs);
    $display("[%0d] port 0 shaped: %0d wire bytes in %0d clocks, %0.0f expected (%6.3f %%), %6.3f Gb/s",
             cycle, passed[0], window, expected, 100.0 * (real'(passed[0]) / expected - 1.0), gbps[0]);
    $display("[%0d] port 1 backlogged: %0d wire bytes, %6.3f Gb/s, %0d packets against %0d of port 0, %0d dropped so far",
             cycle, passed[1], gbps[1], passed_pkts[1], passed_pkts[0], model.dropped);
    if (real'(passed[0]) > expected * (1.0 + ShapeTol) ||
        real'(passed[0]) < expected * (1.0 - ShapeTol))
      model.fail($sformatf("port 0 passed %0d wire bytes, %0.0f expected within 1 %%", passed[0],
                           expected));
    if (passed_pkts[1] < passed_pkts[0])
      model.fail($sformatf("port 1 sent %0d packets beside the %0d of the shaped port",
                           passed_pkts[1], passed_pkts[0]));
    if (model.dropped == 0) model.fail("port 1 dropped nothing, so it was not kept backlogged");

    // Shaper off to empty the backlog
    apb_write(RegPortRate + 8 * 0, 0);
    commit_config(1);
    drain();
  endtask
