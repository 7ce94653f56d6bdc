// =============================================================================
// tb_sram.sv : bank group slave testbench with a memory model
// =============================================================================

module tb_sram;

  import ctm_pkg::*;
  import ctm_cfg_pkg::*;

  localparam int unsigned NumBeats = 1 << (ChanAddrWidth - 5);
  localparam int unsigned NumBanks = 4;
  localparam int unsigned WatchdogIdle = 5000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic   aw_valid;
  axi_a_t aw;
  logic   aw_ready;
  logic   w_valid;
  axi_w_t w;
  logic   w_ready;
  logic   b_valid;
  axi_b_t b;
  logic   b_ready;
  logic   ar_valid;
  axi_a_t ar;
  logic   ar_ready;
  logic   r_valid;
  axi_r_t r;
  logic   r_ready;
  logic     err_valid;
  err_evt_t err;
  logic     err_ready;
  logic     err_lost;
  int       lost_events = 0;

  localparam int unsigned DutChan = 5;

  ctm_sram_chan #(
    .Chan (DutChan)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .aw_valid_i (aw_valid),
    .aw_i       (aw),
    .aw_ready_o (aw_ready),
    .w_valid_i  (w_valid),
    .w_i        (w),
    .w_ready_o  (w_ready),
    .b_valid_o  (b_valid),
    .b_o        (b),
    .b_ready_i  (b_ready),
    .ar_valid_i (ar_valid),
    .ar_i       (ar),
    .ar_ready_o (ar_ready),
    .r_valid_o  (r_valid),
    .r_o        (r),
    .r_ready_i  (r_ready),
    .err_valid_o (err_valid),
    .err_o       (err),
    .err_ready_i  (err_ready),
    .err_lost_o   (err_lost)
  );

  // Error events taken by the log
  err_evt_t events [$];

  always @(posedge clk) begin
    if (rst_n && err_valid && err_ready) begin
      events.push_back(err);
    end
    if (rst_n && err_lost) begin
      lost_events++;
    end
  end

  // Node of a beat address: 64 beats to a node
  function automatic node_t beat_node(int unsigned beat);
    return {chan_t'(DutChan), node_index_t'(beat / (SlotsPerNode * BeatsPerBuffer))};
  endfunction

  // ---------------------------------------------------------------------------
  // Knobs and helpers
  // ---------------------------------------------------------------------------
  int unsigned valid_pct;
  int unsigned ready_pct;
  longint      cycle;
  int unsigned failures;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic fail(string msg);
    if (failures == 0) begin
      $display("TEST FAILED sram: %s", msg);
    end
    failures++;
    $finish;
  endtask

  function automatic logic [AxiDataWidth-1:0] random_beat();
    logic [AxiDataWidth-1:0] data;
    for (int word = 0; word < AxiDataWidth / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory model and outstanding ranges
  // ---------------------------------------------------------------------------
  typedef struct {
    axi_id_t     id;
    int unsigned addr;
    int unsigned len;
    logic [AxiDataWidth-1:0] data [$];
  } burst_t;

  typedef struct {
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
    axi_id_t                 id;
  } exp_beat_t;

  logic [AxiDataWidth-1:0] model [int unsigned];
  int unsigned             read_busy [int unsigned];
  int unsigned             write_busy [int unsigned];
  burst_t                  committed [$];
  axi_a_t                  aw_q [$];
  axi_w_t                  w_q [$];
  axi_a_t                  ar_q [$];
  burst_t                  b_wait [$];
  exp_beat_t               r_exp [$];
  int unsigned             r_left [$];
  int unsigned             beats_written;
  int unsigned             beats_read;
  int unsigned             bursts_done;
  int unsigned             slverr_seen;
  int unsigned             idle;

  function automatic bit range_free(int unsigned addr, int unsigned len, bit for_write);
    for (int unsigned beat = addr; beat <= addr + len; beat++) begin
      if (write_busy.exists(beat) && write_busy[beat] != 0) return 1'b0;
      if (for_write && read_busy.exists(beat) && read_busy[beat] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic queue_write(int unsigned addr, int unsigned len);
    burst_t burst;
    axi_a_t request;
    burst.id   = axi_id_t'($urandom());
    burst.addr = addr;
    burst.len  = len;
    for (int unsigned beat = 0; beat <= len; beat++) begin
      axi_w_t data_beat;
      burst.data.push_back(random_beat());
      data_beat.data = burst.data[beat];
      data_beat.strb = '1;
      data_beat.last = (beat == len);
      w_q.push_back(data_beat);
      if (!write_busy.exists(addr + beat)) write_busy[addr+beat] = 0;
      write_busy[addr+beat]++;
    end
    request.id   = burst.id;
    request.addr = chan_addr_t'(addr * BeatBytes);
    request.len  = AxiLenWidth'(len);
    aw_q.push_back(request);
    b_wait.push_back(burst);
  endtask

  task automatic queue_read(int unsigned addr, int unsigned len, logic [1:0] bad[$]);
    axi_a_t request;
    request.id   = axi_id_t'($urandom());
    request.addr = chan_addr_t'(addr * BeatBytes);
    request.len  = AxiLenWidth'(len);
    ar_q.push_back(request);
    for (int unsigned beat = 0; beat <= len; beat++) begin
      exp_beat_t expected;
      expected.data = model[addr + beat];
      expected.resp = (bad.size() > beat) ? bad[beat] : AxiRespOkay;
      expected.last = (beat == len);
      expected.id   = request.id;
      r_exp.push_back(expected);
      if (!read_busy.exists(addr + beat)) read_busy[addr+beat] = 0;
      read_busy[addr+beat]++;
    end
  endtask

  function automatic bit pick_write(int unsigned len, output int unsigned addr);
    for (int tries = 0; tries < 20; tries++) begin
      addr = $urandom_range(NumBeats - 1 - len);
      if (range_free(addr, len, 1'b1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit pick_read(output int unsigned addr, output int unsigned len);
    for (int tries = 0; tries < 20 && committed.size() != 0; tries++) begin
      int unsigned index;
      index = $urandom_range(committed.size() - 1);
      addr  = committed[index].addr;
      len   = committed[index].len;
      if (range_free(addr, len, 1'b0)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      aw_valid <= 1'b0;
      w_valid  <= 1'b0;
      ar_valid <= 1'b0;
      b_ready  <= 1'b0;
      r_ready  <= 1'b0;
    end else begin
      if (aw_valid && aw_ready) void'(aw_q.pop_front());
      if (w_valid && w_ready) begin
        void'(w_q.pop_front());
        beats_written++;
      end
      if (ar_valid && ar_ready) void'(ar_q.pop_front());

      if (!(aw_valid && !aw_ready)) begin
        aw_valid <= (aw_q.size() != 0) && chance(valid_pct);
        if (aw_q.size() != 0) aw <= aw_q[0];
      end
      if (!(w_valid && !w_ready)) begin
        w_valid <= (w_q.size() != 0) && chance(valid_pct);
        if (w_q.size() != 0) w <= w_q[0];
      end
      if (!(ar_valid && !ar_ready)) begin
        ar_valid <= (ar_q.size() != 0) && chance(valid_pct);
        if (ar_q.size() != 0) ar <= ar_q[0];
      end
      b_ready <= chance(ready_pct);
      r_ready <= chance(ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Response checkers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      idle++;
      if (b_valid && b_ready) begin
        burst_t burst;
        idle = 0;
        if (b_wait.size() == 0) fail("B with no write outstanding");
        burst = b_wait.pop_front();
        if (b.id != burst.id || b.resp != AxiRespOkay) fail("B id or response wrong");
        for (int unsigned beat = 0; beat <= burst.len; beat++) begin
          model[burst.addr+beat] = burst.data[beat];
          write_busy[burst.addr+beat]--;
        end
        committed.push_back(burst);
        if (committed.size() > 200) void'(committed.pop_front());
        bursts_done++;
      end
      if (r_valid && r_ready) begin
        exp_beat_t expected;
        idle = 0;
        if (r_exp.size() == 0) fail("R with no read outstanding");
        expected = r_exp.pop_front();
        if (r.id != expected.id || r.last != expected.last) begin
          fail($sformatf("R id or last wrong after %0d beats", beats_read));
        end
        if (r.resp != expected.resp) begin
          fail($sformatf("R response %0d, expected %0d", r.resp, expected.resp));
        end
        if (expected.resp == AxiRespOkay && r.data != expected.data) begin
          fail($sformatf("R data wrong after %0d beats", beats_read));
        end
        if (r.resp == AxiRespSlverr) slverr_seen++;
        beats_read++;
        r_release(r.id);
      end
      if (idle > WatchdogIdle && (b_wait.size() != 0 || r_exp.size() != 0)) begin
        fail("no progress");
      end
    end
  end

  // Reads release their range once complete; ranges are tracked in AR order
  int unsigned rd_ranges_addr [$];
  int unsigned rd_ranges_len  [$];
  int unsigned rd_beats_left;

  task automatic r_release(axi_id_t id);
    if (rd_beats_left == 0) begin
      rd_beats_left = rd_ranges_len[0] + 1;
    end
    rd_beats_left--;
    if (rd_beats_left == 0) begin
      for (int unsigned beat = 0; beat <= rd_ranges_len[0]; beat++) begin
        read_busy[rd_ranges_addr[0]+beat]--;
      end
      void'(rd_ranges_addr.pop_front());
      void'(rd_ranges_len.pop_front());
    end
  endtask

  task automatic issue_read(int unsigned addr, int unsigned len, logic [1:0] bad[$]);
    queue_read(addr, len, bad);
    rd_ranges_addr.push_back(addr);
    rd_ranges_len.push_back(len);
  endtask

  // ---------------------------------------------------------------------------
  // Bit flips in the banks
  // ---------------------------------------------------------------------------
  task automatic flip(int unsigned addr, int unsigned bit_index);
    int unsigned row;
    row = addr / NumBanks;
    case (addr % NumBanks)
      0: u_dut.g_bank[0].u_ram.mem_q[row][bit_index] = !u_dut.g_bank[0].u_ram.mem_q[row][bit_index];
      1: u_dut.g_bank[1].u_ram.mem_q[row][bit_index] = !u_dut.g_bank[1].u_ram.mem_q[row][bit_index];
      2: u_dut.g_bank[2].u_ram.mem_q[row][bit_index] = !u_dut.g_bank[2].u_ram.mem_q[row][bit_index];
      default: u_dut.g_bank[3].u_ram.mem_q[row][bit_index] = !u_dut.g_bank[3].u_ram.mem_q[row][bit_index];
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic reset_dut(int unsigned clocks);
    rst_n = 1'b0;
    repeat (clocks) @(posedge clk);
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    b_wait.delete();
    r_exp.delete();
    committed.delete();
    read_busy.delete();
    write_busy.delete();
    rd_ranges_addr.delete();
    rd_ranges_len.delete();
    rd_beats_left = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_idle();
    while (b_wait.size() != 0 || r_exp.size() != 0) @(posedge clk);
    repeat (5) @(posedge clk);
  endtask

  task automatic random_traffic(int unsigned ops);
    logic [1:0] none[$];
    for (int unsigned op = 0; op < ops; op++) begin
      int unsigned addr;
      int unsigned len;
      while (aw_q.size() > 4 || ar_q.size() > 4) @(posedge clk);
      len = $urandom_range(7);
      if (chance(50) || committed.size() == 0) begin
        if (pick_write(len, addr)) queue_write(addr, len);
      end else begin
        if (pick_read(addr, len)) issue_read(addr, len, none);
      end
      if (chance(30)) @(posedge clk);
    end
  endtask

  initial begin
    logic [1:0] none [$];
    logic [1:0] bad [$];
    longint     start;
    int unsigned written_start;
    int unsigned read_start;
    real        write_rate;
    real        read_rate;
    longint     ar_time;
    int unsigned latency;

    rst_n         = 1'b0;
    err_ready      = 1'b1;
    failures      = 0;
    cycle         = 0;
    rd_beats_left = 0;
    valid_pct     = 70;
    ready_pct     = 70;
    reset_dut(5);

    // Random bursts with stalls on every channel
    random_traffic(4000);
    wait_idle();
    $display("sram: random phase, %0d writes, %0d beats written, %0d beats read", bursts_done,
             beats_written, beats_read);

    // Read latency, all ready
    valid_pct = 100;
    ready_pct = 100;
    begin
      int unsigned addr;
      int unsigned len;
      void'(pick_read(addr, len));
      issue_read(addr, 0, none);
      while (!(ar_valid && ar_ready)) @(posedge clk);
      ar_time = cycle;
      while (!(r_valid && r_ready)) @(posedge clk);
      latency = int'(cycle - ar_time);
      wait_idle();
      $display("sram: read latency %0d clocks from AR to R", latency);
    end

    // SECDED: one flipped bit is corrected, two give SLVERR
    begin
      int unsigned addr;
      queue_write(1000, 7);
      wait_idle();
      flip(1000, 5);
      flip(1001, 200);
      flip(1001, 17);
      flip(1002, AxiDataWidth + 3);
      flip(1003, AxiDataWidth + 9);
      flip(1004, 255);
      flip(1004, AxiDataWidth + 1);
      bad = '{
          AxiRespOkay,
          AxiRespSlverr,
          AxiRespOkay,
          AxiRespOkay,
          AxiRespSlverr,
          AxiRespOkay,
          AxiRespOkay,
          AxiRespOkay
      };
      issue_read(1000, 7, bad);
      wait_idle();
      if (slverr_seen != 2) fail($sformatf("%0d SLVERR beats, expected 2", slverr_seen));
      $display("sram: SECDED phase, single flips corrected, double flips returned SLVERR");

      // One logged event per bad beat, in beat order
      begin
        err_code_e codes [5] = '{ErrEccSingle, ErrEccDouble, ErrEccSingle, ErrEccSingle,
                                 ErrEccDouble};
        if (events.size() != 5) fail($sformatf("%0d error events, expected 5", events.size()));
        foreach (codes[k]) begin
          if (events[k].code != codes[k] || events[k].unit != UnitSram ||
              events[k].node != beat_node(1000 + k) || events[k].queue != '0) begin
            fail($sformatf("event %0d: code %0d unit %0d node %0h, expected code %0d node %0h",
                           k, events[k].code, events[k].unit, events[k].node, codes[k],
                           beat_node(1000 + k)));
          end
        end
        events.delete();
        $display("sram: five error events logged with unit %0d and node %0h", UnitSram,
                 beat_node(1000));
      end

      // An event not yet taken is lost in a reset
      queue_write(1008, 7);
      wait_idle();
      lost_events = 0;
      err_ready   = 1'b0;
      flip(1010, 40);
      flip(1012, 77);
      issue_read(1008, 7, none);
      wait_idle();
      if (!err_valid) fail("no event waiting for the log");
      if (err.node != beat_node(1010) || err.code != ErrEccSingle)
        fail($sformatf("waiting event code %0d node %0h, expected the first error", err.code,
                       err.node));
      if (lost_events != 1)
        fail($sformatf("%0d events counted lost while one waits, 1 expected", lost_events));
      reset_dut(2);
      repeat (2) @(posedge clk);
      if (err_valid !== 1'b0) fail("error event still waiting after reset");
      err_ready = 1'b1;
      flip(1010, 40);
      flip(1012, 77);
      queue_write(1010, 0);
      wait_idle();
      repeat (4) @(posedge clk);
      if (events.size() != 0) fail($sformatf("%0d events after the reset", events.size()));
      $display("sram: a second error while one waits is counted lost, and reset clears the waiting one");
      addr = 0;
    end

    // Throughput with reads and writes together
    for (int unsigned index = 0; index < 64; index++) begin
      queue_write(4096 + index * 8, 7);
    end
    wait_idle();
    for (int unsigned index = 0; index < 300; index++) begin
      queue_write(8192 + index * 8, 7);
      issue_read(4096 + (index % 64) * 8, 7, none);
    end
    repeat (100) @(posedge clk);
    start         = cycle;
    written_start = beats_written;
    read_start    = beats_read;
    repeat (1500) @(posedge clk);
    write_rate = real'(beats_written - written_start) / real'(cycle - start);
    read_rate  = real'(beats_read - read_start) / real'(cycle - start);
    $display("sram: concurrent bursts, %0.3f write beats and %0.3f read beats per clock",
             write_rate, read_rate);
    if (write_rate < 0.95 || read_rate < 0.95) fail("throughput below one beat per clock");
    wait_idle();

    // Reset under traffic, then a write and a read right after it
    valid_pct = 70;
    ready_pct = 70;
    fork
      random_traffic(300);
    join_none
    repeat (200) @(posedge clk);
    disable fork;
    reset_dut(3);
    valid_pct = 100;
    queue_write(20000, 3);
    wait_idle();
    issue_read(20000, 3, none);
    wait_idle();
    valid_pct = 70;
    random_traffic(500);
    wait_idle();
    $display("sram: reset phase done");

    if (failures == 0) $display("TEST PASSED sram");
    $finish;
  end

  initial begin
    #2000000;
    fail("cycle limit");
  end

endmodule
