// =============================================================================
// tb_scn_ras.svh : bit flips, quarantine, flush and audit scenarios
// =============================================================================

  localparam int unsigned AuditLimit  = 400000;
  localparam int unsigned FlushLimit  = 400000;
  localparam int unsigned QuarLimit   = 100000;
  localparam int unsigned LinkBanks   = 16;

  typedef struct {
    longint      cycle;
    int unsigned bank;
    int unsigned row;
  } link_write_t;

  int unsigned flip_count = 0;
  string       flip_kind  = "";
  int unsigned flip_salt  = 0;
  int unsigned flip_stride = 1;
  bit          link_watch = 1'b0;
  link_write_t link_writes[$];
  int unsigned link_hit_count = 0;
  int unsigned link_hit_bank;
  int unsigned link_hit_row;

`ifndef TOP_LOOP
  // ---------------------------------------------------------------------------
  // RAM arrays flipped from outside
  // ---------------------------------------------------------------------------
  // One bit of every row, spread over the word by the row number, so every
  // stored word of the RAM holds a single-bit error. With a stride above 1
  // only every stride-th row is flipped, offset by the word width so that the
  // RAMs of one queue are not all hit in the same rows.
`define CTM_TB_FLIP_ROWS(mem) \
    foreach (mem[row]) \
      if ((row + $bits(mem[row])) % flip_stride == 0) \
        mem[row][(row * 7 + flip_salt) % $bits(mem[row])] ^= 1'b1;

  for (genvar b = 0; b < LinkBanks; b++) begin : g_flip_link
    always @(flip_count)
      if (flip_kind == "link") `CTM_TB_FLIP_ROWS(dut.u_core.u_qm.u_link.g_bank[b].u_bank.u_ram.mem_q)

    always @(posedge clk)
      if (link_watch && dut.u_core.u_qm.u_link.g_bank[b].u_bank.u_ram.wr_en_i === 1'b1)
        link_writes.push_back('{cycle, b, dut.u_core.u_qm.u_link.g_bank[b].u_bank.u_ram.wr_addr_i});

    // Two bits of one word, a double-bit error
    always @(link_hit_count)
      if (link_hit_bank == b) begin
        dut.u_core.u_qm.u_link.g_bank[b].u_bank.u_ram.mem_q[link_hit_row][0] ^= 1'b1;
        dut.u_core.u_qm.u_link.g_bank[b].u_bank.u_ram.mem_q[link_hit_row][1] ^= 1'b1;
      end
  end

  // The tail, epoch and admission RAMs of the PnR sizes have other bank counts,
  // and the PnR test list runs none of their ecc1 tests.
`ifndef TOP_PNR
  for (genvar b = 0; b < 4; b++) begin : g_flip_tail
    for (genvar w = 0; w < 2; w++) begin : g_wport
      always @(flip_count)
        if (flip_kind == "tail") begin
          `CTM_TB_FLIP_ROWS(dut.u_core.u_qm.u_tail.u_state.g_bank[b].g_wport[w].g_rport[0].u_data.mem_q)
          `CTM_TB_FLIP_ROWS(dut.u_core.u_qm.u_tail.u_state.g_bank[b].g_wport[w].g_rport[1].u_data.mem_q)
          `CTM_TB_FLIP_ROWS(dut.u_core.u_qm.u_tail.u_state.g_bank[b].g_wport[w].u_tag.mem_q)
        end
    end
  end
`endif

  for (genvar p = 0; p < 2; p++) begin : g_flip_pipe
`ifndef TOP_PNR
    for (genvar l = 0; l < 2; l++) begin : g_lane
      for (genvar b = 0; b < 2; b++) begin : g_bank
        always @(flip_count) begin
          if (flip_kind == "epoch")
            `CTM_TB_FLIP_ROWS(dut.u_core.u_qm.u_tail.u_epoch.g_pipe[p].g_lane[l].g_bank[b].u_ram.mem_q)
          if (flip_kind == "adm") begin
            `CTM_TB_FLIP_ROWS(dut.u_core.u_adm.g_lane[p].u_charge.g_reader[l].u_total.g_bank[b].u_ram.mem_q)
            `CTM_TB_FLIP_ROWS(dut.u_core.u_adm.g_lane[p].u_charge.g_reader[l].u_total.g_bank[b+2].u_ram.mem_q)
            `CTM_TB_FLIP_ROWS(dut.u_core.u_adm.g_lane[p].u_charge.g_reader[l].u_word.g_bank[b].u_ram.mem_q)
            `CTM_TB_FLIP_ROWS(dut.u_core.u_adm.g_lane[p].u_release.g_reader[l].u_total.g_bank[b].u_ram.mem_q)
          end
        end
      end
    end
