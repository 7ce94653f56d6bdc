// =============================================================================
// tb_scn_stray.svh : read beats on the ID of an AR not yet taken
// =============================================================================

  localparam int unsigned StrayWait   = 3000;
  localparam int unsigned StrayChans  = 4;

  // ---------------------------------------------------------------------------
  // One stray beat on each of four channels under traffic
  // ---------------------------------------------------------------------------
  task automatic run_rd_stray_ar();
`ifdef TOP_S
    model.fail("rd_stray_ar needs the memory ports of build D");
`else
    int unsigned chans[StrayChans] = '{2, 7, 11, 14};
    bit          sent[StrayChans];
    logic [63:0] entries[$];
    logic [31:0] status;
    logic [31:0] lost;
    longint      start;
    int unsigned found;
    int unsigned strays;

    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.3;
      model.gen[p].sizes      = '{64, 257, 1500};
      model.gen[p].stop_cycle = cycle + 8000;
      model.gen[p].next_due   = real'(cycle);
      for (int i = 0; i < 4; i++) model.gen[p].queues.push_back(make_queue(p, i, 50 + i));
    end
    wait_clocks(1500);

    // Channels one at a time
    strays = 0;
    foreach (chans[i]) begin
      sent[i] = 0;
      model.stray_state[chans[i]] = StrayHold;
      start = cycle;
      while (model.stray_state[chans[i]] != StrayDone && cycle - start < StrayWait) @(posedge clk);
      if (model.stray_state[chans[i]] == StrayDone) begin
        sent[i] = 1;
        strays++;
        $display("[%0d] channel %0d: R beat with ID 0x%02h and RLAST before its AR was taken",
                 cycle, chans[i], model.stray_id[chans[i]]);
      end else begin
        model.fail($sformatf("channel %0d presented no AR within %0d clocks", chans[i],
                             StrayWait));
        if (model.stray_state[chans[i]] == StrayHold) model.stray_state[chans[i]] = StrayIdle;
      end
      wait_clocks(400);
    end
    drain();

    // One code 14 entry per stray, with its channel in the node field
    log_take(entries, status, lost);
    foreach (chans[i]) begin
      if (!sent[i]) continue;
      found = 0;
      foreach (entries[e])
        if (entries[e][31:28] == ErrUnknownId && entries[e][27:24] inside {UnitRd0, UnitRd0 + 1} &&
            node_chan(node_t'(entries[e][32 +: NodeWidth])) == chan_t'(chans[i]))
          found++;
      if (found != 1)
        model.fail($sformatf("%0d UnknownId entries of a read pipe name channel %0d, one expected",
                             found, chans[i]));
    end
    if (entries.size() != strays)
      model.fail($sformatf("error log held %0d entries, %0d expected", entries.size(), strays));
    foreach (entries[e]) $display("error log entry: 0x%016h", entries[e]);
    if (strays != 0 && !status[ErrUnknownId])
      model.fail($sformatf("IrqStatus 0x%08h lacks code %0d", status, ErrUnknownId));
    if (model.err_eops != 0)
      model.fail($sformatf("%0d packets left with error EOP, none expected", model.err_eops));
`endif
  endtask
