// =============================================================================
// tb_scn_order.svh : queue order across the two ingress pipes
// =============================================================================

  localparam int unsigned OrderRepeatPairs = 40;
  localparam int unsigned OrderRandomPairs = 100;
  localparam int unsigned OrderNearPairs   = 8;
  localparam int unsigned OrderQueues      = 4;
  localparam int unsigned OrderWindow      = 3;

  // 1 to 5 beats, the last one holding 113 to 128 bytes
  function automatic int unsigned order_length(int unsigned beats);
    return (beats - 1) * LineBytes + 113 + $urandom % 16;
  endfunction

  // Pairs of packets, one per pipe and both to one queue, are planned with
  // last beats -3 to +3 clocks apart, pipe 1 minus pipe 0. The first pairs
  // repeat four beats with pipe 1 one clock ahead, and each pipe leaves one
  // clock free after a packet for its extra staging write, so both run close
  // to line rate. The others draw lengths, spacings and a gap of one to three
  // clocks at random. A source sends no earlier than planned and tready can
  // delay it, so the spacings reported are those of the clocks in which the
  // last beats were taken.
  task automatic run_pipe_order(int unsigned num_queues);
    tb_pkt       first[$];
    tb_pkt       second[$];
    int unsigned queues[$];
    int unsigned beats[NumPipes];
    longint      free_at[NumPipes];
    longint      eop[NumPipes];
    int          spacing;
    int unsigned queue;
    int unsigned ahead1;
    int unsigned ahead0;
    int unsigned tied;
    int unsigned far;
    int unsigned seen[int];
    string       line;
    int unsigned window;

    if (!$value$plusargs("order_window=%d", window)) window = OrderWindow;
    for (int i = 0; i < num_queues; i++) queues.push_back(make_queue(i % NumPorts, 3, 70 + i));

    // Plan
    free_at = '{cycle + 20, cycle + 20};
    for (int pair = 0; pair < OrderRepeatPairs + OrderRandomPairs; pair++) begin
      // Sources held by tready fall behind the plan and then send back to
      // back, which spreads the pairs apart. Each pair is therefore planned
      // once the pair three before it (+order_window) has ended, from the
      // later of the plan and the present clock.
      if (pair >= window) begin
        while (first[pair-window].eop_cycle == 0 || second[pair-window].eop_cycle == 0)
          wait_clocks(1);
        for (int pipe = 0; pipe < NumPipes; pipe++)
          if (free_at[pipe] < cycle + 2) free_at[pipe] = cycle + 2;
      end
      if (pair < OrderRepeatPairs) begin
        beats   = '{4, 4};
        spacing = -1;
      end else begin
        beats   = '{1 + $urandom % 5, 1 + $urandom % 5};
        spacing = int'($urandom % 7) - 3;
      end
      eop[0] = free_at[0] + beats[0] - 1;
      if (free_at[1] + beats[1] - 1 - spacing > eop[0]) eop[0] = free_at[1] + beats[1] - 1 - spacing;
      eop[1] = eop[0] + spacing;
      queue  = queues[$urandom % queues.size()];
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        tb_pkt pkt;
        pkt = model.make(order_length(beats[pipe]), queue, 2 * pipe + pair % 2);
        model.push(pkt, eop[pipe] - beats[pipe] + 1);
        if (pipe == 0) first.push_back(pkt);
        else second.push_back(pkt);
        free_at[pipe] = eop[pipe] + ((pair < OrderRepeatPairs) ? 2 : 2 + $urandom % 3);
      end
    end
    drain();

    // Spacings reached
    ahead1 = 0;
    ahead0 = 0;
    tied   = 0;
    far    = 0;
    foreach (first[i]) begin
      spacing = int'(second[i].eop_cycle - first[i].eop_cycle);
      if (!seen.exists(spacing)) seen[spacing] = 0;
      seen[spacing]++;
      if (spacing >= -3 && spacing <= -1) ahead1++;
      else if (spacing >= 1 && spacing <= 3) ahead0++;
      else if (spacing == 0) tied++;
      else far++;
    end
    line = "";
    foreach (seen[s]) line = {line, $sformatf(" %0d:%0d", s, seen[s])};
    $display("[%0d] last beat spacings, pipe 1 minus pipe 0, clocks:pairs%s", cycle, line);
    $display("[%0d] %0d pairs with pipe 1 ahead by 1 to 3 clocks, %0d with pipe 0 ahead, %0d tied, %0d further apart",
             cycle, ahead1, ahead0, tied, far);
    if (model.order_breaks != 0)
      $display("[%0d] %0d packets left out of order, the first: %s", cycle, model.order_breaks,
               model.first_order_break);
    if (ahead1 < OrderNearPairs || ahead0 < OrderNearPairs)
      model.fail($sformatf("%0d pairs with pipe 1 ahead and %0d with pipe 0 ahead by 1 to 3 clocks, %0d of each needed",
                           ahead1, ahead0, OrderNearPairs));
  endtask
