// =============================================================================
// tb_gate.v : PnR build netlist test from unknown state
// =============================================================================

`timescale 1ps / 1ps

module gate_src #(
  parameter integer Beats  = 1,
  parameter integer Period = 2604
) (
  input  wire          clk_i,
  input  wire          enable_i,
  input  wire          tready_i,
  output reg           tvalid_o,
  output reg  [1023:0] tdata_o,
  output reg  [127:0]  tkeep_o,
  output reg           tlast_o,
  output reg  [13:0]   tuser_o,
  output reg           done_o
);

  reg     [1167:0] beats [0:Beats-1];
  integer          index;
  reg              shown;
  reg              take;

  initial begin
    index    = 0;
    shown    = 1'b0;
    take     = 1'b0;
    done_o   = 1'b0;
    tvalid_o = 1'b0;
    tdata_o  = 1024'd0;
    tkeep_o  = 128'd0;
    tlast_o  = 1'b0;
    tuser_o  = 14'd0;
  end

  always @(negedge clk_i) take = tvalid_o && tready_i === 1'b1;

  // An idle entry holds tvalid low for one clock
  always @(posedge clk_i) begin
    #(Period / 4);
    if (enable_i && !done_o) begin
      if (shown && (take || !beats[index][1167])) index = index + 1;
      if (index < Beats) begin
        tvalid_o = beats[index][1167];
        tlast_o  = beats[index][1166];
        tuser_o  = beats[index][1165:1152];
        tkeep_o  = beats[index][1151:1024];
        tdata_o  = beats[index][1023:0];
        shown    = 1'b1;
      end else begin
        tvalid_o = 1'b0;
        tlast_o  = 1'b0;
        done_o   = 1'b1;
      end
    end
  end

endmodule

module tb_gate;

  localparam integer Period      = 2604;
  localparam integer Quarter     = Period / 4;
  localparam integer Channels    = 16;
  localparam integer TotalNodes  = 16384;
  localparam integer InitLimit   = 4100;
  localparam integer MaxLines    = 96;
  localparam [31:0]  IdValue     = 32'h4354_4D01;

  localparam [11:0]  RegId        = 12'h000;
  localparam [11:0]  RegStatus    = 12'h008;
  localparam [11:0]  RegCommit    = 12'h00C;
  localparam [11:0]  RegIrqStatus = 12'h010;
  localparam [11:0]  RegIrqEnable = 12'h014;
  localparam [11:0]  RegErrCount  = 12'h018;
  localparam [11:0]  RegFreeNodes = 12'h034;
  localparam [11:0]  RegClassCfg  = 12'h100;
  localparam [11:0]  RegEcnMarks  = 12'h608;

`include "traffic.vh"

  // ---------------------------------------------------------------------------
  // Clock and ports
  // ---------------------------------------------------------------------------
  reg clk;
  reg rst_n;

  initial clk = 1'b0;
  always #(Period / 2) clk = !clk;

  wire                     partner_rst_n;
  wire [1:0]               s_tvalid;
  wire [1:0]               s_tready;
  wire [2047:0]            s_tdata;
  wire [255:0]             s_tkeep;
  wire [1:0]               s_tlast;
  wire [27:0]              s_tuser;
  wire [1:0]               m_tvalid;
  reg  [1:0]               m_tready;
  wire [2047:0]            m_tdata;
  wire [255:0]             m_tkeep;
  wire [1:0]               m_tlast;
  wire [3:0]               m_tdest;
  wire [23:0]              m_tuser;
  wire [Channels-1:0]      awvalid;
  wire [Channels-1:0]      awready;
  wire [Channels*8-1:0]    awid;
  wire [Channels*21-1:0]   awaddr;
  wire [Channels*8-1:0]    awlen;
  wire [Channels*3-1:0]    awsize;
  wire [Channels*2-1:0]    awburst;
  wire [Channels-1:0]      wvalid;
  wire [Channels-1:0]      wready;
  wire [Channels*256-1:0]  wdata;
  wire [Channels*32-1:0]   wstrb;
  wire [Channels-1:0]      wlast;
  wire [Channels-1:0]      bvalid;
  wire [Channels-1:0]      bready;
  wire [Channels*8-1:0]    bid;
  wire [Channels*2-1:0]    bresp;
  wire [Channels-1:0]      arvalid;
  wire [Channels-1:0]      arready;
  wire [Channels*8-1:0]    arid;
  wire [Channels*21-1:0]   araddr;
  wire [Channels*8-1:0]    arlen;
  wire [Channels*3-1:0]    arsize;
  wire [Channels*2-1:0]    arburst;
  wire [Channels-1:0]      rvalid;
  wire [Channels-1:0]      rready;
  wire [Channels*8-1:0]    rid;
  wire [Channels*256-1:0]  rdata;
  wire [Channels*2-1:0]    rresp;
  wire [Channels-1:0]      rlast;
  wire [31:0]              pfc_xoff;
  reg                      psel;
  reg                      penable;
  reg                      pwrite;
  reg  [11:0]              paddr;
  reg  [31:0]              pwdata;
  wire [31:0]              prdata;
  wire                     pready;
  wire                     pslverr;
  wire                     irq;
  wire [Channels*32-1:0]   mem_errors;
  wire [Channels*32-1:0]   mem_unwritten;
  wire [1:0]               src_done;
  reg                      src_enable;

  ctm_top_d dut (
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
    .port_credit_i   (4'b0000),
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
    .pfc_xoff_o      (pfc_xoff),
    .pfc_pause_i     (32'd0),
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

  // ---------------------------------------------------------------------------
  // Ingress sources and memory channels
  // ---------------------------------------------------------------------------
  gate_src #(
    .Beats  (Ingress0Beats),
    .Period (Period)
  ) u_src0 (
    .clk_i    (clk),
    .enable_i (src_enable),
    .tready_i (s_tready[0]),
    .tvalid_o (s_tvalid[0]),
    .tdata_o  (s_tdata[1023:0]),
    .tkeep_o  (s_tkeep[127:0]),
    .tlast_o  (s_tlast[0]),
    .tuser_o  (s_tuser[13:0]),
    .done_o   (src_done[0])
  );

  gate_src #(
    .Beats  (Ingress1Beats),
    .Period (Period)
  ) u_src1 (
    .clk_i    (clk),
    .enable_i (src_enable),
    .tready_i (s_tready[1]),
    .tvalid_o (s_tvalid[1]),
    .tdata_o  (s_tdata[2047:1024]),
    .tkeep_o  (s_tkeep[255:128]),
    .tlast_o  (s_tlast[1]),
    .tuser_o  (s_tuser[27:14]),
    .done_o   (src_done[1])
  );

  genvar chan;
  generate
    for (chan = 0; chan < Channels; chan = chan + 1) begin : g_chan
      gate_axi_mem #(
        .Chan   (chan),
        .Period (Period)
      ) u_mem (
        .clk_i       (clk),
        .rst_ni      (partner_rst_n),
        .awvalid_i   (awvalid[chan]),
        .awready_o   (awready[chan]),
        .awid_i      (awid[8*chan+:8]),
        .awaddr_i    (awaddr[21*chan+:21]),
        .awlen_i     (awlen[8*chan+:8]),
        .wvalid_i    (wvalid[chan]),
        .wready_o    (wready[chan]),
        .wdata_i     (wdata[256*chan+:256]),
        .wstrb_i     (wstrb[32*chan+:32]),
        .wlast_i     (wlast[chan]),
        .bvalid_o    (bvalid[chan]),
        .bready_i    (bready[chan]),
        .bid_o       (bid[8*chan+:8]),
        .bresp_o     (bresp[2*chan+:2]),
        .arvalid_i   (arvalid[chan]),
        .arready_o   (arready[chan]),
        .arid_i      (arid[8*chan+:8]),
        .araddr_i    (araddr[21*chan+:21]),
        .arlen_i     (arlen[8*chan+:8]),
        .rvalid_o    (rvalid[chan]),
        .rready_i    (rready[chan]),
        .rid_o       (rid[8*chan+:8]),
        .rdata_o     (rdata[256*chan+:256]),
        .rresp_o     (rresp[2*chan+:2]),
        .rlast_o     (rlast[chan]),
        .errors_o    (mem_errors[32*chan+:32]),
        .unwritten_o (mem_unwritten[32*chan+:32])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Expected packets
  // ---------------------------------------------------------------------------
  reg     [95:0]   expect_pkt  [0:ExpectPackets-1];
  reg     [1023:0] expect_line [0:ExpectLines-1];
  reg              expect_seen [0:ExpectPackets-1];
  integer          received;
  integer          errors;
  integer          clocks;

  task fail(input string text);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("[%0d] ERROR %0s", clocks, text);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Egress sinks
  // ---------------------------------------------------------------------------
  // Beats are taken at the falling edge, where every signal is settled for the
  // coming rising edge. Pipe 0 stalls one clock in five.
  reg     [1023:0] rx_line  [0:1][0:MaxLines-1];
  integer          rx_count [0:1];
  integer          rx_bytes [0:1];
  reg     [127:0]  rx_keep  [0:1];
  reg     [11:0]   rx_user  [0:1];
  reg     [1:0]    rx_dest  [0:1];

  task packet_end(input integer pipe);
    integer found;
    integer i;
    integer first;
    integer bytes;
    reg [1023:0] mask;
    begin
      found = -1;
      for (i = ExpectPackets - 1; i >= 0; i = i - 1)
        if (!expect_seen[i] && expect_pkt[i][25:16] == rx_user[pipe][9:0] &&
            expect_pkt[i][47:40] == pipe)
          found = i;
      if (found < 0) begin
        fail($sformatf("pipe %0d: packet of %0d bytes on queue 0x%03h not expected", pipe,
                       rx_bytes[pipe], rx_user[pipe]));
      end else begin
        expect_seen[found] = 1'b1;
        received = received + 1;
        first = expect_pkt[found][95:80];
        if ({6'd0, rx_dest[pipe]} != expect_pkt[found][39:32])
          fail($sformatf("pkt %0d: tdest %0d, expected %0d", expect_pkt[found][15:0],
                         rx_dest[pipe], expect_pkt[found][39:32]));
        if ({4'd0, rx_user[pipe]} != expect_pkt[found][31:16])
          fail($sformatf("pkt %0d: tuser 0x%03h, expected 0x%03h", expect_pkt[found][15:0],
                         rx_user[pipe], expect_pkt[found][27:16]));
        if (rx_bytes[pipe] != expect_pkt[found][63:48] ||
            rx_count[pipe] != expect_pkt[found][79:64]) begin
          fail($sformatf("pkt %0d: %0d bytes in %0d lines, expected %0d in %0d",
                         expect_pkt[found][15:0], rx_bytes[pipe], rx_count[pipe],
                         expect_pkt[found][63:48], expect_pkt[found][79:64]));
        end else begin
          for (i = 0; i < rx_count[pipe]; i = i + 1) begin
            bytes = rx_bytes[pipe] - 128 * i;
            mask  = (bytes >= 128) ? {1024{1'b1}} : ({1024{1'b1}} >> (1024 - 8 * bytes));
            if ((rx_line[pipe][i] & mask) !== (expect_line[first+i] & mask))
              fail($sformatf("pkt %0d: line %0d differs", expect_pkt[found][15:0], i));
          end
        end
        $display("[%0d] pipe %0d: pkt %0d, %0d bytes, queue 0x%03h", clocks, pipe,
                 expect_pkt[found][15:0], rx_bytes[pipe], rx_user[pipe]);
      end
    end
  endtask

  always @(negedge clk) begin : sink
    integer pipe;
    integer count;
    integer i;
    reg     [127:0] keep;
    reg             gap;
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin
      if (m_tvalid[pipe] === 1'b1 && m_tready[pipe]) begin
        keep  = m_tkeep[128*pipe+:128];
        count = 0;
        gap   = 1'b0;
        for (i = 0; i < 128; i = i + 1) begin
          if (keep[i] === 1'b1) begin
            if (gap) fail($sformatf("pipe %0d: tkeep 0x%h not contiguous", pipe, keep));
            count = count + 1;
          end else begin
            gap = 1'b1;
          end
        end
        if (^{keep, m_tlast[pipe], m_tdest[2*pipe+:2], m_tuser[12*pipe+:12]} === 1'bx)
          fail($sformatf("pipe %0d: unknown tkeep, tlast, tdest or tuser", pipe));
        if (m_tlast[pipe] !== 1'b1 && count != 128)
          fail($sformatf("pipe %0d: middle beat with %0d bytes", pipe, count));
        if (rx_count[pipe] == 0) begin
          rx_user[pipe] = m_tuser[12*pipe+:12];
          rx_dest[pipe] = m_tdest[2*pipe+:2];
        end else if (rx_user[pipe] !== m_tuser[12*pipe+:12] ||
                     rx_dest[pipe] !== m_tdest[2*pipe+:2]) begin
          fail($sformatf("pipe %0d: tuser or tdest changed inside a packet", pipe));
        end
        if (rx_count[pipe] < MaxLines) rx_line[pipe][rx_count[pipe]] = m_tdata[1024*pipe+:1024];
        rx_count[pipe] = rx_count[pipe] + 1;
        rx_bytes[pipe] = rx_bytes[pipe] + count;
        if (m_tlast[pipe] === 1'b1) begin
          packet_end(pipe);
          rx_count[pipe] = 0;
          rx_bytes[pipe] = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    #(Quarter);
    clocks      = clocks + 1;
    m_tready[0] = (clocks % 5) != 3;
    m_tready[1] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Control outputs known from the second clock of reset
  // ---------------------------------------------------------------------------
  reg check_known;

  always @(negedge clk) begin
    if (check_known &&
        ^{s_tready, m_tvalid, awvalid, wvalid, bready, arvalid, rready, pfc_xoff, irq, pready,
          pslverr, partner_rst_n} === 1'bx)
      fail($sformatf("control output unknown: s_tready %b m_tvalid %b awvalid %h wvalid %h bready %h arvalid %h rready %h pfc_xoff %h irq %b pready %b pslverr %b partner_rst_no %b",
                     s_tready, m_tvalid, awvalid, wvalid, bready, arvalid, rready, pfc_xoff,
                     irq, pready, pslverr, partner_rst_n));
    if (check_known && rst_n === 1'b0 &&
        ({s_tready, m_tvalid, awvalid, wvalid, arvalid, irq, pready, partner_rst_n} !== 0 ||
         pfc_xoff !== 0))
      fail("an output is active while rst_ni is low");
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // Requests change a quarter period after the rising edge and the completion
  // is seen at the falling edge before the edge that takes it.
  task apb(input write, input [11:0] addr, input [31:0] data, output [31:0] rdata);
    integer waited;
    begin
      @(posedge clk);
      #(Quarter);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = addr;
      pwdata  = data;
      @(posedge clk);
      #(Quarter);
      penable = 1'b1;
      waited  = 0;
      @(negedge clk);
      while (pready !== 1'b1 && waited < 64) begin
        waited = waited + 1;
        @(negedge clk);
      end
      if (pready !== 1'b1) fail($sformatf("APB access to 0x%03h not completed", addr));
      if (pslverr !== 1'b0) fail($sformatf("APB access to 0x%03h: pslverr %b", addr, pslverr));
      rdata = prdata;
      @(posedge clk);
      #(Quarter);
      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  task apb_expect(input [11:0] addr, input [31:0] value);
    reg [31:0] data;
    begin
      apb(1'b0, addr, 32'd0, data);
      if (data !== value)
        fail($sformatf("register 0x%03h reads 0x%08h, expected 0x%08h", addr, data, value));
    end
  endtask

  task apb_write(input [11:0] addr, input [31:0] value);
    reg [31:0] data;
    apb(1'b1, addr, value, data);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  string  traffic;
  integer max_clocks;
  integer start;
  integer i;
  reg [31:0] data;

  initial begin
    errors      = 0;
    received    = 0;
    clocks      = 0;
    check_known = 1'b0;
    src_enable  = 1'b0;
    rst_n       = 1'b0;
    m_tready    = 2'b00;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = 12'd0;
    pwdata      = 32'd0;
    rx_count[0] = 0;
    rx_count[1] = 0;
    rx_bytes[0] = 0;
    rx_bytes[1] = 0;
    if (!$value$plusargs("traffic=%s", traffic)) traffic = "dv/gate/traffic";
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 30000;
    $readmemh({traffic, "/ingress0.hex"}, u_src0.beats);
    $readmemh({traffic, "/ingress1.hex"}, u_src1.beats);
    $readmemh({traffic, "/expect_pkts.hex"}, expect_pkt);
    $readmemh({traffic, "/expect_lines.hex"}, expect_line);
    for (i = 0; i < ExpectPackets; i = i + 1) expect_seen[i] = 1'b0;

    // Reset from unknown state
    repeat (2) @(posedge clk);
    check_known = 1'b1;
    repeat (6) @(posedge clk);
    #(Quarter);
    rst_n = 1'b1;
    start = clocks;
    while (partner_rst_n !== 1'b1 && clocks - start <= InitLimit + 16 && clocks < max_clocks) begin
      @(negedge clk);
      if (clocks % 1000 == 0) $display("[%0d] initializing", clocks);
    end
    if (partner_rst_n !== 1'b1) begin
      fail($sformatf("partner_rst_no not high %0d clocks after reset", clocks - start));
    end else begin
      $display("[%0d] partner_rst_no rose %0d clocks after reset", clocks, clocks - start);
      if (clocks - start > InitLimit)
        fail($sformatf("initialization took %0d clocks, limit %0d", clocks - start, InitLimit));

      // Register setup
      apb_expect(RegId, IdValue);
      apb_expect(RegStatus, 32'h1);
      apb_expect(RegFreeNodes, TotalNodes);
      apb_write(RegIrqEnable, 32'hFFFF_FFFF);
      apb_expect(RegIrqEnable, 32'hFFFF_FFFF);
      apb_write(RegClassCfg + 4 * 13, 32'h0000_0400);
      apb_expect(RegCommit, 32'h2);
      apb_write(RegCommit, 32'h1);
      apb_expect(RegCommit, 32'h0);
      apb_expect(RegClassCfg + 4 * 13, 32'h0000_0400);

      // Traffic
      src_enable = 1'b1;
      while (received < ExpectPackets && clocks < max_clocks) @(negedge clk);
      repeat (50) @(negedge clk);

      // State after the drain
      start = clocks;
      apb(1'b0, RegFreeNodes, 32'd0, data);
      while (data !== TotalNodes && clocks - start < 500) apb(1'b0, RegFreeNodes, 32'd0, data);
      if (data !== TotalNodes) fail($sformatf("FreeNodes reads %0d after the drain", data));
      apb_expect(RegErrCount, 32'd0);
      apb_expect(RegIrqStatus, 32'd0);
      apb_expect(RegEcnMarks, 32'd0);
      if (irq !== 1'b0) fail($sformatf("irq_o is %b", irq));
    end

    // Verdict
    for (i = 0; i < ExpectPackets; i = i + 1)
      if (!expect_seen[i]) fail($sformatf("pkt %0d did not leave", expect_pkt[i][15:0]));
    for (i = 0; i < Channels; i = i + 1) begin
      errors = errors + mem_errors[32*i+:32];
      if (mem_unwritten[32*i+:32] != 0)
        $display("channel %0d: %0d beats read that were never written", i,
                 mem_unwritten[32*i+:32]);
    end
    $display("received %0d of %0d packets, %0d clocks, %0d errors", received, ExpectPackets,
             clocks, errors);
    if (errors == 0 && received == ExpectPackets) $display("TEST PASSED gate");
    else $display("TEST FAILED gate");
    $finish;
  end

endmodule
