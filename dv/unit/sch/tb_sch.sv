// =============================================================================
// tb_sch.sv : scheduler unit test with a queue manager model
// =============================================================================

`timescale 1ns / 1ps

module tb_sch;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  localparam int unsigned MaxInitClocks = 4096;
  localparam int unsigned Watchdog = 8_000_000;
  localparam real PortBytesPerClock = 100.0e9 / 8.0 / 384.0e6;
  localparam int DefaultQuantumBytes = 2048;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.302 clk = ~clk;

  cfg_t                         cfg;
  logic         [ NumPipes-1:0] bl_valid;
  queue_t       [ NumPipes-1:0] bl_queue;
  logic         [ NumPipes-1:0] op_valid;
  deq_op_t      [ NumPipes-1:0] op;
  logic         [ NumPipes-1:0] op_ready;
  logic         [ NumPipes-1:0] rsp_valid;
  deq_rsp_t     [ NumPipes-1:0] rsp;
  logic         [ NumPipes-1:0] cor_valid;
  deficit_cor_t [ NumPipes-1:0] cor;
  logic         [NumGroups-1:0] pause;
  logic         [ NumPorts-1:0] credit_pulse;
  logic                         tab_req_valid;
  tab_req_t                     tab_req;
  logic                         tab_req_ready;
  logic                         tab_rsp_valid;
  logic         [         31:0] tab_rsp;
  logic                         init_done;
  logic                         err_valid;
  err_evt_t                     err;
  evt_lost_t                    err_lost;

  ctm_sch u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .cfg_i          (cfg),
    .bl_valid_i     (bl_valid),
    .bl_queue_i     (bl_queue),
    .op_valid_o     (op_valid),
    .op_o           (op),
    .op_ready_i     (op_ready),
    .rsp_valid_i    (rsp_valid),
    .rsp_i          (rsp),
    .cor_valid_i    (cor_valid),
    .cor_i          (cor),
    .pfc_pause_i    (pause),
    .port_credit_i  (credit_pulse),
    .tab_req_valid_i(tab_req_valid),
    .tab_req_i      (tab_req),
    .tab_req_ready_o(tab_req_ready),
    .tab_rsp_valid_o(tab_rsp_valid),
    .tab_rsp_o      (tab_rsp),
    .init_done_o    (init_done),
    .err_valid_o    (err_valid),
    .err_o          (err),
    .err_lost_o     (err_lost)
  );

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  bit          ecc_expected = 1'b0;
  err_evt_t    ecc_log[$];
  string       first_error = "";
  longint      cycle = 0;

  bit          stop_on_error;

  initial stop_on_error = $test$plusargs("stop_on_error");

  // +stop_on_error ends the test at its first error
  function automatic void fail(string msg);
    if (errors == 0) begin
      first_error = msg;
    end
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (stop_on_error) begin
      $display("TEST FAILED sch: %s", msg);
      $finish;
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED sch: watchdog at cycle %0d", cycle);
      $finish;
    end
    if (rst_n && err_valid && ecc_expected &&
        (err.code == ErrEccSingle || err.code == ErrEccDouble)) begin
      ecc_log.push_back(err);
    end else if (rst_n && err_valid) begin
      fail($sformatf("unexpected error event code %0d queue %0h", err.code, err.queue));
    end
  end

  // ---------------------------------------------------------------------------
  // Queue manager model state
  // ---------------------------------------------------------------------------
  typedef struct {
    int     queue;
    int     packets;
    int     charge;
    bit     empty;
    bit     fit_stop;
    int     head_charge;
    longint due;
  } model_rsp_t;

  typedef struct {
    int     queue;
    int     delta;
    int     wire_bytes;
    longint due;
  } model_cor_t;

  int unsigned pkt_len          [NumQueues] [$];
  int unsigned pkt_charge       [NumQueues] [$];
  bit          outstanding      [NumQueues];
  bit          bl_hold          [NumQueues];
  bit          bl_queued        [NumQueues];
  longint      bytes            [NumQueues];
  longint      served           [NumQueues];
  int          backlog          [NumQueues];
  int          len_min          [NumQueues];
  int          len_max          [NumQueues];
  int          arrive_pct       [NumQueues];
  int          charge_noise;
  int          trace_queue = -1;
  int          join_queue = -1;
  longint      join_event = -1;
  int          active_list      [        $];

  int          bl_fifo          [ NumPipes] [$];
  model_rsp_t  rsp_fifo         [ NumPipes] [$];
  model_cor_t  cor_fifo         [ NumPipes] [$];
  longint      last_due         [ NumPipes];
  int          ready_pct        [ NumPipes];
  int          lat_min;
  int          lat_max;
  int          cor_lat_min;
  int          cor_lat_max;
  bit          commits_on;
  bit          measuring;
  longint      op_count         [NumGroups];
  longint      group_bytes      [NumGroups];
  longint      pause_since      [NumGroups];
  longint      group_wire       [NumGroups];
  longint      port_wire        [ NumPorts];
  bit          force_delta_on;
  int          force_delta;
  int          cor_delay_force;
  bit          egress_paced;
  real         port_free_at     [ NumPorts];
  bit          op_logging;
  int          op_log_queue     [        $];
  int          op_log_deficit   [        $];
  int          op_log_packets   [        $];
  longint      op_log_cycle     [        $];

  // Packet starts at the paced egress model, for the pause cap
  typedef struct {
    int     group;
    real    start;
    int     length;
  } start_rec_t;

  start_rec_t  start_log        [        $];

  // Deficit of one queue by the rules of the interface specification
  int          dm_queue;
  longint      dm_deficit;
  longint      dm_issue;
  bit          dm_new_round;
  int          dm_quantum;
  int          dm_checked;

  // MAC of each port: frames enter when their last beat leaves egress, drain
  // at mac_rate bytes per clock, and a credit goes back for every 64 wire
  // bytes drained
  longint      mac_held         [ NumPorts];
  int          mac_carry        [ NumPorts];
  int          mac_rate         [ NumPorts];
  longint      mac_peak         [ NumPorts];
  longint      mac_entry_peak   [ NumPorts];
  longint      mac_received     [ NumPorts];
  longint      consumed         [ NumPorts];
  longint      returned         [ NumPorts];

  function automatic int group_of(int queue);
    return queue >> QueueIndexWidth;
  endfunction

  function automatic int port_of(int queue);
    return queue >> (QueueIndexWidth + ClassWidth);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  task automatic model_clear();
    for (int q = 0; q < NumQueues; q++) begin
      pkt_len[q].delete();
      pkt_charge[q].delete();
      outstanding[q] = 1'b0;
      bl_hold[q]     = 1'b0;
      bl_queued[q]   = 1'b0;
      bytes[q]       = 0;
      served[q]      = 0;
      backlog[q]     = 0;
      arrive_pct[q]  = 0;
    end
    for (int p = 0; p < NumPipes; p++) begin
      bl_fifo[p].delete();
      rsp_fifo[p].delete();
      cor_fifo[p].delete();
      last_due[p]  = 0;
      ready_pct[p] = 100;
    end
    for (int g = 0; g < NumGroups; g++) begin
      op_count[g]    = 0;
      group_bytes[g] = 0;
      group_wire[g]  = 0;
      pause_since[g] = -1;
    end
    for (int port = 0; port < NumPorts; port++) begin
      port_wire[port]    = 0;
      port_free_at[port] = 0.0;
    end
    force_delta_on  = 1'b0;
    force_delta     = 0;
    cor_delay_force = -1;
    egress_paced    = 1'b0;
    op_logging      = 1'b0;
    op_log_queue.delete();
    op_log_deficit.delete();
    op_log_packets.delete();
    op_log_cycle.delete();
    start_log.delete();
    dm_queue     = -1;
    dm_deficit   = 0;
    dm_issue     = 0;
    dm_new_round = 1'b1;
    dm_quantum   = 2048;
    dm_checked   = 0;
    for (int port = 0; port < NumPorts; port++) begin
      mac_held[port]       = 0;
      mac_carry[port]      = 0;
      mac_rate[port]       = 128;
      mac_peak[port]       = 0;
      mac_entry_peak[port] = 0;
      mac_received[port]   = 0;
      consumed[port]       = 0;
      returned[port]       = 0;
    end
    active_list.delete();
    charge_noise    = 0;
    lat_min         = 8;
    lat_max         = 12;
    cor_lat_min     = 16;
    cor_lat_max     = 40;
    commits_on      = 1'b0;
    measuring       = 1'b0;
  endtask

  // Add a queue to the traffic: backlog > 0 keeps it that deep, otherwise
  // packets arrive with the given per-mille chance per clock.
  task automatic add_queue(int queue, int low, int high, int depth, int pct);
    active_list.push_back(queue);
    len_min[queue]    = low;
    len_max[queue]    = high;
    backlog[queue]    = depth;
    arrive_pct[queue] = pct;
  endtask

  function automatic void commit_packet(int queue);
    int length;
    int charge;
    int pipe;
    length = rand_range(len_min[queue], len_max[queue]);
    charge = length;
    if (force_delta_on) begin
      charge = length - force_delta;
    end else if (charge_noise != 0) begin
      charge = length + rand_range(-charge_noise, charge_noise);
      if (charge < 1) charge = 1;
    end
    pkt_len[queue].push_back(length);
    pkt_charge[queue].push_back(charge);
    pipe = queue >> (QueueWidth - 1);
    // A commit after the outstanding operation sampled the queue signals
    // only at or after that operation's response.
    if (outstanding[queue]) begin
      bl_hold[queue] = 1'b1;
    end else if (!bl_queued[queue]) begin
      bl_queued[queue] = 1'b1;
      bl_fifo[pipe].push_back(queue);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Queue manager model
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      bl_valid     <= '0;
      rsp_valid    <= '0;
      cor_valid    <= '0;
      op_ready     <= '0;
      credit_pulse <= '0;
    end else begin
      // Commits
      if (commits_on) begin
        foreach (active_list[i]) begin
          int q;
          q = active_list[i];
          if (backlog[q] > 0) begin
            if (pkt_len[q].size() < backlog[q]) commit_packet(q);
          end else if (int'($urandom % 1000) < arrive_pct[q]) begin
            commit_packet(q);
          end
        end
      end

      for (int p = 0; p < NumPipes; p++) begin
        // Operation taken this clock
        if (op_valid[p] && op_ready[p]) begin
          model_rsp_t r;
          int         q;
          int         deficit;
          int         g;
          q       = int'(op[p].queue);
          deficit = int'(op[p].deficit);
          g       = group_of(q);
          if (int'(queue_pipe(op[p].queue)) != p)
            fail($sformatf("op for queue %0h on pipe %0d", q, p));
          if (outstanding[q]) fail($sformatf("two operations outstanding for queue %0h", q));
          if (pause_since[g] >= 0 && cycle - pause_since[g] > 24) begin
            fail($sformatf("operation for paused group %0d", g));
          end
          outstanding[q] = 1'b1;
          op_count[g]++;
          if (op_logging) begin
            op_log_queue.push_back(q);
            op_log_deficit.push_back(deficit);
            op_log_cycle.push_back(cycle);
          end
          if (q == dm_queue) begin
            longint expect_deficit;
            if (dm_new_round) dm_deficit += dm_quantum;
            dm_new_round   = 1'b0;
            dm_issue       = dm_deficit;
            expect_deficit = (dm_deficit < 0) ? 0 : dm_deficit;
            $display("[%0d] deficit model: queue %0h handed %0d, model %0d", cycle, q, deficit,
                     expect_deficit);
            if (longint'(deficit) != expect_deficit) begin
              fail($sformatf("queue %0h handed deficit %0d, model expects %0d", q, deficit,
                             expect_deficit));
            end
            dm_checked++;
          end
          if (q == trace_queue) begin
            $display("[%0d] trace: operation queue %0h deficit %0d committed %0d", cycle, q,
                     deficit, pkt_len[q].size());
          end
          r.queue       = q;
          r.packets     = 0;
          r.charge      = 0;
          r.fit_stop    = 1'b0;
          r.head_charge = 0;
          while (r.packets < MaxPktsPerOp && pkt_len[q].size() > 0) begin
            if (r.charge + int'(pkt_charge[q][0]) > deficit) begin
              r.fit_stop = 1'b1;
              break;
            end
            r.charge += int'(pkt_charge[q][0]);
            if (measuring) begin
              bytes[q] += pkt_len[q][0];
              group_bytes[g] += pkt_len[q][0];
              group_wire[g] += pkt_len[q][0] + WireOverhead;
              port_wire[port_of(q)] += pkt_len[q][0] + WireOverhead;
              served[q]++;
            end
            // Egress returns one correction per packet, in dequeue order
            begin
              model_cor_t c;
              c.queue = q;
              c.delta = int'(pkt_len[q][0]) - int'(pkt_charge[q][0]);
              c.wire_bytes = int'(pkt_len[q][0]) + WireOverhead;
              c.due   = cycle + ((charge_noise != 0) ? rand_range(20, 200) :
                                                       rand_range(cor_lat_min, cor_lat_max));
              if (cor_delay_force >= 0) c.due = cycle + cor_delay_force;
              // The paced egress sends each port's packets back to back at
              // 100 Gb/s of wire bytes after a fixed latency
              if (egress_paced) begin
                start_rec_t rec;
                real        start;
                start = real'(cycle + cor_lat_min);
                if (port_free_at[port_of(q)] > start) start = port_free_at[port_of(q)];
                port_free_at[port_of(q)] = start +
                    real'(pkt_len[q][0] + WireOverhead) / PortBytesPerClock;
                rec.group  = g;
                rec.start  = start;
                rec.length = int'(pkt_len[q][0]);
                start_log.push_back(rec);
                c.due = longint'(port_free_at[port_of(q)]) + 1;
              end
              cor_fifo[p].push_back(c);
            end
            void'(pkt_len[q].pop_front());
            void'(pkt_charge[q].pop_front());
            r.packets++;
          end
          if (op_logging) op_log_packets.push_back(r.packets);
          r.empty = (pkt_len[q].size() == 0);
          if (!r.empty && !r.fit_stop && ($urandom % 2 == 0)) begin
            r.head_charge = int'(pkt_charge[q][0]);
          end
          if (r.fit_stop) r.head_charge = int'(pkt_charge[q][0]);
          r.due = cycle + rand_range(lat_min, lat_max);
          if (r.due <= last_due[p]) r.due = last_due[p] + 1;
          last_due[p] = r.due;
          rsp_fifo[p].push_back(r);
        end

        // Response
        rsp_valid[p] <= 1'b0;
        if (rsp_fifo[p].size() > 0 && rsp_fifo[p][0].due <= cycle) begin
          model_rsp_t r;
          deq_rsp_t   d;
          int         port;
          r             = rsp_fifo[p].pop_front();
          d.queue       = queue_t'(r.queue);
          d.packets     = op_pkts_t'(r.packets);
          d.charge      = op_charge_t'(r.charge);
          d.empty       = r.empty;
          d.fit_stop    = r.fit_stop;
          d.head_charge = charge_t'(r.head_charge);
          rsp_valid[p] <= 1'b1;
          rsp[p]       <= d;
          outstanding[r.queue] = 1'b0;
          if (r.queue == dm_queue) begin
            dm_deficit -= r.charge;
            if (r.empty) begin
              if (dm_issue - r.charge > 0) dm_deficit -= dm_issue - r.charge;
              dm_new_round = 1'b1;
            end else if (r.fit_stop || r.packets == 0 ||
                         (r.head_charge != 0 && r.head_charge > dm_issue - r.charge)) begin
              dm_new_round = 1'b1;
            end
          end
          port = port_of(r.queue);
          consumed[port] += r.charge + WireOverhead * r.packets;
          if (bl_hold[r.queue]) begin
            bl_hold[r.queue] = 1'b0;
            if (!bl_queued[r.queue]) begin
              bl_queued[r.queue] = 1'b1;
              if ($urandom % 2 == 0) bl_fifo[p].push_front(r.queue);
              else bl_fifo[p].push_back(r.queue);
            end
          end
        end

        // Backlog event
        bl_valid[p] <= 1'b0;
        if (bl_fifo[p].size() > 0) begin
          int q;
          q            = bl_fifo[p].pop_front();
          bl_queued[q] = 1'b0;
          bl_valid[p] <= 1'b1;
          bl_queue[p] <= queue_t'(q);
          if (q == join_queue && join_event < 0) join_event = cycle;
        end

        // Correction
        cor_valid[p] <= 1'b0;
        if (cor_fifo[p].size() > 0 && cor_fifo[p][0].due <= cycle) begin
          model_cor_t c;
          int         mac;
          c   = cor_fifo[p].pop_front();
          mac = port_of(c.queue);
          if (c.queue == dm_queue) dm_deficit -= c.delta;
          mac_held[mac] += c.wire_bytes;
          mac_received[mac] += c.wire_bytes;
          if (cfg.port_credit[mac] != 0 && mac_held[mac] > mac_entry_peak[mac])
            mac_entry_peak[mac] = mac_held[mac];
          cor_valid[p] <= 1'b1;
          cor[p].queue <= queue_t'(c.queue);
          cor[p].delta <= CorrWidth'(c.delta);
        end

        op_ready[p] <= (int'($urandom % 100) < ready_pct[p]);
      end

      // MAC drain and credit returns, one pulse per clock at most
      for (int port = 0; port < NumPorts; port++) begin
        longint drained;
        drained = (mac_held[port] < mac_rate[port]) ? mac_held[port] : mac_rate[port];
        mac_held[port] -= drained;
        mac_carry[port] += int'(drained);
        credit_pulse[port] <= 1'b0;
        if (mac_carry[port] >= 64) begin
          mac_carry[port] -= 64;
          returned[port]++;
          credit_pulse[port] <= 1'b1;
        end
        if (cfg.port_credit[port] != 0 && mac_held[port] + mac_carry[port] > mac_peak[port])
          mac_peak[port] = mac_held[port] + mac_carry[port];
      end
    end
  end

  // Race coverage, counted on the design's own stage signals
  longint cover_rejoin = 0;
  longint cover_fwd_leave = 0;
  longint cover_bl_hit = 0;
  longint cover_same_clock = 0;
  longint early_cor = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.g_pipe[0].u_pipe.r1_valid_q && u_dut.g_pipe[0].u_pipe.r1_outcome_q == 2'd2)
        cover_rejoin++;
      if (u_dut.g_pipe[0].u_pipe.b1_valid_q && u_dut.g_pipe[0].u_pipe.u_backlog.b1_fwd_leave)
        cover_fwd_leave++;
      if (u_dut.g_pipe[0].u_pipe.b1_valid_q && u_dut.g_pipe[0].u_pipe.b1_hit) cover_bl_hit++;
      if (bl_valid[0] && rsp_valid[0] && bl_queue[0] == rsp[0].queue) cover_same_clock++;
      if (u_dut.g_pipe[0].u_pipe.u_cap.cor_valid_i &&
          u_dut.g_pipe[0].u_pipe.u_cap.release_count_o == '0)
        early_cor++;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic queue_t make_queue(int port, int cls, int index);
    return queue_t'((port << (ClassWidth + QueueIndexWidth)) | (cls << QueueIndexWidth) | index);
  endfunction

  task automatic do_reset(int hold);
    rst_n = 1'b0;
    repeat (hold) @(posedge clk);
    model_clear();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int clocks;
    clocks = 0;
    // Counted in rising edges after reset, sampled between edges
    while (!init_done) begin
      @(posedge clk);
      clocks++;
      @(negedge clk);
      if (!init_done && clocks >= MaxInitClocks) begin
        fail("initialization did not finish in 4,096 clocks");
        return;
      end
    end
    $display("[%0d] init done after %0d clocks", cycle, clocks);
  endtask

  task automatic tab_access(bit write, int queue, int value, output int rdata);
    @(negedge clk);
    tab_req_valid    = 1'b1;
    tab_req.write    = write;
    tab_req.table_id = TabQuantum;
    tab_req.index    = 16'(queue);
    tab_req.wdata    = 32'(value);
    do @(posedge clk); while (!tab_req_ready);
    @(negedge clk);
    tab_req_valid = 1'b0;
    while (!tab_rsp_valid) @(posedge clk);
    rdata = int'(tab_rsp);
  endtask

  task automatic set_quantum(int queue, int value);
    int unused;
    tab_access(1'b1, queue, value, unused);
  endtask

  task automatic default_cfg();
    cfg = '0;
    for (int g = 0; g < NumGroups; g++) begin
      cfg.cls[g].weight = 8'd1;
      cfg.shape_burst[g] = ShapeBurstWidth'(16384);
    end
    for (int port = 0; port < NumPorts; port++) begin
      cfg.port_burst[port] = ShapeBurstWidth'(16384);
    end
    cfg.wire_overhead = 8'(WireOverhead);
    pause = '0;
  endtask

  // Reset, initialization and the default configuration between phases
  task automatic restart();
    do_reset(2);
    wait_init();
    default_cfg();
  endtask

  task automatic debug_queue(int q);
    int lc;
    lc = (q >> QueueIndexWidth) & 15;
    if ((q >> (QueueWidth - 1)) == 1) begin
      $display(
        "pipe1 class %0d: round %0b inflight %0d def %0d a_ne %0b a_pend %0b a_tag %0b b_ne %0b b_pend %0b b_tag %0b pause %0b",
        lc, u_dut.g_pipe[1].u_pipe.u_arb.round_q[lc], u_dut.g_pipe[1].u_pipe.u_arb.inflight_q[lc],
        $signed(u_dut.g_pipe[1].u_pipe.u_arb.class_def_q[lc]),
        u_dut.g_pipe[1].u_pipe.a_nonempty[lc], u_dut.g_pipe[1].u_pipe.a_pending[lc],
        u_dut.g_pipe[1].u_pipe.a_tag[lc], u_dut.g_pipe[1].u_pipe.b_nonempty[lc],
        u_dut.g_pipe[1].u_pipe.b_pending[lc], u_dut.g_pipe[1].u_pipe.b_tag[lc],
        u_dut.g_pipe[1].u_pipe.u_arb.pause_q[lc]);
      $display(
        "  iss_ok %0b inflight_count %0d op_count %0d op_valid %0b port_has %b credit_ok %b issue %0b rsp_fifo %0d",
        u_dut.g_pipe[1].u_pipe.iss_ok, u_dut.g_pipe[1].u_pipe.inflight_count,
        u_dut.g_pipe[1].u_pipe.op_count, op_valid[1], u_dut.g_pipe[1].u_pipe.u_arb.port_has,
        u_dut.g_pipe[1].u_pipe.u_arb.credit_ok, u_dut.g_pipe[1].u_pipe.iss_pop, rsp_fifo[1].size());
      for (int c = 0; c < 16; c++)
      $display(
        "  class %0d strict %0b ready %0b backlogged %0b positive %0b def %0d",
        c,
        u_dut.g_pipe[1].u_pipe.u_arb.strict[c],
        u_dut.g_pipe[1].u_pipe.u_arb.ready[c],
        u_dut.g_pipe[1].u_pipe.u_arb.backlogged[c],
        u_dut.g_pipe[1].u_pipe.u_arb.positive[c],
        $signed(
          u_dut.g_pipe[1].u_pipe.u_arb.class_def_q[c]
        )
      );
    end
  endtask

  // Wait until every queue of the traffic is empty with nothing in flight
  task automatic drain(int limit, string name);
    int clocks;
    bit busy;
    commits_on = 1'b0;
    clocks     = 0;
    do begin
      @(posedge clk);
      clocks++;
      busy = 1'b0;
      foreach (active_list[i]) begin
        if (pkt_len[active_list[i]].size() != 0 || outstanding[active_list[i]]) busy = 1'b1;
      end
    end while (busy && clocks < limit);
    if (busy) begin
      foreach (active_list[i]) begin
        if (pkt_len[active_list[i]].size() != 0) begin
          fail($sformatf(
               "%s: queue %0h left with %0d packets (lost activation)",
               name,
               active_list[i],
               pkt_len[active_list[i]].size()
               ));
          debug_queue(active_list[i]);
          break;
        end
      end
    end
  endtask

  // Backlogged queues stop refilling, and the phase drains
  task automatic end_backlog(int limit, string name);
    for (int i = 0; i < active_list.size(); i++) backlog[active_list[i]] = 0;
    drain(limit, name);
  endtask

  // Wire byte counts of every group and port restart
  function automatic void clear_wire();
    for (int g = 0; g < NumGroups; g++) group_wire[g] = 0;
    for (int port = 0; port < NumPorts; port++) port_wire[port] = 0;
  endfunction

  function automatic void check_share(string name, longint got, longint total, real expect_share);
    real share;
    real error;
    share = real'(got) / real'(total);
    error = (share - expect_share) / expect_share;
    $display("  %s: share %0.4f expected %0.4f error %0.2f%%", name, share, expect_share,
             error * 100.0);
    if (error > 0.02 || error < -0.02) begin
      fail($sformatf("%s share %0.4f off expected %0.4f by more than 2%%", name, share, expect_share
           ));
    end
  endfunction

  function automatic longint total_served(int from_port, int to_port);
    longint sum;
    sum = 0;
    foreach (active_list[i]) begin
      if (port_of(active_list[i]) >= from_port && port_of(active_list[i]) <= to_port) begin
        sum += served[active_list[i]];
      end
    end
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Test phases
  // ---------------------------------------------------------------------------
  task automatic phase_table();
    int rdata;
    $display("[%0d] phase: quantum table", cycle);
    tab_access(1'b0, int'(make_queue(3, 5, 7)), 0, rdata);
    if (rdata != 0) fail($sformatf("quantum reset value %0d, expected 0", rdata));
    set_quantum(int'(make_queue(3, 5, 7)), 12345);
    set_quantum(int'(make_queue(0, 1, 2)), 262143);
    tab_access(1'b0, int'(make_queue(3, 5, 7)), 0, rdata);
    if (rdata != 12345) fail($sformatf("quantum read %0d, expected 12345", rdata));
    tab_access(1'b0, int'(make_queue(0, 1, 2)), 0, rdata);
    if (rdata != 262143) fail($sformatf("quantum read %0d, expected 262143", rdata));
    set_quantum(int'(make_queue(3, 5, 7)), 0);
    set_quantum(int'(make_queue(0, 1, 2)), 0);
  endtask

  task automatic phase_single_queue();
    longint start_pkts;
    real    rate;
    queue_t q;
    $display("[%0d] phase: one backlogged queue, 64-byte packets", cycle);
    q = make_queue(0, 0, 5);
    add_queue(int'(q), 64, 64, 64, 0);
    commits_on = 1'b1;
    repeat (200) @(posedge clk);
    measuring  = 1'b1;
    start_pkts = served[q];
    repeat (5000) @(posedge clk);
    measuring = 1'b0;
    rate      = real'(served[q] - start_pkts) / 5000.0;
    $display("  packets per clock %0.3f (100 Gb/s of 64-byte frames needs 0.388)", rate);
    if (rate < 0.388) fail($sformatf("single queue rate %0.3f below 0.388", rate));
    drain(2000, "single");
  endtask

  // Operation rate: many queues, one 64-byte packet per operation, both ports
  // of pipe 0 offered about two packets per clock
  task automatic phase_shallow();
    longint start;
    real    rate;
    real    port_rate [2];
    longint port_start[2];
    $display("[%0d] phase: one packet per operation, two ports", cycle);
    for (int port = 0; port < 2; port++) begin
      for (int i = 0; i < 128; i++) begin
        // A quantum of one packet makes every operation take exactly one
        set_quantum(int'(make_queue(port, i % 8, 100 + i)), 64);
        add_queue(int'(make_queue(port, i % 8, 100 + i)), 64, 64, 0, 8);
      end
    end
    commits_on = 1'b1;
    repeat (2000) @(posedge clk);
    measuring     = 1'b1;
    start         = total_served(0, 1);
    port_start[0] = total_served(0, 0);
    port_start[1] = total_served(1, 1);
    repeat (10000) @(posedge clk);
    measuring    = 1'b0;
    rate         = real'(total_served(0, 1) - start) / 10000.0;
    port_rate[0] = real'(total_served(0, 0) - port_start[0]) / 10000.0;
    port_rate[1] = real'(total_served(1, 1) - port_start[1]) / 10000.0;
    $display("  operations per clock %0.3f (port 0 %0.3f, port 1 %0.3f), offered about 2", rate,
             port_rate[0], port_rate[1]);
    if (port_rate[0] < 0.388 || port_rate[1] < 0.388) begin
      fail($sformatf(
           "shallow queues served below line rate: %0.3f %0.3f", port_rate[0], port_rate[1]));
    end
    drain(20000, "shallow");
  endtask

  task automatic phase_fairness(bit noise);
    queue_t qa, qb, q1, q4, q16;
    longint sum;
    longint class_sum;
    $display("[%0d] phase: fairness%s", cycle, noise ? " with corrections" : "");
    charge_noise = noise ? 24 : 0;
    // Port 0: equal quanta, 65-byte against 128-byte packets
    qa           = make_queue(0, 0, 10);
    qb           = make_queue(0, 0, 11);
    add_queue(int'(qa), 65, 65, 48, 0);
    add_queue(int'(qb), 128, 128, 48, 0);
    // Port 1: quanta 1:4:16, mixed lengths
    q1  = make_queue(1, 2, 0);
    q4  = make_queue(1, 2, 1);
    q16 = make_queue(1, 2, 2);
    set_quantum(int'(q1), 2048);
    set_quantum(int'(q4), 8192);
    set_quantum(int'(q16), 32768);
    add_queue(int'(q1), 64, 1500, 48, 0);
    add_queue(int'(q4), 64, 1500, 48, 0);
    add_queue(int'(q16), 64, 1500, 48, 0);
    // Port 2: class weights 1:4:16, four queues each
    cfg.cls[2*NumClasses+0].weight = 8'd1;
    cfg.cls[2*NumClasses+1].weight = 8'd4;
    cfg.cls[2*NumClasses+2].weight = 8'd16;
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < 4; i++) begin
        add_queue(int'(make_queue(2, c, 20 + i)), 64, 1024, 32, 0);
      end
    end
    commits_on = 1'b1;
    repeat (500) @(posedge clk);
    for (int q = 0; q < NumQueues; q++) begin
      served[q] = 0;
      bytes[q]  = 0;
    end
    for (int g = 0; g < NumGroups; g++) group_bytes[g] = 0;
    measuring = 1'b1;
    while (served[qa] + served[qb] < 20000 || served[q1] + served[q4] + served[q16] < 20000 ||
           total_served(
      2, 2
    ) < 20000) begin
      @(posedge clk);
    end
    measuring = 1'b0;
    $display("  packets: port0 %0d port1 %0d port2 %0d", served[qa] + served[qb],
             served[q1] + served[q4] + served[q16], total_served(2, 2));
    sum = bytes[qa] + bytes[qb];
    check_share("65-byte queue", bytes[qa], sum, 0.5);
    check_share("128-byte queue", bytes[qb], sum, 0.5);
    sum = bytes[q1] + bytes[q4] + bytes[q16];
    check_share("quantum 1", bytes[q1], sum, 1.0 / 21.0);
    check_share("quantum 4", bytes[q4], sum, 4.0 / 21.0);
    check_share("quantum 16", bytes[q16], sum, 16.0 / 21.0);
    class_sum = group_bytes[16] + group_bytes[17] + group_bytes[18];
    check_share("class weight 1", group_bytes[16], class_sum, 1.0 / 21.0);
    check_share("class weight 4", group_bytes[17], class_sum, 4.0 / 21.0);
    check_share("class weight 16", group_bytes[18], class_sum, 16.0 / 21.0);
    drain(20000, "fairness");
  endtask

  // Class A returns from idle with bursts while class B stays backlogged. A
  // takes most of each burst with operations in flight at once and ends the
  // burst in debt, which is carried across the idle gap and repaid before A is
  // served again. A cycle runs from the first service of one burst to that of
  // the next, with B counted only while A is backlogged, and splits by the
  // class weights. A scheduler that cleared the debt would let A through at
  // once. At the cycle edges the balance of A has just turned positive and that
  // of B lies between 8 kB below zero (one operation per queue in flight) and
  // one grant, small against a 384 kB cycle, hence the 0.03 tolerance.
  function automatic bit burst_busy(int count);
    for (int i = 0; i < count; i++) begin
      if (pkt_len[int'(make_queue(0, 2, 80+i))].size() != 0) return 1'b1;
      if (outstanding[int'(make_queue(0, 2, 80+i))]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic phase_idle_class();
    localparam int Bursts = 13;
    localparam int BurstQueues = 16;
    localparam int BurstPackets = 8;
    localparam int BurstLength = 2000;
    localparam int BurstPeriod = 3000;
    localparam real CycleTolerance = 0.03;
    int     weight_a;
    int     weight_b;
    int     group_a;
    int     group_b;
    int     cycles;
    real    expect_share;
    real    share;
    real    low_share;
    real    high_share;
    longint last_a;
    longint last_b;
    longint cycle_a;
    longint cycle_b;
    longint sum_a;
    longint sum_b;
    bit     waiting;
    bit     open;
    bit     busy;
    int     busy_clocks;
    int     longest;
    $display("[%0d] phase: idle class returns with bursts", cycle);
    weight_a                = 2;
    weight_b                = 1;
    group_a                 = 0 * NumClasses + 2;
    group_b                 = 0 * NumClasses + 0;
    cfg.cls[group_a].weight = 8'(weight_a);
    cfg.cls[group_b].weight = 8'(weight_b);
    expect_share            = real'(weight_a) / real'(weight_a + weight_b);

    // Class A: one operation takes a whole queue of the burst
    for (int i = 0; i < BurstQueues; i++) begin
      set_quantum(int'(make_queue(0, 2, 80 + i)), BurstPackets * BurstLength);
      add_queue(int'(make_queue(0, 2, 80 + i)), BurstLength, BurstLength, 0, 0);
    end
    // Class B: one 256-byte packet per operation, which keeps its own
    // overdraw from operations in flight small
    for (int i = 0; i < 32; i++) begin
      set_quantum(int'(make_queue(0, 0, 80 + i)), 256);
      add_queue(int'(make_queue(0, 0, 80 + i)), 256, 256, 32, 0);
    end

    // Long response latency keeps most of a burst in flight before the
    // first charge reaches the class balance
    lat_min    = 40;
    lat_max    = 48;
    commits_on = 1'b1;
    repeat (1000) @(posedge clk);
    measuring  = 1'b1;
    sum_a      = 0;
    sum_b      = 0;
    cycles     = 0;
    low_share  = 1.0;
    high_share = 0.0;
    cycle_a    = 0;
    cycle_b    = 0;
    open       = 1'b0;
    longest    = 0;

    for (int burst = 0; burst < Bursts; burst++) begin
      @(negedge clk);
      for (int i = 0; i < BurstQueues; i++) begin
        for (int k = 0; k < BurstPackets; k++) commit_packet(int'(make_queue(0, 2, 80 + i)));
      end
      last_a      = group_bytes[group_a];
      last_b      = group_bytes[group_b];
      waiting     = 1'b1;
      busy_clocks = 0;

      // Bytes of each clock, sampled between edges
      for (int t = 0; t < BurstPeriod; t++) begin
        longint step_a;
        longint step_b;
        @(negedge clk);
        step_a = group_bytes[group_a] - last_a;
        step_b = group_bytes[group_b] - last_b;
        last_a = group_bytes[group_a];
        last_b = group_bytes[group_b];
        busy   = burst_busy(BurstQueues);
        if (busy) busy_clocks++;

        // First service of this burst closes the previous cycle
        if (waiting && step_a != 0) begin
          waiting = 1'b0;
          if (open) begin
            share = real'(cycle_a) / real'(cycle_a + cycle_b);
            $display("  cycle %0d: class A %0d bytes, class B %0d bytes, A share %0.4f", cycles,
                     cycle_a, cycle_b, share);
            sum_a += cycle_a;
            sum_b += cycle_b;
            if (share < low_share) low_share = share;
            if (share > high_share) high_share = share;
            if (share > expect_share + CycleTolerance || share < expect_share - CycleTolerance) begin
              fail($sformatf(
                   "idle class cycle %0d share %0.4f, expected %0.4f within %0.2f",
                   cycles,
                   share,
                   expect_share,
                   CycleTolerance
                   ));
            end
            cycles++;
          end
          open    = 1'b1;
          cycle_a = 0;
          cycle_b = 0;
        end
        if (open) begin
          cycle_a += step_a;
          if (busy) cycle_b += step_b;
        end
      end
      if (busy)
        fail($sformatf("idle class burst %0d not served in %0d clocks", burst, BurstPeriod));
      if (busy_clocks > longest) longest = busy_clocks;
    end
    measuring = 1'b0;
    $display("  %0d cycles, shares %0.4f to %0.4f, class A backlogged at most %0d of %0d clocks",
             cycles, low_share, high_share, longest, BurstPeriod);
    check_share("returning class", sum_a, sum_a + sum_b, expect_share);
    lat_min = 8;
    lat_max = 12;
    drain(20000, "idle class");
  endtask

  task automatic phase_strict();
    longint low;
    longint high;
    $display("[%0d] phase: strict priority", cycle);
    cfg.cls[3*NumClasses+7].strict = 1'b1;
    cfg.cls[3*NumClasses+6].strict = 1'b1;
    // Enough queues that the strict classes always have one that is not in
    // flight: about 24 clocks pass between a queue's selection and its return.
    for (int i = 0; i < 28; i++) begin
      add_queue(int'(make_queue(3, 7, i)), 64, 512, 16, 0);
      add_queue(int'(make_queue(3, 6, i)), 64, 512, 16, 0);
    end
    for (int i = 0; i < 4; i++) add_queue(int'(make_queue(3, 0, i)), 64, 512, 16, 0);
    ready_pct[1] = 40;
    commits_on   = 1'b1;
    repeat (300) @(posedge clk);
    for (int g = 0; g < NumGroups; g++) group_bytes[g] = 0;
    measuring = 1'b1;
    repeat (20000) @(posedge clk);
    measuring = 1'b0;
    high      = group_bytes[31];
    low       = group_bytes[30] + group_bytes[24];
    $display("  class 7 bytes %0d, classes 6 and 0 bytes %0d", high, low);
    if (real'(low) > 0.02 * real'(high + low)) begin
      fail("lower classes served while strict class 7 was backlogged");
    end
    // Class 7 stops: class 6 (strict) must then win over class 0
    for (int i = 0; i < 28; i++) backlog[int'(make_queue(3, 7, i))] = 0;
    repeat (2000) @(posedge clk);
    for (int g = 0; g < NumGroups; g++) group_bytes[g] = 0;
    measuring = 1'b1;
    repeat (10000) @(posedge clk);
    measuring = 1'b0;
    $display("  class 6 bytes %0d, class 0 bytes %0d", group_bytes[30], group_bytes[24]);
    if (group_bytes[30] == 0 || real'(group_bytes[24]) > 0.02 * real'(group_bytes[30])) begin
      fail("strict class 6 not ahead of weighted class 0");
    end
    ready_pct[1] = 100;
    drain(20000, "strict");

    // One queue of strict class 5 is in flight for most clocks, and class 1
    // below it is served while it is
    for (int i = 0; i < active_list.size(); i++) backlog[active_list[i]] = 0;
    cfg.cls[3*NumClasses+5].strict = 1'b1;
    add_queue(int'(make_queue(3, 5, 40)), 64, 512, 16, 0);
    add_queue(int'(make_queue(3, 1, 40)), 64, 512, 16, 0);
    commits_on = 1'b1;
    repeat (300) @(posedge clk);
    for (int g = 0; g < NumGroups; g++) group_bytes[g] = 0;
    measuring = 1'b1;
    repeat (10000) @(posedge clk);
    measuring = 1'b0;
    $display("  class 5 bytes %0d with one queue, class 1 bytes %0d", group_bytes[29],
             group_bytes[25]);
    if (group_bytes[29] == 0 || group_bytes[25] == 0) begin
      fail("class below a strict class in flight not served");
    end
    end_backlog(20000, "strict in flight");
  endtask

  task automatic phase_pause();
    int     g;
    longint ops_before;
    $display("[%0d] phase: pause", cycle);
    for (int c = 0; c < 4; c++) begin
      for (int i = 0; i < 3; i++) add_queue(int'(make_queue(0, c, 40 + i)), 64, 700, 16, 0);
    end
    commits_on = 1'b1;
    repeat (500) @(posedge clk);
    g = 1;
    @(negedge clk);
    pause[g]       = 1'b1;
    pause_since[g] = cycle;
    repeat (3000) @(posedge clk);
    @(negedge clk);
    pause[g]       = 1'b0;
    pause_since[g] = -1;
    ops_before     = op_count[g];
    repeat (1000) @(posedge clk);
    if (op_count[g] == ops_before) fail("paused class not served after the pause ended");
    drain(20000, "pause");
  endtask

  // Wire bytes a port's MAC may hold for the credits of the port, four
  // services of at most 32,704 + 32 * 20 bytes beyond its count
  function automatic longint mac_bound(int credits);
    return 64 * longint'(credits) + 4 * (32704 + 32 * WireOverhead);
  endfunction

  // Counts restart, and the MAC keeps the bytes drained but not yet returned
  function automatic void mac_start(int port);
    mac_peak[port]       = 0;
    mac_entry_peak[port] = 0;
    mac_received[port]   = 0;
    returned[port]       = 0;
  endfunction

  function automatic void check_mac_peak(int port, int credits, string name);
    $display("  %s: MAC peak %0d bytes, bound %0d", name, mac_peak[port], mac_bound(credits));
    if (mac_peak[port] > mac_bound(credits))
      fail($sformatf("%s: MAC of port %0d held %0d bytes, bound %0d", name, port,
                     mac_peak[port], mac_bound(credits)));
  endfunction

  task automatic phase_credits();
    int     limit;
    longint start;
    longint start_returned;
    real    rate;
    real    return_rate;
    $display("[%0d] phase: port credits", cycle);
    limit = 40;
    for (int i = 0; i < 4; i++) add_queue(int'(make_queue(1, 0, 60 + i)), 64, 1500, 16, 0);
    for (int i = 0; i < 4; i++) add_queue(int'(make_queue(0, 0, 60 + i)), 64, 1500, 16, 0);
    // Traffic first runs without credits, then port 1 starts with its full
    // count. Credits are enabled once the MAC has returned the credits of that
    // traffic, so that the peak counts only traffic sent with credits on.
    commits_on = 1'b1;
    repeat (2000) @(posedge clk);
    drain(20000, "credits off");
    while (cor_fifo[0].size() != 0 || mac_held[1] != 0 || mac_carry[1] >= 64) @(posedge clk);
    repeat (8) @(posedge clk);
    @(negedge clk);
    mac_start(1);
    mac_rate[1]        = 20;
    cfg.port_credit[1] = 16'(limit);
    commits_on         = 1'b1;
    repeat (1000) @(posedge clk);
    start          = consumed[1];
    start_returned = returned[1];
    repeat (10000) @(posedge clk);
    rate        = real'(consumed[1] - start) / 10000.0;
    return_rate = 64.0 * real'(returned[1] - start_returned) / 10000.0;
    $display("  port 1 wire bytes per clock %0.2f with returns at %0.2f", rate, return_rate);
    check_mac_peak(1, limit, "credits");
    // The port keeps its MAC busy, and consumption differs from the returns
    // only by the change of the balance and of the MAC's holding
    if (return_rate < 0.9 * real'(mac_rate[1]) ||
        rate > return_rate + real'(mac_bound(limit)) / 10000.0) begin
      fail($sformatf("wire bytes per clock %0.2f with returns at %0.2f", rate, return_rate));
    end
    cfg.port_credit[1] = '0;
    drain(40000, "credits");
  endtask

  // A MAC returns a credit for every 64 wire bytes it drains. Services of one
  // 64-byte frame each, and then of mixed lengths, must all pass a small
  // PortCredit, and the balance must come back to the bytes not yet returned.
  task automatic credit_run(int base, int credits, int low, int high, int quantum, int frames,
                            string name);
    int     queues[4];
    int     sent;
    longint balance;
    longint balance_start;
    int     carry_start;
    mac_start(1);
    carry_start   = mac_carry[1];
    balance_start = longint'(u_dut.g_pipe[0].u_pipe.u_arb.balance_q[1]);
    consumed[1] = 0;
    for (int i = 0; i < 4; i++) begin
      queues[i] = int'(make_queue(1, 0, base + i));
      set_quantum(queues[i], quantum);
      add_queue(queues[i], low, high, 0, 0);
    end
    @(negedge clk);
    cfg.port_credit[1] = 16'(credits);
    force_delta_on     = 1'b1;
    force_delta        = 0;
    serve_frames(queues, frames, 2000 + 2 * frames * (high + 84) / mac_rate[1], sent);
    while (sent == 0 && (cor_fifo[0].size() != 0 || mac_held[1] != 0)) @(posedge clk);
    repeat (100) @(posedge clk);
    $display("  %s: %0d of %0d frames left, %0d wire bytes, %0d credits returned", name,
             sent, frames, mac_received[1], returned[1]);
    if (sent != 0) fail($sformatf("%s: port stopped with %0d frames waiting", name, sent));
    check_mac_peak(1, credits, name);
    if (returned[1] != (mac_received[1] + carry_start) / 64)
      fail($sformatf("%s: MAC returned %0d credits for %0d wire bytes", name, returned[1],
                     mac_received[1]));
    balance = longint'(u_dut.g_pipe[0].u_pipe.u_arb.balance_q[1]);
    if (balance - balance_start != mac_received[1] - 64 * returned[1])
      fail($sformatf("%s: port balance went from %0d to %0d bytes for %0d bytes not returned",
                     name, balance_start, balance, mac_received[1] - 64 * returned[1]));
    force_delta_on     = 1'b0;
    cfg.port_credit[1] = '0;
    active_list.delete();
  endtask

  task automatic phase_credit_return();
    $display("[%0d] phase: credits returned per 64 bytes drained", cycle);
    mac_rate[1] = 40;
    credit_run(70, 50, 64, 64, 64, 300, "64-byte frames, 50 credits");
    credit_run(74, 9, 64, 1500, 2048, 200, "mixed lengths, 9 credits");
    credit_run(78, 2, 64, 9216, 2048, 60, "mixed lengths, 2 credits");
  endtask

  // Frames committed to four queues, then waited for up to a limit in clocks.
  // Sent returns the frames still waiting.
  task automatic serve_frames(int queues[4], int frames, int limit, output int sent);
    int clocks;
    for (int i = 0; i < frames; i++) commit_packet(queues[i%4]);
    clocks = 0;
    do begin
      @(posedge clk);
      clocks++;
      sent = 0;
      for (int i = 0; i < 4; i++) sent += pkt_len[queues[i]].size() + int'(outstanding[queues[i]]);
    end while (sent != 0 && clocks < limit);
  endtask

  // Frames committed to the queues of a credit write phase are all served
  task automatic credit_write_serve(int queues[4], int frames, int limit, string name);
    int sent;
    serve_frames(queues, frames, limit, sent);
    if (sent != 0) fail($sformatf("%s: port stopped with %0d frames waiting", name, sent));
    while (cor_fifo[0].size() != 0) @(posedge clk);
  endtask

  // The balance of an idle port is what its drained MAC has not returned
  task automatic credit_write_idle(longint balance_start, int carry_start, string name);
    longint balance;
    while (mac_held[1] != 0 || mac_carry[1] >= 64) @(posedge clk);
    repeat (20) @(posedge clk);
    balance = longint'(u_dut.g_pipe[0].u_pipe.u_arb.balance_q[1]);
    if (balance - balance_start != longint'(mac_carry[1] - carry_start))
      fail($sformatf("%s: idle port balance moved by %0d bytes, MAC remainder by %0d", name,
                     balance - balance_start, mac_carry[1] - carry_start));
  endtask

  // PortCredit is switched off with the port at its limit and on again once
  // the MAC has drained, and the port must be served again. It is then
  // switched on while the MAC still holds more than the bound in frames sent
  // with credits off, and no frame may reach the MAC until it is back within
  // the bound.
  task automatic phase_credit_write();
    int     queues[4];
    int     credits;
    longint balance_start;
    int     carry_start;
    $display("[%0d] phase: PortCredit written with traffic in flight", cycle);
    credits       = 20;
    mac_rate[1]   = 16;
    balance_start = longint'(u_dut.g_pipe[0].u_pipe.u_arb.balance_q[1]);
    carry_start   = mac_carry[1];
    for (int i = 0; i < 4; i++) begin
      queues[i] = int'(make_queue(1, 0, 80 + i));
      set_quantum(queues[i], 2048);
      add_queue(queues[i], 64, 1500, 0, 0);
    end
    force_delta_on = 1'b1;
    force_delta    = 0;

    // On, then off with a backlog waiting
    @(negedge clk);
    mac_start(1);
    cfg.port_credit[1] = 16'(credits);
    for (int i = 0; i < 400; i++) commit_packet(queues[i%4]);
    repeat (3000) @(posedge clk);
    check_mac_peak(1, credits, "before the write of 0");
    @(negedge clk);
    cfg.port_credit[1] = '0;
    credit_write_serve(queues, 0, 100000, "after the write of 0");
    credit_write_idle(balance_start, carry_start, "after the write of 0");

    // On again with the MAC drained
    @(negedge clk);
    mac_start(1);
    cfg.port_credit[1] = 16'(credits);
    credit_write_serve(queues, 200, 100000, "on again");
    check_mac_peak(1, credits, "on again");
    credit_write_idle(balance_start, carry_start, "on again");

    // Off with a backlog that fills the MAC, then on while it drains
    @(negedge clk);
    cfg.port_credit[1] = '0;
    credit_write_serve(queues, 400, 100000, "MAC filled with credits off");
    $display("  MAC holds %0d bytes at the write, bound %0d", mac_held[1], mac_bound(credits));
    if (mac_held[1] <= mac_bound(credits)) fail("MAC not filled past the bound with credits off");
    @(negedge clk);
    mac_start(1);
    cfg.port_credit[1] = 16'(credits);
    credit_write_serve(queues, 300, 200000, "on with the MAC full");
    $display("  MAC held at most %0d bytes when a frame reached it", mac_entry_peak[1]);
    if (mac_entry_peak[1] > mac_bound(credits))
      fail($sformatf("on with the MAC full: a frame reached the MAC holding %0d bytes, bound %0d",
                     mac_entry_peak[1], mac_bound(credits)));
    credit_write_idle(balance_start, carry_start, "on with the MAC full");

    force_delta_on     = 1'b0;
    cfg.port_credit[1] = '0;
    active_list.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Deficit corrections in and out of the round
  // ---------------------------------------------------------------------------
  task automatic commit_fixed(int queue, int length, int delta, int count);
    len_min[queue] = length;
    len_max[queue] = length;
    force_delta_on = 1'b1;
    force_delta    = delta;
    @(negedge clk);
    for (int i = 0; i < count; i++) commit_packet(queue);
  endtask

  task automatic phase_corrections();
    int q;
    $display("[%0d] phase: deficit corrections after leaving and while idle", cycle);
    q = int'(make_queue(1, 4, 5));
    set_quantum(q, 1000);
    add_queue(q, 900, 900, 0, 0);
    dm_queue   = q;
    dm_quantum = 1000;

    // Correction arrives long after the queue has left
    cor_delay_force = 400;
    commit_fixed(q, 900, 300, 1);
    repeat (1000) @(posedge clk);
    $display("  idle deficit by the model %0d", dm_deficit);

    // Charge above the length; the idle debt defers the packet to a new round
    commit_fixed(q, 900, -150, 1);
    repeat (1000) @(posedge clk);
    $display("  idle deficit by the model %0d", dm_deficit);

    // Corrections that land while the service is in flight
    cor_delay_force = 5;
    commit_fixed(q, 500, 100, 3);
    repeat (1000) @(posedge clk);
    $display("  idle deficit by the model %0d", dm_deficit);
    commit_fixed(q, 800, 0, 1);
    repeat (1000) @(posedge clk);

    // Random corrections on a busy queue beside it, then the traced queue again
    force_delta_on  = 1'b0;
    cor_delay_force = -1;
    charge_noise    = 200;
    add_queue(int'(make_queue(1, 4, 6)), 64, 1500, 12, 0);
    commits_on = 1'b1;
    repeat (3000) @(posedge clk);
    drain(20000, "corrections busy");
    repeat (400) @(posedge clk);
    commit_fixed(q, 700, 0, 2);
    repeat (1000) @(posedge clk);
    if (dm_checked < 7) fail($sformatf("deficit model checked only %0d services", dm_checked));
    $display("  %0d services checked against the deficit model", dm_checked);
    dm_queue       = -1;
    force_delta_on = 1'b0;
    charge_noise   = 0;
    drain(20000, "corrections");
  endtask

  // ---------------------------------------------------------------------------
  // A newly active queue joins the round in progress
  // ---------------------------------------------------------------------------
  // Quantum and packets of 1,000 bytes give one service per turn. A queue that
  // joins the round in progress is served once the other queues have had at
  // most their turn of that round: no queue is served more than twice first
  // (a queue may be finishing the previous round), and at most one service per
  // other queue comes between the backlog event and the new queue. A queue
  // that waited for the next round would follow a whole further round.
  // Services accepted up to JoinIssueClocks after the event were selected
  // before the scheduler listed the queue (one clock to the event, one to the
  // list, four issue stages to the acceptance), so they are not counted.
  localparam int JoinIssueClocks = 6;

  task automatic phase_join();
    int     base;
    int     joined;
    int     ahead;
    int     late;
    int     seen [int];
    bit     found;
    $display("[%0d] phase: a new queue joins the round in progress", cycle);
    for (int i = 0; i < 16; i++) set_quantum(int'(make_queue(2, 5, i)), 1000);
    for (int i = 0; i < 4; i++) add_queue(int'(make_queue(2, 5, i)), 1000, 1000, 6, 0);
    commits_on = 1'b1;
    op_logging = 1'b1;
    repeat (1000) @(posedge clk);
    late = -16;
    for (int j = 4; j < 16; j++) begin
      int q;
      q = int'(make_queue(2, 5, j));
      repeat (rand_range(100, 300)) @(negedge clk);
      base       = op_log_queue.size();
      join_queue = q;
      join_event = -1;
      add_queue(q, 1000, 1000, 6, 0);
      repeat (200) @(posedge clk);
      seen.delete();
      found  = 1'b0;
      joined = 0;
      ahead  = 0;
      for (int k = base; k < op_log_queue.size(); k++) begin
        if (op_log_queue[k] == q) begin
          found  = 1'b1;
          joined = k - base - ahead;
          break;
        end
        if (op_log_cycle[k] <= join_event + JoinIssueClocks) ahead++;
        if (!seen.exists(op_log_queue[k])) seen[op_log_queue[k]] = 0;
        seen[op_log_queue[k]]++;
        if (seen[op_log_queue[k]] > 2) begin
          fail($sformatf("queue %0h served three times before new queue %0h", op_log_queue[k], q));
          break;
        end
      end
      if (!found) fail($sformatf("new queue %0h not served", q));
      if (joined > j) begin
        fail($sformatf("new queue %0h waited %0d services with %0d queues active", q, joined, j));
      end
      if (joined - j > late) late = joined - j;
    end
    join_queue = -1;
    $display("  12 joins, services between a backlog event and its queue at most %0d from the active count",
             late);
    op_logging = 1'b0;
    for (int j = 0; j < 16; j++) backlog[int'(make_queue(2, 5, j))] = 0;
    drain(20000, "join");
  endtask

  // ---------------------------------------------------------------------------
  // Shaper rates over 10^6 clocks
  // ---------------------------------------------------------------------------
  function automatic void check_rate(string name, longint wire_bytes, longint clocks, int field);
    real expect_bytes;
    real error;
    expect_bytes = real'(field) / 65536.0 * real'(clocks);
    error = (real'(wire_bytes) - expect_bytes) / expect_bytes;
    $display("  %s: %0d wire bytes in %0d clocks, expected %0.0f (%0.2f Gb/s), error %0.3f%%",
             name, wire_bytes, clocks, expect_bytes, expect_bytes * 8.0 * 384.0e6 / real'(clocks) / 1.0e9,
             error * 100.0);
    if (error > 0.01 || error < -0.01) begin
      fail($sformatf("%s rate off by %0.3f%%", name, error * 100.0));
    end
  endfunction

  task automatic phase_shaper_rates();
    localparam int RateLow = 21333;     // 1 Gb/s
    localparam int RateMid = 853333;    // 40 Gb/s
    localparam int RateHigh = 2122667;  // 99.5 Gb/s
    localparam longint Clocks = 1_000_000;
    $display("[%0d] phase: shaper rates over 10^6 clocks", cycle);
    // Port 0 class 1 at 1 Gb/s beside an unshaped class. One queue with a
    // 1,500-byte quantum and a 1,024-byte burst keep the overdraw of the
    // bucket below the 3,255 bytes that 1% of the interval allows.
    cfg.shape_rate[0*NumClasses+1]  = ShapeRateWidth'(RateLow);
    cfg.shape_burst[0*NumClasses+1] = ShapeBurstWidth'(1024);
    set_quantum(int'(make_queue(0, 1, 30)), 1500);
    add_queue(int'(make_queue(0, 1, 30)), 64, 1500, 12, 0);
    add_queue(int'(make_queue(0, 0, 30)), 64, 1500, 12, 0);
    // Port 1 class 3 at 40 Gb/s
    cfg.shape_rate[1*NumClasses+3] = ShapeRateWidth'(RateMid);
    for (int i = 0; i < 4; i++) add_queue(int'(make_queue(1, 3, 30 + i)), 64, 1500, 12, 0);
    add_queue(int'(make_queue(1, 0, 30)), 64, 1500, 12, 0);
    // Port 2 at 99.5 Gb/s over three classes
    cfg.port_rate[2] = ShapeRateWidth'(RateHigh);
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < 3; i++) add_queue(int'(make_queue(2, c, 30 + i)), 64, 1500, 12, 0);
    end
    charge_noise = 40;
    commits_on   = 1'b1;
    repeat (20000) @(posedge clk);
    clear_wire();
    measuring = 1'b1;
    repeat (Clocks) @(posedge clk);
    measuring = 1'b0;
    check_rate("class shaper 1 Gb/s", group_wire[1], Clocks, RateLow);
    check_rate("class shaper 40 Gb/s", group_wire[1*NumClasses+3], Clocks, RateMid);
    check_rate("port shaper 99.5 Gb/s", port_wire[2], Clocks, RateHigh);
    $display("  unshaped classes beside them: port 0 class 0 %0d, port 1 class 0 %0d wire bytes",
             group_wire[0], group_wire[1*NumClasses]);
    if (group_wire[0] < 10 * group_wire[1]) fail("unshaped class held back by its neighbour");
    charge_noise = 0;
    cfg.shape_rate = '0;
    cfg.port_rate  = '0;
    end_backlog(50000, "shaper rates");
  endtask

  // ---------------------------------------------------------------------------
  // Shapers with many services in flight
  // ---------------------------------------------------------------------------
  // Eight deep queues of 64-byte packets per shaped class, so every service
  // carries a full quantum and eight can wait at once, and a port of one-packet
  // services to 64 queues. Port 3 stays idle so port 2 can be served every clock.
  longint token_low[NumPipes][ctm_sch_pkg::PipeBuckets];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPipes; p++) begin
        for (int b = 0; b < ctm_sch_pkg::PipeBuckets; b++) token_low[p][b] = 0;
      end
    end else if (measuring) begin
      for (int b = 0; b < ctm_sch_pkg::PipeBuckets; b++) begin
        longint value0;
        longint value1;
        value0 = longint'($signed(u_dut.g_pipe[0].u_pipe.u_shaper.token_q[b])) >>> 16;
        value1 = longint'($signed(u_dut.g_pipe[1].u_pipe.u_shaper.token_q[b])) >>> 16;
        if (value0 < token_low[0][b]) token_low[0][b] = value0;
        if (value1 < token_low[1][b]) token_low[1][b] = value1;
      end
    end
  end

  task automatic phase_shaper_many();
    localparam int RateLow = 21333;     // 1 Gb/s
    localparam int RateMid = 213333;    // 10 Gb/s
    localparam int RatePort = 2112000;  // 99 Gb/s
    localparam longint Clocks = 1_000_000;
    $display("[%0d] phase: shapers with many services in flight over 10^6 clocks", cycle);
    cfg.shape_rate[0*NumClasses+2] = ShapeRateWidth'(RateLow);
    cfg.shape_rate[1*NumClasses+4] = ShapeRateWidth'(RateMid);
    cfg.port_rate[2]               = ShapeRateWidth'(RatePort);
    for (int i = 0; i < 8; i++) begin
      add_queue(int'(make_queue(0, 2, 60 + i)), 64, 64, 64, 0);
      add_queue(int'(make_queue(1, 4, 60 + i)), 64, 64, 64, 0);
    end
    add_queue(int'(make_queue(0, 0, 60)), 64, 1500, 12, 0);
    add_queue(int'(make_queue(1, 0, 60)), 64, 1500, 12, 0);
    for (int i = 0; i < 64; i++) begin
      set_quantum(int'(make_queue(2, i % 4, 200 + i)), 64);
      add_queue(int'(make_queue(2, i % 4, 200 + i)), 64, 64, 1, 0);
    end
    commits_on = 1'b1;
    repeat (20000) @(posedge clk);
    clear_wire();
    for (int p = 0; p < NumPipes; p++) begin
      for (int b = 0; b < ctm_sch_pkg::PipeBuckets; b++) token_low[p][b] = 0;
    end
    measuring = 1'b1;
    repeat (Clocks) @(posedge clk);
    measuring = 1'b0;
    check_rate("8 queues at 1 Gb/s", group_wire[0*NumClasses+2], Clocks, RateLow);
    check_rate("8 queues at 10 Gb/s", group_wire[1*NumClasses+4], Clocks, RateMid);
    check_rate("one-packet services, port at 99 Gb/s", port_wire[2], Clocks, RatePort);
    $display("  lowest token counts: 1 Gb/s class %0d, 10 Gb/s class %0d, 99 Gb/s port %0d bytes",
             token_low[0][2], token_low[0][ctm_sch_pkg::NumClasses+4],
             token_low[1][ctm_sch_pkg::PipeClasses]);
    $display("  unshaped classes beside them: port 0 class 0 %0d, port 1 class 0 %0d wire bytes",
             group_wire[0], group_wire[1*NumClasses]);
    cfg.shape_rate = '0;
    cfg.port_rate  = '0;
    end_backlog(50000, "shaper many");
  endtask

  // ---------------------------------------------------------------------------
  // Shaper window limits and class weights beside reservations
  // ---------------------------------------------------------------------------
  // Port 0 shaped to 45 Gb/s takes one-packet services from 180 queues offered
  // about 46 Gb/s while port 1 is backlogged, measured from the first packet.
  task automatic phase_shaper_middle();
    localparam int RatePort = 960000;  // 45 Gb/s
    localparam longint Clocks = 1_000_000;
    $display("[%0d] phase: port at 45 Gb/s, one-packet services beside a backlogged port",
             cycle);
    cfg.port_rate[0] = ShapeRateWidth'(RatePort);
    for (int i = 0; i < 180; i++) add_queue(int'(make_queue(0, i % 8, 300 + i / 8)), 64, 64, 0, 1);
    for (int i = 0; i < 8; i++) add_queue(int'(make_queue(1, 0, 300 + i)), 1500, 1500, 12, 0);
    for (int port = 0; port < NumPorts; port++) port_wire[port] = 0;
    measuring  = 1'b1;
    commits_on = 1'b1;
    repeat (Clocks) @(posedge clk);
    measuring = 1'b0;
    check_rate("port at 45 Gb/s", port_wire[0], Clocks, RatePort);
    $display("  backlogged port beside it: %0d wire bytes", port_wire[1]);
    cfg.port_rate = '0;
    for (int i = 0; i < active_list.size(); i++) begin
      backlog[active_list[i]]    = 0;
      arrive_pct[active_list[i]] = 0;
    end
    drain(50000, "shaper middle");
  endtask

  // Port 0 shaped to 45 Gb/s, in the middle band with a window of two, beside
  // port 1 of the same pipe with a service ready in every clock, so port 0 is
  // chosen at most every other clock. A quantum of 48 bytes with 64-byte frames
  // makes one service in four take nothing (deficits 48, 96, 80 and 64). A
  // window of one would give port 0 one selection in five clocks, 12.6 wire
  // bytes per clock against the 14.6 of its rate.
  task automatic phase_shaper_window();
    localparam int RatePort = 960000;  // 45 Gb/s
    localparam longint Clocks = 1_000_000;
    longint ops_shaped;
    longint ops_busy;
    $display("[%0d] phase: port at 45 Gb/s beside a port ready in every clock", cycle);
    for (int i = 0; i < 64; i++) begin
      set_quantum(int'(make_queue(0, i % 8, 320 + i / 8)), 48);
      add_queue(int'(make_queue(0, i % 8, 320 + i / 8)), 64, 64, 4, 0);
      set_quantum(int'(make_queue(1, i % 8, 320 + i / 8)), 64);
      add_queue(int'(make_queue(1, i % 8, 320 + i / 8)), 64, 64, 4, 0);
    end
    cfg.port_rate[0] = ShapeRateWidth'(RatePort);
    commits_on       = 1'b1;
    repeat (20000) @(posedge clk);
    clear_wire();
    ops_shaped = 0;
    ops_busy   = 0;
    for (int c = 0; c < NumClasses; c++) begin
      ops_shaped -= op_count[c];
      ops_busy   -= op_count[NumClasses+c];
    end
    measuring = 1'b1;
    repeat (Clocks) @(posedge clk);
    measuring = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      ops_shaped += op_count[c];
      ops_busy   += op_count[NumClasses+c];
    end
    check_rate("port at 45 Gb/s beside a busy port", port_wire[0], Clocks, RatePort);
    $display("  services per clock: shaped port %0.4f, busy port %0.4f",
             real'(ops_shaped) / real'(Clocks), real'(ops_busy) / real'(Clocks));
    if (ops_busy < Clocks * 4 / 10) fail("the unshaped port of the pipe was not kept busy");
    cfg.port_rate = '0;
    end_backlog(50000, "shaper window");
  endtask

  // Port 2 shaped to 100 Gb/s with classes of weight 1: class 0 of 9,216-byte
  // frames, one per queue with the largest quantum, under a 60 Gb/s shaper
  // that its reservations alone often make negative, and class 1 of
  // 1,500-byte frames. Each must get half of the port.
  task automatic phase_shaper_weights();
    localparam int RatePort = 2133333;  // 100 Gb/s
    localparam int RateClass = 1280000;  // 60 Gb/s
    localparam longint Clocks = 1_000_000;
    longint sum;
    $display("[%0d] phase: class weights beside large reservations", cycle);
    cfg.port_rate[2]               = ShapeRateWidth'(RatePort);
    cfg.shape_rate[2*NumClasses+0] = ShapeRateWidth'(RateClass);
    for (int i = 0; i < 64; i++) begin
      set_quantum(int'(make_queue(2, 0, 400 + i)), 32768);
      add_queue(int'(make_queue(2, 0, 400 + i)), 9216, 9216, 1, 0);
    end
    for (int i = 0; i < 8; i++) add_queue(int'(make_queue(2, 1, 400 + i)), 1500, 1500, 12, 0);
    commits_on = 1'b1;
    repeat (20000) @(posedge clk);
    clear_wire();
    measuring = 1'b1;
    repeat (Clocks) @(posedge clk);
    measuring = 1'b0;
    check_rate("port at 100 Gb/s", port_wire[2], Clocks, RatePort);
    sum = group_wire[2*NumClasses+0] + group_wire[2*NumClasses+1];
    check_share("9,216-byte class under its shaper", group_wire[2*NumClasses+0], sum, 0.5);
    check_share("1,500-byte class", group_wire[2*NumClasses+1], sum, 0.5);
    cfg.port_rate  = '0;
    cfg.shape_rate = '0;
    end_backlog(50000, "shaper weights");
  endtask

  // Port 0 with an unshaped class of 1,500-byte frames, whose balance a
  // single service spends, and a class of one-packet services under a 20 Gb/s
  // shaper, selected about every 13 clocks. A class that waits only for its
  // reservations must not hold up a class refill. The shaped class takes about
  // 8% of the selections, so the unshaped class must keep 90% of the services
  // it starts alone.
  task automatic phase_shaper_refill();
    localparam int RateClass = 426667;  // 20 Gb/s
    localparam longint Clocks = 100_000;
    longint ops_control;
    longint ops_beside;
    longint ops_shaped;
    longint base;
    longint base_shaped;
    $display("[%0d] phase: class refill beside a class waiting for its reservations", cycle);
    for (int i = 0; i < 32; i++) begin
      set_quantum(int'(make_queue(0, 1, 450 + i)), 1500);
      add_queue(int'(make_queue(0, 1, 450 + i)), 1500, 1500, 4, 0);
    end
    commits_on = 1'b1;
    repeat (10000) @(posedge clk);
    base = op_count[1];
    repeat (Clocks) @(posedge clk);
    ops_control = op_count[1] - base;
    cfg.shape_rate[0] = ShapeRateWidth'(RateClass);
    for (int i = 0; i < 16; i++) begin
      set_quantum(int'(make_queue(0, 0, 450 + i)), 64);
      add_queue(int'(make_queue(0, 0, 450 + i)), 64, 64, 64, 0);
    end
    repeat (10000) @(posedge clk);
    for (int g = 0; g < NumGroups; g++) group_wire[g] = 0;
    base        = op_count[1];
    base_shaped = op_count[0];
    measuring   = 1'b1;
    repeat (Clocks) @(posedge clk);
    measuring  = 1'b0;
    ops_beside = op_count[1] - base;
    ops_shaped = op_count[0] - base_shaped;
    check_rate("one-packet class at 20 Gb/s", group_wire[0], Clocks, RateClass);
    $display("  services per clock: unshaped class %0.4f beside the shaped class (%0.4f), %0.4f alone",
             real'(ops_beside) / real'(Clocks), real'(ops_shaped) / real'(Clocks),
             real'(ops_control) / real'(Clocks));
    if (real'(ops_beside) < 0.9 * real'(ops_control)) begin
      fail("unshaped class held up beside the shaped class");
    end
    cfg.shape_rate = '0;
    end_backlog(50000, "shaper refill");
  endtask

  // ---------------------------------------------------------------------------
  // A shaped class is skipped without losing its place
  // ---------------------------------------------------------------------------
  // Port 3 is shaped to 30 Gb/s with class weights 1:4:16, and the weight-16
  // class is shaped to 12 Gb/s, below its share. It must still get exactly
  // its rate with its queues in quantum ratio 1:4:16, and the two other
  // classes share the rest 1:4.
  task automatic phase_shaper_skip();
    localparam int PortRate = 640000;   // 30 Gb/s
    localparam int ClassRate = 256000;  // 12 Gb/s
    // The window holds about 90 turns of the largest quantum, so a turn cut
    // at either end moves the shares by well under 2%
    localparam longint Clocks = 1_000_000;
    int     q1;
    int     q4;
    int     q16;
    longint sum;
    $display("[%0d] phase: shaped class skipped without losing its place", cycle);
    cfg.port_rate[3] = ShapeRateWidth'(PortRate);
    cfg.cls[3*NumClasses+0].weight = 8'd1;
    cfg.cls[3*NumClasses+1].weight = 8'd4;
    cfg.cls[3*NumClasses+2].weight = 8'd16;
    cfg.shape_rate[3*NumClasses+2] = ShapeRateWidth'(ClassRate);
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 3; i++) add_queue(int'(make_queue(3, c, 50 + i)), 64, 1500, 12, 0);
    end
    q1  = int'(make_queue(3, 2, 50));
    q4  = int'(make_queue(3, 2, 51));
    q16 = int'(make_queue(3, 2, 52));
    set_quantum(q1, 2048);
    set_quantum(q4, 8192);
    set_quantum(q16, 32768);
    // Deep enough that no operation empties a queue, which would end its turn
    add_queue(q1, 64, 1500, 2 * MaxPktsPerOp, 0);
    add_queue(q4, 64, 1500, 2 * MaxPktsPerOp, 0);
    add_queue(q16, 64, 1500, 2 * MaxPktsPerOp, 0);
    commits_on = 1'b1;
    repeat (20000) @(posedge clk);
    for (int q = 0; q < NumQueues; q++) bytes[q] = 0;
    for (int g = 0; g < NumGroups; g++) begin
      group_wire[g]  = 0;
      group_bytes[g] = 0;
    end
    port_wire[3] = 0;
    measuring    = 1'b1;
    repeat (Clocks) @(posedge clk);
    measuring = 1'b0;
    check_rate("port 3 at 30 Gb/s", port_wire[3], Clocks, PortRate);
    check_rate("shaped class at 12 Gb/s", group_wire[3*NumClasses+2], Clocks, ClassRate);
    sum = group_wire[3*NumClasses+0] + group_wire[3*NumClasses+1];
    check_share("class weight 1 beside the shaped class", group_wire[3*NumClasses+0], sum, 0.2);
    check_share("class weight 4 beside the shaped class", group_wire[3*NumClasses+1], sum, 0.8);
    sum = bytes[q1] + bytes[q4] + bytes[q16];
    check_share("shaped class quantum 1", bytes[q1], sum, 1.0 / 21.0);
    check_share("shaped class quantum 4", bytes[q4], sum, 4.0 / 21.0);
    check_share("shaped class quantum 16", bytes[q16], sum, 16.0 / 21.0);
    cfg.shape_rate = '0;
    cfg.port_rate  = '0;
    end_backlog(50000, "shaper skip");
  endtask

  // ---------------------------------------------------------------------------
  // Pause cap with 9,216-byte packets
  // ---------------------------------------------------------------------------
  // Egress is modelled at 100 Gb/s on port 0. Each trial raises the pause of
  // the class at a random clock and sums the bytes of packets that start
  // after it. At most three 9,216-byte packets fit under the cap.
  task automatic phase_pause_cap();
    localparam int Trials = 20;
    localparam int Group = 3;
    int     worst;
    int     worst_packets;
    real    window_start;
    longint sent_wire;
    real    rate;
    $display("[%0d] phase: pause cap, 9,216-byte packets, weight 16, largest quantum", cycle);
    cfg.cls[Group].weight = 8'd16;
    for (int i = 0; i < 2; i++) begin
      set_quantum(int'(make_queue(0, Group, 70 + i)), 262143);
      add_queue(int'(make_queue(0, Group, 70 + i)), 9216, 9216, 8, 0);
    end
    egress_paced = 1'b1;
    cor_lat_min  = 40;
    commits_on   = 1'b1;
    repeat (3000) @(posedge clk);
    window_start = real'(cycle);
    repeat (20000) @(posedge clk);
    sent_wire = 0;
    foreach (start_log[i]) begin
      if (start_log[i].start >= window_start && start_log[i].start < window_start + 20000.0) begin
        sent_wire += start_log[i].length + WireOverhead;
      end
    end
    rate = real'(sent_wire) / 20000.0 / PortBytesPerClock;
    $display("  egress busy %0.1f%% of 20,000 clocks without pause", rate * 100.0);
    if (rate < 0.95) fail($sformatf("capped class reached only %0.1f%% of line rate", rate * 100.0));
    start_log.delete();
    worst         = 0;
    worst_packets = 0;
    for (int trial = 0; trial < Trials; trial++) begin
      real    raised;
      int     late_bytes;
      int     packets;
      repeat (rand_range(200, 1200)) @(negedge clk);
      pause[Group]       = 1'b1;
      pause_since[Group] = cycle;
      raised             = real'(cycle);
      repeat (3000) @(posedge clk);
      late_bytes = 0;
      packets    = 0;
      foreach (start_log[i]) begin
        if (start_log[i].group == Group && start_log[i].start > raised) begin
          late_bytes += start_log[i].length;
          packets++;
        end
      end
      if (late_bytes > worst) begin
        worst         = late_bytes;
        worst_packets = packets;
      end
      if (late_bytes > 32768) begin
        fail($sformatf("%0d bytes started after pause rose, above 32 KiB", late_bytes));
      end
      if (packets > 3) begin
        fail($sformatf("%0d packets started after pause rose, the cap allows three", packets));
      end
      @(negedge clk);
      pause[Group]       = 1'b0;
      pause_since[Group] = -1;
      start_log.delete();
    end
    $display("  %0d trials: at most %0d bytes (%0d packets) started after pause rose", Trials,
             worst, worst_packets);
    egress_paced = 1'b0;
    cor_lat_min  = 16;
    end_backlog(50000, "pause cap");
  endtask


  // ---------------------------------------------------------------------------
  // A class held back by its pause room
  // ---------------------------------------------------------------------------
  // Queue B of 1,500-byte packets with a 30,000-byte quantum and queue A of
  // 1,000-byte packets, both backlogged in one class of port 0
  task automatic cap_hold_queues(input int group, output int qa, output int qb);
    qa = int'(make_queue(0, group, 81));
    qb = int'(make_queue(0, group, 80));
    set_quantum(qb, 30000);
    set_quantum(qa, 1032);
    add_queue(qb, 1500, 1500, 40, 0);
    add_queue(qa, 1000, 1000, 8, 0);
  endtask

  // Queue B of 1,500-byte packets has a 30,000-byte quantum, so it is capped
  // whenever the room is short of its deficit, and queue A of the same class
  // is popped two clocks behind it. Egress is paced at 100 Gb/s, so the room
  // comes back slowly. A service starts only with 9,472 bytes of room or more,
  // so every service of either queue is handed at least one of its packets.
  task automatic phase_cap_hold();
    localparam int Group = 5;
    localparam int Clocks = 40000;
    int qa;
    int qb;
    int first;
    int short_ops;
    int ops_a;
    int ops_b;
    $display("[%0d] phase: class held back by its pause room", cycle);
    cap_hold_queues(Group, qa, qb);
    egress_paced = 1'b1;
    cor_lat_min  = 40;
    op_logging   = 1'b1;
    first        = op_log_queue.size();
    commits_on   = 1'b1;
    repeat (Clocks) @(posedge clk);
    short_ops = 0;
    ops_a     = 0;
    ops_b     = 0;
    for (int k = first; k < op_log_queue.size(); k++) begin
      int length;
      length = (op_log_queue[k] == qb) ? 1500 : 1000;
      if (op_log_queue[k] == qa) ops_a++;
      if (op_log_queue[k] == qb) ops_b++;
      if (op_log_deficit[k] < length) begin
        if (short_ops == 0) begin
          fail($sformatf("queue %0h handed %0d bytes at %0d, below one %0d-byte packet",
                         op_log_queue[k], op_log_deficit[k], op_log_cycle[k], length));
        end
        short_ops++;
      end
    end
    $display("  %0d services of A and %0d of B, %0d handed less than one packet", ops_a, ops_b,
             short_ops);
    op_logging   = 1'b0;
    egress_paced = 1'b0;
    cor_lat_min  = 16;
    end_backlog(50000, "cap hold");
  endtask

  // ---------------------------------------------------------------------------
  // Turn order of a held-back class beside a busy port
  // ---------------------------------------------------------------------------
  // The classes of phase_cap_hold run beside 64 queues of 64-byte frames on
  // port 1, so a response reaches the list stage in nearly every clock. Queue B
  // has a 30,000-byte quantum and 1,500-byte packets, so each of its turns is
  // exactly 20 packets, and a service of A may never fall inside one. B can
  // take two turns between services of A when it finishes the previous round
  // late, never more.
  task automatic phase_cap_hold_busy();
    localparam int Group = 5;
    localparam int Clocks = 60000;
    localparam int TurnPackets = 20;
    int qa;
    int qb;
    int first;
    int run;
    int runs;
    int split_runs;
    int ops_a;
    int cancels;
    int deferred;
    $display("[%0d] phase: held-back class beside a busy port", cycle);
    cap_hold_queues(Group, qa, qb);

    // Busy port 1
    for (int cls = 0; cls < 2; cls++) begin
      for (int index = 0; index < 32; index++) begin
        set_quantum(int'(make_queue(1, cls, index)), 64);
        add_queue(int'(make_queue(1, cls, index)), 64, 64, 4, 0);
      end
    end

    egress_paced = 1'b1;
    cor_lat_min  = 40;
    op_logging   = 1'b1;
    first        = op_log_queue.size();
    cancels      = 0;
    deferred     = 0;
    commits_on   = 1'b1;
    repeat (Clocks) begin
      @(posedge clk);
      if (u_dut.g_pipe[0].u_pipe.i2_cancel) cancels++;
      if (u_dut.g_pipe[0].u_pipe.defer_push) deferred++;
    end

    // Runs of B between services of A
    run        = -1;
    runs       = 0;
    split_runs = 0;
    ops_a      = 0;
    for (int k = first; k < op_log_queue.size(); k++) begin
      if (op_log_queue[k] == qb) begin
        if (run >= 0) run += op_log_packets[k];
      end else if (op_log_queue[k] == qa) begin
        ops_a++;
        if (run > 0) begin
          runs++;
          if ((run % TurnPackets) != 0 || run > 2 * TurnPackets) begin
            if (split_runs == 0) begin
              fail($sformatf("turn of queue %0h split: %0d packets before a service of %0h at %0d",
                             qb, run, qa, op_log_cycle[k]));
            end
            split_runs++;
          end
        end
        run = 0;
      end
    end
    $display("  %0d hold-backs, %0d response pushes deferred, %0d services of A, %0d turns of B, %0d split",
             cancels, deferred, ops_a, runs, split_runs);
    if (cancels == 0) fail("no service was held back beside the busy port");
    if (deferred == 0) fail("no response push met a held-back service");
    if (runs < 10) fail($sformatf("only %0d turns of B completed", runs));
    op_logging   = 1'b0;
    egress_paced = 1'b0;
    cor_lat_min  = 16;
    end_backlog(100000, "cap hold busy");
  endtask

  // ---------------------------------------------------------------------------
  // Corrections ahead of their service's response
  // ---------------------------------------------------------------------------
  // Every correction of a 32-packet service returns before the response, then
  // traffic stops. The class's used count must fall back to zero and the class
  // must be served again.
  task automatic phase_early_corrections();
    localparam int Group = 2;
    int     queue;
    longint ops_before;
    int     room;
    $display("[%0d] phase: corrections ahead of a 32-packet response", cycle);
    queue = int'(make_queue(0, Group, 40));
    set_quantum(queue, 262143);
    add_queue(queue, 900, 900, 0, 0);
    lat_min         = 150;
    lat_max         = 150;
    cor_delay_force = 2;
    ops_before      = op_count[Group];
    early_cor       = 0;
    for (int i = 0; i < MaxPktsPerOp; i++) commit_packet(queue);
    repeat (400) @(posedge clk);
    $display("  %0d corrections returned with no answered service waiting", early_cor);
    if (early_cor < MaxPktsPerOp) fail("early corrections: corrections did not overtake the response");
    if (op_count[Group] - ops_before != 1) begin
      fail($sformatf("early corrections: %0d services for one burst", op_count[Group] - ops_before));
    end
    if (pkt_len[queue].size() != 0) begin
      fail($sformatf("early corrections: %0d packets left after one service", pkt_len[queue].size()));
    end
    room = int'(u_dut.g_pipe[0].u_pipe.u_cap.room_q[Group]);
    $display("  room after the service %0d, unmatched corrections %0d", room,
             int'(u_dut.g_pipe[0].u_pipe.u_cap.done_q));
    if (room != int'(ctm_sch_pkg::PauseCap)) begin
      fail($sformatf("early corrections: class room %0d after traffic stopped, expected %0d", room,
                     ctm_sch_pkg::PauseCap));
    end

    // Served again with ordinary latencies
    lat_min         = 8;
    lat_max         = 12;
    cor_delay_force = -1;
    for (int i = 0; i < MaxPktsPerOp; i++) commit_packet(queue);
    drain(5000, "early corrections");
    repeat (200) @(posedge clk);
    room = int'(u_dut.g_pipe[0].u_pipe.u_cap.room_q[Group]);
    if (room != int'(ctm_sch_pkg::PauseCap)) begin
      fail($sformatf("early corrections: class room %0d after the second burst", room));
    end
  endtask


  // ---------------------------------------------------------------------------
  // SECDED on the scheduler RAMs
  // ---------------------------------------------------------------------------
  // Words are flipped in the RAM models of pipe 0, port 1. Word layout is
  // data in the low bits, then parity, so bits 0 and 1 are data bits.
  function automatic int ecc_count(int code, int queue);
    int count;
    count = 0;
    foreach (ecc_log[i]) begin
      if (int'(ecc_log[i].code) == code && int'(ecc_log[i].queue) == queue) count++;
    end
    return count;
  endfunction

  task automatic expect_handed(int queue, int expect_deficit, string what);
    int index;
    index = -1;
    for (int i = 0; i < op_log_queue.size(); i++) begin
      if (op_log_queue[i] == queue) index = i;
    end
    if (index < 0) begin
      fail($sformatf("%s: queue %0h not served", what, queue));
    end else if (op_log_deficit[index] != expect_deficit) begin
      fail($sformatf("%s: queue %0h handed %0d, expected %0d", what, queue,
                     op_log_deficit[index], expect_deficit));
    end else begin
      $display("  %s: queue %0h handed %0d as expected", what, queue, expect_deficit);
    end
  endtask

  task automatic phase_ecc();
    int qs;
    int qd;
    int qr;
    int qf;
    int addr;
    $display("[%0d] phase: SECDED on the scheduler RAMs", cycle);
    ecc_expected = 1'b1;
    op_logging   = 1'b1;
    ecc_log.delete();
    qs = int'(make_queue(1, 4, 8));
    qd = int'(make_queue(1, 4, 9));
    qr = int'(make_queue(1, 4, 10));
    qf = int'(make_queue(1, 4, 11));
    set_quantum(qs, 1000);
    set_quantum(qd, 1000);
    set_quantum(qr, 1000);
    add_queue(qs, 600, 600, 0, 0);
    add_queue(qd, 600, 600, 0, 0);
    add_queue(qr, 600, 600, 0, 0);
    add_queue(qf, 600, 600, 0, 0);

    // Single-bit error in a quantum: corrected
    addr = (4 << QueueIndexWidth) | 8;
    u_dut.g_pipe[0].u_pipe.g_bank[1].u_bank.u_quantum.u_ram.mem_q[addr][3] ^= 1'b1;
    commit_fixed(qs, 600, 0, 1);
    repeat (200) @(posedge clk);
    expect_handed(qs, 1000, "quantum with one flipped bit");
    if (ecc_count(ErrEccSingle, qs) == 0) fail("no EccSingle event for the quantum");

    // Double-bit error in a quantum: the default quantum is used
    addr = (4 << QueueIndexWidth) | 9;
    u_dut.g_pipe[0].u_pipe.g_bank[1].u_bank.u_quantum.u_ram.mem_q[addr][1:0] ^= 2'b11;
    commit_fixed(qd, 600, 0, 1);
    repeat (200) @(posedge clk);
    expect_handed(qd, DefaultQuantumBytes, "quantum with two flipped bits");
    if (ecc_count(ErrEccDouble, qd) == 0) fail("no EccDouble event for the quantum");

    // Idle debt of 300 bytes, then a double-bit error in the deficit word:
    // the deficit restarts from the quantum
    cor_delay_force = 20;
    commit_fixed(qr, 900, 300, 1);
    repeat (400) @(posedge clk);
    addr = (4 << QueueIndexWidth) | 10;
    u_dut.g_pipe[0].u_pipe.g_bank[1].u_bank.u_dq.u_ram.mem_q[addr][1:0] ^= 2'b11;
    commit_fixed(qr, 600, 0, 1);
    repeat (400) @(posedge clk);
    expect_handed(qr, 1000, "deficit with two flipped bits");
    if (ecc_count(ErrEccDouble, qr) == 0) fail("no EccDouble event for the deficit");
    commit_fixed(qr, 600, 0, 1);
    repeat (400) @(posedge clk);
    expect_handed(qr, 1000, "deficit after its reset");

    // Single-bit error in a correction word: the correction still counts
    u_dut.g_pipe[0].u_pipe.g_bank[1].u_bank.u_dc_cor.u_ram.mem_q[addr][0] ^= 1'b1;
    u_dut.g_pipe[0].u_pipe.g_bank[1].u_bank.u_dc_iss.u_ram.mem_q[addr][0] ^= 1'b1;
    commit_fixed(qr, 900, 300, 1);
    repeat (400) @(posedge clk);
    commit_fixed(qr, 600, 0, 1);
    repeat (400) @(posedge clk);
    expect_handed(qr, 700, "correction word with one flipped bit");

    // Double-bit error in an active flag: the queue is taken as active and
    // is not listed, so its packet stays
    addr = (4 << QueueIndexWidth) | 11;
    u_dut.g_pipe[0].u_pipe.g_bank[1].u_bank.u_act_set.u_ram.mem_q[addr][1:0] ^= 2'b11;
    commit_fixed(qf, 600, 0, 1);
    repeat (200) @(posedge clk);
    if (ecc_count(ErrEccDouble, qf) == 0) fail("no EccDouble event for the active flag");
    if (pkt_len[qf].size() != 1) fail("queue with a corrupt active flag was listed");
    pkt_len[qf].delete();
    pkt_charge[qf].delete();

    // Single-bit errors in the successor words of a class list, present 10
    // clocks in every 20: traffic runs on
    for (int i = 0; i < 6; i++) add_queue(int'(make_queue(1, 6, i)), 64, 700, 8, 0);
    commits_on = 1'b1;
    repeat (500) @(posedge clk);
    for (int round = 0; round < 100; round++) begin
      repeat (10) @(posedge clk);
      for (int list = 0; list < 2; list++) begin
        for (int i = 0; i < 6; i++) begin
          if (list == 0) u_dut.g_pipe[0].u_pipe.u_list_a.u_next.u_ram.mem_q[(14 << QueueIndexWidth) | i][2] ^= 1'b1;
          else u_dut.g_pipe[0].u_pipe.u_list_b.u_next.u_ram.mem_q[(14 << QueueIndexWidth) | i][2] ^= 1'b1;
        end
      end
      repeat (10) @(posedge clk);
      for (int list = 0; list < 2; list++) begin
        for (int i = 0; i < 6; i++) begin
          if (list == 0) u_dut.g_pipe[0].u_pipe.u_list_a.u_next.u_ram.mem_q[(14 << QueueIndexWidth) | i][2] ^= 1'b1;
          else u_dut.g_pipe[0].u_pipe.u_list_b.u_next.u_ram.mem_q[(14 << QueueIndexWidth) | i][2] ^= 1'b1;
        end
      end
    end
    begin
      int singles;
      singles = 0;
      foreach (ecc_log[i]) begin
        if (ecc_log[i].code == ErrEccSingle && (int'(ecc_log[i].queue) >> QueueIndexWidth) == 14)
          singles++;
      end
      $display("  %0d EccSingle events from the class list", singles);
      if (singles == 0) fail("no EccSingle event from the class list");
    end
    drain(20000, "ecc list");

    // Double-bit errors in the successor words: the list is cut, and the
    // queues behind the cut are no longer served
    commits_on = 1'b1;
    repeat (300) @(posedge clk);
    for (int round = 0; round < 50; round++) begin
      for (int i = 0; i < 6; i++) begin
        u_dut.g_pipe[0].u_pipe.u_list_b.u_next.u_ram.mem_q[(14 << QueueIndexWidth) | i][1:0] ^= 2'b11;
      end
      repeat (20) @(posedge clk);
    end
    begin
      int doubles;
      doubles = 0;
      foreach (ecc_log[i]) begin
        if (ecc_log[i].code == ErrEccDouble && (int'(ecc_log[i].queue) >> QueueIndexWidth) == 14)
          doubles++;
      end
      $display("  %0d EccDouble events from the class list", doubles);
      if (doubles == 0) fail("no EccDouble event from the class list");
    end
    commits_on = 1'b0;
    for (int i = 0; i < 6; i++) begin
      pkt_len[int'(make_queue(1, 6, i))].delete();
      pkt_charge[int'(make_queue(1, 6, i))].delete();
    end
    repeat (200) @(posedge clk);

    $display("  %0d error events logged", ecc_log.size());
    ecc_expected    = 1'b0;
    op_logging      = 1'b0;
    force_delta_on  = 1'b0;
    cor_delay_force = -1;
  endtask

  // ---------------------------------------------------------------------------
  // More error events than the pipe's event queue holds
  // ---------------------------------------------------------------------------
  // Single-bit errors in the quantum, active flag, correction and successor
  // words of 32 busy queues of pipe 0 raise several events in most clocks,
  // against one that leaves per clock and four held. Every event raised must
  // leave or be counted in the lost count, and some must be lost.
  longint lost_raised = 0;
  longint lost_logged = 0;
  longint lost_counted = 0;
  bit     lost_counting = 1'b0;
  bit     lost_in_pipe = 1'b0;

  always @(posedge clk) begin
    if (rst_n && lost_counting) begin
      lost_raised += $countones(u_dut.g_pipe[0].u_pipe.src_err_valid);
      lost_raised += $countones(u_dut.g_pipe[1].u_pipe.src_err_valid);
      lost_logged += longint'(err_valid);
      lost_counted += longint'(err_lost);
      if (u_dut.g_pipe[0].u_pipe.err_lost_o != '0) lost_in_pipe = 1'b1;
    end
  end

  task automatic phase_err_lost();
    localparam int Group = 3;
    localparam int Queues = 32;
    localparam int Base = 100;
    localparam int Rounds = 400;
    int addr;
    $display("[%0d] phase: error events beyond the pipe's event queue", cycle);
    ecc_expected = 1'b1;
    ecc_log.delete();
    for (int i = 0; i < Queues; i++) begin
      set_quantum(int'(make_queue(0, Group, Base + i)), 64);
      add_queue(int'(make_queue(0, Group, Base + i)), 64, 64, 2, 0);
    end
    lost_raised   = 0;
    lost_logged   = 0;
    lost_counted  = 0;
    lost_in_pipe  = 1'b0;
    lost_counting = 1'b1;
    commits_on    = 1'b1;
    repeat (200) @(posedge clk);

    // The quantum and active-clear words stay wrong until they are rewritten.
    // The correction and successor words are flipped again every ten clocks.
    @(negedge clk);
    for (int i = 0; i < Queues; i++) begin
      addr = (Group << QueueIndexWidth) | (Base + i);
      u_dut.g_pipe[0].u_pipe.g_bank[0].u_bank.u_quantum.u_ram.mem_q[addr][5] ^= 1'b1;
      u_dut.g_pipe[0].u_pipe.g_bank[0].u_bank.u_act_clr.u_ram.mem_q[addr][0] ^= 1'b1;
    end
    for (int round = 0; round < Rounds; round++) begin
      repeat (10) @(negedge clk);
      for (int i = 0; i < Queues; i++) begin
        addr = (Group << QueueIndexWidth) | (Base + i);
        u_dut.g_pipe[0].u_pipe.g_bank[0].u_bank.u_dc_cor.u_ram.mem_q[addr][1] ^= 1'b1;
        u_dut.g_pipe[0].u_pipe.u_list_b.u_next.u_ram.mem_q[addr][2] ^= 1'b1;
      end
    end
    end_backlog(20000, "error events");
    repeat (50) @(posedge clk);
    lost_counting = 1'b0;

    $display("  %0d events raised, %0d logged, %0d counted lost", lost_raised, lost_logged,
             lost_counted);
    if (lost_raised != lost_logged + lost_counted) begin
      fail($sformatf("%0d events raised, %0d logged and %0d counted lost", lost_raised,
                     lost_logged, lost_counted));
    end
    if (!lost_in_pipe) fail("the pipe's event queue lost no event");
    foreach (ecc_log[i]) begin
      if (ecc_log[i].code != ErrEccSingle || ecc_log[i].unit != UnitSch) begin
        fail($sformatf("event code %0d unit %0d logged, EccSingle of Sch expected",
                       ecc_log[i].code, ecc_log[i].unit));
        break;
      end
    end
    ecc_expected = 1'b0;
  endtask

  task automatic phase_random(int clocks, bit reset_mid);
    $display("[%0d] phase: random traffic%s", cycle, reset_mid ? " with reset" : "");
    for (int i = 0; i < 300; i++) begin
      int port;
      int cls;
      int q;
      port = rand_range(0, 3);
      cls  = rand_range(0, 7);
      q    = int'(make_queue(port, cls, rand_range(0, (1 << QueueIndexWidth) - 1)));
      if (backlog[q] == 0 && arrive_pct[q] == 0) begin
        add_queue(q, 64, 2000, (i % 10 == 0) ? 8 : 0, (i % 15 == 0) ? 20 : rand_range(1, 3));
      end
    end
    for (int g = 0; g < NumGroups; g++) begin
      cfg.cls[g].weight = 8'(rand_range(1, 8));
      cfg.cls[g].strict = ($urandom % 6 == 0);
    end
    lat_min      = 2;
    lat_max      = 30;
    ready_pct[0] = 70;
    ready_pct[1] = 85;
    commits_on   = 1'b1;
    if (reset_mid) begin
      repeat (clocks / 2) @(posedge clk);
      do_reset(3);
      wait_init();
      return;
    end
    repeat (clocks) @(posedge clk);
    end_backlog(200000, "random");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    tab_req_valid = 1'b0;
    tab_req       = '0;
    default_cfg();
    model_clear();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_init();

    void'($value$plusargs("trace=%h", trace_queue));
    if ($test$plusargs("strict_only")) begin
      phase_strict();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("idle_only")) begin
      phase_idle_class();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("ecc_only")) begin
      phase_ecc();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("new_only")) begin
      phase_corrections();
      restart();
      phase_join();
      restart();
      phase_pause_cap();
      restart();
      phase_shaper_skip();
      restart();
      phase_shaper_rates();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("shaper_only")) begin
      phase_shaper_many();
      restart();
      phase_shaper_middle();
      restart();
      phase_shaper_weights();
      restart();
      phase_shaper_refill();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("cap_hold_only")) begin
      phase_cap_hold();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("cap_busy_only")) begin
      phase_cap_hold_busy();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("window_only")) begin
      phase_shaper_window();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("lost_only")) begin
      phase_err_lost();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("join_only")) begin
      phase_join();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("early_only")) begin
      phase_early_corrections();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("credit_only")) begin
      phase_credits();
      restart();
      phase_credit_return();
      restart();
      phase_credit_write();
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    if ($test$plusargs("random_only")) begin
      phase_random(30000, 1'b0);
      $display("TEST %s sch", errors == 0 ? "PASSED" : "FAILED");
      $finish;
    end
    phase_table();
    phase_single_queue();
    restart();
    phase_shallow();
    restart();
    phase_fairness(1'b0);
    restart();
    phase_fairness(1'b1);
    restart();
    phase_idle_class();
    restart();
    phase_strict();
    restart();
    phase_pause();
    restart();
    phase_credits();
    restart();
    phase_credit_return();
    restart();
    phase_credit_write();
    restart();
    phase_corrections();
    restart();
    phase_join();
    restart();
    phase_shaper_rates();
    restart();
    phase_shaper_many();
    restart();
    phase_shaper_middle();
    restart();
    phase_shaper_window();
    restart();
    phase_shaper_weights();
    restart();
    phase_shaper_refill();
    restart();
    phase_shaper_skip();
    restart();
    phase_pause_cap();
    restart();
    phase_cap_hold();
    restart();
    phase_cap_hold_busy();
    restart();
    phase_early_corrections();
    restart();
    phase_ecc();
    restart();
    phase_err_lost();
    restart();
    phase_random(30000, 1'b1);
    default_cfg();
    phase_random(30000, 1'b0);

    $display(
      "race coverage: rejoin %0d, forwarded leave %0d, backlog during operation %0d, backlog with response %0d",
      cover_rejoin, cover_fwd_leave, cover_bl_hit, cover_same_clock);
    if (cover_rejoin == 0 || cover_fwd_leave == 0 || cover_bl_hit == 0 || cover_same_clock == 0) begin
      fail("a backlog race was not exercised");
    end
    if (errors == 0) begin
      $display("TEST PASSED sch");
    end else begin
      $display("TEST FAILED sch: %0d errors, first: %s", errors, first_error);
    end
    $finish;
  end

endmodule
