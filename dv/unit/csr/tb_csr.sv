// =============================================================================
// tb_csr.sv : register file and error log unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_csr;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  localparam int unsigned Watchdog  = 60_000;
  localparam int unsigned LogDepth  = 32;
  localparam int unsigned InitDelay = 20;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [ApbAddrWidth-1:0]       paddr;
  logic [31:0]                   pwdata;
  logic [31:0]                   prdata;
  logic                          pready;
  logic                          pslverr;
  cfg_t                          cfg;
  logic [1:0] read_burst;
  logic                          init_done;
  node_count_t                   free_nodes;
  logic                          tab_req_valid;
  tab_req_t                      tab_req;
  logic                          tab_req_ready;
  logic                          tab_rsp_valid;
  logic [31:0]                   tab_rsp;
  logic                          cnt_req_valid;
  logic                          cnt_req_ready;
  logic                          cnt_rsp_valid;
  logic [63:0]                   cnt_rsp;
  logic                          log_pop;
  logic [7:0]                    log_count;
  err_evt_t                      log_head;
  logic [31:0]                   irq_status;
  logic [31:0]                   irq_clear;
  logic [31:0]                   irq_enable;
  logic [31:0]                   ecc_corrected;
  logic [NumErrSources-1:0]      err_valid;
  err_evt_t [NumErrSources-1:0]  err;
  logic                          scrub_valid;
  logic                          peek_valid;
  logic                          peek_rsp_valid;
  logic [3:0]                    peek_pipe = '0;
  node_t                         scrub_node;
  logic                          scrub_ready;
  logic                          irq;
  ras_req_t                      ras_req;
  ras_status_t                   ras_status;

  ctm_csr u_csr (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .prdata_o        (prdata),
    .pready_o        (pready),
    .pslverr_o       (pslverr),
    .cfg_o           (cfg),
    .read_burst_o    (read_burst),
    .init_done_i     (init_done),
    .free_nodes_i    (free_nodes),
    .tab_req_valid_o (tab_req_valid),
    .tab_req_o       (tab_req),
    .tab_req_ready_i (tab_req_ready),
    .tab_rsp_valid_i (tab_rsp_valid),
    .tab_rsp_i       (tab_rsp),
    .cnt_req_valid_o (cnt_req_valid),
    .cnt_req_ready_i (cnt_req_ready),
    .cnt_rsp_valid_i (cnt_rsp_valid),
    .cnt_rsp_i       (cnt_rsp),
    .log_count_i     (log_count),
    .log_head_i      (log_head),
    .log_pop_o       (log_pop),
    .irq_status_i    (irq_status),
    .irq_clear_o     (irq_clear),
    .irq_enable_o    (irq_enable),
    .ecc_corrected_i (ecc_corrected),
    .stack_lost_i     ('0),
    .stack_rebuilds_i ('0),
    .adm_stat_i      ('0),
    .ras_req_o       (ras_req),
    .ras_status_i    (ras_status)
  );

  ctm_ras u_ras (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .cfg_i             (cfg),
    .init_done_i       (init_done),
    .err_valid_i       (err_valid),
    .err_i             (err),
    .err_lost_i        ('0),
    .evt_valid_o       (),
    .evt_o             (),
    .req_i             (ras_req),
    .status_o          (ras_status),
    .cause_valid_i     (1'b0),
    .cause_i           ('0),
    .cause_ready_o     (),
    .ctl_valid_o       (),
    .ctl_o             (),
    .ctl_ready_i       ('0),
    .ctl_done_valid_i  ('0),
    .ctl_done_i        ('0),
    .enq_ready_i       (1'b1),
    .enq_waiting_i     ('0),
    .enq_issued_i      ('0),
    .enq_linked_i      ('0),
    .commits_i         ('0),
    .walk_mark_valid_i ('0),
    .walk_mark_node_i  ('0),
    .rel_mark_valid_i  ('0),
    .rel_mark_node_i   ('0),
    .marker_valid_i    ('0),
    .marker_i          ('0),
    .quar_o            (),
    .flush_ret_o       (),
    .flush_ret_ready_i (1'b1),
    .audit_start_o          (),
    .audit_mark_valid_o     (),
    .audit_mark_node_o      (),
    .audit_sweep_o          (),
    .audit_busy_i           (1'b0),
    .audit_sweep_done_i     (1'b0),
    .audit_returned_i       ('0),
    .audit_conflict_valid_i (1'b0),
    .audit_conflict_node_i  ('0),
    .scrub_peek_valid_o     (peek_valid),
    .scrub_peek_node_o      (),
    .scrub_peek_ready_i     (1'b1),
    .scrub_peek_rsp_valid_i (peek_rsp_valid),
    .scrub_peek_used_i      ('1),
    .scrub_peek_error_i     (1'b0),
    .unwritten_valid_i      ('0),
    .unwritten_node_i       ('0),
    .scrub_req_valid_o (scrub_valid),
    .scrub_req_node_o  (scrub_node),
    .scrub_req_ready_i (scrub_ready),
    .scrub_head_valid_o (),
    .scrub_head_index_o (),
    .scrub_head_ready_i ('1),
    .scrub_tail_valid_o (),
    .scrub_tail_queue_o (),
    .scrub_tail_lane_o  (),
    .scrub_tail_ready_i (1'b1),
    .log_count_o       (log_count),
    .log_head_o        (log_head),
    .log_pop_i         (log_pop),
    .irq_status_o      (irq_status),
    .irq_clear_i       (irq_clear),
    .irq_enable_i      (irq_enable),
    .ecc_corrected_o   (ecc_corrected),
    .irq_o             (irq)
  );

  // ---------------------------------------------------------------------------
  // Failure reporting and watchdog
  // ---------------------------------------------------------------------------
  int    errors = 0;
  string first_error = "";
  int    cycle = 0;

  function automatic void fail(string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    if (errors <= 10) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED csr: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Register model, from the register map
  // ---------------------------------------------------------------------------
  // Registers whose field width the map leaves to the build take only values
  // that fit every build
  typedef struct {
    logic [11:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
    bit          sized;
  } rw_reg_t;

  rw_reg_t     rw_regs [$];
  logic [31:0] rw_value [logic [11:0]];
  logic [31:0] active_value [logic [11:0]];

  // Registers that reach the units only through a commit
  function automatic bit is_shadowed(logic [11:0] addr);
    return addr == RegLossless || addr == RegNodeReserve || addr == RegNodeWater ||
           addr == RegWireOverhead || addr == RegReadBurst ||
           (addr >= RegClassCfg && addr < RegClassCfg + 12'h280) ||
           (addr >= RegEcnCfg && addr < RegEcnCfg + 12'h080) ||
           (addr >= RegShapeRate && addr < RegShapeEnd);
  endfunction

  // The value the units see
  function automatic logic [31:0] seen(logic [11:0] addr);
    return is_shadowed(addr) ? active_value[addr] : rw_value[addr];
  endfunction

  function automatic bit commit_pending();
    foreach (rw_value[addr]) begin
      if (is_shadowed(addr) && rw_value[addr] != active_value[addr]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void model_commit();
    foreach (rw_value[addr]) begin
      if (is_shadowed(addr)) active_value[addr] = rw_value[addr];
    end
  endfunction

  function automatic void build_map();
    rw_regs.delete();
    rw_regs.push_back('{RegCtrl, 32'h0000_0001, 32'd0, 1'b1});
    rw_regs.push_back('{RegIrqEnable, 32'hFFFF_FFFF, 32'd0, 1'b1});
    rw_regs.push_back('{RegScrub, 32'h0000_FFFF, 32'd0, 1'b1});
    rw_regs.push_back('{RegLossless, 32'h0000_00FF, 32'd0, 1'b1});
    rw_regs.push_back('{RegNodeReserve, 32'h0000_0FFF, 32'd64, 1'b0});
    rw_regs.push_back('{RegNodeWater, 32'h0000_0FFF, 32'd0, 1'b0});
    rw_regs.push_back('{RegTabWdata, 32'hFFFF_FFFF, 32'd0, 1'b1});
    for (int port = 0; port < NumPorts; port++) begin
      rw_regs.push_back('{RegPortCredit + 12'(4 * port), 32'h0000_FFFF, 32'd0, 1'b1});
    end
    for (int group = 0; group < NumGroups; group++) begin
      rw_regs.push_back('{RegClassCfg + 12'(4 * group), 32'h0000_FF1F, 32'h0000_0100, 1'b1});
      rw_regs.push_back('{RegClassMin + 12'(4 * group), 32'h0000_FFFF, 32'd16, 1'b1});
      rw_regs.push_back('{RegHeadroom + 12'(4 * group), 32'h0000_FFFF, 32'd0, 1'b1});
      rw_regs.push_back('{RegShapeRate + 12'(8 * group), 32'h003F_FFFF, 32'd0, 1'b1});
      rw_regs.push_back('{RegShapeRate + 12'(8 * group + 4), 32'h000F_FFFF, 32'h4000, 1'b1});
      rw_regs.push_back('{RegXoff + 12'(4 * group), 32'h0000_FFFF, 32'h0000_FFFF, 1'b1});
      rw_regs.push_back('{RegXon + 12'(4 * group), 32'h0000_FFFF, 32'h0000_FFFF, 1'b1});
      rw_regs.push_back('{RegEcnCfg + 12'(4 * group), 32'h800F_FFFF, 32'd0, 1'b1});
    end
    for (int port = 0; port < NumPorts; port++) begin
      rw_regs.push_back('{RegPortRate + 12'(8 * port), 32'h003F_FFFF, 32'd0, 1'b1});
      rw_regs.push_back('{RegPortRate + 12'(8 * port + 4), 32'h000F_FFFF, 32'h4000, 1'b1});
    end
    rw_regs.push_back('{RegWireOverhead, 32'h0000_00FF, 32'd20, 1'b1});
    if (ReadBurstPackets > 1) begin
      rw_regs.push_back('{RegReadBurst, 32'h0000_0003, 32'(ReadBurstPackets), 1'b1});
    end
  endfunction

  function automatic void model_reset();
    foreach (rw_regs[idx]) begin
      rw_value[rw_regs[idx].addr]     = rw_regs[idx].reset;
      active_value[rw_regs[idx].addr] = rw_regs[idx].reset;
    end
  endfunction

  // Configuration fields the register map names
  function automatic void check_cfg(string where);
    for (int group = 0; group < NumGroups; group++) begin
      logic [31:0] value;
      value = seen(RegClassCfg + 12'(4 * group));
      if (cfg.cls[group].alpha_log2 != value[3:0] || cfg.cls[group].strict != value[4] ||
          cfg.cls[group].weight != value[15:8]) begin
        fail($sformatf("%s: class %0d configuration differs", where, group));
      end
      if (cfg.cls[group].reserved_min != 16'(seen(RegClassMin + 12'(4 * group))) ||
          cfg.headroom[group] != 16'(seen(RegHeadroom + 12'(4 * group))) ||
          cfg.xoff_thresh[group] != 16'(seen(RegXoff + 12'(4 * group))) ||
          cfg.xon_thresh[group] != 16'(seen(RegXon + 12'(4 * group)))) begin
        fail($sformatf("%s: group %0d thresholds differ", where, group));
      end
      value = seen(RegEcnCfg + 12'(4 * group));
      if (cfg.ecn[group].min_thresh != value[15:0] || cfg.ecn[group].ramp_log2 != value[19:16] ||
          cfg.ecn[group].enable != value[31]) begin
        fail($sformatf("%s: group %0d ECN configuration differs", where, group));
      end
      if (32'(cfg.shape_rate[group]) != seen(RegShapeRate + 12'(8 * group)) ||
          32'(cfg.shape_burst[group]) != seen(RegShapeRate + 12'(8 * group + 4))) begin
        fail($sformatf("%s: group %0d shaper differs", where, group));
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (32'(cfg.port_rate[port]) != seen(RegPortRate + 12'(8 * port)) ||
          32'(cfg.port_burst[port]) != seen(RegPortRate + 12'(8 * port + 4))) begin
        fail($sformatf("%s: port %0d shaper differs", where, port));
      end
    end
    if (32'(cfg.wire_overhead) != seen(RegWireOverhead)) begin
      fail($sformatf("%s: wire overhead differs", where));
    end
    if (32'(read_burst) != ((ReadBurstPackets > 1) ? seen(RegReadBurst) : 32'd1)) begin
      fail($sformatf("%s: packets per read burst differ", where));
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (cfg.port_credit[port] != 16'(seen(RegPortCredit + 12'(4 * port)))) begin
        fail($sformatf("%s: port %0d credit differs", where, port));
      end
    end
    if (cfg.lossless != 8'(seen(RegLossless)) ||
        32'(cfg.node_reserve) != seen(RegNodeReserve) ||
        32'(cfg.node_watermark) != seen(RegNodeWater) ||
        cfg.scrub_enable != 1'(seen(RegCtrl)) ||
        cfg.scrub_interval != 16'(seen(RegScrub))) begin
      fail($sformatf("%s: global configuration differs", where));
    end
    if (irq_enable[15:0] != 16'(seen(RegIrqEnable))) begin
      fail($sformatf("%s: interrupt enable differs", where));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit slverr, output int waits);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #0.1;
    while (!pready) begin
      @(negedge clk);
      #0.1;
      waits++;
    end
    rdata  = prdata;
    slverr = pslverr;
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit          slverr;
    int          waits;
    apb(1'b1, addr, data, rdata, slverr, waits);
    if (slverr) begin
      fail($sformatf("write to %03h ended with pslverr", addr));
    end
    if (rw_value.exists(addr)) begin
      foreach (rw_regs[idx]) begin
        if (rw_regs[idx].addr == addr) begin
          rw_value[addr] = data & rw_regs[idx].mask;
        end
      end
    end
    if (addr == RegCommit && data[0]) begin
      model_commit();
    end
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    bit slverr;
    int waits;
    apb(1'b0, addr, '0, rdata, slverr, waits);
    if (slverr) begin
      fail($sformatf("read of %03h ended with pslverr", addr));
    end
  endtask

  task automatic check_read(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if (rdata !== expected) begin
      fail($sformatf("%s: %03h reads %08h, expected %08h", what, addr, rdata, expected));
    end
  endtask

  task automatic check_unmapped(logic [11:0] addr);
    logic [31:0] rdata;
    bit          slverr;
    int          waits;
    apb(1'b0, addr, '0, rdata, slverr, waits);
    if (!slverr) begin
      fail($sformatf("read of unmapped %03h without pslverr", addr));
    end
  endtask

  task automatic check_all_rw(string where);
    foreach (rw_regs[idx]) begin
      check_read(rw_regs[idx].addr, rw_value[rw_regs[idx].addr], where);
    end
    check_cfg(where);
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler table model: any latency, random ready
  // ---------------------------------------------------------------------------
  logic [31:0] table_mem [int];
  tab_req_t    tab_pending [$];
  int          tab_due [$];
  int          tab_requests = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      tab_req_ready <= 1'b0;
      tab_rsp_valid <= 1'b0;
      tab_pending.delete();
      tab_due.delete();
    end else begin
      bit ready;
      tab_rsp_valid <= 1'b0;
      // Ready is driven here for the next rising edge, which is also where
      // the handshake is judged
      if (tab_pending.size() > 0 && tab_due[0] <= cycle) begin
        tab_req_t request;
        request = tab_pending.pop_front();
        void'(tab_due.pop_front());
        if (request.write) begin
          table_mem[int'(request.index)] = request.wdata;
          tab_rsp <= '0;
        end else begin
          tab_rsp <= table_mem.exists(int'(request.index)) ? table_mem[int'(request.index)] : '0;
        end
        tab_rsp_valid <= 1'b1;
      end
      ready = ($urandom_range(99) < 60);
      if (tab_req_valid && ready) begin
        if (tab_req.table_id != TabQuantum) begin
          fail($sformatf("table request to table %0d", tab_req.table_id));
        end
        tab_pending.push_back(tab_req);
        tab_due.push_back(cycle + 1 + $urandom_range(3));
        tab_requests++;
      end
      tab_req_ready <= ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Counter table model: any latency, random ready, a pattern per request
  // ---------------------------------------------------------------------------
  int cnt_requests = 0;

  function automatic logic [63:0] cnt_pattern(tab_req_t request);
    return {1'b1, 11'd0, 4'(request.table_id), request.index, 32'hC0DE_0000 | 32'(request.index)};
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      cnt_req_ready <= 1'b0;
      cnt_rsp_valid <= 1'b0;
    end else begin
      bit ready;
      cnt_rsp_valid <= 1'b0;
      ready = ($urandom_range(99) < 40);
      if (cnt_req_valid && ready) begin
        if (tab_req_valid) fail("table request to both the scheduler and the counters");
        fork
          begin
            tab_req_t request;
            request = tab_req;
            repeat (1 + $urandom_range(6)) @(negedge clk);
            cnt_rsp       <= request.write ? 64'd0 : cnt_pattern(request);
            cnt_rsp_valid <= 1'b1;
          end
        join_none
        cnt_requests++;
      end
      cnt_req_ready <= ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration monitor: the units see the active set in every clock
  // ---------------------------------------------------------------------------
  bit monitor_on = 1'b0;
  int monitor_checks = 0;

  always @(negedge clk) begin
    if (monitor_on && rst_n) begin
      check_cfg("monitor");
      monitor_checks++;
    end
  end

  // Free bitmap words answered four clocks later, every node in use
  always @(posedge clk) begin
    peek_pipe <= rst_n ? {peek_pipe[2:0], peek_valid} : '0;
  end

  assign peek_rsp_valid = peek_pipe[3];

  // ---------------------------------------------------------------------------
  // Scrub sink: random ready, pacing and hold checks
  // ---------------------------------------------------------------------------
  int    scrub_count = 0;
  int    scrub_last = -1;
  bit    scrub_held = 1'b0;
  node_t scrub_held_node;
  bit    scrub_random_ready = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      scrub_ready <= 1'b0;
      scrub_held  = 1'b0;
      scrub_last  = -1;
    end else begin
      bit ready;
      if (scrub_held && (!scrub_valid || scrub_node != scrub_held_node)) begin
        fail("scrub request withdrawn or changed before it was accepted");
      end
      ready = !scrub_random_ready || ($urandom_range(99) < 50);
      if (scrub_valid && ready) begin
        if (scrub_last >= 0 && cycle - scrub_last < int'(rw_value[RegScrub][15:0])) begin
          fail($sformatf("scrub reads %0d clocks apart, interval %0d", cycle - scrub_last,
                         rw_value[RegScrub][15:0]));
        end
        scrub_count++;
        scrub_last = cycle;
      end
      scrub_held      = scrub_valid && !ready;
      scrub_held_node = scrub_node;
      scrub_ready <= ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Error sources and log model
  // ---------------------------------------------------------------------------
  err_evt_t log_model [$];
  logic [31:0] irq_model;
  int          ecc_model;
  bit          log_exact;

  function automatic void model_errors_reset();
    log_model.delete();
    irq_model = '0;
    ecc_model = 0;
    log_exact = 1'b1;
  endfunction

  // One clock of events; sources are taken in unit order
  task automatic send_events(logic [NumErrSources-1:0] mask);
    @(negedge clk);
    err_valid = mask;
    for (int source = 0; source < NumErrSources; source++) begin
      err[source]       = '0;
      err[source].unit  = err_unit_e'(source);
      err[source].code  = err_code_e'(1 + $urandom_range(11));
      err[source].queue = queue_t'($urandom());
      err[source].node  = node_t'($urandom());
      if (mask[source]) begin
        if (log_model.size() < LogDepth) begin
          log_model.push_back(err[source]);
        end else begin
          log_exact = 1'b0;
        end
        irq_model[err[source].code] = 1'b1;
        if (err[source].code == ErrEccSingle) begin
          ecc_model++;
        end
      end
    end
    @(negedge clk);
    err_valid = '0;
  endtask

  task automatic check_log(string where);
    logic [31:0] rdata;
    repeat (3) @(negedge clk);
    check_read(RegErrCount, 32'(log_model.size()), where);
    if (log_model.size() > 0 && log_exact) begin
      err_evt_t head;
      head = log_model[0];
      check_read(RegErrLog0, {head.code, head.unit, 8'd0, 16'(head.queue)}, where);
      check_read(RegErrLog1, 32'(head.node), where);
    end
    check_read(RegIrqStatus, irq_model, where);
    check_read(RegEccCorrected, 32'(ecc_model), where);
    reg_read(RegIrqStatus, rdata);
    @(negedge clk);
    if (irq != |(irq_model & rw_value[RegIrqEnable])) begin
      fail($sformatf("%s: irq_o %0b with status %08h and enable %08h", where, irq, irq_model,
                     rw_value[RegIrqEnable]));
    end
  endtask

  task automatic pop_log(int count);
    for (int step = 0; step < count && log_model.size() > 0; step++) begin
      reg_write(RegErrPop, '0);
      void'(log_model.pop_front());
    end
    if (log_model.size() == 0) begin
      log_exact = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic start_after_reset(string where);
    logic [31:0] rdata;
    bit          slverr;
    int          waits;
    init_done = 1'b0;
    model_reset();
    model_errors_reset();
    monitor_on = 1'b1;
    if (pready !== 1'b0 || irq !== 1'b0) begin
      fail($sformatf("%s: pready_o or irq_o high in reset", where));
    end
    @(negedge clk);
    rst_n = 1'b1;
    // An access in the first clock after reset, to a register that the
    // commit logic drives, then to a constant one
    apb(1'b0, RegCommit, '0, rdata, slverr, waits);
    if (rdata != 32'd0 || waits != 0 || slverr) begin
      fail($sformatf("%s: first access read Commit %08h after %0d waits", where, rdata, waits));
    end
    apb(1'b0, RegId, '0, rdata, slverr, waits);
    if (rdata != BlockId || waits != 0 || slverr) begin
      fail($sformatf("%s: second access read %08h after %0d waits", where, rdata, waits));
    end
    fork
      begin
        repeat (InitDelay) @(negedge clk);
        init_done = 1'b1;
      end
    join_none
    check_read(RegStatus, 32'd0, $sformatf("%s: status in initialization", where));
    // TabCtrl reaches a RAM, so its access waits for initialization
    apb(1'b0, RegTabCtrl, '0, rdata, slverr, waits);
    if (waits < int'(InitDelay) - 4 || slverr) begin
      fail($sformatf("%s: TabCtrl answered after %0d waits in initialization", where, waits));
    end
    check_read(RegStatus, 32'd1, $sformatf("%s: status after initialization", where));
  endtask

  task automatic phase_reset_values();
    check_read(RegFreeNodes, 32'(free_nodes), "free nodes");
    check_read(RegErrCount, 32'd0, "reset log count");
    check_read(RegIrqStatus, 32'd0, "reset status");
    check_read(RegTabRdata, 32'd0, "reset table data");
    check_all_rw("reset values");
    // One packet per burst in build S, whatever is written
    if (ReadBurstPackets == 1) begin
      check_read(RegReadBurst, 32'd1, "read burst");
      reg_write(RegReadBurst, 32'd3);
      check_read(RegReadBurst, 32'd1, "read burst after a write");
    end
  endtask

  task automatic phase_unmapped();
    logic [11:0] holes [$];
    holes = '{12'h01C, 12'h02C, 12'h070, 12'h0FC,
              12'h610, 12'h800, 12'hFFC, 12'h061, 12'h102, 12'h5A0, 12'h5FC};
    foreach (holes[idx]) begin
      check_unmapped(holes[idx]);
    end
  endtask

  task automatic phase_random_rw(int writes);
    for (int step = 0; step < writes; step++) begin
      int idx;
      idx = $urandom_range(rw_regs.size() - 1);
      // Keep the scrub interval long enough that scrub reads stay rare
      if (rw_regs[idx].addr == RegCtrl || rw_regs[idx].addr == RegScrub) begin
        continue;
      end
      reg_write(rw_regs[idx].addr, rw_regs[idx].sized ? $urandom() :
                                   ($urandom() & rw_regs[idx].mask));
      // Configuration follows in the clock after the access phase
      check_cfg($sformatf("after write to %03h", rw_regs[idx].addr));
      if ($urandom_range(3) == 0) begin
        check_read(rw_regs[idx].addr, rw_value[rw_regs[idx].addr], "read after write");
      end
      if ($urandom_range(7) == 0) begin
        check_read(RegCommit, {30'd0, commit_pending(), 1'b0}, "commit pending");
        reg_write(RegCommit, $urandom() | 32'd1);
        check_cfg("after commit");
      end
    end
    check_all_rw("after random writes");
    reg_write(RegCommit, 32'd1);
    check_read(RegCommit, 32'd0, "nothing pending after commit");
  endtask

  task automatic phase_table(int accesses);
    logic [31:0] written [int];
    logic [31:0] rdata;
    int          requests_before;
    requests_before = tab_requests;
    for (int step = 0; step < accesses; step++) begin
      int index;
      index = (step < 4) ? step : int'($urandom_range(65535));
      if (step < 8 || $urandom_range(1) == 0 || written.size() == 0) begin
        logic [31:0] data;
        data = $urandom();
        reg_write(RegTabWdata, data);
        reg_write(RegTabCtrl, 32'hC000_0000 | 32'(index));
        written[index] = data;
      end else begin
        void'(written.first(index));
        for (int skip = $urandom_range(written.size() - 1); skip > 0; skip--) begin
          void'(written.next(index));
        end
        reg_write(RegTabCtrl, 32'h8000_0000 | 32'(index));
      end
      do begin
        reg_read(RegTabCtrl, rdata);
      end while (rdata[31]);
      if (!rdata[30] && rdata[15:0] == 16'(index)) begin
        check_read(RegTabRdata, written[index], $sformatf("table entry %0d", index));
      end
    end
    foreach (written[index]) begin
      if (!table_mem.exists(index) || table_mem[index] != written[index]) begin
        fail($sformatf("table entry %0d not written", index));
      end
    end
    if (tab_requests - requests_before != accesses) begin
      fail($sformatf("%0d table requests for %0d accesses", tab_requests - requests_before,
                     accesses));
    end
  endtask

  // Shadow writes read back at once but reach the units only at a commit,
  // which changes every shadowed field in the clock after its access phase
  task automatic phase_commit();
    cfg_t held;
    reg_write(RegCommit, 32'd1);
    check_read(RegCommit, 32'd0, "commit idle");
    foreach (rw_regs[idx]) begin
      if (is_shadowed(rw_regs[idx].addr)) begin
        reg_write(rw_regs[idx].addr, (rw_value[rw_regs[idx].addr] + 32'd1) & rw_regs[idx].mask);
      end
    end
    check_read(RegCommit, 32'd2, "commit pending after shadow writes");
    foreach (rw_regs[idx]) begin
      check_read(rw_regs[idx].addr, rw_value[rw_regs[idx].addr], "shadow read back");
    end
    held = cfg;
    repeat (50) @(negedge clk);
    if (cfg != held) fail("configuration moved without a commit");
    reg_write(RegCommit, 32'd0);
    if (cfg != held) fail("configuration moved at a write of 0 to Commit");
    check_read(RegCommit, 32'd2, "still pending after a write of 0");

    // Cycle-exact: old set through the access phase, new set after its edge
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = RegCommit;
    pwdata  = 32'd1;
    @(negedge clk);
    penable = 1'b1;
    #0.1;
    if (!pready) fail("Commit write waited");
    if (cfg != held) fail("configuration moved in the access phase of the commit");
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
    model_commit();
    check_cfg("clock after the commit");
    if (cfg == held) fail("configuration did not move at the commit");
    check_read(RegCommit, 32'd0, "nothing pending after the commit");

    // Writing a shadowed register back to its active value leaves nothing pending
    foreach (rw_regs[idx]) begin
      if (rw_regs[idx].addr == RegNodeWater) begin
        reg_write(RegNodeWater, rw_value[RegNodeWater] ^ 32'd1);
        check_read(RegCommit, 32'd2, "pending after a NodeWater write");
        reg_write(RegNodeWater, rw_value[RegNodeWater] ^ 32'd1);
        check_read(RegCommit, 32'd0, "nothing pending once the value is back");
      end
    end

    // Registers outside the shadow take effect as written
    reg_write(RegPortCredit + 12'd4, 32'd77);
    check_cfg("port credit takes effect at once");
    check_read(RegCommit, 32'd0, "port credit is not shadowed");
  endtask

  // Counter tables go to the counters and return 64 bits
  task automatic phase_counter_table(int accesses);
    logic [31:0] rdata;
    int          requests_before;
    int          table_requests_before;
    requests_before       = cnt_requests;
    table_requests_before = tab_requests;
    for (int step = 0; step < accesses; step++) begin
      tab_req_t    request;
      logic [63:0] expected;
      request          = '0;
      request.table_id = tab_id_e'(8 + $urandom_range(7));
      request.index    = 16'($urandom());
      request.write    = ($urandom_range(3) == 0);
      expected         = request.write ? 64'd0 : cnt_pattern(request);
      reg_write(RegTabCtrl, {1'b1, request.write, 2'd0, 4'(request.table_id), 8'd0,
                             request.index});
      do begin
        reg_read(RegTabCtrl, rdata);
      end while (rdata[31]);
      check_read(RegTabRdata, expected[31:0], "counter low word");
      check_read(RegTabRdataHi, expected[63:32], "counter high word");
    end
    if (cnt_requests - requests_before != accesses || tab_requests != table_requests_before) begin
      fail($sformatf("%0d counter requests for %0d accesses", cnt_requests - requests_before,
                     accesses));
    end
    // A quantum access leaves the high word at zero
    reg_write(RegTabCtrl, 32'h8000_0003);
    do begin
      reg_read(RegTabCtrl, rdata);
    end while (rdata[31]);
    check_read(RegTabRdataHi, 32'd0, "high word after a quantum read");
  endtask

  task automatic phase_errors();
    logic [NumErrSources-1:0] mask;
    reg_write(RegIrqEnable, 32'h0000_0008);
    // Three units in one clock are logged in unit order
    mask                = '0;
    mask[UnitIng0]      = 1'b1;
    mask[UnitBufm]      = 1'b1;
    mask[UnitSch]       = 1'b1;
    send_events(mask);
    check_log("three events in one clock");
    pop_log(1);
    check_log("after one pop");
    // Random bursts with pops between them
    for (int round = 0; round < 12; round++) begin
      int clocks;
      clocks = 1 + $urandom_range(4);
      for (int step = 0; step < clocks; step++) begin
        send_events(NumErrSources'($urandom()));
      end
      check_log($sformatf("event round %0d", round));
      pop_log($urandom_range(8));
      check_log($sformatf("pops of round %0d", round));
      reg_write(RegIrqEnable, $urandom() & 32'h0000_FFFF);
      if ($urandom_range(1) == 0) begin
        logic [31:0] clear;
        clear = $urandom() & 32'h0000_FFFF;
        reg_write(RegIrqStatus, clear);
        irq_model &= ~clear;
        check_log($sformatf("clear of round %0d", round));
      end
    end
    // Overflow: the log holds 32 entries
    for (int step = 0; step < 40; step++) begin
      mask          = '0;
      mask[UnitWr]  = 1'b1;
      send_events(mask);
    end
    check_log("log overflow");
    pop_log(LogDepth);
    check_log("log emptied");
    send_events(NumErrSources'(1) << UnitEgr1);
    check_log("after overflow");
  endtask

  task automatic phase_scrub();
    int count_before;
    int clocks;
    reg_write(RegScrub, 32'd10);
    count_before       = scrub_count;
    clocks             = 400;
    scrub_random_ready = 1'b1;
    reg_write(RegCtrl, 32'd1);
    repeat (clocks) @(negedge clk);
    reg_write(RegCtrl, 32'd0);
    repeat (20) @(negedge clk);
    $display("scrub reads %0d in %0d clocks at interval 10", scrub_count - count_before, clocks);
    if (scrub_count - count_before < clocks / 30) begin
      fail("scrub reads too rare");
    end
    count_before = scrub_count;
    repeat (100) @(negedge clk);
    if (scrub_count != count_before) begin
      fail("scrub reads while scrub is disabled");
    end
    scrub_random_ready = 1'b0;
  endtask

  // Reset in the middle of register and error traffic
  task automatic phase_mid_reset();
    fork
      begin
        for (int step = 0; step < 30; step++) begin
          send_events(NumErrSources'($urandom()));
        end
      end
      begin
        repeat (17) @(negedge clk);
        #0.3;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    err_valid = '0;
    psel      = 1'b0;
    penable   = 1'b0;
    monitor_on = 1'b0;
    repeat (3) @(negedge clk);
    start_after_reset("mid-traffic reset");
    phase_reset_values();
    check_log("after mid-traffic reset");
  endtask

  initial begin
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    init_done   = 1'b0;
    free_nodes  = node_count_t'(1234);
    err_valid   = '0;
    err         = '0;
    build_map();
    model_reset();
    model_errors_reset();
    repeat (2) @(negedge clk);

    start_after_reset("first reset");
    phase_reset_values();
    phase_unmapped();
    phase_random_rw(400);
    phase_commit();
    phase_table(40);
    phase_counter_table(40);
    phase_errors();
    phase_scrub();
    phase_random_rw(100);
    phase_mid_reset();
    phase_random_rw(50);
    phase_commit();
    phase_table(10);
    phase_counter_table(10);
    check_log("end");

    $display("table requests %0d, counter requests %0d, scrub reads %0d, monitor checks %0d",
             tab_requests, cnt_requests, scrub_count, monitor_checks);
    if (errors == 0) begin
      $display("TEST PASSED csr");
    end else begin
      $display("TEST FAILED csr: %0d errors, first: %s", errors, first_error);
    end
    $finish;
  end

endmodule