`endif

    for (genvar b = 0; b < 2; b++) begin : g_sch_bank
      always @(flip_count) begin
        if (flip_kind == "head")
          `CTM_TB_FLIP_ROWS(dut.u_core.u_qm.g_deq[p].u_deq.u_lookup.u_head_ram.g_bank[b].u_ram.mem_q)
        if (flip_kind == "sched") begin
          `CTM_TB_FLIP_ROWS(dut.u_core.u_sch.g_pipe[p].u_pipe.g_bank[b].u_bank.u_quantum.u_ram.mem_q)
          `CTM_TB_FLIP_ROWS(dut.u_core.u_sch.g_pipe[p].u_pipe.g_bank[b].u_bank.u_dc_iss.u_ram.mem_q)
          `CTM_TB_FLIP_ROWS(dut.u_core.u_sch.g_pipe[p].u_pipe.g_bank[b].u_bank.u_dc_cor.u_ram.mem_q)
          `CTM_TB_FLIP_ROWS(dut.u_core.u_sch.g_pipe[p].u_pipe.g_bank[b].u_bank.u_dq.u_ram.mem_q)
          `CTM_TB_FLIP_ROWS(dut.u_core.u_sch.g_pipe[p].u_pipe.g_bank[b].u_bank.u_act_set.u_ram.mem_q)
          `CTM_TB_FLIP_ROWS(dut.u_core.u_sch.g_pipe[p].u_pipe.g_bank[b].u_bank.u_act_clr.u_ram.mem_q)
        end
      end
    end

    always @(flip_count) begin
      if (flip_kind == "sched") begin
        `CTM_TB_FLIP_ROWS(dut.u_core.u_sch.g_pipe[p].u_pipe.u_list_a.u_next.u_ram.mem_q)
        `CTM_TB_FLIP_ROWS(dut.u_core.u_sch.g_pipe[p].u_pipe.u_list_b.u_next.u_ram.mem_q)
      end
      if (flip_kind == "stage") `CTM_TB_FLIP_ROWS(dut.u_core.g_ing[p].u_ing.u_stage.mem_q)
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_flip_chan
    always @(flip_count) begin
      if (flip_kind == "stack")
        `CTM_TB_FLIP_ROWS(dut.u_core.u_bufm.g_chan[c].u_chan.g_local.u_local.u_ram.mem_q)
      if (flip_kind == "bitmap") begin
        `CTM_TB_FLIP_ROWS(dut.u_core.u_bufm.g_chan[c].u_chan.u_bitmap.g_owner[0].g_reader[0].u_ram.mem_q)
        `CTM_TB_FLIP_ROWS(dut.u_core.u_bufm.g_chan[c].u_chan.u_bitmap.g_owner[0].g_reader[1].u_ram.mem_q)
        `CTM_TB_FLIP_ROWS(dut.u_core.u_bufm.g_chan[c].u_chan.u_bitmap.g_owner[1].g_reader[0].u_ram.mem_q)
        `CTM_TB_FLIP_ROWS(dut.u_core.u_bufm.g_chan[c].u_chan.u_bitmap.g_owner[1].g_reader[1].u_ram.mem_q)
      end
`ifdef TOP_S
      if (flip_kind == "bank") begin
        `CTM_TB_FLIP_ROWS(dut.g_chan[c].u_sram_chan.g_bank[0].u_ram.mem_q)
        `CTM_TB_FLIP_ROWS(dut.g_chan[c].u_sram_chan.g_bank[1].u_ram.mem_q)
        `CTM_TB_FLIP_ROWS(dut.g_chan[c].u_sram_chan.g_bank[2].u_ram.mem_q)
        `CTM_TB_FLIP_ROWS(dut.g_chan[c].u_sram_chan.g_bank[3].u_ram.mem_q)
      end
`endif
    end
  end

