// =============================================================================
// tb_scn_shaper_step.svh : shaper rate with services larger than 1 %
// =============================================================================

  localparam real         StepGbps     = 1.0;
  localparam int unsigned StepFrame    = 1500;
  localparam int unsigned StepQuantum  = 4500;
  localparam int unsigned StepQueues   = 4;
  localparam int unsigned StepSpan     = 30000;
  localparam int unsigned StepGap      = 1000;
  localparam real         StepOffered  = 0.02;

  // ---------------------------------------------------------------------------
  // Egress wire bytes of the shaped class, packet by packet
  // ---------------------------------------------------------------------------
  int unsigned step_group = NumGroups;
  longint      step_pkt_bytes[NumPipes];
  longint      step_sum;
  longint      step_at[$];
  longint      step_total[$];
  longint      step_size[$];

  always @(posedge clk) begin
    logic [QueueWidth-1:0] queue;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (partner_live && m_tvalid[pipe] === 1'b1 && m_tready[pipe] === 1'b1) begin
        queue = m_tuser[pipe][QueueWidth-1:0];
        if ((queue >> QueueIndexWidth) == step_group) begin
          step_pkt_bytes[pipe] += $countones(m_tkeep[pipe]);
          if (m_tlast[pipe] === 1'b1) begin
            step_sum += step_pkt_bytes[pipe] + WireOverhead;
            step_at.push_back(cycle);
            step_total.push_back(step_sum);
            step_size.push_back(step_pkt_bytes[pipe] + WireOverhead);
            step_pkt_bytes[pipe] = 0;
          end
        end
      end
    end
  end

  // Wire bytes of the packets that ended before clock t
  function automatic longint step_bytes_before(longint t);
    longint total;
    total = 0;
    foreach (step_at[i]) begin
      if (step_at[i] >= t) break;
      total = step_total[i];
    end
    return total;
  endfunction

  function automatic longint step_window(longint start, longint clocks);
    return step_bytes_before(start + clocks) - step_bytes_before(start);
  endfunction

  // ---------------------------------------------------------------------------
  // One class at 1 Gb/s, services of three 1,500-byte frames
  // ---------------------------------------------------------------------------
  // Each queue's quantum holds three frames, so every service passes 4,560
  // wire bytes, more than 1 % of the 325,521 bytes the shaper passes in 10^6
  // clocks. The window starts cover two service periods. With one service in
  // flight at a time a window may miss the rate by one service plus one
  // clock's rate.
  task automatic run_shaper_step(int unsigned queue_count);
    int unsigned group;
    int unsigned field;
    int unsigned quantum;
    int unsigned frame;
    int unsigned queues[$];
    int unsigned services;
    int unsigned per_service;
    int unsigned pkts_min;
    int unsigned pkts_max;
    longint      service_bytes;
    longint      service_min;
    longint      service_max;
    longint      window;
    longint      start;
    longint      fixed;
    longint      worst_lo;
    longint      worst_hi;
    longint      worst_lo_at;
    longint      worst_hi_at;
    longint      candidates[$];
    longint      bytes;
    real         expected;
    real         step_bound;
    real         one_pct;

    window = ShapeWindow;
    if ($test$plusargs("short")) window = 100000;
    if (!$value$plusargs("step_quantum=%d", quantum)) quantum = StepQuantum;
    if (!$value$plusargs("step_frame=%d", frame)) frame = StepFrame;
    watchdog = cycle + ShapeWarmup + StepSpan + window + 400000;
    group    = 0 * NumClasses + 2;
    field    = shaper_field(StepGbps);

    for (int i = 0; i < queue_count; i++) begin
      queues.push_back(make_queue(0, 2, 20 + i));
      tab_write(TabQuantum, queues[i], quantum);
    end
    apb_write(RegShapeRate + 8 * group, field);
    commit_config(1);
    step_group = group;

    // Offered at twice the rate from ingress port 1
    model.gen[1].sizes      = '{frame};
    model.gen[1].load       = StepOffered;
    model.gen[1].queues     = queues;
    model.gen[1].enable     = 1;
    model.gen[1].stop_cycle = cycle + ShapeWarmup + StepSpan + window;
    model.gen[1].next_due   = real'(cycle);

    start = cycle + ShapeWarmup;
    wait_clocks(ShapeWarmup + StepSpan + window);
    expected   = shaper_bytes(field, window);
    one_pct    = 0.01 * expected;
    step_bound = real'((quantum / frame) * (frame + WireOverhead)) + real'(field) / 65536.0;

    // Services: packets that leave less than StepGap clocks apart
    services      = 0;
    per_service   = 0;
    service_bytes = 0;
    pkts_min      = '1;
    pkts_max      = 0;
    service_min   = longint'(1) << 40;
    service_max   = 0;
    foreach (step_at[i]) begin
      if (step_at[i] < start || step_at[i] >= start + StepSpan + window) continue;
      per_service++;
      service_bytes += step_size[i];
      if (i + 1 == step_at.size() || step_at[i + 1] - step_at[i] >= StepGap) begin
        services++;
        if (per_service < pkts_min) pkts_min = per_service;
        if (per_service > pkts_max) pkts_max = per_service;
        if (service_bytes < service_min) service_min = service_bytes;
        if (service_bytes > service_max) service_max = service_bytes;
        per_service   = 0;
        service_bytes = 0;
      end
    end

    // Window starts where a packet enters or leaves the window
    candidates = '{start, start + StepSpan};
    foreach (step_at[i]) begin
      candidates.push_back(step_at[i]);
      candidates.push_back(step_at[i] + 1);
      candidates.push_back(step_at[i] - window);
      candidates.push_back(step_at[i] - window + 1);
    end
    fixed    = step_window(start, window);
    worst_lo = fixed;
    worst_hi = fixed;
    worst_lo_at = start;
    worst_hi_at = start;
    foreach (candidates[i]) begin
      if (candidates[i] < start || candidates[i] > start + StepSpan) continue;
      bytes = step_window(candidates[i], window);
      if (bytes < worst_lo) begin
        worst_lo    = bytes;
        worst_lo_at = candidates[i];
      end
      if (bytes > worst_hi) begin
        worst_hi    = bytes;
        worst_hi_at = candidates[i];
      end
    end

    $display("[%0d] class 2 of port 0, %0d queues, quantum %0d, %0d-byte frames: %0d services of %0d to %0d packets and %0d to %0d wire bytes",
             cycle, queue_count, quantum, frame, services, pkts_min, pkts_max, service_min,
             service_max);
    $display("[%0d] window of %0d clocks from %0d: %0d wire bytes, %0.0f expected (%6.3f %%)",
             cycle, window, start, fixed, expected, 100.0 * (real'(fixed) / expected - 1.0));
    $display("[%0d] windows starting in the next %0d clocks: %0d to %0d wire bytes (%6.3f to %6.3f %%), at %0d and %0d, bound %0.0f bytes",
             cycle, StepSpan, worst_lo, worst_hi, 100.0 * (real'(worst_lo) / expected - 1.0),
             100.0 * (real'(worst_hi) / expected - 1.0), worst_lo_at, worst_hi_at, step_bound);

    if (services < 2) model.fail($sformatf("only %0d services of the class were seen", services));
    if (real'(worst_hi) > expected + step_bound || real'(worst_lo) < expected - step_bound)
      model.fail($sformatf("a window passed %0d to %0d wire bytes, %0.0f expected within one service (%0.0f)",
                           worst_lo, worst_hi, expected, step_bound));
    if (real'(worst_hi) > expected + one_pct || real'(worst_lo) < expected - one_pct)
      model.fail($sformatf("a window passed %0d to %0d wire bytes, %0.0f expected within 1 %%",
                           worst_lo, worst_hi, expected));

    apb_write(RegShapeRate + 8 * group, 0);
    commit_config(1);
    step_group = NumGroups;
    drain();
  endtask
