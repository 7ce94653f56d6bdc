// =============================================================================
// tb_top.sv : top-level testbench and test scenarios
// =============================================================================

module tb_top;

  import ctm_pkg::*;
  import ctm_cfg_pkg::*;
  import ctm_tb_pkg::*;

  localparam int unsigned ClockPs      = 2604;
  localparam int unsigned InitLimit    = 4100;
  localparam int unsigned StuckLimit   = 20000;
  localparam int unsigned FreeSettle   = 4000;
  localparam int unsigned QuietLimit   = 3000;
  localparam int unsigned DrainClocks  = 1000;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic partner_rst_n;
  logic partner_live;
  longint cycle;
  longint release_cycle;
  longint partner_cycle;
  int unsigned early_ready;

  logic [NumPipes-1:0]                    s_tvalid;
  logic [NumPipes-1:0]                    s_tready;
  logic [NumPipes-1:0][LineBits-1:0]      s_tdata;
  logic [NumPipes-1:0][TkeepWidth-1:0]    s_tkeep;
  logic [NumPipes-1:0]                    s_tlast;
  logic [NumPipes-1:0][TuserInWidth-1:0]  s_tuser;
  logic [NumPipes-1:0]                    m_tvalid;
  logic [NumPipes-1:0]                    m_tready;
  logic [NumPipes-1:0][LineBits-1:0]      m_tdata;
  logic [NumPipes-1:0][TkeepWidth-1:0]    m_tkeep;
  logic [NumPipes-1:0]                    m_tlast;
  logic [NumPipes-1:0][PortWidth-1:0]     m_tdest;
  logic [NumPipes-1:0][TuserOutWidth-1:0] m_tuser;
  logic [NumPorts-1:0]                    port_credit;
  logic [NumGroups-1:0]                   pfc_xoff;
  logic [NumGroups-1:0]                   pfc_pause;
  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic [ApbAddrWidth-1:0]                paddr;
  logic [31:0]                            pwdata;
  logic [31:0]                            prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;

  logic [NumChannels-1:0]                    awvalid;
  logic [NumChannels-1:0]                    awready;
  logic [NumChannels-1:0][AxiIdWidth-1:0]    awid;
  logic [NumChannels-1:0][ChanAddrWidth-1:0] awaddr;
  logic [NumChannels-1:0][AxiLenWidth-1:0]   awlen;
  logic [NumChannels-1:0][2:0]               awsize;
  logic [NumChannels-1:0][1:0]               awburst;
  logic [NumChannels-1:0]                    wvalid;
  logic [NumChannels-1:0]                    wready;
  logic [NumChannels-1:0][AxiDataWidth-1:0]  wdata;
  logic [NumChannels-1:0][AxiStrbWidth-1:0]  wstrb;
  logic [NumChannels-1:0]                    wlast;
  logic [NumChannels-1:0]                    bvalid;
  logic [NumChannels-1:0]                    bready;
  logic [NumChannels-1:0][AxiIdWidth-1:0]    bid;
  logic [NumChannels-1:0][1:0]               bresp;
  logic [NumChannels-1:0]                    arvalid;
  logic [NumChannels-1:0]                    arready;
  logic [NumChannels-1:0][AxiIdWidth-1:0]    arid;
  logic [NumChannels-1:0][ChanAddrWidth-1:0] araddr;
  logic [NumChannels-1:0][AxiLenWidth-1:0]   arlen;
  logic [NumChannels-1:0][2:0]               arsize;
  logic [NumChannels-1:0][1:0]               arburst;
  logic [NumChannels-1:0]                    rvalid;
  logic [NumChannels-1:0]                    rready;
  logic [NumChannels-1:0][AxiIdWidth-1:0]    rid;
  logic [NumChannels-1:0][AxiDataWidth-1:0]  rdata;
  logic [NumChannels-1:0][1:0]               rresp;
  logic [NumChannels-1:0]                    rlast;

  // Partners follow partner_rst_no, and rst_ni as well so that the random
  // state before the first edge is never taken for traffic.
  assign partner_live = rst_n && partner_rst_n === 1'b1;

  initial clk = 1'b0;
  always #(ClockPs / 2) clk = ~clk;

  always @(negedge clk) begin
    cycle++;
    if (model != null) model.tick(cycle);
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
`ifdef TOP_S
  ctm_top_s dut (
`elsif TOP_D
  ctm_top_d dut (
`else
  ctm_tb_loop dut (
`endif
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .partner_rst_no  (partner_rst_n),
    .s_axis_tvalid_i (s_tvalid),
    .s_axis_tready_o (s_tready),
    .s_axis_tdata_i  (s_tdata),
    .s_axis_tkeep_i  (s_tkeep),
    .s_axis_tlast_i  (s_tlast),
    .s_axis_tuser_i  (s_tuser),
    .m_axis_tvalid_o (m_tvalid),
    .m_axis_tready_i (m_tready),
    .m_axis_tdata_o  (m_tdata),
    .m_axis_tkeep_o  (m_tkeep),
    .m_axis_tlast_o  (m_tlast),
    .m_axis_tdest_o  (m_tdest),
    .m_axis_tuser_o  (m_tuser),
    .port_credit_i   (port_credit),
`ifndef TOP_S
    .m_axi_awvalid_o (awvalid),
    .m_axi_awready_i (awready),
    .m_axi_awid_o    (awid),
    .m_axi_awaddr_o  (awaddr),
    .m_axi_awlen_o   (awlen),
    .m_axi_awsize_o  (awsize),
    .m_axi_awburst_o (awburst),
    .m_axi_wvalid_o  (wvalid),
    .m_axi_wready_i  (wready),
    .m_axi_wdata_o   (wdata),
    .m_axi_wstrb_o   (wstrb),
    .m_axi_wlast_o   (wlast),
    .m_axi_bvalid_i  (bvalid),
    .m_axi_bready_o  (bready),
    .m_axi_bid_i     (bid),
    .m_axi_bresp_i   (bresp),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (arready),
    .m_axi_arid_o    (arid),
    .m_axi_araddr_o  (araddr),
    .m_axi_arlen_o   (arlen),
    .m_axi_arsize_o  (arsize),
    .m_axi_arburst_o (arburst),
    .m_axi_rvalid_i  (rvalid),
    .m_axi_rready_o  (rready),
    .m_axi_rid_i     (rid),
    .m_axi_rdata_i   (rdata),
    .m_axi_rresp_i   (rresp),
    .m_axi_rlast_i   (rlast),
`endif
    .pfc_xoff_o      (pfc_xoff),
    .pfc_pause_i     (pfc_pause),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .prdata_o        (prdata),
    .pready_o        (pready),
    .pslverr_o       (pslverr),
    .irq_o           (irq)
  );

`ifndef TOP_LOOP
  ctm_tb_nodes u_nodes (
    .clk_i  (clk),
    .rst_ni (rst_n)
  );
`endif

  // ---------------------------------------------------------------------------
  // Dequeue service statistics (+sch_stats)
  // ---------------------------------------------------------------------------
  // Clocks from an operation's acceptance to its response, and from a
  // response to the next operation of the same queue, per pipe
`ifndef TOP_LOOP
  bit     sch_stats;
  longint stat_ops[NumPipes];
  longint stat_pkts[NumPipes];
  longint stat_empty[NumPipes];
  longint stat_trip[NumPipes];
  longint stat_gap[NumPipes];
  longint stat_gaps[NumPipes];
  longint stat_bl[NumPipes];
  longint stat_idle[NumPipes];
  longint stat_held[NumPipes];
  longint stat_cancel[NumPipes];
  longint stat_cancel_wait[NumPipes];
  longint stat_room_short[NumPipes];
  longint stat_accept_at[NumPipes][$];
  longint stat_rsp_at[int unsigned];

  initial sch_stats = $test$plusargs("sch_stats");

  always @(posedge clk) begin
    bit window;
    if (sch_stats && model != null) begin
      window = cycle >= model.meas_start && cycle < model.meas_stop;
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (window && dut.u_core.bl_valid[pipe]) stat_bl[pipe]++;
        if (window && !dut.u_core.op_valid[pipe]) stat_idle[pipe]++;
        if (window && dut.u_core.op_valid[pipe] && !dut.u_core.op_ready[pipe]) stat_held[pipe]++;
        if (window) begin
          stat_cancel[pipe]      += sch_cancel_now(pipe);
          stat_cancel_wait[pipe] += sch_cancel_wait_now(pipe);
          stat_room_short[pipe]  += sch_room_short_now(pipe);
        end
        if (dut.u_core.op_valid[pipe] && dut.u_core.op_ready[pipe]) begin
          stat_accept_at[pipe].push_back(cycle);
          if (window && stat_rsp_at.exists(dut.u_core.op[pipe].queue)) begin
            stat_gap[pipe] += cycle - stat_rsp_at[dut.u_core.op[pipe].queue];
            stat_gaps[pipe]++;
          end
        end
        if (dut.u_core.rsp_valid[pipe] && stat_accept_at[pipe].size() != 0) begin
          longint accepted;
          accepted = stat_accept_at[pipe].pop_front();
          stat_rsp_at[dut.u_core.rsp[pipe].queue] = cycle;
          if (window) begin
            stat_ops[pipe]++;
            stat_pkts[pipe]  += dut.u_core.rsp[pipe].packets;
            stat_empty[pipe] += dut.u_core.rsp[pipe].empty;
            stat_trip[pipe]  += cycle - accepted;
          end
        end
      end
    end
  end

  // Hold-backs at issue, clocks with selection stopped by them (a held-back
  // service or a response push behind one waiting), and clocks with at least
  // one class short of pause room
  function automatic int sch_cancel_now(int pipe);
    return (pipe == 0) ? int'(dut.u_core.u_sch.g_pipe[0].u_pipe.i2_cancel) :
                         int'(dut.u_core.u_sch.g_pipe[1].u_pipe.i2_cancel);
  endfunction

  function automatic int sch_cancel_wait_now(int pipe);
    if (pipe == 0)
      return int'(!dut.u_core.u_sch.g_pipe[0].u_pipe.cancel_empty ||
                   !dut.u_core.u_sch.g_pipe[0].u_pipe.defer_empty);
    return int'(!dut.u_core.u_sch.g_pipe[1].u_pipe.cancel_empty ||
                 !dut.u_core.u_sch.g_pipe[1].u_pipe.defer_empty);
  endfunction

  function automatic int sch_room_short_now(int pipe);
    return (pipe == 0) ? int'(!(&dut.u_core.u_sch.g_pipe[0].u_pipe.room_ok)) :
                         int'(!(&dut.u_core.u_sch.g_pipe[1].u_pipe.room_ok));
  endfunction

  function automatic void report_sch_stats();
    if (!sch_stats) return;
    for (int pipe = 0; pipe < NumPipes; pipe++)
      $display("pipe %0d: %0d hold-backs, %0d clocks stopped by them, %0d clocks with a class short of pause room",
               pipe, stat_cancel[pipe], stat_cancel_wait[pipe], stat_room_short[pipe]);
    for (int pipe = 0; pipe < NumPipes; pipe++)
      $display("pipe %0d: %0d ops, %0d packets, %0d empty, %0.2f packets per op, %0.2f clocks accept to response, %0.2f clocks response to next op, %0d backlog events, %0d clocks idle, %0d clocks held",
               pipe, stat_ops[pipe], stat_pkts[pipe], stat_empty[pipe],
               real'(stat_pkts[pipe]) / real'((stat_ops[pipe] > 0) ? stat_ops[pipe] : 1),
               real'(stat_trip[pipe]) / real'((stat_ops[pipe] > 0) ? stat_ops[pipe] : 1),
               real'(stat_gap[pipe]) / real'((stat_gaps[pipe] > 0) ? stat_gaps[pipe] : 1), stat_bl[pipe],
               stat_idle[pipe], stat_held[pipe]);
  endfunction
`else
  function automatic void report_sch_stats();
  endfunction