`undef CTM_TB_FLIP_ROWS

  // Every copy of the tail state of one queue that no scenario sends to, so
  // that only the scrubber can correct it
  localparam int unsigned IdleTailQueue = NumQueues / 4 + 5 * NumQueues / 32 + 300;
  localparam int unsigned TailBanks     = 4;

  logic [3:0] idle_tail_single;
  logic [3:0] idle_tail_double;

  for (genvar w = 0; w < 2; w++) begin : g_idle_tail
    for (genvar r = 0; r < 2; r++) begin : g_rport
      ctm_secded_dec #(
        .DataWidth (ctm_qm_enq_pkg::TailWidth + 1)
      ) u_dec (
        .code_i       (dut.u_core.u_qm.u_tail.u_state.g_bank[IdleTailQueue % TailBanks].g_wport[w].g_rport[r].u_data.mem_q[IdleTailQueue / TailBanks]),
        .data_o       (),
        .err_single_o (idle_tail_single[2 * w + r]),
        .err_double_o (idle_tail_double[2 * w + r])
      );
    end
  end
`endif

  task automatic flip_rows(string kind);
    if (!$value$plusargs("ecc_stride=%d", flip_stride) || flip_stride == 0) flip_stride = 1;
    flip_kind = kind;
    flip_salt = $urandom % 64;
    @(negedge clk);
    flip_count++;
    @(posedge clk);
    $display("[%0d] one bit flipped in one of every %0d rows of the %s RAMs", cycle, flip_stride, kind);
  endtask

  task automatic flip_link_double(link_write_t target);
    link_hit_bank = target.bank;
    link_hit_row  = target.row;
    @(negedge clk);
    link_hit_count++;
    @(posedge clk);
    $display("[%0d] two bits flipped in link bank %0d row %0d, written at %0d", cycle, target.bank,
             target.row, target.cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Shared checks
  // ---------------------------------------------------------------------------
  // Empties the error log. Every entry must carry a code of the two lists,
  // and every required code must have set its IrqStatus bit. The log and the
  // status are left clear for the common end checks.
  task automatic ras_log_check(int unsigned required[$], int unsigned allowed[$]);
    logic [31:0] data;
    int unsigned count;
    int unsigned codes[16];
    bit          known;
    string       seen;

    foreach (codes[i]) codes[i] = 0;
    apb_read(RegErrCount, data);
    count = data[7:0];
    for (int i = 0; i < count; i++) begin
      apb_read(RegErrLog0, data);
      codes[data[31:28]]++;
      known = 0;
      foreach (required[r]) if (required[r] == data[31:28]) known = 1;
      foreach (allowed[a]) if (allowed[a] == data[31:28]) known = 1;
      foreach (model.expected_errors[e]) if (model.expected_errors[e] == data[31:28]) known = 1;
      if (!known) model.fail($sformatf("unexpected error log entry 0x%08h", data));
      apb_write(RegErrPop, 32'd1);
    end
    seen = "";
    foreach (codes[i]) if (codes[i] != 0) seen = {seen, $sformatf(" code %0d x%0d", i, codes[i])};
    apb_read(RegLostEvents, data);
    $display("[%0d] error log held %0d entries:%s, lost 0x%08h", cycle, count, seen, data);
    apb_read(RegIrqStatus, data);
    $display("[%0d] IrqStatus 0x%08h", cycle, data);
    foreach (required[r])
      if (!data[required[r]])
        model.fail($sformatf("IrqStatus 0x%08h lacks code %0d", data, required[r]));
    apb_write(RegIrqStatus, 32'hFFFF_FFFF);
    model.expected_errors.delete();
  endtask

  // Starts one audit and waits for it to end. Returns AuditRet.
  task automatic audit_once(output int unsigned returned);
    logic [31:0] data;
    int unsigned done;
    longint      start;
    apb_read(RegAuditStatus, data);
    done = data[31:16];
    apb_write(RegAuditCtrl, 32'h1);
    start = cycle;
    do begin
      wait_clocks(64);
      apb_read(RegAuditStatus, data);
    end while ((data[0] || data[31:16] == done) && cycle - start < AuditLimit);
    if (data[0] || data[31:16] == done)
      model.fail($sformatf("audit did not complete in %0d clocks", AuditLimit));
    apb_read(RegAuditRet, data);
    returned = data[19:0];
  endtask

  // With traffic stopped, one sweep brings FreeNodes back to every node
  task automatic audit_restores(string where);
    logic [31:0] free_before;
    logic [31:0] free_after;
    int unsigned returned;
    read_free_settled(free_before);
    audit_once(returned);
    read_free_settled(free_after);
    $display("[%0d] %s: FreeNodes %0d before the audit, %0d returned, %0d after", cycle, where,
             free_before, returned, free_after);
    if (free_after != TotalNodes)
      model.fail($sformatf("%s: FreeNodes reads %0d after the audit, %0d nodes exist", where,
                           free_after, TotalNodes));
    if (free_before + returned != free_after)
      model.fail($sformatf("%s: the audit returned %0d nodes, FreeNodes rose by %0d", where,
                           returned, free_after - free_before));
  endtask

  task automatic wait_quarantined(int unsigned queue, bit flushed, output logic [31:0] entry);
    logic [31:0] status;
    longint      start;
    start = cycle;
    forever begin
      apb_read(RegQuarStatus, status);
      entry = '0;
      for (int i = 0; i < 6; i++) begin
        logic [31:0] data;
        apb_read(RegQuarEntry + 4 * i, data);
        if (data[31] && data[15:0] == queue) entry = data;
      end
      if (entry[31] && (!flushed || entry[30])) break;
      if (cycle - start > QuarLimit) begin
        model.fail($sformatf("queue 0x%04h not %s within %0d clocks (QuarStatus 0x%08h)", queue,
                             flushed ? "flushed" : "quarantined", QuarLimit, status));
        break;
      end
      wait_clocks(32);
    end
  endtask

  task automatic traffic_on(int unsigned ports[$], real load, int unsigned sizes[$],
                            longint clocks, int unsigned queues_of_port[$]);
    foreach (ports[i]) begin
      model.gen[ports[i]].enable     = 1;
      model.gen[ports[i]].load       = load;
      model.gen[ports[i]].sizes      = sizes;
      model.gen[ports[i]].stop_cycle = cycle + clocks;
      model.gen[ports[i]].next_due   = real'(cycle);
      model.gen[ports[i]].queues     = queues_of_port;
    end
  endtask

  // Eight queues on every egress port but the one given, spread over classes
  function automatic void other_queues(int unsigned skip_port, int unsigned skip_group,
                                       int unsigned base, output int unsigned queues[$]);
    queues.delete();
    for (int p = 0; p < NumPorts; p++)
      for (int c = 0; c < NumClasses; c += 2)
        if (p != skip_port && p * NumClasses + c != skip_group)
          queues.push_back(make_queue(p, c, base + 3 * c + p));
  endfunction

  // ---------------------------------------------------------------------------
  // Single-bit flips
  // ---------------------------------------------------------------------------
  task automatic jumbo_burst(int unsigned queues[$]);
    for (int i = 0; i < 160; i++) model.send(MaxPacketBytes, queues[i % queues.size()], i % NumPorts);
    while (model.txq[0].size() + model.txq[1].size() + model.txq[2].size() +
           model.txq[3].size() != 0)
      @(posedge clk);
  endtask

  // Every class is paused for a while so that stored words are live when every
  // row of one kind of RAM takes a single-bit error. Nothing may change.
  task automatic run_ecc_single(string kind);
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    logic [31:0] data;
    int unsigned queues[$];
`ifndef TOP_S
    if (kind == "bank") begin
      model.fail("the bank group flips need the on-chip buffer of build S");
      return;
    end
`endif
`ifdef TOP_PNR
    if (kind == "tail" || kind == "epoch" || kind == "adm") begin
      model.fail("the PnR sizes bank these RAMs otherwise, and their flips are not wired");
      return;
    end
`endif
    other_queues(NumPorts, NumGroups, 50, queues);

    // Stack entries are only written by frees, so a paused jumbo burst first
    // takes nodes from the stacks and its drain writes them back
    if (kind == "stack") begin
      pfc_pause = '1;
      model.set_pause('1);
      jumbo_burst(queues);
      pfc_pause = '0;
      model.set_pause('0);
      drain();
    end

    traffic_on('{0, 1, 2, 3}, 0.7, '{64, 257, 1500, 9216}, 9000, queues);
    wait_clocks(1500);
    pfc_pause = '1;
    model.set_pause('1);
    wait_clocks(1000);

    // Jumbo frames while paused take nodes from deeper in the free stacks
    // than the traffic before, so flipped stack entries are popped too. The
    // staging lines are flipped while the burst streams in, so that some of
    // them hold data not yet written.
    if (kind == "stage") begin
      fork
        jumbo_burst(queues);
      join_none
      wait_clocks(300);
      flip_rows(kind);
      wait fork;
    end else begin
      flip_rows(kind);
      jumbo_burst(queues);
    end
    wait_clocks(500);
    pfc_pause = '0;
    model.set_pause('0);
    drain();

`ifndef TOP_LOOP
    // The idle queue's tail word is corrected by the scrubber alone
    if (kind == "tail") begin
      longint start;
      if (idle_tail_single != 4'hF)
        model.fail($sformatf("idle queue tail copies flagged %b after the flips", idle_tail_single));
      apb_write(RegScrub, 32'h0);
      apb_write(RegCtrl, 32'h1);
      start = cycle;
      while (idle_tail_single != '0 && cycle - start < 200000) wait_clocks(64);
      apb_write(RegCtrl, 32'h0);
      // Reads in flight when the scrubber stops still log their events
      wait_clocks(64);
      $display("[%0d] idle queue 0x%04h tail copies %s after %0d clocks of scrub", cycle,
               IdleTailQueue, (idle_tail_single == '0) ? "corrected" : "still flagged",
               cycle - start);
      if (idle_tail_single != '0 || idle_tail_double != '0)
        model.fail($sformatf("idle queue tail copies flagged %b, %b double, after the scrub",
                             idle_tail_single, idle_tail_double));
    end
`endif

    apb_read(RegEccCorrected, corrected);
    apb_read(RegEccUncorr, uncorrected);
    $display("[%0d] %s: EccCorr %0d, EccUncorr %0d", cycle, kind, corrected, uncorrected);
    if (corrected == 0) model.fail($sformatf("EccCorr stayed 0 after the %s flips", kind));
    if (uncorrected != 0) model.fail($sformatf("EccUncorr reads %0d after single flips", uncorrected));
    apb_read(RegQuarStatus, data);
    if (data[2:0] != 0) model.fail($sformatf("QuarStatus reads 0x%08h after single flips", data));
    ras_log_check('{ErrEccSingle}, '{});
  endtask

  // ---------------------------------------------------------------------------
  // Double-bit flip in a link entry
  // ---------------------------------------------------------------------------
  // One paused queue is filled alone while the link writes are recorded, and a
  // word from the middle of its chain takes two flipped bits. Once served, the
  // queue is quarantined at the break and flushed, every other queue is
  // unchanged, and one audit returns the nodes from the break on.
  task automatic run_link_double();
    int unsigned          queue;
    int unsigned          queues[$];
    logic [31:0]          entry;
    logic [31:0]          data;
    logic [NumGroups-1:0] pause;

    queue = make_queue(1, 2, 5);
    pause = '0;
    pause[queue >> QueueIndexWidth] = 1'b1;
    pfc_pause = pause;
    model.set_pause(pause);
    model.contain.hold(queue, 1);

    link_writes.delete();
    link_watch = 1;
    for (int i = 0; i < 40; i++) model.send(1500, queue, 0);
    wait_ingress_idle();
    wait_clocks(400);
    link_watch = 0;
    $display("[%0d] %0d link writes while the queue filled", cycle, link_writes.size());
    if (link_writes.size() < 4) begin
      model.fail("too few link writes recorded to pick a word");
      return;
    end
    flip_link_double(link_writes[link_writes.size() / 2]);

    other_queues(1, NumGroups, 60, queues);
    traffic_on('{0, 1, 2, 3}, 0.5, '{64, 257, 1500}, 5000, queues);
    wait_clocks(200);
    pfc_pause = '0;
    model.set_pause('0);
    wait_quarantined(queue, 1, entry);
    $display("[%0d] QuarEntry 0x%08h", cycle, entry);
    if (entry[27:24] != ErrEccDouble)
      model.fail($sformatf("QuarEntry 0x%08h does not give cause code 2", entry));
    drain();

    $display("[%0d] quarantined queue: %0d packets left, %0d with error EOP, %0d flushed", cycle,
             model.contain.left, model.contain.err_eops, model.contain.flushed);
    if (model.contain.left == 0 || model.contain.flushed == 0)
      model.fail("the break in the middle of the chain should pass some packets and flush others");
    apb_read(RegEccUncorr, data);
    if (data == 0) model.fail("EccUncorr stayed 0 after a double flip");
    audit_restores("after the flush");

    // Released queue takes traffic again
    apb_write(RegQuarRelease, queue);
    model.contain.release_queue(model, queue);
    wait_clocks(64);
    apb_read(RegQuarStatus, data);
    if (data[2:0] != 0) model.fail($sformatf("QuarStatus reads 0x%08h after the release", data));
    for (int i = 0; i < 8; i++) model.send(257 + 100 * i, queue, i % NumPorts);
    drain();
    ras_log_check('{ErrEccDouble, ErrQuarantine}, '{});
  endtask

  // ---------------------------------------------------------------------------
  // Quarantine with commits outstanding
  // ---------------------------------------------------------------------------
  // A paused queue is fed at 30 % of line rate throughout. A double flip in an
  // early link word is found by the audit walk while later packets of the
  // queue are still being written, so the flush must wait for their commits.
  task automatic run_quar_commits();
    int unsigned          queue;
    int unsigned          queues[$];
    logic [31:0]          entry;
    logic [31:0]          data;
    logic [NumGroups-1:0] pause;
    longint               feed_stop;

    queue = make_queue(1, 2, 5);
    pause = '0;
    pause[queue >> QueueIndexWidth] = 1'b1;
    pfc_pause = pause;
    model.set_pause(pause);
    model.contain.hold(queue, 0, 1);

    link_writes.delete();
    link_watch = 1;
    traffic_on('{0}, 0.3, '{1500}, 60000, '{queue});
    feed_stop = cycle + 60000;
    wait_clocks(1500);
    link_watch = 0;
    if (link_writes.size() < 4) begin
      model.fail("too few link writes recorded to pick a word");
      return;
    end
    flip_link_double(link_writes[link_writes.size() / 3]);

    other_queues(1, NumGroups, 70, queues);
    traffic_on('{1, 2, 3}, 0.5, '{64, 257, 1500}, 6000, queues);
    wait_clocks(500);
    apb_write(RegAuditCtrl, 32'h1);
    wait_quarantined(queue, 0, entry);
    $display("[%0d] quarantined with the feed running until %0d: QuarEntry 0x%08h", cycle,
             feed_stop, entry);
    if (cycle >= feed_stop) model.fail("the quarantine came after the feed had stopped");
    wait_quarantined(queue, 1, entry);
    $display("[%0d] flushed: QuarEntry 0x%08h", cycle, entry);
    drain();

    apb_read(RegQuarDrops, data);
    $display("[%0d] QuarDrops %0d", cycle, data);
    if (data == 0) model.fail("no packet was dropped as quarantined while the feed ran on");
    do begin
      wait_clocks(64);
      apb_read(RegAuditStatus, data);
    end while (data[0] || data[1]);
    pfc_pause = '0;
    model.set_pause('0);
    wait_clocks(500);
    audit_restores("after the flush");

    apb_write(RegQuarRelease, queue);
    model.contain.release_queue(model, queue);
    wait_clocks(64);
    for (int i = 0; i < 8; i++) model.send(64 + 200 * i, queue, i % NumPorts);
    drain();
    ras_log_check('{ErrEccDouble, ErrQuarantine}, '{});
  endtask

  // ---------------------------------------------------------------------------
  // Port flush
  // ---------------------------------------------------------------------------
  // Port 2 is shaped to 20 Gb/s and offered more, so a backlog builds with
  // reads in flight. Its feed stops and the port is flushed while it is served.
  task automatic build_port_backlog(int unsigned port, int unsigned base, longint clocks);
    int unsigned queues[$];
    for (int c = 0; c < NumClasses; c++) begin
      queues.push_back(make_queue(port, c, base + c));
      model.contain.hold(make_queue(port, c, base + c));
    end
    apb_write(RegPortRate + 8 * port, shaper_field(20.0));
    commit_config();
    traffic_on('{2, 3}, 0.6, '{257, 1500, 9216}, clocks, queues);
  endtask

  task automatic release_port(int unsigned port, int unsigned base);
    for (int c = 0; c < NumClasses; c++)
      model.contain.release_queue(model, make_queue(port, c, base + c));
  endtask

  task automatic wait_port_flush(int unsigned port, string where);
    logic [31:0] data;
    longint      start;
    start = cycle;
    do begin
      wait_clocks(32);
      apb_read(RegPortFlush, data);
    end while (data[port] && cycle - start < FlushLimit);
    $display("[%0d] %s: port %0d flush done after %0d clocks", cycle, where, port, cycle - start);
    if (data[port]) model.fail($sformatf("%s: PortFlush bit %0d still set", where, port));
  endtask

  task automatic run_flush_reads();
    int unsigned queues[$];
    logic [31:0] data;
    other_queues(2, NumGroups, 80, queues);
    traffic_on('{0, 1}, 0.5, '{64, 257, 1500}, 12000, queues);
    build_port_backlog(2, 100, 5000);
    wait_feed_idle();
    wait_clocks(200);

    apb_write(RegPortFlush, 32'h4);
    apb_read(RegPortFlush, data);
    if (data[2] !== 1'b1) model.fail($sformatf("PortFlush reads 0x%08h after the write", data));
    wait_port_flush(2, "port flush");
    $display("[%0d] port 2: %0d packets left, %0d flushed", cycle, model.contain.left,
             model.contain.flushed);
    release_port(2, 100);
    apb_read(RegQuarStatus, data);
    if (data[2:0] != 0) model.fail($sformatf("QuarStatus reads 0x%08h after the port flush", data));

    // The port's queues take traffic again
    apb_write(RegPortRate + 8 * 2, 0);
    commit_config();
    for (int i = 0; i < 16; i++) model.send(64 + 97 * i, make_queue(2, i % NumClasses, 100 + i % NumClasses), 2 + i % 2);
    drain();
    ras_log_check('{}, '{});
  endtask

  // Ingress ports 2 and 3 have sent their last packet
  task automatic wait_feed_idle();
    bit busy;
    do begin
      @(posedge clk);
      busy = g_pipe[1].u_src.current != null;
      for (int p = 2; p < NumPorts; p++)
        if (model.txq[p].size() != 0 || (model.gen[p].enable &&
            longint'(model.gen[p].next_due) < model.gen[p].stop_cycle))
          busy = 1;
    end while (busy);
  endtask

  // ---------------------------------------------------------------------------
  // Audit and flush meeting (DR-10)
  // ---------------------------------------------------------------------------
  // An audit requested during a port flush is held (AuditStatus bit 1) and
  // runs after it. A port flush requested during an audit starts after the
  // sweep, so the audit count has risen by the time the flush completes.
  task automatic run_audit_flush();
    logic [31:0] data;
    logic [31:0] flush;
    int unsigned done;
    longint      start;

    build_port_backlog(2, 110, 4000);
    wait_feed_idle();
    wait_clocks(200);
    apb_read(RegAuditStatus, data);
    done = data[31:16];
    apb_write(RegPortFlush, 32'h4);
    apb_write(RegAuditCtrl, 32'h1);
    apb_read(RegAuditStatus, data);
    apb_read(RegPortFlush, flush);
    $display("[%0d] audit requested during the flush: AuditStatus 0x%08h, PortFlush 0x%08h", cycle,
             data, flush);
    if (!flush[2]) model.fail("the port flush ended before the audit request could meet it");
    else if (data[0] || !data[1])
      model.fail($sformatf("AuditStatus reads 0x%08h during a flush, held start expected", data));
    wait_port_flush(2, "flush before audit");
    start = cycle;
    do begin
      wait_clocks(64);
      apb_read(RegAuditStatus, data);
    end while ((data[0] || data[1] || data[31:16] == done) && cycle - start < AuditLimit);
    if (data[31:16] != done + 1)
      model.fail($sformatf("%0d audits completed after the held start, %0d expected",
                           data[31:16], done + 1));
    release_port(2, 110);
    apb_write(RegPortRate + 8 * 2, 0);
    commit_config();

    // Audit first, then the flush
    build_port_backlog(3, 120, 4000);
    wait_feed_idle();
    wait_clocks(200);
    apb_read(RegAuditStatus, data);
    done = data[31:16];
    apb_write(RegAuditCtrl, 32'h1);
    apb_write(RegPortFlush, 32'h8);
    apb_read(RegAuditStatus, data);
    $display("[%0d] flush requested during the audit: AuditStatus 0x%08h", cycle, data);
    wait_port_flush(3, "flush after audit");
    apb_read(RegAuditStatus, data);
    if (data[31:16] == done)
      model.fail("the port flush completed before the audit it met had ended");
    release_port(3, 120);
    apb_write(RegPortRate + 8 * 3, 0);
    commit_config();
    drain();
    audit_restores("after both flushes");
    ras_log_check('{}, '{});
  endtask

  // ---------------------------------------------------------------------------
  // Scrub write-back racing owner writes (DR-9)
  // ---------------------------------------------------------------------------
  // The scrubber runs back to back while every link word holds a single-bit
  // error and traffic rewrites link words. Nothing changes, no queue is
  // quarantined, and once the scrubber has passed with traffic stopped no
  // single-bit error is left to correct.
  task automatic run_scrub_race();
    int unsigned queues[$];
    logic [31:0] corrected;
    logic [31:0] again;
    logic [31:0] passes;
    logic [31:0] data;
    longint      start;
    watchdog = cycle + 1200000;
    apb_write(RegScrub, 32'h0);
    apb_write(RegCtrl, 32'h1);
    other_queues(NumPorts, NumGroups, 90, queues);
    traffic_on('{0, 1, 2, 3}, 0.9, '{64, 257, 1500}, 9000, queues);
    wait_clocks(3000);
    if (!$test$plusargs("no_flip")) flip_rows("link");
    drain();

    apb_read(RegEccCorrected, corrected);
    apb_read(RegScrubPasses, passes);
    $display("[%0d] EccCorr %0d, ScrubPasses %0d after traffic", cycle, corrected, passes);
    if (corrected == 0) model.fail("EccCorr stayed 0 with every link word flipped");
`ifdef TOP_S
    // Two more complete rounds with the block quiet
    start = cycle;
    do begin
      wait_clocks(256);
      apb_read(RegScrubPasses, data);
    end while (data < passes + 2 && cycle - start < 600000);
    if (data < passes + 2) model.fail($sformatf("ScrubPasses rose from %0d to %0d only", passes, data));
    apb_read(RegEccCorrected, corrected);
    passes = data;
    do begin
      wait_clocks(256);
      apb_read(RegScrubPasses, data);
    end while (data < passes + 1 && cycle - start < 900000);
    apb_read(RegEccCorrected, again);
    $display("[%0d] EccCorr %0d, then %0d after one more round", cycle, corrected, again);
    if (again != corrected)
      model.fail($sformatf("EccCorr rose from %0d to %0d in a quiet scrub round", corrected, again));
`endif
    // The scrubber reads only nodes in use, so no double error is logged
    apb_write(RegCtrl, 32'h0);
    apb_read(RegEccUncorr, again);
    $display("[%0d] EccUncorr %0d", cycle, again);
    if (again != 0) model.fail($sformatf("EccUncorr reads %0d after scrubbing", again));
    apb_read(RegQuarStatus, data);
    if (data[2:0] != 0) model.fail($sformatf("QuarStatus reads 0x%08h after scrubbing", data));
    ras_log_check('{ErrEccSingle}, '{});
  endtask

  // ---------------------------------------------------------------------------
  // Scrub round length with the block idle and Scrub 0
  // ---------------------------------------------------------------------------
  // Every RAM is read in every clock, so the round is as long as the longest
  // walk: both lane copies of the tail state and epoch of every queue.
  task automatic run_scrub_round();
    logic [31:0] passes;
    logic [31:0] data;
    longint      start;
    longint      limit;
    longint      marks[3];
    limit    = 2 * NumQueues + TotalNodes / 64 + 4000;
    watchdog = cycle + 8 * limit;
    apb_write(RegScrub, 32'h0);
    apb_write(RegCtrl, 32'h1);
    apb_read(RegScrubPasses, passes);
    for (int round = 0; round < 3; round++) begin
      start = cycle;
      do begin
        wait_clocks(16);
        apb_read(RegScrubPasses, data);
      end while (data == passes && cycle - start < 4 * limit);
      passes      = data;
      marks[round] = cycle;
    end
    apb_write(RegCtrl, 32'h0);
    $display("[%0d] scrub round of %0d and %0d clocks with Scrub 0, %0d queues, %0d nodes", cycle,
             marks[1] - marks[0], marks[2] - marks[1], NumQueues, TotalNodes);
    for (int round = 1; round < 3; round++)
      if (marks[round] - marks[round - 1] > limit)
        model.fail($sformatf("scrub round of %0d clocks, more than %0d", marks[round] - marks[round - 1],
                             limit));
    ras_log_check('{}, '{});
  endtask

