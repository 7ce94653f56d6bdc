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
    drain();
  endtask