`endif

  // ---------------------------------------------------------------------------
  // Stream partners
  // ---------------------------------------------------------------------------
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    ctm_tb_src #(
      .Pipe (pipe)
    ) u_src (
      .clk_i      (clk),
      .rst_ni     (partner_live),
      .tvalid_o   (s_tvalid[pipe]),
      .tready_i   (s_tready[pipe]),
      .tdata_o    (s_tdata[pipe]),
      .tkeep_o    (s_tkeep[pipe]),
      .tlast_o    (s_tlast[pipe]),
      .tuser_o    (s_tuser[pipe]),
      .pfc_xoff_i (pfc_xoff)
    );

    ctm_tb_sink #(
      .Pipe (pipe)
    ) u_sink (
      .clk_i    (clk),
      .rst_ni   (partner_live),
      .tvalid_i (m_tvalid[pipe]),
      .tready_o (m_tready[pipe]),
      .tdata_i  (m_tdata[pipe]),
      .tkeep_i  (m_tkeep[pipe]),
      .tlast_i  (m_tlast[pipe]),
      .tdest_i  (m_tdest[pipe]),
      .tuser_i  (m_tuser[pipe]),
      .credit_o (sink_credit[2*pipe+:2])
    );
  end

  // ---------------------------------------------------------------------------
  // Paced credit returns and egress wire bytes
  // ---------------------------------------------------------------------------
  // A port marked credit_paced gets its credits from a fixed rate here
  // instead of from its sink, as a MAC draining at that rate would return them.
  logic [NumPorts-1:0] sink_credit;
  logic [NumPorts-1:0] paced_credit;
  logic [NumPorts-1:0] mac_credit;
  real                 pace_rate[NumPorts];
  real                 pace_level[NumPorts];
  longint              credits_seen[NumPorts];
  longint              egress_wire[NumPorts];
  longint              egress_pkts[NumPorts];
  longint              egress_last[NumPorts];
  longint              ingress_last;

  assign port_credit = sink_credit | paced_credit | mac_credit;

  // MAC buffers, idle unless a scenario sets a drain rate
  for (genvar port = 0; port < NumPorts; port++) begin : g_mac
    ctm_tb_mac #(
      .Port (port)
    ) u_mac (
      .clk_i    (clk),
      .rst_ni   (partner_live),
      .beat_i   (m_tvalid[port/2] === 1'b1 && m_tready[port/2] === 1'b1 &&
                 m_tdest[port/2] == PortWidth'(port)),
      .tkeep_i  (m_tkeep[port/2]),
      .tlast_i  (m_tlast[port/2]),
      .credit_o (mac_credit[port])
    );
  end

  initial begin
    paced_credit = '0;
    for (int p = 0; p < NumPorts; p++) begin
      pace_rate[p]    = 0.0;
      pace_level[p]   = 0.0;
      credits_seen[p] = 0;
      egress_wire[p]  = 0;
      egress_pkts[p]  = 0;
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (port_credit[p] === 1'b1) credits_seen[p]++;
      if (partner_live && pace_rate[p] > 0.0) begin
        pace_level[p] += pace_rate[p];
        if (pace_level[p] >= 1.0) begin
          pace_level[p] -= 1.0;
          paced_credit[p] <= 1'b1;
        end else begin
          paced_credit[p] <= 1'b0;
        end
      end else begin
        paced_credit[p] <= 1'b0;
      end
    end
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (s_tvalid[pipe] === 1'b1 && s_tready[pipe] === 1'b1 && s_tlast[pipe] === 1'b1)
        ingress_last = cycle;
      if (partner_live && m_tvalid[pipe] === 1'b1 && m_tready[pipe] === 1'b1) begin
        egress_wire[m_tdest[pipe]] += $countones(m_tkeep[pipe]);
        if (m_tlast[pipe]) begin
          egress_wire[m_tdest[pipe]] += WireOverhead;
          egress_pkts[m_tdest[pipe]]++;
          egress_last[m_tdest[pipe]] = cycle;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory channels
  // ---------------------------------------------------------------------------
`ifdef TOP_S
  // Build S keeps its channels inside, so they are only watched
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    ctm_tb_axi_check #(
      .Chan (chan)
    ) u_check (
      .clk_i     (clk),
      .rst_ni    (partner_live),
      .awvalid_i (dut.aw_valid[chan]),
      .awready_i (dut.aw_ready[chan]),
      .awid_i    (dut.aw[chan].id),
      .awaddr_i  (dut.aw[chan].addr),
      .awlen_i   (dut.aw[chan].len),
      .awsize_i  (AxiSize32),
      .awburst_i (AxiBurstIncr),
      .wvalid_i  (dut.w_valid[chan]),
      .wready_i  (dut.w_ready[chan]),
      .wdata_i   (dut.w[chan].data),
      .wstrb_i   (dut.w[chan].strb),
      .wlast_i   (dut.w[chan].last),
      .bvalid_i  (dut.b_valid[chan]),
      .bready_i  (dut.b_ready[chan]),
      .bid_i     (dut.b[chan].id),
      .bresp_i   (dut.b[chan].resp),
      .arvalid_i (dut.ar_valid[chan]),
      .arready_i (dut.ar_ready[chan]),
      .arid_i    (dut.ar[chan].id),
      .araddr_i  (dut.ar[chan].addr),
      .arlen_i   (dut.ar[chan].len),
      .arsize_i  (AxiSize32),
      .arburst_i (AxiBurstIncr),
      .rvalid_i  (dut.r_valid[chan]),
      .rready_i  (dut.r_ready[chan]),
      .rid_i     (dut.r[chan].id),
      .rresp_i   (dut.r[chan].resp),
      .rlast_i   (dut.r[chan].last)
    );
  end
