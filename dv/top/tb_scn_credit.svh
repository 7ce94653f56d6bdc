// =============================================================================
// tb_scn_credit.svh : port credits returned by a draining MAC
// =============================================================================

  localparam int unsigned MacPort            = 0;
  localparam int unsigned MacQueues          = 4;
  localparam int unsigned MacQuantum         = 64;
  localparam int unsigned MacFrames          = 300;
  localparam int unsigned MacMixLongest      = 300;
  localparam int unsigned MacIdleLimit       = 1000;
  localparam int unsigned MacOverdrawCredits = 2084;

  bit          mac_watch = 1'b0;
  longint      mac_idle;
  longint      mac_idle_worst;
  longint      mac_pkts_base;

  // ---------------------------------------------------------------------------
  // MAC left empty while frames are owed
  // ---------------------------------------------------------------------------
  // Counted once every frame has entered, so the MAC may wait only for the
  // block's own latency and never for the source.
  always @(posedge clk) begin
    if (mac_watch) begin
      if (g_mac[MacPort].u_mac.level == 0 && egress_pkts[MacPort] - mac_pkts_base < MacFrames &&
          model.txq[MacPort].size() == 0 && g_pipe[MacPort/2].u_src.current == null)
        mac_idle++;
      else
        mac_idle = 0;
      if (mac_idle > mac_idle_worst) mac_idle_worst = mac_idle;
      if (mac_idle == MacIdleLimit + 1)
        model.fail($sformatf("port %0d: MAC empty for %0d clocks with %0d of %0d frames sent, %0d credits returned",
                             MacPort, MacIdleLimit, egress_pkts[MacPort] - mac_pkts_base,
                             MacFrames, g_mac[MacPort].u_mac.returned));
    end
  end

  // ---------------------------------------------------------------------------
  // Four queues of one port, one small frame per service
  // ---------------------------------------------------------------------------
  task automatic run_mac_credit();
    int unsigned queues[MacQueues];
    int unsigned credits;
    int unsigned drain_rate;
    int unsigned length;
    bit          mix;
    longint      wire_bytes;
    longint      start;
    longint      bound;
    real         rate;

    if (!$value$plusargs("mac_credits=%d", credits)) credits = 50;
    if (!$value$plusargs("mac_drain=%d", drain_rate)) drain_rate = 40;
    mix = $test$plusargs("mac_mix");

    for (int i = 0; i < MacQueues; i++) begin
      queues[i] = make_queue(MacPort, 0, 30 + i);
      tab_write(TabQuantum, queues[i], MacQuantum);
    end
    apb_write(RegPortCredit + 4 * MacPort, credits);
    model.mac_drain[MacPort] = drain_rate;
    model.mac_limit[MacPort] = 64 * (longint'(credits) + MacOverdrawCredits);
    wait_clocks(4);

    // Offered load
    wire_bytes = 0;
    for (int f = 0; f < MacFrames; f++) begin
      length = mix ? $urandom_range(64, MacMixLongest) : 64;
      model.send(length, queues[f % MacQueues], MacPort);
      wire_bytes += length + WireOverhead;
    end
    start          = cycle;
    mac_pkts_base  = egress_pkts[MacPort];
    mac_idle       = 0;
    mac_idle_worst = 0;
    mac_watch      = 1'b1;

    // The MAC or the port line rate sets the pace, and every credit window
    // may wait once for the block's latency
    rate  = (real'(drain_rate) < PortBytesPerClock) ? real'(drain_rate) : PortBytesPerClock;
    bound = longint'(real'(wire_bytes) / rate) + (wire_bytes / (64 * credits) + 1) * MacIdleLimit;
    $display("[%0d] %0d frames, %0d wire bytes to port %0d, PortCredit %0d, MAC drains %0d bytes per clock, bound %0d clocks",
             cycle, MacFrames, wire_bytes, MacPort, credits, drain_rate, bound);

    while (egress_pkts[MacPort] - mac_pkts_base < MacFrames && cycle - start <= bound)
      @(posedge clk);
    mac_watch = 1'b0;
    $display("[%0d] port %0d sent %0d frames in %0d clocks, MAC peak %0d bytes (PortCredit is %0d bytes), %0d credits returned, longest idle %0d clocks",
             cycle, MacPort, egress_pkts[MacPort] - mac_pkts_base, cycle - start,
             g_mac[MacPort].u_mac.peak, 64 * credits, g_mac[MacPort].u_mac.returned,
             mac_idle_worst);
    if (egress_pkts[MacPort] - mac_pkts_base < MacFrames)
      model.fail($sformatf("port %0d sent %0d of %0d frames within %0d clocks", MacPort,
                           egress_pkts[MacPort] - mac_pkts_base, MacFrames, bound));
    drain();
  endtask
