// =============================================================================
// tb_scn_lossless.svh : lossless, PFC and ECN scenarios of tb_top
// =============================================================================

  localparam int unsigned LlStreamDepth  = 4;
  localparam int unsigned LlQuantumMax   = (1 << QuantumWidth) - 1;
  localparam real         LlEcnSigmas    = 4.0;

  // ---------------------------------------------------------------------------
  // Streams: one per ingress group, each at a share of its port's line rate
  // ---------------------------------------------------------------------------
  // A stream keeps at most a few frames waiting at its MAC, so a group held
  // by XOFF builds no backlog that would later arrive as a burst.
  typedef struct {
    int unsigned in_port;
    int unsigned queues[$];
    int unsigned sizes[$];
    real         share;
    bit          ect;
    real         next_due;
  } ll_stream_t;

  ll_stream_t ll_streams[$];
  longint     ll_stream_stop;
  bit         ll_streams_on;

  function automatic int unsigned ll_waiting(int unsigned in_port, int unsigned group);
    int unsigned count;
    count = 0;
    foreach (model.txq[in_port][i]) if (model.txq[in_port][i].ingress_group() == group) count++;
    return count;
  endfunction

  always @(negedge clk) begin
    tb_pkt pkt;
    if (ll_streams_on && model != null) begin
      foreach (ll_streams[s]) begin
        if (cycle >= ll_stream_stop) continue;
        if (real'(cycle) < ll_streams[s].next_due) continue;
        pkt = model.make(ll_streams[s].sizes[$urandom % ll_streams[s].sizes.size()],
                         ll_streams[s].queues[$urandom % ll_streams[s].queues.size()],
                         ll_streams[s].in_port);
        if (ll_waiting(pkt.in_port, pkt.ingress_group()) >= LlStreamDepth) continue;
        pkt.ect = ll_streams[s].ect;
        model.push(pkt, cycle);
        ll_streams[s].next_due += real'(pkt.length + WireOverhead) /
                                  (PortBytesPerClock * ll_streams[s].share);
        if (ll_streams[s].next_due < real'(cycle)) ll_streams[s].next_due = real'(cycle);
      end
    end
  end

  function automatic void ll_add_stream(int unsigned in_port, int unsigned queues[$],
                                        int unsigned sizes[$], real share, bit ect = 1'b0);
    ll_stream_t stream;
    stream.in_port  = in_port;
    stream.queues   = queues;
    stream.sizes    = sizes;
    stream.share    = share;
    stream.ect      = ect;
    stream.next_due = real'(cycle);
    ll_streams.push_back(stream);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // Headroom of the listed ingress ports on every lossless class, and the node
  // reserve and watermark at the smallest value the specification allows
  task automatic ll_configure(int unsigned classes, int unsigned in_ports, int unsigned headroom,
                              int unsigned xoff, int unsigned xon);
    int unsigned sum;
    sum = 0;
    for (int h = 0; h < NumGroups; h++) begin
      if (!((classes >> (h % NumClasses)) & 1)) continue;
      if ((in_ports >> (h / NumClasses)) & 1) begin
        apb_write(RegHeadroom + 4 * h, headroom);
        sum += headroom;
      end
      apb_write(RegXoff + 4 * h, xoff);
      apb_write(RegXon + 4 * h, xon);
    end
    apb_write(RegNodeReserve, sum + NodeRuleSlack);
    apb_write(RegNodeWater, sum + NodeRuleSlack);
    apb_write(RegLossless, classes);
    $display("[%0d] lossless classes 0x%02h, headroom %0d on ingress ports 0x%0h, Xoff %0d, Xon %0d, NodeReserve and NodeWater %0d",
             cycle, classes, headroom, in_ports, xoff, xon, sum + NodeRuleSlack);
  endtask

  // The admission, XOFF and scheduler registers take effect at a commit
  task automatic ll_commit();
    logic [31:0] data;
    apb_write(RegCommit, 32'd1);
    apb_read(RegCommit, data);
    if (data[1]) model.fail("Commit bit 1 reads 1 after a commit, a shadow register is pending");
  endtask

  task automatic ll_class_cfg(int unsigned port, int unsigned cls, int alpha_log2,
                              int unsigned weight = 1);
    apb_write(RegClassCfg + 4 * (port * NumClasses + cls),
              (weight << 8) | (4'(alpha_log2) & 32'hF));
  endtask

  task automatic ll_set_pause(int unsigned group, bit value);
    logic [NumGroups-1:0] pause;
    pause        = pfc_pause;
    pause[group] = value;
    pfc_pause    = pause;
    model.set_pause(pause);
  endtask

  task automatic ll_quantum(int unsigned queue, int unsigned quantum);
    logic [31:0] data;
    apb_write(RegTabWdata, quantum);
    apb_write(RegTabCtrl, (32'h1 << 31) | (32'h1 << 30) | (TabQuantum << 24) | queue);
    do apb_read(RegTabCtrl, data); while (data[31]);
  endtask

  // Lossless drops and marks against the registers and the model
  task automatic ll_end_counts();
    logic [31:0] data;
    apb_read(RegLossDrops, data);
    $display("[%0d] LossDrops reads %0d, the model counts %0d lossless drops", cycle, data,
             model.lossless_drops);
    if (data != model.lossless_drops)
      model.fail($sformatf("LossDrops reads %0d, %0d lossless drops expected", data,
                           model.lossless_drops));
    apb_read(RegXoffStatus, data);
    if (data != pfc_xoff)
      model.fail($sformatf("XoffStatus reads 0x%08h while pfc_xoff_o is 0x%08h", data, pfc_xoff));
  endtask

  function automatic void ll_report_groups(int unsigned groups[$]);
    foreach (groups[i])
      $display("group %0d: %0d XOFF edges, %0d XOFF seen by its source, at most %0d bytes sent after one, headroom peak %0d buffers, %0d headroom charges, XOFF level called in %0.1f %% of its lossless clocks",
               groups[i], model.ll.xoff_edges[groups[i]], model.xoff_rises[groups[i]],
               model.xoff_bytes_worst[groups[i]], model.ll.head_peak[groups[i]],
               model.ll.head_charges[groups[i]], 100.0 * real'(model.ll.clocks_called[groups[i]]) /
               real'(model.ll.clocks_lossless[groups[i]] > 0 ? model.ll.clocks_lossless[groups[i]] : 1));
  endfunction

  function automatic void ll_expect_no_lossless_drop();
    if (model.lossless_drops != 0)
      model.fail($sformatf("%0d lossless packets dropped", model.lossless_drops));
  endfunction

  // Waits for the block to empty and every XOFF to clear
  task automatic ll_drain_all();
    drain();
    wait_clocks(4 * XoffLatency);
    if (pfc_xoff !== '0)
      model.fail($sformatf("pfc_xoff_o is 0x%08h after the drain, XON expected", pfc_xoff));
  endtask

  // ---------------------------------------------------------------------------
  // Queues filled close to their shared limit
  // ---------------------------------------------------------------------------
  // At alpha_log2 -8 a queue's shared limit is free_shared / 256. With k
  // queues filled alike it is reached at (TotalBuffers - 256) / (256 + k)
  // buffers, about 16,300 in build D and 255 in build S, so a build D test
  // fills its queues with 64-byte frames to a margin below it first.
  function automatic int unsigned ll_fill_count(int unsigned queues, int unsigned margin);
    longint limit;
    limit = (longint'(TotalBuffers) - model.used_hi - 256) / (256 + queues);
    return (limit > margin) ? int'(limit - margin) : 0;
  endfunction

  // One 64-byte frame per queue in turn, spread over the ingress ports
  task automatic ll_fill(int unsigned queues[$], int unsigned in_ports[$], int unsigned frames);
    longint      due;
    int unsigned count;
    due   = cycle + 20;
    count = 0;
    for (int i = 0; i < frames; i++) begin
      foreach (queues[k]) begin
        model.send(64, queues[k], in_ports[count % in_ports.size()], ErrKindNone,
                   due + count / in_ports.size());
        count++;
      end
    end
    wait_ingress_idle();
    wait_clocks(200);
    $display("[%0d] %0d queues filled with %0d frames each, %0d..%0d buffers charged, %0d dropped",
             cycle, queues.size(), frames, model.used_lo, model.used_hi, model.dropped);
  endtask

  // ---------------------------------------------------------------------------
  // Use case 2: two lossless priorities in a 3-to-1 incast beside lossy ones
  // ---------------------------------------------------------------------------
  // Ingress ports 0, 1 and 3 each send 100 Gb/s to egress port 2, a quarter
  // on each of classes 0 and 1 (lossy) and 3 and 4 (lossless).
  localparam int unsigned Uc2Port     = 2;
  localparam int unsigned Uc2Headroom = 560;
  localparam int unsigned Uc2Xoff     = 150;
  localparam int unsigned Uc2Xon      = 75;
  localparam int unsigned Uc2Credits  = 64;
  localparam int unsigned Uc2FillMargin   = 300;
  localparam int unsigned Uc2FillClass    = 3;

  task automatic run_uc2_incast();
    int unsigned sizes[$] = '{64, 128, 257, 1500, 9216};
    int unsigned classes[4] = '{0, 1, 3, 4};
    int unsigned in_ports[3] = '{0, 1, 3};
    int unsigned queues[$];
    int unsigned groups[$];
    int unsigned charges;
    int unsigned fill_queues[$];
    int unsigned fill;
    int unsigned q;
    longint      wire_mark[4];
    string       text;
    longint      clocks;
    clocks = long_run ? 100000 : 30000;

    ll_configure(8'h18, 4'b1011, Uc2Headroom, Uc2Xoff, Uc2Xon);

    // Build D fills queue 10 of classes 0 and 3 near their shared limit.
    // Class 3 keeps Xoff and Xon at their reset value, because its filled
    // shared usage would otherwise hold XOFF for the whole run, so only its
    // headroom use raises XOFF.
    fill = ll_fill_count(2, Uc2FillMargin);
    if (fill > 0) begin
      for (int p = 0; p < NumPorts; p++) begin
        apb_write(RegXoff + 4 * (p * NumClasses + Uc2FillClass), XoffReset);
        apb_write(RegXon + 4 * (p * NumClasses + Uc2FillClass), XonReset);
      end
      fill_queues = '{make_queue(Uc2Port, 0, 10), make_queue(Uc2Port, Uc2FillClass, 10)};
      model.packed_nodes = 1;
      watchdog = cycle + 2 * fill + clocks + 400000;
    end

    // Egress port 2 drains at 100 Gb/s by the credits of its MAC
    model.credit_enable        = 1;
    model.credit_paced[Uc2Port] = 1;
    apb_write(RegPortCredit + 4 * Uc2Port, Uc2Credits);
    pace_rate[Uc2Port] = 100.0 * ClockNs / 8.0 / 64.0;
    ll_class_cfg(Uc2Port, 0, -8);
    ll_class_cfg(Uc2Port, 1, -8);
    ll_class_cfg(Uc2Port, 3, -8);
    ll_class_cfg(Uc2Port, 4, -8);
    ll_commit();

    // The filled queues hold 64-byte frames, of which a byte-fair share drains
    // more buffers than the mixed frames bring in, so their classes stay
    // paused at egress for the first half of the incast.
    if (fill > 0) begin
      ll_set_pause(Uc2Port * NumClasses + 0, 1'b1);
      ll_set_pause(Uc2Port * NumClasses + Uc2FillClass, 1'b1);
      ll_fill(fill_queues, '{0, 3}, fill);
    end

    foreach (in_ports[i]) begin
      foreach (classes[c]) begin
        queues = '{make_queue(Uc2Port, classes[c], 10), make_queue(Uc2Port, classes[c], 11)};
        ll_add_stream(in_ports[i], queues, sizes, 0.25);
        if (classes[c] >= 3) groups.push_back(in_ports[i] * NumClasses + classes[c]);
      end
    end
    ll_stream_stop = cycle + clocks;
    ll_streams_on  = 1;
    foreach (classes[c]) wire_mark[c] = group_wire[Uc2Port * NumClasses + classes[c]];
    if (fill > 0) begin
      wait_clocks(clocks / 2);
      ll_set_pause(Uc2Port * NumClasses + 0, 1'b0);
      ll_set_pause(Uc2Port * NumClasses + Uc2FillClass, 1'b0);
      wait_clocks(clocks - clocks / 2);
    end else begin
      wait_clocks(clocks);
    end

    // Class shares of the port and queue depths as the sources stop
    foreach (classes[c]) begin
      text = $sformatf("class %0d: %0d wire bytes left,", classes[c],
                       group_wire[Uc2Port * NumClasses + classes[c]] - wire_mark[c]);
      for (int i = 10; i < 12; i++) begin
        q = make_queue(Uc2Port, classes[c], i);
        text = {text, $sformatf(" queue %0d depth %0d..%0d", i,
                                model.depth_lo.exists(q) ? model.depth_lo[q] : 0,
                                model.depth_hi.exists(q) ? model.depth_hi[q] : 0)};
      end
      $display("[%0d] uc2 %s, shared limit %0d buffers", cycle, text,
               (TotalBuffers - model.used_hi) / 256);
    end
    ll_drain_all();
    ll_streams_on      = 0;
    pace_rate[Uc2Port] = 0.0;

    ll_report_groups(groups);
    $display("uc2: %0d lossless drops, %0d drops in all, stranded buffers at most %0d",
             model.lossless_drops, model.dropped, model.stranded_worst);
    ll_expect_no_lossless_drop();
    charges = 0;
    foreach (groups[i]) begin
      charges += model.ll.head_charges_sure[groups[i]];
      if (model.xoff_rises[groups[i]] == 0)
        model.fail($sformatf("group %0d was never paused by XOFF", groups[i]));
    end

    if (model.dropped == 0) model.fail("no lossy packet was dropped by its threshold");
    if (charges == 0) model.fail("no lossless packet was charged to headroom");
    model.packed_nodes = 0;
    ll_end_counts();
  endtask

  // ---------------------------------------------------------------------------
  // XOFF arriving mid-packet
  // ---------------------------------------------------------------------------
  // Jumbo frames of a lossless class into a paused queue. XOFF follows the
  // second frame's last beat by at most 16 clocks, within the third frame's
  // 72 beats, and the source finishes that frame.
  localparam int unsigned MidPort   = 0;
  localparam int unsigned MidClass  = 5;
  localparam int unsigned MidInPort = 1;
  localparam int unsigned MidFrames = 24;

  task automatic run_xoff_mid_packet();
    int unsigned q;
    int unsigned h;
    tb_pkt       frames[$];
    tb_pkt       pkt;
    q = make_queue(MidPort, MidClass, 5);
    h = MidInPort * NumClasses + MidClass;
    ll_configure(8'h1 << MidClass, 4'b0010, 600, 40, 20);
    ll_commit();
    ll_set_pause(MidPort * NumClasses + MidClass, 1'b1);
    for (int i = 0; i < MidFrames; i++) begin
      pkt = model.make(MaxPacketBytes, q, MidInPort);
      model.push(pkt, cycle);
      frames.push_back(pkt);
    end
    wait_clocks(4000);
    $display("[%0d] %0d frames sent while paused, %0d XOFF edges seen by the source, %0d caught mid-packet, %0d bytes after XOFF",
             cycle, model.sent, model.xoff_rises[h], model.xoff_mid_pkts,
             model.xoff_bytes_worst[h]);
    if (pfc_xoff[h] !== 1'b1) model.fail($sformatf("pfc_xoff_o[%0d] is low with the queue full", h));
    if (model.xoff_mid_pkts == 0) model.fail("no XOFF arrived in the middle of a frame");
    if (model.sent == MidFrames) model.fail("the source sent every frame through XOFF");
    ll_set_pause(MidPort * NumClasses + MidClass, 1'b0);
    ll_drain_all();
    foreach (frames[i])
      if (frames[i].xoff_mid && !frames[i].left)
        model.fail($sformatf("%s, in progress at XOFF, did not leave", frames[i].describe()));
    ll_report_groups('{h});
    ll_expect_no_lossless_drop();
    ll_end_counts();
  endtask

  // ---------------------------------------------------------------------------
  // DR-6: headroom use raises XOFF with the pool full of lossy traffic
  // ---------------------------------------------------------------------------
  // A paused lossy queue fills the pool in jumbo frames, which leaves the
  // lossless class with a shared limit of free_shared / 256. Its shared usage
  // stays far below Xoff, so only the first headroom charge can raise XOFF.
  localparam int unsigned Dr6LossyFill = 25;
  localparam int unsigned Dr6Xoff      = 16000;

  task automatic run_top_headroom_xoff();
    int unsigned lossy_q;
    int unsigned q;
    int unsigned h;
    int unsigned fill;
    longint      first_charge;
    longint      rose_at;
    tb_pkt       pkt;
    lossy_q = make_queue(1, 0, 40);
    q       = make_queue(1, 6, 41);
    h       = 3 * NumClasses + 6;
    model.quiet_nodes = 1;
    ll_configure(8'h40, 4'b1000, 600, Dr6Xoff, Dr6Xoff / 2);
    ll_class_cfg(1, 0, 7);
    ll_class_cfg(1, 6, -8);
    ll_commit();
    ll_set_pause(1 * NumClasses + 0, 1'b1);
    ll_set_pause(1 * NumClasses + 6, 1'b1);

    // Lossy fill of a quarter of the buffers from both pipes
    fill = (TotalBuffers * Dr6LossyFill / 100) / cells_of(MaxPacketBytes);
    for (int i = 0; i < fill; i++) model.send(MaxPacketBytes, lossy_q, 2 * (i % 2));
    while (!model.generators_done() || g_pipe[0].u_src.current != null ||
           g_pipe[1].u_src.current != null) @(posedge clk);
    wait_clocks(200);
    $display("[%0d] lossy fill: %0d jumbo frames, %0d buffers charged", cycle, fill,
             model.used_hi);

    // Lossless frames one at a time until XOFF
    first_charge = -1;
    rose_at      = -1;
    for (int i = 0; i < 4000 && rose_at < 0; i++) begin
      pkt = model.make(257, q, 3);
      model.push(pkt, cycle);
      repeat (12) begin
        @(posedge clk);
        if (first_charge < 0 && model.ll.head_charges_sure[h] != 0) first_charge = pkt.eop_cycle;
        if (pfc_xoff[h] === 1'b1 && rose_at < 0) rose_at = cycle;
      end
    end
    $display("[%0d] first headroom charge at the last beat of clock %0d, XOFF rose at %0d, shared_used %0d..%0d of Xoff %0d",
             cycle, first_charge, rose_at, model.ll.shared_used[h].lo,
             model.ll.shared_used[h].hi, Dr6Xoff);
    if (rose_at < 0) model.fail("XOFF never rose");
    else if (first_charge < 0) model.fail("XOFF rose before any headroom charge");
    else if (rose_at < first_charge || rose_at > first_charge + XoffLatency)
      model.fail($sformatf("XOFF rose at %0d, the first headroom charge ended at %0d", rose_at,
                           first_charge));

    // The source now sends its 32 KiB into headroom
    model.gen[3].enable     = 1;
    model.gen[3].load       = 1.0;
    model.gen[3].sizes      = '{64, 257};
    model.gen[3].queues     = '{q};
    model.gen[3].stop_cycle = cycle + 3000;
    model.gen[3].next_due   = real'(cycle);
    wait_clocks(4000);
    ll_report_groups('{h});
    model.quiet_nodes = 0;
    ll_set_pause(1 * NumClasses + 6, 1'b0);
    ll_set_pause(1 * NumClasses + 0, 1'b0);
    ll_drain_all();
    ll_expect_no_lossless_drop();
    ll_end_counts();
  endtask

  // ---------------------------------------------------------------------------
  // R2-3: release order of two queues sharing a lossless group
  // ---------------------------------------------------------------------------
  // Queue A on port 2 holds only reserved buffers, queue B on port 3 holds
  // reserved, shared and headroom buffers, all from ingress port 0 on class 2.
  // A drains while B is paused: the group keeps its headroom usage and XOFF.
  // Then the source ignores XOFF and the headroom left is counted exactly.
  localparam int unsigned R23Class    = 2;
  localparam int unsigned R23Headroom = 200;
  localparam int unsigned R23Reserve  = 16;
  localparam int unsigned R23Spill    = 40;

  task automatic run_top_headroom_release_order();
    int unsigned qa;
    int unsigned qb;
    int unsigned h;
    int unsigned limit;
    int unsigned dropped_before;
    longint      held_lo;
    longint      held_hi;
    tb_pkt       pkt;
    qa = make_queue(2, R23Class, 7);
    qb = make_queue(3, R23Class, 8);
    h  = 0 * NumClasses + R23Class;
    model.quiet_nodes = 1;
    ll_configure(8'h1 << R23Class, 4'b0001, R23Headroom, 60000, 30000);
    ll_class_cfg(2, R23Class, -8);
    ll_class_cfg(3, R23Class, -8);
    ll_commit();
    ll_set_pause(2 * NumClasses + R23Class, 1'b1);
    ll_set_pause(3 * NumClasses + R23Class, 1'b1);

    // A: reserve only. B: reserve, then shared to free_shared / 256, then headroom.
    for (int i = 0; i < R23Reserve; i++) model.send(240, qa, 0);
    limit = TotalBuffers / 256;
    for (int i = 0; i < limit + R23Spill; i++) model.send(240, qb, 0);
    while (!model.generators_done() || g_pipe[0].u_src.current != null) @(posedge clk);
    wait_clocks(200);
    $display("[%0d] group %0d: head_used %0d..%0d, shared_used %0d..%0d, XOFF %0b", cycle, h,
             model.ll.head_used[h].lo, model.ll.head_used[h].hi, model.ll.shared_used[h].lo,
             model.ll.shared_used[h].hi, pfc_xoff[h]);
    if (model.ll.head_used[h].lo == 0)
      model.fail("the model charged no headroom, the scenario does not reach its case");

    // A drains from its reserve, B's headroom stays charged
    ll_set_pause(2 * NumClasses + R23Class, 1'b0);
    wait_clocks(3000);
    $display("[%0d] queue A drained: head_used %0d..%0d, XOFF %0b", cycle,
             model.ll.head_used[h].lo, model.ll.head_used[h].hi, pfc_xoff[h]);
    if (pfc_xoff[h] !== 1'b1)
      model.fail("XOFF fell when queue A's reserved buffers were released");

    // Headroom left: exactly Headroom - head_used one-buffer frames are admitted
    held_lo         = model.ll.head_used[h].lo;
    held_hi         = model.ll.head_used[h].hi;
    model.pfc_react = 0;
    dropped_before = model.dropped;
    for (int i = 0; i < R23Headroom; i++) model.send(240, qb, 0);
    while (!model.generators_done() || g_pipe[0].u_src.current != null) @(posedge clk);
    wait_clocks(200);
    model.pfc_react = 1;
    $display("[%0d] %0d frames past XOFF, %0d dropped by headroom", cycle, R23Headroom,
             model.dropped - dropped_before);
    if (model.dropped - dropped_before < held_lo || model.dropped - dropped_before > held_hi)
      model.fail($sformatf("%0d frames dropped past the headroom, %0d to %0d expected",
                           model.dropped - dropped_before, held_lo, held_hi));
    model.quiet_nodes = 0;
    ll_set_pause(3 * NumClasses + R23Class, 1'b0);
    ll_drain_all();
    ll_report_groups('{h});
    ll_end_counts();
  endtask

  // ---------------------------------------------------------------------------
  // R2-5: bytes of a class that leave after its pause rises
  // ---------------------------------------------------------------------------
  // One queue with the largest quantum and weight 16 carries 9,216-byte
  // frames. Its class is paused at several phases of the stream, and every
  // byte taken on egress after the rising edge is counted.
  localparam int unsigned LateTrials = 8;
  localparam int unsigned LateLimit  = 32 * 1024;
  localparam int unsigned LateStarts = 3;

  int unsigned late_group = NumGroups;
  bit          late_open;
  longint      late_bytes;
  int unsigned late_starts;
  bit          late_mid[NumPipes];

  always @(posedge clk) begin
    logic [QueueWidth-1:0] queue;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (partner_live && m_tvalid[pipe] === 1'b1 && m_tready[pipe] === 1'b1) begin
        queue = m_tuser[pipe][QueueWidth-1:0];
        if (late_open && (queue >> QueueIndexWidth) == late_group) begin
          late_bytes += $countones(m_tkeep[pipe]);
          if (!late_mid[pipe]) late_starts++;
        end
        late_mid[pipe] = !m_tlast[pipe];
      end
    end
  end

  task automatic run_top_pause_late_bytes();
    int unsigned q;
    int unsigned g;
    longint      worst_bytes;
    int unsigned worst_starts;
    q = make_queue(0, 1, 55);
    g = 0 * NumClasses + 1;
    late_group = g;
    ll_class_cfg(0, 1, 0, 16);
    ll_commit();
    ll_quantum(q, LlQuantumMax);
    model.sink_stall_pct = 20;
    worst_bytes  = 0;
    worst_starts = 0;
    for (int t = 0; t < LateTrials; t++) begin
      for (int i = 0; i < 12; i++) model.send(MaxPacketBytes, q, 2);
      wait_clocks(400 + 97 * t);
      @(negedge clk);
      ll_set_pause(g, 1'b1);
      late_bytes  = 0;
      late_starts = 0;
      late_open   = 1;
      wait_clocks(3000);
      late_open = 0;
      $display("[%0d] trial %0d: %0d bytes in %0d packet starts left after the pause rose", cycle,
               t, late_bytes, late_starts);
      if (late_bytes > worst_bytes) worst_bytes = late_bytes;
      if (late_starts > worst_starts) worst_starts = late_starts;
      ll_set_pause(g, 1'b0);
      wait_clocks(1500);
    end
    $display("pause late bytes: at most %0d bytes and %0d packet starts, limits %0d and %0d",
             worst_bytes, worst_starts, LateLimit, LateStarts);
    if (worst_bytes > LateLimit)
      model.fail($sformatf("%0d bytes left after the pause rose, limit %0d", worst_bytes,
                           LateLimit));
    if (worst_starts > LateStarts)
      model.fail($sformatf("%0d packets started after the pause rose, at most %0d", worst_starts,
                           LateStarts));
    model.sink_stall_pct = 0;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // R2-6: many empty lossless queues beside a pool held by lossy traffic
  // ---------------------------------------------------------------------------
  // Lossy jumbo frames fill the nodes down to the reserve. Then 64-byte
  // lossless frames go to fresh queues, one node each, from two ingress ports
  // whose headroom is mostly unspent. No lossless frame may drop.
  localparam int unsigned ManyClass  = 7;
  localparam int unsigned ManyQueues = 1 << QueueIndexWidth;

  task automatic run_top_lossless_many_queues();
    int unsigned lossy[$];
    int unsigned fill;
    int unsigned groups[$];
    logic [31:0] free_nodes;
    groups = '{0 * NumClasses + ManyClass, 1 * NumClasses + ManyClass};
    ll_configure(8'h1 << ManyClass, 4'b0011, 600, 60000, 30000);
    for (int p = 2; p < NumPorts; p++) begin
      ll_class_cfg(p, 0, 7);
      ll_set_pause(p * NumClasses + 0, 1'b1);
      ll_set_pause(p * NumClasses + ManyClass, 1'b1);
    end
    ll_commit();

    // Lossy fill past the reserve, so the last frames are refused by node_ok
    for (int i = 0; i < 8; i++) lossy.push_back(make_queue(2 + i % 2, 0, 60 + i));
    fill = TotalNodes * SlotsPerNode / cells_of(MaxPacketBytes);
    for (int i = 0; i < fill; i++) model.send(MaxPacketBytes, lossy[i % lossy.size()], 2 * (i % 2));
    while (!model.generators_done() || g_pipe[0].u_src.current != null ||
           g_pipe[1].u_src.current != null) @(posedge clk);
    wait_clocks(500);
    $display("[%0d] lossy fill: %0d jumbo frames offered, %0d dropped, %0d undecided", cycle, fill,
             model.dropped, model.maybe);

    // One 64-byte frame to each fresh lossless queue of ports 2 and 3
    for (int i = 0; i < ManyQueues; i++) begin
      model.send(64, make_queue(2, ManyClass, i), 0);
      model.send(64, make_queue(3, ManyClass, i), 1);
    end
    wait_clocks(6000);
    ll_report_groups(groups);
    read_free_settled(free_nodes);
    $display("[%0d] FreeNodes %0d with the lossless frames held, NodeReserve %0d", cycle,
             free_nodes, model.node_reserve);
    if (free_nodes >= model.node_reserve)
      model.fail($sformatf("FreeNodes reads %0d, the lossless frames never reached the reserve of %0d",
                           free_nodes, model.node_reserve));
    foreach (groups[i])
      if (model.xoff_rises[groups[i]] == 0)
        model.fail($sformatf("group %0d was never paused with the nodes at the watermark",
                             groups[i]));

    for (int p = 2; p < NumPorts; p++) ll_set_pause(p * NumClasses + ManyClass, 1'b0);
    wait_clocks(6000);
    for (int p = 2; p < NumPorts; p++) ll_set_pause(p * NumClasses + 0, 1'b0);
    ll_drain_all();
    ll_expect_no_lossless_drop();
    ll_end_counts();
  endtask

  // ---------------------------------------------------------------------------
  // ECN marking by depth
  // ---------------------------------------------------------------------------
  // Four paused queues of egress group {1, 2} fill one buffer at a time from
  // both ingress pipes through the ramp, so every decision sees an exact
  // depth. Frames without ECT and frames to a group without the enable bit
  // are mixed in and must stay unmarked.
  localparam int unsigned EcnMin    = 64;
  localparam int unsigned EcnRamp   = 9;
  localparam int unsigned EcnQueues = 4;

  task automatic run_ecn_rate();
    int unsigned g;
    int unsigned per_queue;
    int unsigned offset_hits;
    int          offset;
    real         variance;
    real         tolerance;
    logic [31:0] data;
    string       text;
    tb_pkt       pkt;
    g = 1 * NumClasses + 2;
    apb_write(RegEcnCfg + 4 * g, (32'h1 << 31) | (EcnRamp << 16) | EcnMin);
    ll_commit();
    ll_set_pause(g, 1'b1);
    ll_set_pause(1 * NumClasses + 3, 1'b1);
    per_queue = EcnMin + (1 << EcnRamp) + 64;
    for (int i = 0; i < per_queue; i++) begin
      for (int k = 0; k < EcnQueues; k++) begin
        pkt = model.make(100 + 8 * k, make_queue(1, 2, 30 + k), k % 2 ? 3 : 0);
        pkt.ect = (i % 16) != 5;
        model.push(pkt, cycle);
      end
      if (i % 8 == 0) begin
        pkt = model.make(200, make_queue(1, 3, 30), 3);
        pkt.ect = 1;
        model.push(pkt, cycle);
      end
    end
    while (!model.generators_done() || g_pipe[0].u_src.current != null ||
           g_pipe[1].u_src.current != null) @(posedge clk);
    wait_clocks(200);
    ll_set_pause(g, 1'b0);
    ll_set_pause(1 * NumClasses + 3, 1'b0);
    drain();

    variance = 0.0;
    foreach (model.ll.probes[i]) begin
      real p;
      p = real'(model.ll.probes[i].threshold) / 65536.0;
      variance += p * (1.0 - p);
    end
    tolerance = LlEcnSigmas * $sqrt(variance) + 1.0;
    $display("ECN: %0d below the minimum unmarked, %0d above the ramp marked, %0d on the ramp: %0d marked, %0.1f expected, tolerance %0.1f",
             model.ll.ecn_below, model.ll.ecn_above, model.ll.ecn_ramp_pkts, model.ll.ecn_marked,
             model.ll.ecn_expected, tolerance);
    if (model.ll.ecn_ramp_pkts == 0) model.fail("no packet was decided on the ECN ramp");
    if (real'(model.ll.ecn_marked) > model.ll.ecn_expected + tolerance ||
        real'(model.ll.ecn_marked) < model.ll.ecn_expected - tolerance)
      model.fail($sformatf("%0d packets marked on the ramp, %0.1f expected within %0.1f",
                           model.ll.ecn_marked, model.ll.ecn_expected, tolerance));
    text = model.ll.ecn_offsets_report(offset, offset_hits);
    $display("ECN LFSR: %s", text);
    if (offset_hits != model.ll.ecn_ramp_pkts)
      model.fail($sformatf("no LFSR offset explains every ramp decision: %s", text));
    apb_read(RegEcnMarks, data);
    if (data != model.ll.ecn_marked + model.ll.ecn_above)
      model.fail($sformatf("EcnMarks reads %0d, %0d packets left marked", data,
                           model.ll.ecn_marked + model.ll.ecn_above));
  endtask

  // ---------------------------------------------------------------------------
  // Lost events: lossless drops on both pipes in consecutive clocks
  // ---------------------------------------------------------------------------
  // Ingress ports 0 and 2 send 64-byte frames back to back, one per pipe and
  // clock, to one paused lossless queue while their sources ignore XOFF. Once
  // the headroom is spent, both pipes drop in the same clocks, which is twice
  // what the admission event queue can pass on. Every lossless drop the model
  // counts must be logged, lost at the log or lost at its unit.
  localparam int unsigned LostClass    = 3;
  localparam int unsigned LostHeadroom = 8;
  localparam int unsigned LostFrames   = 600;
  localparam int unsigned LostMargin   = 400;

  task automatic run_lost_events();
    int unsigned q;
    int unsigned group;
    int unsigned count;
    int unsigned logged;
    int unsigned lost_log;
    int unsigned lost_unit;
    int unsigned codes[16];
    int unsigned fill;
    logic [31:0] data;
    longint      due;
    tb_pkt       pkt;

    q     = make_queue(2, LostClass, 11);
    group = q >> QueueIndexWidth;
    ll_configure(8'h1 << LostClass, 4'b0101, LostHeadroom, 60000, 30000);
    ll_class_cfg(2, LostClass, -8);
    ll_commit();
    ll_set_pause(group, 1'b1);

    // In build D the burst starts a little below the shared limit
    fill = ll_fill_count(1, LostMargin);
    if (fill > 0) begin
      model.quiet_nodes = 1;
      watchdog = cycle + fill + 400000;
      ll_fill('{q}, '{0, 2}, fill);
    end
    model.pfc_react = 0;

    due = cycle + 20;
    for (int i = 0; i < LostFrames; i++) begin
      for (int k = 0; k < 2; k++) begin
        pkt = model.make(64, q, 2 * k);
        model.push(pkt, due);
      end
      due++;
    end
    wait_ingress_idle();
    wait_clocks(500);
    model.pfc_react   = 1;
    model.quiet_nodes = 0;
    ll_set_pause(group, 1'b0);
    ll_drain_all();
    ll_end_counts();

    // Log contents, then the two lost counts
    foreach (codes[i]) codes[i] = 0;
    apb_read(RegErrCount, data);
    count = data[7:0];
    for (int i = 0; i < count; i++) begin
      apb_read(RegErrLog0, data);
      codes[data[31:28]]++;
      apb_write(RegErrPop, 32'd1);
    end
    logged = codes[ErrLossless];
    apb_read(RegLostEvents, data);
    lost_log  = data[15:0];
    lost_unit = data[31:16];
    $display("[%0d] %0d lossless drops: %0d logged, %0d lost at the log, %0d lost at a unit",
             cycle, model.lossless_drops, logged, lost_log, lost_unit);
    if (logged != count)
      model.fail($sformatf("%0d of %0d log entries are not lossless drops", count - logged,
                           count));
    if (lost_unit == 0) model.fail("no event was lost at a unit, the scenario misses its case");
    if (model.lossless_drops < 2 * LostHeadroom + 64)
      model.fail($sformatf("only %0d lossless drops", model.lossless_drops));
    if (logged + lost_log + lost_unit != model.lossless_drops)
      model.fail($sformatf("%0d logged and %0d + %0d lost for %0d lossless drops", logged,
                           lost_log, lost_unit, model.lossless_drops));
    apb_write(RegIrqStatus, 32'hFFFF_FFFF);
    model.expected_errors.delete();
  endtask

  task automatic run_lossless_scenario(string name);
    case (name)
      "uc2_incast":                 run_uc2_incast();
      "xoff_mid_packet":            run_xoff_mid_packet();
      "top_headroom_xoff":          run_top_headroom_xoff();
      "top_headroom_release_order": run_top_headroom_release_order();
      "top_pause_late_bytes":       run_top_pause_late_bytes();
      "top_lossless_many_queues":   run_top_lossless_many_queues();
      "ecn_rate":                   run_ecn_rate();
      "lost_events":                run_lost_events();
      default:                      model.fail($sformatf("unknown test %s", name));
    endcase
  endtask