`else
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    ctm_tb_axi_mem #(
      .Chan (chan)
    ) u_mem (
      .clk_i     (clk),
      .rst_ni    (partner_live),
      .awvalid_i (awvalid[chan]),
      .awready_o (awready[chan]),
      .awid_i    (awid[chan]),
      .awaddr_i  (awaddr[chan]),
      .awlen_i   (awlen[chan]),
      .wvalid_i  (wvalid[chan]),
      .wready_o  (wready[chan]),
      .wdata_i   (wdata[chan]),
      .wlast_i   (wlast[chan]),
      .bvalid_o  (bvalid[chan]),
      .bready_i  (bready[chan]),
      .bid_o     (bid[chan]),
      .bresp_o   (bresp[chan]),
      .arvalid_i (arvalid[chan]),
      .arready_o (arready[chan]),
      .arid_i    (arid[chan]),
      .araddr_i  (araddr[chan]),
      .arlen_i   (arlen[chan]),
      .rvalid_o  (rvalid[chan]),
      .rready_i  (rready[chan]),
      .rid_o     (rid[chan]),
      .rdata_o   (rdata[chan]),
      .rresp_o   (rresp[chan]),
      .rlast_o   (rlast[chan])
    );

    ctm_tb_axi_check #(
      .Chan (chan)
    ) u_check (
      .clk_i     (clk),
      .rst_ni    (partner_live),
      .awvalid_i (awvalid[chan]),
      .awready_i (awready[chan]),
      .awid_i    (awid[chan]),
      .awaddr_i  (awaddr[chan]),
      .awlen_i   (awlen[chan]),
      .awsize_i  (awsize[chan]),
      .awburst_i (awburst[chan]),
      .wvalid_i  (wvalid[chan]),
      .wready_i  (wready[chan]),
      .wdata_i   (wdata[chan]),
      .wstrb_i   (wstrb[chan]),
      .wlast_i   (wlast[chan]),
      .bvalid_i  (bvalid[chan]),
      .bready_i  (bready[chan]),
      .bid_i     (bid[chan]),
      .bresp_i   (bresp[chan]),
      .arvalid_i (arvalid[chan]),
      .arready_i (arready[chan]),
      .arid_i    (arid[chan]),
      .araddr_i  (araddr[chan]),
      .arlen_i   (arlen[chan]),
      .arsize_i  (arsize[chan]),
      .arburst_i (arburst[chan]),
      .rvalid_i  (rvalid[chan]),
      .rready_i  (rready[chan]),
      .rid_i     (rid[chan]),
      .rresp_i   (rresp[chan]),
      .rlast_i   (rlast[chan])
    );
  end
`endif

  // ---------------------------------------------------------------------------
  // Port rules checked every clock
  // ---------------------------------------------------------------------------
  // Outputs are judged from the second edge, because the simulation starts
  // with rst_ni already low and random state.
  always @(posedge clk) begin
    if (model != null && cycle > 1) begin
      if (rst_n && (s_tvalid & ~s_tready) != '0) model.ll.held_at = cycle;
      if (rst_n) model.observe_xoff(pfc_xoff);
      if (!rst_n) begin
        if (s_tready !== '0 || m_tvalid !== '0 || pready !== 1'b0 || irq !== 1'b0 ||
            partner_rst_n !== 1'b0 || pfc_xoff !== '0)
          model.fail("an output is active while rst_ni is low");
`ifndef TOP_S
        if (awvalid !== '0 || wvalid !== '0 || arvalid !== '0)
          model.fail("an AXI valid is high while rst_ni is low");
`endif
      end
      // tready may rise only in the clock that partner_rst_no rises
      if (!partner_rst_n && s_tready !== '0) early_ready++;
      else early_ready = 0;
      if (early_ready > 0)
        model.fail("s_axis_tready_o is high before initialization has completed");
`ifndef TOP_S
      if (!partner_rst_n && (awvalid !== '0 || arvalid !== '0))
        model.fail("an AXI request is issued before initialization has completed");
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------
  // Requests change at the falling edge and pready is looked at one
  // picosecond later, so neither side of the rising edge races the other.
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    if (write && !err) model.apb_written(addr, data);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic        err;
    apb_access(1'b1, addr, data, unused, err);
    if (err) model.fail($sformatf("APB write to 0x%03h returned pslverr", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb_access(1'b0, addr, '0, data, err);
    if (err) model.fail($sformatf("APB read of 0x%03h returned pslverr", addr));
  endtask

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------
  string  test_name;
  bit     long_run;
  longint watchdog;
  bit     perf_check;
  longint stats_start;
  longint stats_stop;

  always @(negedge clk) begin
    if (watchdog > 0 && cycle > watchdog) begin
      $display("sent %0d, received %0d, waiting to send %0d %0d %0d %0d", model.sent,
               model.received, model.txq[0].size(), model.txq[1].size(), model.txq[2].size(),
               model.txq[3].size());
      $display("TEST FAILED %s: watchdog at cycle %0d, %0d packets still expected", test_name,
               cycle, model.outstanding(0));
      $finish;
    end
  end

  function automatic int unsigned make_queue(int unsigned port, int unsigned cls,
                                             int unsigned index);
    return (port << (ClassWidth + QueueIndexWidth)) | (cls << QueueIndexWidth) |
           (index % (1 << QueueIndexWidth));
  endfunction

  task automatic wait_clocks(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Edges are counted from the first one that samples rst_ni high. The limit
  // is 4,100 clocks, and ingress must stay closed until partner_rst_no rises.
  always @(posedge clk) begin
    if (!rst_n) begin
      release_cycle <= 0;
      partner_cycle <= 0;
    end else begin
      if (release_cycle == 0) model.ll.lfsr_reset(cycle);
      else model.ll.lfsr_step();
      if (release_cycle == 0) release_cycle <= cycle;
      if (partner_rst_n === 1'b1 && partner_cycle == 0) partner_cycle <= cycle;
    end
  end

  task automatic wait_init();
    logic [31:0] data;
    while (partner_cycle == 0) begin
      @(posedge clk);
      if (release_cycle != 0 && cycle - release_cycle > InitLimit + 16) begin
        model.fail($sformatf("partner_rst_no did not rise within %0d clocks of reset", InitLimit));
        return;
      end
    end
    $display("[%0d] partner_rst_no rose %0d clocks after reset", cycle,
             partner_cycle - release_cycle);
    if (partner_cycle - release_cycle > InitLimit)
      model.fail($sformatf("partner_rst_no rose %0d clocks after reset, limit %0d",
                           partner_cycle - release_cycle, InitLimit));
    apb_read(RegStatus, data);
    if (data[0] !== 1'b1) model.fail($sformatf("Status is 0x%08h after initialization", data));
  endtask

  // Waits for the sources to finish and the block to empty. Undecided
  // packets are waited for until the egress pipes have been quiet for a
  // while, and admitted ones until nothing has left for much longer.
  task automatic drain();
    longint      quiet_since;
    int unsigned seen;
    bit          idle;
    seen        = model.received;
    quiet_since = cycle;
    forever begin
      @(posedge clk);
      if (model.received != seen) begin
        seen        = model.received;
        quiet_since = cycle;
      end
      idle = model.generators_done() && g_pipe[0].u_src.current == null &&
             g_pipe[1].u_src.current == null;
      if (idle && model.outstanding(0) == 0) break;
      if (idle && model.outstanding(1) == 0 && cycle - quiet_since >= QuietLimit) break;
      if (idle && cycle - quiet_since >= StuckLimit) break;
    end
    wait_clocks(200);
    model.finish_queues();
  endtask

  // Free count, error log and interrupt status against the model
  task automatic end_checks();
    logic [31:0] data;
    logic [31:0] free_nodes;
    int unsigned count;
    int unsigned expected[$];
    int          found;
    longint      start;

    start = cycle;
    forever begin
      apb_read(RegFreeNodes, free_nodes);
      if (free_nodes == TotalNodes || cycle - start > FreeSettle) break;
      wait_clocks(50);
    end
    if (free_nodes != TotalNodes)
      model.fail($sformatf("FreeNodes reads %0d after drain, %0d nodes exist", free_nodes,
                           TotalNodes));

    apb_read(RegErrCount, data);
    count    = data[7:0];
    $display("[%0d] free nodes %0d, error log holds %0d", cycle, free_nodes, count);
    expected = model.expected_errors;
    if (count != ((expected.size() > ErrLogDepth) ? ErrLogDepth : expected.size()))
      model.fail($sformatf("ErrCount reads %0d, %0d errors expected", count, expected.size()));
    for (int i = 0; i < count; i++) begin
      apb_read(RegErrLog0, data);
      found = -1;
      foreach (expected[e]) if (found < 0 && expected[e] == data[31:28]) found = e;
      if (found < 0) model.fail($sformatf("unexpected error log entry 0x%08h", data));
      else expected.delete(found);
      apb_write(RegErrPop, 32'd1);
    end
    apb_read(RegIrqStatus, data);
    foreach (model.expected_errors[i])
      if (!data[model.expected_errors[i]])
        model.fail($sformatf("IrqStatus 0x%08h lacks code %0d", data, model.expected_errors[i]));
  endtask

  function automatic void finish_test();
`ifndef TOP_LOOP
    u_nodes.finish_check();
`endif
    report_sch_stats();
    $display("sent %0d, accepted %0d, undecided %0d, dropped %0d, received %0d, error EOPs %0d, errored ingress %0d, lost by reset %0d",
             model.sent, model.accepted, model.maybe, model.dropped, model.received,
             model.err_eops, model.bad_sent, model.lost_by_reset);
    $display("stranded buffers at most %0d, at cycle %0d with %0d non-empty queues",
             model.stranded_worst, model.stranded_worst_at, model.stranded_worst_queues);
    if (model.fail_count == 0)
      $display("TEST PASSED %s", test_name);
    else
      $display("TEST FAILED %s: %s (%0d errors)", test_name, model.first_fail, model.fail_count);
    $finish;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic run_smoke();
    int unsigned sizes[$] = '{1, 8, 64, 65, 127, 128, 129, 240, 255, 256, 257, 1500, 2032,
                              4096, 9216};
    foreach (sizes[s]) begin
      for (int p = 0; p < NumPorts; p++)
        model.send(sizes[s], make_queue((p + s) % NumPorts, s % NumClasses, p), p);
    end
    drain();
  endtask

  // Use case 1: each ingress port at 100 Gb/s to the opposite pipe, spread
  // over +uc1_queues queues (eight by default, one per class)
  task automatic run_line_rate(int unsigned sizes[$]);
    longint      start;
    longint      clocks;
    int unsigned queues;
    real         threshold;
    real         rate;
    real         rate_floor;
    int          drain_ceiling;
    longint      drain_clocks;
    string       map;
    int unsigned dest[NumPorts];
    int unsigned pick;
    int unsigned held;
    if (!$value$plusargs("uc1_queues=%d", queues)) queues = 8;
    if (!$value$plusargs("rate_floor=%f", rate_floor)) rate_floor = 0.0;
    if (!$value$plusargs("drain_ceiling=%d", drain_ceiling)) drain_ceiling = -1;
    clocks = long_run ? 100000 : 10000;

    // Ingress to egress ports, each port to the other pipe or a random permutation
    if (!$value$plusargs("uc1_map=%s", map)) map = "xor2";
    for (int p = 0; p < NumPorts; p++) dest[p] = p ^ 2;
    if (map == "perm") begin
      for (int p = 0; p < NumPorts; p++) dest[p] = p;
      for (int p = NumPorts - 1; p > 0; p--) begin
        pick       = $urandom % (p + 1);
        held       = dest[p];
        dest[p]    = dest[pick];
        dest[pick] = held;
      end
    end else if (map != "xor2") begin
      model.fail($sformatf("unknown port map %s", map));
    end
    start  = cycle;
    model.meas_start = start + 2000;
    model.meas_stop  = start + clocks;
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 1.0;
      model.gen[p].sizes      = sizes;
      model.gen[p].stop_cycle = start + clocks;
      model.gen[p].next_due   = real'(start);
      for (int i = 0; i < queues; i++)
        model.gen[p].queues.push_back(make_queue(dest[p], i % NumClasses, 17 * i + p));
      $display("ingress port %0d feeds egress port %0d", p, dest[p]);
    end
    drain();
    model.report_rates(clocks - 2000);
    $display("Gb/s = bytes x 8 / (clocks x 2.604 ns); wire adds 20 bytes per packet");

    // The window counts the packets that leave inside it, so a port falls
    // short of its offered 100 Gb/s only by what it still holds when the
    // window ends. The drain check bounds that at DrainClocks of line rate,
    // which sets the rate threshold. A port that passes both keeps up.
    threshold = 100.0 * (1.0 - real'(DrainClocks) / real'(clocks - 2000));

    // Target checks and the figures stated for a memory variant
    for (int p = 0; p < NumPorts; p++) begin
      rate         = model.wire_rate(p, clocks - 2000);
      drain_clocks = egress_last[p] - (start + clocks);
      $display("port %0d: last packet left %0d clocks after the sources stopped, %0d after the last ingress packet",
               p, drain_clocks, egress_last[p] - ingress_last);
      if (perf_check && rate < threshold)
        model.fail($sformatf("port %0d carried %5.2f Gb/s on the wire, target 100, threshold %5.2f",
                             p, rate, threshold));
      if (perf_check && drain_clocks > DrainClocks)
        model.fail($sformatf("port %0d still sent %0d clocks after the sources stopped, drain limit %0d",
                             p, drain_clocks, DrainClocks));
      if (rate < rate_floor)
        model.fail($sformatf("port %0d carried %5.2f Gb/s on the wire, stated lowest %5.2f",
                             p, rate, rate_floor));
      if (drain_ceiling >= 0 && drain_clocks > drain_ceiling)
        model.fail($sformatf("port %0d still sent %0d clocks after the sources stopped, stated at most %0d",
                             p, drain_clocks, drain_ceiling));
    end
  endtask

  // Audits under traffic: one started by AuditCtrl and periodic ones after it.
  // Nothing is leaked, so every sweep returns no node, and the scoreboard and
  // the final free count catch a linked node that a sweep gave back.
  task automatic run_audit();
    longint      start;
    logic [31:0] data;
    int unsigned audits;
    start = cycle;
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.5;
      model.gen[p].sizes      = '{64, 257, 1500, 9216};
      model.gen[p].stop_cycle = start + 40000;
      model.gen[p].next_due   = real'(start);
      for (int i = 0; i < 8; i++) model.gen[p].queues.push_back(make_queue(p ^ 2, i, 17 * i + p));
    end
    wait_clocks(1500);
    apb_write(RegAuditCtrl, 32'h1);
    apb_write(RegAuditPeriod, 32'd1000);
    apb_write(RegAuditCtrl, 32'h2);

    // A walk of every queue takes about four clocks per queue and pipe
    do begin
      wait_clocks(500);
      apb_read(RegAuditStatus, data);
    end while ((data[31:16] < 2) && (cycle - start < 400000));
    apb_write(RegAuditCtrl, 32'h0);
    drain();
    start = cycle;
    do begin
      wait_clocks(100);
      apb_read(RegAuditStatus, data);
    end while (data[0] && (cycle - start < 200000));
    audits = data[31:16];
    apb_read(RegAuditRet, data);
    $display("[%0d] audits completed %0d, last sweep returned %0d nodes", cycle, audits, data);
    if (audits < 2) model.fail($sformatf("only %0d audits completed", audits));
    if (data != 0) model.fail($sformatf("an audit sweep returned %0d nodes with none leaked", data));
  endtask

  // Port flush of an idle port between two batches: every queue of the port is
  // quarantined, flushed and released, and the port then carries traffic again
  task automatic run_port_flush();
    int unsigned sizes[$] = '{64, 257, 1500, 9216};
    logic [31:0] data;
    longint      start;
    foreach (sizes[s]) begin
      for (int p = 0; p < NumPorts; p++)
        model.send(sizes[s], make_queue(p, s, 5 + p), p);
    end
    drain();
    apb_write(RegPortFlush, 32'h2);
    start = cycle;
    do begin
      wait_clocks(200);
      apb_read(RegPortFlush, data);
    end while ((data != 0) && (cycle - start < 400000));
    $display("[%0d] port flush took %0d clocks", cycle, cycle - start);
    if (data != 0) model.fail("port flush did not complete");
    foreach (sizes[s]) begin
      for (int p = 0; p < NumPorts; p++)
        model.send(sizes[s], make_queue(p, s, 5 + p), p);
    end
    drain();
  endtask

  // 64-byte frames at line rate, each to one of 4,096 queues per port, so
  // nearly every packet takes a node and frees it. The rate is always checked.
  // With +one_class=N every port's frames go to all queues of class N only.
  task automatic run_spread_64();
    longint      start;
    longint      clocks;
    logic [31:0] data;
    int          one_class;
    if (!$value$plusargs("one_class=%d", one_class)) one_class = -1;
    clocks = long_run ? 100000 : 10000;
    start  = cycle;
    model.meas_start = start + 2000;
    model.meas_stop  = start + clocks;
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 1.0;
      model.gen[p].sizes      = '{64};
      model.gen[p].stop_cycle = start + clocks;
      model.gen[p].next_due   = real'(start);
      for (int cls = 0; cls < NumClasses; cls++)
        if (one_class < 0 || cls == one_class)
          for (int i = 0; i < (1 << QueueIndexWidth); i++)
            model.gen[p].queues.push_back(make_queue(p ^ 2, cls, i));
    end
    drain();
    model.report_rates(clocks - 2000);
    $display("Gb/s = bytes x 8 / (clocks x 2.604 ns); wire adds 20 bytes per packet");
    for (int p = 0; p < NumPorts; p++)
      if (model.wire_rate(p, clocks - 2000) < 99.0)
        model.fail($sformatf("port %0d carried %5.2f Gb/s on the wire, target 100", p,
                             model.wire_rate(p, clocks - 2000)));
    // No free stack was lost or rebuilt
    apb_read(RegStackLost, data);
    if (data != '0) model.fail($sformatf("StackLost reads 0x%08h", data));
    apb_read(RegRebuilds, data);
    if (data != '0) model.fail($sformatf("Rebuilds reads 0x%08h", data));
  endtask

  // Periodic audits, back to back, under traffic to 256 queues per port.
  // Every packet must pass unchanged, the last audit may return no node, and
  // the free count ends at every node.
  task automatic run_audit_traffic();
    longint      clocks;
    logic [31:0] data;
    int unsigned audits;
    clocks = long_run ? 100000 : 10000;
    apb_write(RegAuditPeriod, 32'd0);
    apb_write(RegAuditCtrl, 32'h3);
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.9;
      model.gen[p].sizes      = '{64, 65, 257, 1500};
      model.gen[p].stop_cycle = cycle + clocks;
      model.gen[p].next_due   = real'(cycle);
      for (int i = 0; i < 256; i++)
        model.gen[p].queues.push_back(make_queue(p ^ 1, i % NumClasses, 3 * i + p));
    end
    drain();

    // Stop the periodic start and let the last audit end
    apb_write(RegAuditCtrl, 32'h0);
    do begin
      wait_clocks(64);
      apb_read(RegAuditStatus, data);
    end while (data[0]);
    audits = data[31:16];
    apb_read(RegAuditRet, data);
    $display("audits completed %0d, last returned %0d nodes", audits, data[19:0]);
    if (audits < 1) model.fail("no audit completed");
    if (data[19:0] != 0) model.fail($sformatf("the last audit returned %0d nodes", data[19:0]));
    apb_read(RegStackLost, data);
    if (data != '0) model.fail($sformatf("StackLost reads 0x%08h", data));
  endtask

  // Two flipped bits in the top entry of channel 5's on-chip free stack lose
  // that channel's lists at its next pop, and an audit rebuilds them. The
  // stack is filled first by a paused burst of one-node packets.
  // The on-chip free stacks are those of either build. Build D also keeps an
  // overflow stack in link memory, which the flipped entry never reaches.
  task automatic run_stack_rebuild();
    logic [31:0] data;
    int          top;
    longint      start;
    pfc_pause = '1;
    model.set_pause('1);
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.5;
      model.gen[p].sizes      = '{257};
      model.gen[p].stop_cycle = cycle + 4000;
      model.gen[p].next_due   = real'(cycle);
      for (int i = 0; i < 512; i++)
        model.gen[p].queues.push_back(make_queue(p ^ 2, i % NumClasses, i));
    end
    wait_clocks(4500);
    pfc_pause = '0;
    model.set_pause('0);
    drain();

    top = int'(dut.u_core.u_bufm.g_chan[5].u_chan.g_local.u_local.count_q) - 1;
    $display("channel 5 holds %0d nodes in its on-chip stack", top + 1);
    if (top < 1) begin
      model.fail("channel 5's on-chip stack is empty after the burst");
      return;
    end
    dut.u_core.u_bufm.g_chan[5].u_chan.g_local.u_local.u_ram.mem_q[top][0] ^= 1'b1;
    dut.u_core.u_bufm.g_chan[5].u_chan.g_local.u_local.u_ram.mem_q[top][4] ^= 1'b1;
    model.expected_errors.push_back(ErrStackLost);

    // Traffic until channel 5 pops the entry
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.8;
      model.gen[p].sizes      = '{64};
      model.gen[p].stop_cycle = cycle + 6000;
      model.gen[p].next_due   = real'(cycle);
    end
    start = cycle;
    do begin
      wait_clocks(50);
      apb_read(RegStackLost, data);
    end while (data == '0 && cycle - start < 20000);
    if (data != 32'h0000_0020) model.fail($sformatf("StackLost reads 0x%08h", data));

    // An audit under the remaining traffic rebuilds the channel
    apb_write(RegAuditCtrl, 32'h1);
    start = cycle;
    do begin
      wait_clocks(64);
      apb_read(RegAuditStatus, data);
    end while ((data[0] || data[31:16] == 0) && cycle - start < 200000);
    apb_read(RegStackLost, data);
    if (data != '0) model.fail($sformatf("StackLost reads 0x%08h after the audit", data));
    apb_read(RegRebuilds, data);
    if (data != 32'd1) model.fail($sformatf("Rebuilds reads %0d after the audit", data));
    apb_read(RegAuditRet, data);
    $display("audit returned %0d nodes", data[19:0]);
    drain();
  endtask

  task automatic run_backpressure();
    model.sink_stall_pct = 30;
    model.mem_stall_pct  = 10;
    model.credit_enable  = 1;
    for (int p = 0; p < NumPorts; p++) apb_write(RegPortCredit + 4 * p, 48);
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.35;
      model.gen[p].sizes      = '{64, 65, 200, 257, 600, 1500, 2032, 9216};
      model.gen[p].stop_cycle = cycle + (long_run ? 60000 : 8000);
      model.gen[p].next_due   = real'(cycle);
      for (int i = 0; i < 6; i++) model.gen[p].queues.push_back(make_queue(p, i, 3 * i));
      model.gen[p].queues.push_back(make_queue(p ^ 1, 7, 5));
    end
    drain();
  endtask

  // Errored packets between good ones on the same queues
  task automatic run_err_eop();
    logic [31:0] data;
    err_kind_e kinds[5] = '{ErrKindFlag, ErrKindKeepHole, ErrKindKeepTail, ErrKindEmpty,
                            ErrKindLong};
    int unsigned q;
    apb_write(RegIrqEnable, 32'h1 << ErrPktFormat);
    for (int p = 0; p < NumPorts; p++) begin
      q = make_queue(p ^ 1, p, 9);
      for (int k = 0; k < 5; k++) begin
        model.send(64, q, p);
        model.send(100, q, p);
        model.send(kinds[k] == ErrKindLong ? MaxPacketBytes + 1 + k :
                   kinds[k] == ErrKindEmpty ? 0 : 300 + 60 * k, q, p, kinds[k]);
        model.send(65, q, p);
        model.send(1500, q, p);
      end
    end
    drain();
    wait_clocks(20);
    if (irq !== 1'b1) model.fail("irq_o is low with PktFormat enabled and logged");
    apb_read(RegIrqStatus, data);
    apb_write(RegIrqStatus, data);
    wait_clocks(4);
    if (irq !== 1'b0) model.fail("irq_o stays high after IrqStatus was cleared");

    // One more, so the status bit is set again for the end checks
    model.send(200, make_queue(3, 3, 3), 2, ErrKindFlag);
    model.send(200, make_queue(3, 3, 3), 2);
    drain();
  endtask

  // Reset under traffic, then an access in the first clock after it
  task automatic run_reset();
    logic [31:0] data;
    logic        err;
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.6;
      model.gen[p].sizes      = '{64, 257, 1500, 9216};
      model.gen[p].stop_cycle = cycle + 9000;
      model.gen[p].next_due   = real'(cycle);
      for (int i = 0; i < 4; i++) model.gen[p].queues.push_back(make_queue(p ^ 3, i, i));
    end
    wait_clocks(3000);
    @(negedge clk);
    #(ClockPs / 5);
    rst_n = 1'b0;
    model.on_reset();
    $display("[%0d] reset asserted with %0d packets received so far", cycle, model.received);
    wait_clocks(16);

    // Setup phase on the first edge with rst_ni high
    @(negedge clk);
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = RegId;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1)
      model.fail("Id access in the first clock after reset is not completed at once");
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    data = prdata;
    err  = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    if (data !== BlockId || err)
      model.fail($sformatf("Id reads 0x%08h (pslverr %0b) in the first clock after reset", data,
                           err));
    apb_read(RegStatus, data);
    if (data[0] !== 1'b0 && !partner_rst_n)
      model.fail("Status reports initialization done while partner_rst_no is low");
    wait_init();
    drain();
  endtask

  // Packets that end exactly on a node boundary
  task automatic run_node_boundary();
    int unsigned q0;
    int unsigned q1;
    longint      due;
    q0  = make_queue(1, 2, 100);
    q1  = make_queue(2, 5, 200);
    due = cycle;
    for (int i = 0; i < 6; i++) model.send(8 * 256 - 16, q0, 0, ErrKindNone, due);
    for (int i = 0; i < 8; i++) model.send(240, q0, 0, ErrKindNone, due);
    model.send(7 * 256 - 16, q0, 0, ErrKindNone, due);
    model.send(240, q0, 0, ErrKindNone, due);

    // The queue drains between packets, then a packet arrives during the drain
    for (int i = 0; i < 6; i++) begin
      due += 3000;
      model.send(8 * 256 - 16, q1, 3, ErrKindNone, due);
      model.send(64, q1, 3, ErrKindNone, due + 40 * i);
    end
    for (int i = 0; i < 16; i++) model.send(i % 2 ? 240 : 8 * 256 - 16, q1, 2, ErrKindNone, due);
    drain();
  endtask

  // Jumbo frames, each into an empty queue: 37 buffers in five nodes
  task automatic run_jumbo();
    tb_pkt jumbo[$];
    tb_pkt pkt;
    int unsigned chans;
    for (int i = 0; i < 8; i++) begin
      pkt = model.make(MaxPacketBytes, make_queue(i % NumPorts, i % NumClasses, 300 + i),
                       (i + 1) % NumPorts);
      model.push(pkt, cycle + 600 * i);
      jumbo.push_back(pkt);
    end
    drain();
    foreach (jumbo[i]) begin
      chans = $countones(jumbo[i].chan_mask);
      $display("jumbo %0d: %0d nodes in %0d channels", jumbo[i].id, jumbo[i].node_keys.size(),
               chans);
      if (jumbo[i].node_keys.size() != 5)
        model.fail($sformatf("jumbo %0d was stored in %0d nodes, 5 expected", jumbo[i].id,
                             jumbo[i].node_keys.size()));
    end
  endtask

  // A read error response gives exactly one packet with error EOP
  task automatic run_slverr();
`ifdef TOP_S
    model.fail("slverr needs the memory ports of build D");
`else
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.3;
      model.gen[p].sizes      = '{64, 257, 1500};
      model.gen[p].stop_cycle = cycle + 6000;
      model.gen[p].next_due   = real'(cycle);
      for (int i = 0; i < 4; i++) model.gen[p].queues.push_back(make_queue(p, i, 40 + i));
    end
    wait_clocks(2500);
    model.slverr_arm = 1;
    drain();
    if (model.slverr_count != 1 || model.err_eops != 1)
      model.fail($sformatf("%0d read errors injected, %0d error EOPs seen, one each expected",
                           model.slverr_count, model.err_eops));
`endif
  endtask

  // An error on every beat of a burst over several 64-byte packets errors each
  // packet the burst carries, and no other
  task automatic run_slverr_burst();
`ifdef TOP_S
    model.fail("slverr_burst needs the memory ports of build D");
`else
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.9;
      model.gen[p].sizes      = '{64};
      model.gen[p].stop_cycle = cycle + 6000;
      model.gen[p].next_due   = real'(cycle);
      model.gen[p].queues.push_back(make_queue(p, 1, 60));
    end
    wait_clocks(2500);
    model.slverr_arm = 2;
    wait_clocks(3000);
    if (model.slverr_arm != 0) model.fail("no read burst over several buffers in 3,000 clocks");
    drain();
    if (model.slverr_count != 1 || model.slverr_packets < 2 ||
        model.err_eops != model.slverr_packets)
      model.fail($sformatf("%0d burst errors injected over %0d packets, %0d error EOPs seen",
                           model.slverr_count, model.slverr_packets, model.err_eops));
    else
      $display("slverr_burst: one burst error over %0d packets, %0d error EOPs",
               model.slverr_packets, model.err_eops);
`endif
  endtask

  // A paused class is not served, and the others keep flowing
  task automatic run_pause();
    logic [NumGroups-1:0] pause;
    pause = '0;
    pause[2*NumClasses+1] = 1'b1;
    pause[1*NumClasses+6] = 1'b1;
    pfc_pause = pause;
    model.set_pause(pause);
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.3;
      model.gen[p].sizes      = '{64, 257, 1500};
      model.gen[p].stop_cycle = cycle + 4000;
      model.gen[p].next_due   = real'(cycle);
      model.gen[p].queues     = '{make_queue(2, 1, p), make_queue(2, 2, p), make_queue(1, 6, p),
                                  make_queue(1, 7, p)};
    end
    wait_clocks(5000);
    pfc_pause = '0;
    model.set_pause('0);
    drain();
  endtask

  // Dynamic threshold on a paused queue. Packets from one port end 72 clocks
  // apart, so the model can call every one of them from the admission rules.
  task automatic run_admission();
    int unsigned q;
    int unsigned g;
    int unsigned count;
    logic [31:0] free_nodes;
    logic [NumGroups-1:0] pause;
    q = make_queue(3, 4, 77);
    g = 3 * NumClasses + 4;
    pause = '0;
    pause[g] = 1'b1;
    pfc_pause = pause;
    model.set_pause(pause);
    apb_write(RegClassCfg + 4 * g, 32'h0000_0108);
    apb_write(RegCommit, 32'd1);
    model.exact = 1;
    count = (TotalBuffers >> 8) / cells_of(MaxPacketBytes) + 12;
    for (int i = 0; i < count; i++) model.send(MaxPacketBytes, q, 0);
    while (!model.generators_done()) @(posedge clk);
    wait_clocks(2000);
    $display("[%0d] %0d admitted, %0d dropped, %0d undecided while paused", cycle,
             model.accepted, model.dropped, model.maybe);
    // One queue filled from slot 0 holds exactly its buffers over eight nodes
    apb_read(RegFreeNodes, free_nodes);
    if (free_nodes != TotalNodes - (model.depth_hi[q] + SlotsPerNode - 1) / SlotsPerNode)
      model.fail($sformatf("FreeNodes reads %0d with %0d buffers queued, %0d expected",
                           free_nodes, model.depth_hi[q],
                           TotalNodes - (model.depth_hi[q] + SlotsPerNode - 1) / SlotsPerNode));
    if (model.dropped < 8 || model.maybe > 1)
      model.fail($sformatf("%0d drops and %0d undecided packets called by the model",
                           model.dropped, model.maybe));
    model.exact = 0;
    pfc_pause = '0;
    model.set_pause('0);
    drain();
  endtask

  // One queue fed a trickle of mixed sizes, so each packet arrives while the
  // one before it is cached at the head
  task automatic run_trickle();
    int unsigned sizes[$] = '{64, 65, 240, 257, 1500, 2032, 100, 9216, 300, 700};
    longint      due;
    due = cycle;
    for (int i = 0; i < 120; i++) begin
      model.send(sizes[$urandom % sizes.size()], make_queue(1, 3, 33), 2, ErrKindNone, due);
      due += 20 + $urandom % 300;
    end
    drain();
  endtask

  // Pipe 0's sink stops while its queues drain, and pipe 1 runs at full rate
  task automatic run_pipe_stall();
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = p < 2 ? 0.3 : 1.0;
      model.gen[p].sizes      = '{64, 65, 257, 1500};
      model.gen[p].stop_cycle = cycle + 8000;
      model.gen[p].next_due   = real'(cycle);
      for (int i = 0; i < 8; i++)
        model.gen[p].queues.push_back(make_queue(p, i, 90 + i));
    end
    wait_clocks(1000);
    model.sink_hold[0] = 1;
    wait_clocks(3000);
    model.sink_hold[0] = 0;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Port isolation on one egress pipe
  // ---------------------------------------------------------------------------
  // Port 0 holds a backlog of 9,216-byte frames while its MAC returns credits
  // at 10 Gb/s and then none, and port 1 carries 64-byte frames at 100 Gb/s
  // with a credit back per 64 wire bytes taken. Pipe 0's tready stays high.
  localparam int unsigned IsoCredits  = 256;
  localparam int unsigned IsoJumbos   = 40;
  localparam int unsigned IsoWarmup   = 2000;
  localparam int unsigned IsoPhase    = 20000;
  localparam int unsigned IsoService  = (MaxPacketBytes + WireOverhead + 63) / 64;
  localparam int unsigned IsoOverdraw = 2 * IsoService;
  localparam real         IsoMinGbps  = 95.0;
  localparam real         IsoSlowGbps = 10.0;

  bit     iso_bound_on = 1'b0;
  longint iso_worst_margin;

  // Port 0 may have taken its initial credits, every credit returned since,
  // and the credits of two services in flight, so at most this many wire bytes
  function automatic longint iso_limit();
    return 64 * (longint'(IsoCredits) + credits_seen[0] + IsoOverdraw);
  endfunction

  always @(posedge clk) begin
    if (iso_bound_on) begin
      if (iso_limit() - egress_wire[0] < iso_worst_margin)
        iso_worst_margin = iso_limit() - egress_wire[0];
      if (egress_wire[0] > iso_limit())
        model.fail($sformatf("port 0 sent %0d wire bytes with %0d credits returned, limit %0d",
                             egress_wire[0], credits_seen[0], iso_limit()));
    end
  end

  function automatic real iso_gbps(longint bytes, longint clocks);
    return real'(bytes) * 8.0 / (real'(clocks) * ClockNs);
  endfunction

  task automatic run_port_isolation();
    int unsigned q0;
    int unsigned q1;
    longint      mark;
    longint      wire0;
    longint      wire1;
    longint      credits0;
    real         rate0;
    real         rate1;
    string       phase_names[2] = '{"slow", "stalled"};
    int unsigned credits1;
    longint      offered1;
    int unsigned credits0_init;
    int unsigned queues1;

    // Knobs for locating a shortfall: port 1's credits, its queue count, and
    // port 0 credit-free with its MAC keeping up
    if (!$value$plusargs("iso_credits1=%d", credits1)) credits1 = IsoCredits;
    if (!$value$plusargs("iso_queues1=%d", queues1)) queues1 = 1;
    if (!$value$plusargs("iso_credits0=%d", credits0_init)) credits0_init = IsoCredits;
    q0 = make_queue(0, 0, 21);
    q1 = make_queue(1, 0, 22);
    model.credit_enable   = 1;
    model.credit_paced[0] = credits0_init != 0;
    apb_write(RegPortCredit + 0, credits0_init);
    apb_write(RegPortCredit + 4, credits1);
    wait_clocks(4);
    for (int p = 0; p < NumPorts; p++) begin
      credits_seen[p] = 0;
      egress_wire[p]  = 0;
      egress_pkts[p]  = 0;
    end
    iso_worst_margin = iso_limit();
    iso_bound_on     = credits0_init == IsoCredits;
    pace_rate[0]     = IsoSlowGbps * ClockNs / 8.0 / 64.0;

    // Port 0's backlog enters first, so port 1's stream has ingress pipe 0 to
    // itself and is offered its full rate in both phases
    for (int i = 0; i < IsoJumbos; i++) model.send(MaxPacketBytes, q0, 0);
    while (model.txq[0].size() != 0 || g_pipe[0].u_src.current != null) @(posedge clk);
    $display("[%0d] port 0 backlog of %0d frames entered", cycle, IsoJumbos);

    // Steady stream for port 1
    model.gen[1].enable     = 1;
    model.gen[1].load       = 1.0;
    model.gen[1].sizes      = '{64};
    model.gen[1].queues     = '{q1};
    for (int i = 1; i < queues1; i++) model.gen[1].queues.push_back(make_queue(1, i % NumClasses, 22 + i));
    model.gen[1].stop_cycle = cycle + IsoWarmup + 2 * IsoPhase;
    model.gen[1].next_due   = real'(cycle);
    wait_clocks(IsoWarmup);
    stats_start = cycle;
    stats_stop  = cycle + 2 * IsoPhase;

    // Slow credits, then none
    for (int phase = 0; phase < 2; phase++) begin
      if (phase == 1) pace_rate[0] = 0.0;
      mark     = cycle;
      wire0    = egress_wire[0];
      wire1    = egress_wire[1];
      credits0 = credits_seen[0];
      offered1 = model.in_bytes[1] + WireOverhead * model.in_pkts[1];
      wait_clocks(IsoPhase);
      rate0    = iso_gbps(egress_wire[0] - wire0, cycle - mark);
      rate1    = iso_gbps(egress_wire[1] - wire1, cycle - mark);
      offered1 = model.in_bytes[1] + WireOverhead * model.in_pkts[1] - offered1;
      $display("[%0d] %s phase, %0d clocks: port 0 %6.2f Gb/s wire with %0d credits returned, port 1 %6.2f Gb/s wire (offered in %6.2f)",
               cycle, phase_names[phase], cycle - mark, rate0, credits_seen[0] - credits0, rate1,
               iso_gbps(offered1, cycle - mark));
      if (rate1 < IsoMinGbps)
        model.fail($sformatf("port 1 carried %5.2f Gb/s on the wire in the %s phase, at least %4.1f required",
                             rate1, phase_names[phase], IsoMinGbps));
    end
    $display("[%0d] port 0: %0d wire bytes, %0d credits returned, smallest margin to the limit %0d bytes",
             cycle, egress_wire[0], credits_seen[0], iso_worst_margin);
    if (!expect_backlog(q0))
      model.fail("port 0's backlog ran out before the stalled phase ended");

    // Port 0's MAC resumes
    pace_rate[0] = 1.0;
    drain();
    iso_bound_on = 0;
    $display("[%0d] drained: port 0 %0d packets, port 1 %0d packets, smallest margin %0d bytes",
             cycle, egress_pkts[0], egress_pkts[1], iso_worst_margin);
    if (egress_pkts[0] != IsoJumbos)
      model.fail($sformatf("port 0 sent %0d packets, %0d offered", egress_pkts[0], IsoJumbos));
  endtask

  function automatic bit expect_backlog(int unsigned queue);
    return model.expect_q.exists(queue) && model.expect_q[queue].items.size() != 0;
  endfunction

  // Fifteen channels stalled for a while under traffic
  task automatic run_stall();
`ifndef TOP_S
    for (int p = 0; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 0.25;
      model.gen[p].sizes      = '{64, 257, 1500, 9216};
      model.gen[p].stop_cycle = cycle + 8000;
      model.gen[p].next_due   = real'(cycle);
      for (int i = 0; i < 4; i++) model.gen[p].queues.push_back(make_queue(p ^ 2, i, 60 + i));
    end
    wait_clocks(1500);
    model.stalled_chans = NumChannels - 1;
    wait_clocks(3000);
    model.stalled_chans = 0;
    drain();
`else
    model.fail("stall needs the memory ports of build D");
`endif
  endtask

  // ---------------------------------------------------------------------------
  // Node exhaustion
  // ---------------------------------------------------------------------------
  // Every class of ports 0 and 1 and classes 0 to 6 of ports 2 and 3 are
  // paused, and ingress ports 0 and 1 send one 64-byte frame to each of 8,192
  // lossy queues, twice over. Class 7 is lossless, and ports 2 and 3 carry
  // 64-byte frames at 100 Gb/s on it. Lossy admission stops once free nodes
  // minus reserved nodes falls below nodes(P) + NodeReserve, while lossless
  // admission goes on down to nodes(P).
  localparam int unsigned ExhClass      = NumClasses - 1;
  localparam int unsigned ExhLineQueues = 4;
  localparam int unsigned ExhFloodPkt   = 64;
  localparam int unsigned ExhTopUpGap   = 64;
  localparam int unsigned ExhReadyRun   = 32;
  localparam int unsigned ExhFreeGap    = 400;
  localparam real         ExhMinGbps    = 95.0;

  bit          ready_watch = 1'b0;
  longint      ready_low[NumPipes];
  longint      ready_worst[NumPipes];
  longint      ready_worst_at[NumPipes];
  longint      ingress_eops[NumPipes];
  longint      exh_line_out;
  longint      exh_flood_out;
  int unsigned exh_flood_queues[int unsigned];

  always @(posedge clk) begin
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (ready_watch && s_tready[pipe] !== 1'b1) ready_low[pipe]++;
      else ready_low[pipe] = 0;
      if (ready_low[pipe] > ready_worst[pipe]) begin
        ready_worst[pipe]    = ready_low[pipe];
        ready_worst_at[pipe] = cycle;
      end
      if (s_tvalid[pipe] === 1'b1 && s_tready[pipe] === 1'b1 && s_tlast[pipe] === 1'b1)
        ingress_eops[pipe]++;
    end
  end

  // Egress packets of the line-rate class and of the paused ones
  always @(posedge clk) begin
    logic [QueueWidth-1:0] queue;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (partner_live && m_tvalid[pipe] === 1'b1 && m_tready[pipe] === 1'b1 &&
          m_tlast[pipe] === 1'b1) begin
        queue = m_tuser[pipe][QueueWidth-1:0];
        if ((queue >> QueueIndexWidth) % NumClasses == ExhClass) begin
          exh_line_out++;
        end else begin
          exh_flood_out++;
          exh_flood_queues[queue] = 1;
        end
      end
    end
  end

  function automatic int unsigned exh_pkt_gap();
    return int'(real'(ExhFloodPkt + WireOverhead) / PortBytesPerClock);
  endfunction

  // One pass over the flood queues, half from each of ingress ports 0 and 1
  task automatic exh_flood_pass(int unsigned flood[$], int unsigned shift, longint start);
    real due[2];
    int unsigned in_port;
    due = '{real'(start), real'(start)};
    for (int i = 0; i < flood.size(); i++) begin
      in_port = i % 2;
      model.send(ExhFloodPkt, flood[(i + shift) % flood.size()], in_port, ErrKindNone,
                 longint'(due[in_port]));
      due[in_port] += real'(ExhFloodPkt + WireOverhead) / PortBytesPerClock;
    end
  endtask

  task automatic read_free_settled(output logic [31:0] free_nodes);
    logic [31:0] previous;
    apb_read(RegFreeNodes, previous);
    forever begin
      wait_clocks(100);
      apb_read(RegFreeNodes, free_nodes);
      if (free_nodes == previous) break;
      previous = free_nodes;
    end
  endtask

  task automatic run_node_exhaustion();
    logic [NumGroups-1:0] pause;
    logic [31:0] free_nodes;
    int unsigned flood[$];
    int unsigned topup[$];
    int unsigned reserve;
    int unsigned line_sent;
    int unsigned flood_sent;
    int unsigned topup_count;
    int unsigned free_min;
    int unsigned free_max;
    int unsigned drops;
    longint      start;
    longint      pass_clocks;
    longint      seen;
    longint      quiet_since;
    longint      eops_mark[NumPipes];
    longint      window_mark[NumPipes];
    int unsigned flood_limit;
    int unsigned line_pkt;

    if (!$value$plusargs("exh_line_bytes=%d", line_pkt)) line_pkt = ExhFloodPkt;
    reserve = model.node_reserve;
    apb_write(RegLossless, 32'h1 << ExhClass);
    apb_write(RegCommit, 32'd1);
    pause = '0;
    for (int g = 0; g < NumGroups; g++)
      if (g / NumClasses < 2 || g % NumClasses != ExhClass) pause[g] = 1'b1;
    pfc_pause = pause;
    model.set_pause(pause);

    // 7,168 lossy queues of ports 0 and 1, and 1,024 of class 0 on ports 2 and 3
    for (int p = 0; p < NumPorts; p++)
      for (int c = 0; c < (p < 2 ? ExhClass : 1); c++)
        for (int i = 0; i < (1 << QueueIndexWidth); i++) flood.push_back(make_queue(p, c, i));
    for (int i = 0; i < 2 * (1 << QueueIndexWidth); i++)
      topup.push_back(make_queue(2 + i % 2, 1, i / 2));

    // A shorter flood leaves nodes free, for comparison with the same traffic
    if ($value$plusargs("exh_queues=%d", flood_limit) && flood_limit < flood.size())
      while (flood.size() > flood_limit) void'(flood.pop_back());

    // Two flood passes while ports 2 and 3 run at line rate
    start       = cycle + 20;
    pass_clocks = longint'(real'(flood.size() / 2) * real'(ExhFloodPkt + WireOverhead) /
                           PortBytesPerClock) + 1;
    exh_flood_pass(flood, 0, start);
    exh_flood_pass(flood, flood.size() / 2 + 1, start + pass_clocks);
    flood_sent = 2 * flood.size();
    for (int p = 2; p < NumPorts; p++) begin
      model.gen[p].enable     = 1;
      model.gen[p].load       = 1.0;
      model.gen[p].sizes      = '{line_pkt};
      model.gen[p].stop_cycle = start + 2 * pass_clocks;
      model.gen[p].next_due   = real'(start);
      for (int i = 0; i < ExhLineQueues; i++)
        model.gen[p].queues.push_back(make_queue(p, ExhClass, 64 * i + 3));
    end
    model.meas_start = start + pass_clocks;
    model.meas_stop  = start + 2 * pass_clocks;
    ready_watch      = 1;
    free_min         = TotalNodes;
    free_max         = 0;

    // Free nodes sampled through the second pass, when every node is held
    wait_clocks(start - cycle);
    eops_mark = '{ingress_eops[0], ingress_eops[1]};
    wait_clocks(start + pass_clocks - cycle);
    $display("[%0d] first pass: %0d and %0d frames in on pipes 0 and 1 in %0d clocks, %0d offered per pipe",
             cycle, ingress_eops[0] - eops_mark[0], ingress_eops[1] - eops_mark[1], pass_clocks,
             flood.size());
    eops_mark   = '{ingress_eops[0], ingress_eops[1]};
    window_mark = eops_mark;
    while (cycle < start + 2 * pass_clocks) begin
      apb_read(RegFreeNodes, free_nodes);
      if (free_nodes < free_min) free_min = free_nodes;
      if (free_nodes > free_max) free_max = free_nodes;
      $display("[%0d] FreeNodes %0d, frames in since the last read: pipe 0 %0d, pipe 1 %0d", cycle,
               free_nodes, ingress_eops[0] - window_mark[0], ingress_eops[1] - window_mark[1]);
      window_mark = '{ingress_eops[0], ingress_eops[1]};
      wait_clocks(ExhFreeGap);
    end
    $display("[%0d] second pass: %0d and %0d frames in on pipes 0 and 1 in %0d clocks, %0d offered per pipe",
             cycle, ingress_eops[0] - eops_mark[0], ingress_eops[1] - eops_mark[1], pass_clocks,
             flood.size());
    wait_clocks(200);
    ready_watch = 0;
    $display("[%0d] longest tready low: pipe 0 %0d clocks ending at %0d, pipe 1 %0d clocks ending at %0d",
             cycle, ready_worst[0], ready_worst_at[0], ready_worst[1], ready_worst_at[1]);
    for (int pipe = 0; pipe < NumPipes; pipe++)
      if (ready_worst[pipe] > ExhReadyRun)
        model.fail($sformatf("pipe %0d tready stayed low for %0d clocks, at most %0d allowed",
                             pipe, ready_worst[pipe], ExhReadyRun));
    if (model.txq[0].size() != 0 || model.txq[1].size() != 0)
      model.fail($sformatf("ingress ports 0 and 1 still hold %0d and %0d flood frames",
                           model.txq[0].size(), model.txq[1].size()));

    // Line-rate ports over the second pass
    model.report_rates(pass_clocks);
    for (int p = 2; p < NumPorts; p++)
      if (model.wire_rate(p, pass_clocks) < ExhMinGbps)
        model.fail($sformatf("port %0d carried %5.2f Gb/s on the wire with the nodes held, at least %4.1f required",
                             p, model.wire_rate(p, pass_clocks), ExhMinGbps));

    // Under traffic FreeNodes also counts the reservations of admitted frames
    // not yet placed and the nodes the line-rate queues hand back, neither of
    // which the specification bounds, so this range is reported only. The
    // exact figure is checked with the block quiet below.
    $display("[%0d] FreeNodes in the second pass: %0d to %0d, NodeReserve %0d", cycle, free_min,
             free_max, reserve);

    if (flood.size() < TotalNodes) begin
      $display("[%0d] flood of %0d queues leaves nodes free, node checks skipped", cycle,
               flood.size());
      pfc_pause = '0;
      model.set_pause('0);
      drain();
      return;
    end

    // Quiet block, still paused: only the flood holds nodes
    while (!model.generators_done()) @(posedge clk);
    seen        = exh_line_out;
    quiet_since = cycle;
    while (cycle - quiet_since < QuietLimit) begin
      @(posedge clk);
      if (exh_line_out != seen) begin
        seen        = exh_line_out;
        quiet_since = cycle;
      end
    end
    line_sent = model.gen[2].made + model.gen[3].made;
    $display("[%0d] line-rate class: %0d frames sent, %0d left", cycle, line_sent, exh_line_out);
    if (exh_line_out != line_sent)
      model.fail($sformatf("%0d lossless frames sent to ports 2 and 3, %0d left", line_sent,
                           exh_line_out));
    if (exh_flood_out != 0)
      model.fail($sformatf("%0d frames left from paused classes", exh_flood_out));
    read_free_settled(free_nodes);
    $display("[%0d] FreeNodes %0d with only the flood held", cycle, free_nodes);
    if (free_nodes < reserve + 1)
      model.fail($sformatf("FreeNodes reads %0d, lossy admission keeps at least %0d", free_nodes,
                           reserve + 1));

    // Top-up into fresh queues, one frame at a time, until exactly
    // NodeReserve + 1 nodes are free
    topup_count = (free_nodes > reserve + 1) ? free_nodes - reserve - 1 + 16 : 16;
    if (topup_count > topup.size()) topup_count = topup.size();
    for (int i = 0; i < topup_count; i++)
      model.send(ExhFloodPkt, topup[i], 0, ErrKindNone, cycle + ExhTopUpGap * i);
    flood_sent += topup_count;
    while (!model.generators_done()) @(posedge clk);
    wait_clocks(ExhTopUpGap);
    read_free_settled(free_nodes);
    $display("[%0d] FreeNodes %0d after %0d top-up frames", cycle, free_nodes, topup_count);
    if (free_nodes != reserve + 1)
      model.fail($sformatf("FreeNodes reads %0d after the top-up, NodeReserve + 1 = %0d expected",
                           free_nodes, reserve + 1));

    // Release and drain
    pfc_pause = '0;
    model.set_pause('0);
    seen        = model.received;
    quiet_since = cycle;
    while (cycle - quiet_since < QuietLimit) begin
      @(posedge clk);
      if (model.received != seen) begin
        seen        = model.received;
        quiet_since = cycle;
      end
    end
    drain();
    drops = flood_sent - exh_flood_out;
    $display("[%0d] flood: %0d frames sent, %0d left, %0d dropped, %0d queues served", cycle,
             flood_sent, exh_flood_out, drops, exh_flood_queues.size());
    if (drops < reserve + 1)
      model.fail($sformatf("%0d flood frames dropped, at least %0d expected", drops,
                           reserve + 1));

    // A non-empty paused queue held exactly one node
    if (exh_flood_queues.size() != TotalNodes - reserve - 1)
      model.fail($sformatf("%0d paused queues held a frame, %0d expected", exh_flood_queues.size(),
                           TotalNodes - reserve - 1));
  endtask

  // ---------------------------------------------------------------------------
  // Per-queue state bank collisions
  // ---------------------------------------------------------------------------
  // Every egress port has four queues that share the queue index bits apart
  // from the top one and differ from the other ports' only in port bits.
  // Ingress port p alternates between ports p and p ^ 2, so both ingress
  // pipes end frames to every queue, often in the same clock.
  localparam int unsigned CollideIndex = 37;
  localparam real         CollideGbps  = 99.0;

  task automatic run_bank_collide();
    int unsigned port_queues[NumPorts][$];
    int unsigned dest;
    real         due;
    longint      start;
    longint      clocks;
    clocks = long_run ? 100000 : 10000;
    for (int p = 0; p < NumPorts; p++) begin
      port_queues[p].push_back(make_queue(p, 0, CollideIndex));
      port_queues[p].push_back(make_queue(p, 4, CollideIndex));
      port_queues[p].push_back(make_queue(p, 0, CollideIndex + (1 << (QueueIndexWidth - 1))));
      port_queues[p].push_back(make_queue(p, 4, CollideIndex + (1 << (QueueIndexWidth - 1))));
    end
    start = cycle + 20;
    model.meas_start = start + 2000;
    model.meas_stop  = start + clocks;
    for (int p = 0; p < NumPorts; p++) begin
      due = real'(start);
      for (int k = 0; due < real'(start + clocks); k++) begin
        dest = (k % 2 == 0) ? p : p ^ 2;
        model.send(64, port_queues[dest][(k / 2) % port_queues[dest].size()], p, ErrKindNone,
                   longint'(due));
        due += real'(64 + WireOverhead) / PortBytesPerClock;
      end
    end
    drain();
    model.report_rates(clocks - 2000);
    for (int p = 0; p < NumPorts; p++)
      if (model.wire_rate(p, clocks - 2000) < CollideGbps)
        model.fail($sformatf("port %0d carried %5.2f Gb/s on the wire, at least %4.1f required", p,
                             model.wire_rate(p, clocks - 2000), CollideGbps));
  endtask

`include "tb_scn_sched.svh"
`include "tb_scn_shaper_step.svh"
`include "tb_scn_ras.svh"
`include "tb_scn_contain.svh"
`include "tb_scn_lossless.svh"
`include "tb_scn_commit.svh"
`include "tb_scn_verif.svh"
`include "tb_scn_order.svh"
`include "tb_scn_write_err.svh"
`include "tb_scn_credit.svh"
`include "tb_scn_stray.svh"

  // Memory variants: bucket depth in beats, write response time and the order in
  // which R and W beats share the bandwidth
  task automatic mem_variant();
    int unsigned value;
    string       share;
    string       order;
    if ($value$plusargs("mem_bucket=%d", value)) model.mem_bucket = value;
    if ($value$plusargs("wr_latency=%d", value)) model.wr_latency = value;
    if ($value$plusargs("wr_jitter=%d", value)) model.wr_jitter = value;
    if ($value$plusargs("mem_share=%s", share)) begin
      case (share)
        "alternate": model.mem_share = ShareAlternate;
        "read":      model.mem_share = ShareReadFirst;
        "write":     model.mem_share = ShareWriteFirst;
        default:     model.fail($sformatf("unknown memory share %s", share));
      endcase
    end
    // The cap applies before the clock's beats are paid, so a bucket of one beat
    // throws away part of the gain and carries 0.5 beats per clock.
    if (model.mem_bucket < 2) model.fail("a memory bucket holds at least two beats");
    case (model.mem_share)
      ShareReadFirst:  order = "read first";
      ShareWriteFirst: order = "write first";
      default:         order = "alternate";
    endcase
    $display("memory: bucket %0d beats, write response %0d to %0d clocks, beat share %s",
             model.mem_bucket, model.wr_latency,
             model.wr_latency + (model.wr_jitter > 0 ? model.wr_jitter - 1 : 0), order);
  endtask

  initial begin
    model      = new();
    mem_variant();
    rst_n      = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pfc_pause  = '0;
    cycle      = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    long_run   = $test$plusargs("long");
    perf_check = $test$plusargs("perf_check");
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = long_run ? 2000000 : 400000;
    $display("test %s, build %s, %0d nodes", test_name, BuildName, TotalNodes);

    wait_clocks(8);
    rst_n <= 1'b1;
    wait_init();

    scenario_go = 1'b1;
    wait (scenario_done || scenario_unknown == ScenarioGroups);
    if (!scenario_done) model.fail($sformatf("unknown test %s", test_name));
    end_checks();
    finish_test();
  end

  // ---------------------------------------------------------------------------
  // Scenario dispatch
  // ---------------------------------------------------------------------------
  // Each group of scenarios runs in an initial process of its own, and a task
  // called with several arguments is called once. One process holding every
  // scenario became a single C++ coroutine of about 100,000 lines, which gcc
  // took most of an hour to compile.
  localparam int unsigned ScenarioGroups = 12;

  bit          scenario_go;
  bit          scenario_done;
  int unsigned scenario_unknown;

  function automatic void scenario_end(bit known);
    if (known) scenario_done = 1'b1;
    else scenario_unknown++;
  endfunction

  initial begin : scn_line_rate
    int unsigned sizes[$];
    bit          known;

    wait (scenario_go);
    known = 1'b1;
    case (test_name)
      "uc1_64":   sizes = '{64};
      "uc1_65":   sizes = '{65};
      "uc1_257":  sizes = '{257};
      "uc1_1500": sizes = '{1500};
      "uc1_9216": sizes = '{9216};
      "uc1_mix":  sizes = '{64, 65, 257, 1500, 9216};
      default:    known = 1'b0;
    endcase
    if (known) run_line_rate(sizes);
    scenario_end(known);
  end

  initial begin : scn_traffic
    bit known;

    wait (scenario_go);
    known = 1'b1;
    case (test_name)
      "smoke":           run_smoke();
      "backpressure":    run_backpressure();
      "err_eop":         run_err_eop();
      "reset":           run_reset();
      "node_boundary":   run_node_boundary();
      "jumbo":           run_jumbo();
      "slverr":          run_slverr();
      "slverr_burst":    run_slverr_burst();
      "stall":           run_stall();
      "pause":           run_pause();
      "trickle":         run_trickle();
      "pipe_stall":      run_pipe_stall();
      "admission":       run_admission();
      "node_exhaustion": run_node_exhaustion();
      "bank_collide":    run_bank_collide();
      "port_isolation":  run_port_isolation();
      "spread_64":       run_spread_64();
      default:           known = 1'b0;
    endcase
    scenario_end(known);
  end

  initial begin : scn_audit
    bit known;

    wait (scenario_go);
    known = 1'b1;
    case (test_name)
      "audit_traffic": run_audit_traffic();
      "stack_rebuild": run_stack_rebuild();
      "audit":         run_audit();
      "port_flush":    run_port_flush();
      default:         known = 1'b0;
    endcase
    scenario_end(known);
  end

  initial begin : scn_sched
    bit known;
    bit idle;
    bit check_turns;
    int unsigned step_queues;

    wait (scenario_go);
    known       = 1'b1;
    idle        = 1'b0;
    check_turns = 1'b0;
    step_queues = 1;
    case (test_name)
      "fair_share":                 run_fair_share();
      "weights":                    run_weights();
      "shaper":                     run_shaper();
      "dwrr_correction_left",
      "dwrr_correction_idle",
      "dwrr_turn_order": begin
        idle        = (test_name == "dwrr_correction_idle");
        check_turns = (test_name == "dwrr_turn_order");
        run_dwrr_correction(idle, check_turns);
      end
      "shaper_many_queues":         run_shaper_many_queues();
      "shaper_step",
      "shaper_step_queues": begin
        if (test_name == "shaper_step_queues") step_queues = StepQueues;
        run_shaper_step(step_queues);
      end
      "backlog_events_32":          run_backlog_events_32();
      "shaper_port_beside_backlog": run_shaper_port_beside_backlog();
      "shadow":                     run_shadow();
      "counters":                   run_counters();
      default:                      known = 1'b0;
    endcase
    scenario_end(known);
  end

  initial begin : scn_commit
    bit known;

    wait (scenario_go);
    known = 1'b1;
    case (test_name)
      "commit_adm_midtraffic": run_commit_adm_midtraffic();
      "commit_sch_midtraffic": run_commit_sch_midtraffic();
      default:                 known = 1'b0;
    endcase
    scenario_end(known);
  end

  initial begin : scn_contain
    bit known;

    wait (scenario_go);
    known = 1'b1;
    case (test_name)
      "ecc1_link", "ecc1_tail", "ecc1_epoch", "ecc1_head", "ecc1_bitmap", "ecc1_stack",
      "ecc1_sched", "ecc1_adm", "ecc1_stage", "ecc1_bank":
                            run_ecc_single(test_name.substr(5, test_name.len() - 1));
      "link_double":        run_link_double();
      "quar_commits":       run_quar_commits();
      "flush_reads":        run_flush_reads();
      "audit_flush":        run_audit_flush();
      "scrub_race":         run_scrub_race();
      "scrub_round":        run_scrub_round();
      "bitmap_double":      run_bitmap_double();
      "bitmap_double_late": run_bitmap_double_late();
      "quar_seven":         run_quar_seven();
      "scrub_enq_stall":    run_scrub_enq_stall();
      "sched_lost_events":  run_sched_lost_events();
      default:              known = 1'b0;
    endcase
    scenario_end(known);
  end

  initial begin : scn_verif
    bit known;

    wait (scenario_go);
    known = 1'b1;
    case (test_name)
      "scrub_fresh_bitmap": run_scrub_fresh_bitmap();
      "stack_rate_64":      run_stack_rate_64();
      "rebuild_stray_mark": run_rebuild_stray_mark();
      default:              known = 1'b0;
    endcase
    scenario_end(known);
  end

  initial begin : scn_credit
    bit known;

    wait (scenario_go);
    known = 1'b1;
    case (test_name)
      "mac_credit": run_mac_credit();
      default:      known = 1'b0;
    endcase
    scenario_end(known);
  end

  initial begin : scn_stray
    bit known;

    wait (scenario_go);
    known = 1'b1;
    case (test_name)
      "rd_stray_ar": run_rd_stray_ar();
      default:       known = 1'b0;
    endcase
    scenario_end(known);
  end

  initial begin : scn_lossless
    bit known;

    wait (scenario_go);
    known = 1'b1;
    case (test_name)
      "uc2_incast",
      "xoff_mid_packet",
      "top_headroom_xoff",
      "top_headroom_release_order",
      "top_pause_late_bytes",
      "top_lossless_many_queues",
      "ecn_rate",
      "lost_events": run_lossless_scenario(test_name);
      default:       known = 1'b0;
    endcase
    scenario_end(known);
  end

  initial begin : scn_order
    bit known;

    wait (scenario_go);
    known = 1'b1;
    case (test_name)
      "pipe_order":        run_pipe_order(1);
      "pipe_order_queues": run_pipe_order(OrderQueues);
      default:             known = 1'b0;
    endcase
    scenario_end(known);
  end

  initial begin : scn_write_err
    bit known;

    wait (scenario_go);
    known = 1'b1;
    case (test_name)
      "write_err_many":   run_write_err_many(1'b0);
      "write_err_paused": run_write_err_many(1'b1);
      default:            known = 1'b0;
    endcase
    scenario_end(known);
  end

  // ---------------------------------------------------------------------------
  // Read path statistics (+rd_stats), over the measurement window
  // ---------------------------------------------------------------------------
  // The window is the rate window of use case 1, or the one a scenario sets
  bit rd_stats;

  initial rd_stats = $test$plusargs("rd_stats");

  always @(posedge clk) begin
    if (model != null && model.meas_stop > 0) begin
      stats_start <= model.meas_start;
      stats_stop  <= model.meas_stop;
    end
  end

  function automatic bit in_window();
    return rd_stats && stats_stop > 0 && cycle >= stats_start && cycle < stats_stop;
  endfunction

  function automatic bit window_end();
    return rd_stats && stats_stop > 0 && cycle == stats_stop;
  endfunction

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_rd_stats
    longint clocks;
    longint inflight_sum;
    longint inflight_max;
    longint rob_sum;
    longint rob_full;
    longint seg_idle;
    longint seg_held;
    longint alloc_clocks;
    longint stop_empty;
    longint stop_rob;
    longint stop_chan;
    longint issue_limited;
    longint chan_table_full;
    longint chan_ar_wait;
    longint line_held;
    longint head_wait;
    logic [NumChannels-1:0] table_busy;
    longint ops;
    longint op_wait;
    longint responses;
    longint packets;
    longint empties;
    longint fit_stops;
    longint data_recs;
    longint op_cycles[$];
    longint op_latency;
    longint ingress_held;
    longint burst_records[4];
    longint push_sealed;
    longint push_evict;
    longint push_hold;
    longint burst_joins;
    longint open_sum;
    longint op_sizes[9];

    for (genvar chan = 0; chan < NumChannels; chan++) begin : g_table
      assign table_busy[chan] = !dut.u_core.g_egress[pipe].u_rd.g_chan[chan].u_chan.req_empty &&
                                dut.u_core.g_egress[pipe].u_rd.g_chan[chan].u_chan.table_full;
    end

    always @(posedge clk) begin
      if (in_window()) begin
        clocks++;
        inflight_sum += dut.u_core.g_egress[pipe].u_rd.inflight_q;
        if (dut.u_core.g_egress[pipe].u_rd.inflight_q > inflight_max)
          inflight_max = dut.u_core.g_egress[pipe].u_rd.inflight_q;
        rob_sum += dut.u_core.g_egress[pipe].u_rd.u_rob.used_q;
        rob_full += !dut.u_core.g_egress[pipe].u_rd.rob_alloc_ready;
        seg_idle += !dut.u_core.g_egress[pipe].u_rd.seg_valid_i;
        seg_held += dut.u_core.g_egress[pipe].u_rd.seg_valid_i &&
                    !dut.u_core.g_egress[pipe].u_rd.seg_ready_o;
        alloc_clocks += dut.u_core.g_egress[pipe].u_rd.alloc;
        if (!dut.u_core.g_egress[pipe].u_rd.alloc) begin
          if (dut.u_core.g_egress[pipe].u_rd.data_empty) stop_empty++;
          else if (!dut.u_core.g_egress[pipe].u_rd.rob_alloc_ready) stop_rob++;
          else stop_chan++;
        end
        issue_limited += $countones(dut.u_core.g_egress[pipe].u_rd.issue_req &
                                    ~dut.u_core.g_egress[pipe].u_rd.issue_grant);
        chan_table_full += $countones(table_busy);
        chan_ar_wait += $countones(dut.u_core.g_egress[pipe].u_rd.ar_valid_o &
                                   ~dut.u_core.g_egress[pipe].u_rd.ar_ready_i);
        line_held += dut.u_core.g_egress[pipe].u_rd.line_valid_o &&
                     !dut.u_core.g_egress[pipe].u_rd.line_ready_i;
        head_wait += (dut.u_core.g_egress[pipe].u_rd.u_rob.used_q != 0) &&
                     !dut.u_core.g_egress[pipe].u_rd.u_rob.drain_complete;
        ops += dut.u_core.op_valid[pipe] && dut.u_core.op_ready[pipe];
        if (dut.u_core.op_valid[pipe] && dut.u_core.op_ready[pipe]) op_cycles.push_back(cycle);
        if (dut.u_core.rsp_valid[pipe] && op_cycles.size() != 0)
          op_latency += cycle - op_cycles.pop_front();
        ingress_held += s_tvalid[pipe] && !s_tready[pipe];
        op_wait += dut.u_core.op_valid[pipe] && !dut.u_core.op_ready[pipe];
        if (dut.u_core.rsp_valid[pipe]) begin
          responses++;
          packets   += dut.u_core.rsp[pipe].packets;
          empties   += dut.u_core.rsp[pipe].empty;
          fit_stops += dut.u_core.rsp[pipe].fit_stop;
        end
        if (dut.u_core.g_egress[pipe].u_rd.push) begin
          burst_records[dut.u_core.g_egress[pipe].u_rd.open_q[dut.u_core.g_egress[pipe].u_rd.push_index].records]++;
          if (dut.u_core.g_egress[pipe].u_rd.open_sealed_q[dut.u_core.g_egress[pipe].u_rd.push_index]) push_sealed++;
          else if (dut.u_core.g_egress[pipe].u_rd.due_found) push_hold++;
          else push_evict++;
        end
        if (dut.u_core.g_egress[pipe].u_rd.alloc_join) burst_joins++;
        open_sum += $countones(dut.u_core.g_egress[pipe].u_rd.open_valid_q);
        if (dut.u_core.rsp_valid[pipe])
          op_sizes[dut.u_core.rsp[pipe].packets > 8 ? 8 : dut.u_core.rsp[pipe].packets]++;
        data_recs += dut.u_core.g_egress[pipe].u_rd.seg_valid_i &&
                     dut.u_core.g_egress[pipe].u_rd.seg_ready_o &&
                     dut.u_core.g_egress[pipe].u_rd.seg_i.kind == SegData;
      end else if (window_end() && clocks != 0) begin
        $display("rd_stats pipe %0d over %0d clocks: in flight mean %0.1f max %0d, reorder used mean %0.1f full %0d",
                 pipe, clocks, real'(inflight_sum) / clocks, inflight_max, real'(rob_sum) / clocks,
                 rob_full);
        $display("rd_stats pipe %0d: segment input idle %0d held %0d, allocations %0d, allocation stopped: no record %0d, reorder full %0d, head channel queue full %0d",
                 pipe, seg_idle, seg_held, alloc_clocks, stop_empty, stop_rob, stop_chan);
        $display("rd_stats pipe %0d: issue refused by limit %0d channel-clocks, channel table full with work %0d channel-clocks, AR waiting on memory %0d channel-clocks, line held by egress %0d, reorder head waiting for data %0d",
                 pipe, issue_limited, chan_table_full, chan_ar_wait, line_held, head_wait);
        $display("rd_stats pipe %0d: dequeue operations %0d (held %0d clocks), responses %0d with %0d packets, %0d empty, %0d stopped on fit, data records %0d",
                 pipe, ops, op_wait, responses, packets, empties, fit_stops, data_recs);
        $display("rd_stats pipe %0d: operation to response %0.1f clocks mean, ingress pipe %0d held by tready %0d clocks",
                 pipe, responses != 0 ? real'(op_latency) / responses : 0.0, pipe, ingress_held);
        $display("rd_stats pipe %0d: bursts of 1, 2 and 3 records %0d %0d %0d, pushed sealed %0d, by hold %0d, evicted %0d, joins %0d, open mean %0.2f",
                 pipe, burst_records[1], burst_records[2], burst_records[3], push_sealed,
                 push_hold, push_evict, burst_joins, real'(open_sum) / clocks);
        $display("rd_stats pipe %0d: responses of 0, 1, 2, 3, 4 to 7 and 8 or more packets %0d %0d %0d %0d %0d %0d",
                 pipe, op_sizes[0], op_sizes[1], op_sizes[2], op_sizes[3],
                 op_sizes[4] + op_sizes[5] + op_sizes[6] + op_sizes[7], op_sizes[8]);
        clocks = 0;
      end
    end
  end

`ifndef TOP_S
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_mem_stats
    longint clocks;
    longint outstanding_sum;
    longint outstanding_full;
    longint r_beats;
    longint w_beats;
    longint r_bursts;
    longint w_bursts;
    longint reads_sum;

    always @(posedge clk) begin
      if (in_window()) begin
        clocks++;
        outstanding_sum  += g_chan[chan].u_mem.outstanding;
        outstanding_full += (g_chan[chan].u_mem.outstanding >= model.max_outstanding);
        r_beats += rvalid[chan] && rready[chan];
        w_beats += wvalid[chan] && wready[chan];
        r_bursts += arvalid[chan] && arready[chan];
        w_bursts += awvalid[chan] && awready[chan];
        reads_sum += g_chan[chan].u_mem.reads.size();
      end else if (window_end() && clocks != 0) begin
        $display("mem_stats channel %2d: outstanding mean %5.2f at limit %0d clocks, read beats %0.3f per clock, write beats %0.3f per clock",
                 chan, real'(outstanding_sum) / clocks, outstanding_full,
                 real'(r_beats) / clocks, real'(w_beats) / clocks);
        $display("mem_stats channel %2d: read burst held %5.1f clocks, write burst held %5.1f clocks (address to last beat or response)",
                 chan, r_bursts != 0 ? real'(reads_sum) / r_bursts : 0.0,
                 w_bursts != 0 ? real'(outstanding_sum - reads_sum) / w_bursts : 0.0);
        clocks = 0;
      end
    end
  end
`endif

endmodule
