// =============================================================================
// tb_scn_write_err.svh : failed write responses over many packets
// =============================================================================

  // Code 9 is not used by the block, so any entry of it is an error
  localparam logic [3:0] UnusedErrCode = 4'd9;

  localparam int unsigned WriteErrPackets = 36;
  localparam int unsigned WriteErrLength  = 2000;
  localparam int unsigned WriteErrClass   = 5;
  localparam int unsigned WriteErrWarmup  = 1000;
  localparam int unsigned WriteErrTraffic = 7000;
  localparam int unsigned WriteErrPoll    = 400;
  localparam int unsigned WriteErrHold    = 3000;
  localparam int unsigned WriteErrWait    = 2000;

  int unsigned write_err_logged[int unsigned];
  int unsigned write_err_full;
  int unsigned write_err_other;

  // Error log entries so far, code 6 counted per queue
  task automatic write_err_log_take();
    logic [31:0] count;
    logic [31:0] entry;
    logic [31:0] node;
    apb_read(RegErrCount, count);
    for (int i = 0; i < int'(count[7:0]); i++) begin
      apb_read(RegErrLog0, entry);
      apb_read(RegErrLog1, node);
      apb_write(RegErrPop, 32'd1);
      if (entry[31:28] == ErrWriteResp) begin
        if (!write_err_logged.exists(entry[15:0])) write_err_logged[entry[15:0]] = 0;
        write_err_logged[entry[15:0]]++;
      end else if (entry[31:28] == UnusedErrCode) begin
        if (write_err_full == 0)
          $display("[%0d] code 9 logged by unit %0d for queue 0x%04h", cycle, entry[27:24],
                   entry[15:0]);
        write_err_full++;
      end else begin
        model.fail($sformatf("unexpected error log entry 0x%08h, node 0x%0h", entry, node));
        write_err_other++;
      end
    end
  endtask

  task automatic write_err_poll(longint stop_at);
    while (cycle < stop_at) begin
      wait_clocks(WriteErrPoll);
      write_err_log_take();
    end
  endtask

  // A clean queue whose oldest packet ended more than WriteErrWait clocks
  // ago is held up behind the paused class
  function automatic void write_err_flow_check(logic [NumGroups-1:0] pause);
    foreach (model.expect_q[q]) begin
      if (pause[q >> QueueIndexWidth] || model.expect_q[q].items.size() == 0) continue;
      if (model.expect_q[q].items[0].eop_cycle + WriteErrWait < cycle)
        model.fail($sformatf("%s still waits after %0d clocks while class %0d is paused",
                             model.expect_q[q].items[0].describe(),
                             cycle - model.expect_q[q].items[0].eop_cycle, WriteErrClass));
    end
  endfunction

  // Clean traffic on four classes of every port, and in its midst
  // WriteErrPackets packets of 2,000 bytes to one queue of class 5 per port,
  // each of whose write bursts the memory answers with SLVERR or DECERR. With
  // paused set, class 5 is paused at egress until WriteErrHold clocks after
  // the last of them has arrived, and the other classes must keep flowing.
  task automatic run_write_err_many(bit paused);
`ifdef TOP_S
    model.fail("write_err tests need the memory ports of build D");
`else
    logic [NumGroups-1:0] pause;
    logic [31:0]          status;
    tb_pkt                failing[$];
    int unsigned          per_queue[int unsigned];
    longint               start;
    bit                   arrived;

    write_err_logged.delete();
    write_err_full  = 0;
    write_err_other = 0;
    pause = '0;
    if (paused) begin
      for (int p = 0; p < NumPorts; p++) pause[p * NumClasses + WriteErrClass] = 1'b1;
      pfc_pause = pause;
      model.set_pause(pause);
    end

    start = cycle;
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.3;
      model.gen[p].sizes      = '{64, 257, 1500};
      model.gen[p].stop_cycle = start + WriteErrTraffic;
      model.gen[p].next_due   = real'(start);
      for (int i = 0; i < 4; i++) model.gen[p].queues.push_back(make_queue(p, i, 40 + i));
    end

    // Failing packets, due together after the warm-up
    for (int i = 0; i < WriteErrPackets; i++) begin
      tb_pkt pkt;
      pkt = model.make(WriteErrLength, make_queue(i % NumPorts, WriteErrClass, 80), (i / 3) % NumPorts);
      pkt.write_fail = 1;
      model.push(pkt, start + WriteErrWarmup);
      failing.push_back(pkt);
      if (!per_queue.exists(pkt.queue)) per_queue[pkt.queue] = 0;
      per_queue[pkt.queue]++;
    end

    // Pause held until every failing packet is in, then WriteErrHold clocks more
    if (paused) begin
      arrived = 0;
      while (!arrived) begin
        write_err_poll(cycle + WriteErrPoll);
        arrived = 1;
        foreach (failing[i]) if (failing[i].eop_cycle == 0) arrived = 0;
      end
      write_err_poll(cycle + WriteErrHold);
      write_err_flow_check(pause);
      $display("[%0d] pause of class %0d lifted, %0d packets received", cycle, WriteErrClass,
               model.received);
      pfc_pause = '0;
      model.set_pause('0);
    end
    write_err_poll(start + WriteErrTraffic);
    drain();
    write_err_log_take();

    // Log against the failing packets
    $display("[%0d] %0d write bursts failed over %0d packets, %0d error EOPs, code 9 logged %0d times",
             cycle, model.write_err_bursts, model.write_err_packets, model.err_eops,
             write_err_full);
    if (model.write_err_packets != WriteErrPackets)
      model.fail($sformatf("write errors injected for %0d packets, %0d planned",
                           model.write_err_packets, WriteErrPackets));
    if (model.err_eops != model.write_err_packets)
      model.fail($sformatf("%0d error EOPs for %0d packets with failed writes", model.err_eops,
                           model.write_err_packets));
    foreach (per_queue[q]) begin
      int unsigned logged;
      logged = write_err_logged.exists(q) ? write_err_logged[q] : 0;
      if (logged != per_queue[q])
        model.fail($sformatf("code 6 logged %0d times for queue 0x%04h, %0d packets with failed writes",
                             logged, q, per_queue[q]));
    end
    foreach (write_err_logged[q])
      if (!per_queue.exists(q))
        model.fail($sformatf("code 6 logged for queue 0x%04h, which had no failed write", q));
    if (write_err_full != 0)
      model.fail($sformatf("code 9 logged %0d times", write_err_full));

    apb_read(RegIrqStatus, status);
    if (!status[ErrWriteResp]) model.fail($sformatf("IrqStatus 0x%08h lacks code 6", status));
    apb_write(RegIrqStatus, 32'hFFFF_FFFF);
    model.expected_errors.delete();
`endif
  endtask
