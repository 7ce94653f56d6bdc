// =============================================================================
// tb_rd.sv : read path testbench with reordering memory models
// =============================================================================

module tb_rd;

  import ctm_pkg::*;

  localparam int unsigned Pipe = 1;
  localparam int unsigned MaxBursts = 16;
  localparam int unsigned WatchdogIdle = 20000;
  localparam int unsigned RateWindow = 64;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic                     seg_valid;
  seg_t                     seg;
  logic                     seg_ready;
  logic   [NumChannels-1:0] ar_valid;
  axi_a_t [NumChannels-1:0] ar;
  logic   [NumChannels-1:0] ar_ready;
  logic   [NumChannels-1:0] r_valid;
  axi_r_t [NumChannels-1:0] r;
  logic   [NumChannels-1:0] r_ready;
  logic                     rec_valid;
  seg_t                     rec;
  logic                     rec_ready;
  logic                     line_valid;
  rd_line_t                 line;
  logic                     line_ready;
  logic                     err_valid;
  err_evt_t                 err;

  ctm_rd #(
    .Pipe(Pipe)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .seg_valid_i  (seg_valid),
    .seg_i        (seg),
    .seg_ready_o  (seg_ready),
    .ar_valid_o   (ar_valid),
    .ar_o         (ar),
    .ar_ready_i   (ar_ready),
    .r_valid_i    (r_valid),
    .r_i          (r),
    .r_ready_o    (r_ready),
    .rec_valid_o  (rec_valid),
    .rec_o        (rec),
    .rec_ready_i  (rec_ready),
    .line_valid_o (line_valid),
    .line_o       (line),
    .line_ready_i (line_ready),
    .err_valid_o  (err_valid),
    .err_o        (err)
  );

  // ---------------------------------------------------------------------------
  // Test knobs, set per phase
  // ---------------------------------------------------------------------------
  int unsigned lat_min [NumChannels];
  int unsigned lat_max [NumChannels];
  int unsigned ar_ready_pct;
  int unsigned r_valid_pct;
  int unsigned seg_valid_pct;
  int unsigned rec_ready_pct;
  int unsigned line_ready_pct;
  int unsigned err_pct;
  int unsigned stray_pct;
  bit          ar_block [NumChannels];
  int unsigned r_pct    [NumChannels];
  int          force_err_chan;
  chan_addr_t  force_err_addr;
  bit          interleave;
  int unsigned salt;
  longint      cycle;
  int unsigned failures;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic fail(string msg);
    if (failures == 0) begin
      $display("TEST FAILED rd: %s", msg);
    end
    failures++;
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] mix(logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [BeatBits-1:0] mem_beat(int unsigned chan, chan_addr_t addr,
                                                   int unsigned beat);
    logic [BeatBits-1:0] data;
    for (int unsigned word = 0; word < 8; word++) begin
      data[word*32+:32] =
          mix(mix(32'(addr) + 32'(beat * 32)) ^ ((chan * 8 + word) * 32'h9e37_79b9));
    end
    return data;
  endfunction

  function automatic logic [1:0] mem_resp(int unsigned chan, chan_addr_t addr, int unsigned beat);
    logic [31:0] key;
    key = mix((32'(addr) + 32'(beat * 32)) ^ (chan << 27) ^ salt);
    if (int'(chan) == force_err_chan && chan_addr_t'(addr + beat * 32) == force_err_addr) begin
      return AxiRespSlverr;
    end
    if ((key % 1000) < err_pct * 10) begin
      return key[20] ? AxiRespSlverr : AxiRespDecerr;
    end
    return AxiRespOkay;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI slaves, one per channel
  // ---------------------------------------------------------------------------
  int unsigned ar_count    [NumChannels];
  logic        [NumChannels-1:0] stray_shown;
  int unsigned ar_beats    [NumChannels];
  int unsigned strays_sent;
  int unsigned beats_taken [NumChannels];
  int unsigned done_count  [NumChannels];

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_slave
    typedef struct {
      axi_id_t     id;
      chan_addr_t  addr;
      int unsigned len;
      int unsigned beat;
      longint      due;
    } burst_t;

    burst_t pend[$];
    int     active;
    int     shown;
    logic   slave_ar_ready;
    logic   slave_r_valid;
    logic   slave_stray;
    axi_r_t slave_r;

    assign ar_ready[chan]    = slave_ar_ready;
    assign stray_shown[chan] = slave_stray;
    assign r_valid[chan]  = slave_r_valid;
    assign r[chan]        = slave_r;

    always @(posedge clk) begin
      if (!rst_n) begin
        pend.delete();
        active = -1;
        shown = -1;
        slave_ar_ready <= 1'b0;
        slave_r_valid <= 1'b0;
      end else begin
        if (r_valid[chan] && r_ready[chan] && shown == -2) begin
          shown = -1;
        end else if (r_valid[chan] && r_ready[chan]) begin
          beats_taken[chan]++;
          pend[shown].beat++;
          if (pend[shown].beat > pend[shown].len) begin
            done_count[chan]++;
            pend.delete(shown);
            active = -1;
          end else begin
            active = shown;
          end
          shown = -1;
        end

        if (ar_valid[chan] && ar_ready[chan]) begin
          burst_t burst;
          if (ar[chan].id[AxiIdWidth-1] != pipe_t'(Pipe)) begin
            fail("AR with the wrong pipe bit");
          end
          if (ar[chan].addr[7:0] != 8'h00) begin
            fail("AR not aligned to a buffer");
          end
          burst.id   = ar[chan].id;
          burst.addr = ar[chan].addr;
          burst.len  = int'(ar[chan].len);
          burst.beat = 0;
          burst.due  = cycle + longint'($urandom_range(lat_max[chan], lat_min[chan]));
          if ((32'(ar[chan].addr[10:8]) * 8 + burst.len) >= SlotsPerNode * BeatsPerBuffer) begin
            fail("AR crosses its node");
          end
          pend.push_back(burst);
          ar_count[chan]++;
          ar_beats[chan] += burst.len + 1;
        end

        if (shown == -1) begin
          int eligible[$];
          eligible.delete();
          for (int index = 0; index < pend.size(); index++) begin
            if (pend[index].due <= cycle) begin
              eligible.push_back(index);
            end
          end
          if (!interleave && active >= 0) begin
            eligible.delete();
            eligible.push_back(active);
          end
          if (stray_pct != 0 && chance(stray_pct)) begin
            axi_id_t stray;
            bit      clash;
            // Half of the strays use an idle tag, half set bits above the tag
            stray = axi_id_t'({pipe_t'(Pipe), 3'($urandom_range(1)) * 3'($urandom_range(7, 1)),
                               4'($urandom())});
            clash = ar_valid[chan] && (ar[chan].id == stray);
            for (int index = 0; index < pend.size(); index++) begin
              if (pend[index].id == stray) clash = 1'b1;
            end
            if (!clash) begin
              slave_r.id <= stray;
              slave_r.resp <= AxiRespOkay;
              slave_r.last <= 1'b1;
              slave_r.data <= {8{$urandom()}};
              slave_r_valid <= 1'b1;
              slave_stray <= 1'b1;
              shown = -2;
              strays_sent++;
            end else begin
              slave_r_valid <= 1'b0;
            end
          end else if (eligible.size() != 0 &&
                       chance((r_pct[chan] != 0) ? r_pct[chan] : r_valid_pct)) begin
            burst_t burst;
            logic [1:0] resp;
            shown = eligible[$urandom_range(eligible.size() - 1)];
            burst = pend[shown];
            resp  = mem_resp(chan, burst.addr, burst.beat);
            slave_r.id <= burst.id;
            slave_r.resp <= resp;
            slave_r.last <= (burst.beat == burst.len);
            slave_r.data <= (resp == AxiRespOkay) ? mem_beat(chan, burst.addr, burst.beat) :
                            {8{$urandom()}};
            slave_r_valid <= 1'b1;
            slave_stray <= 1'b0;
          end else begin
            slave_r_valid <= 1'b0;
          end
        end

        slave_ar_ready <= (pend.size() < MaxBursts - 1) && chance(ar_ready_pct) &&
                          !ar_block[chan];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Segment source and expected streams
  // ---------------------------------------------------------------------------
  typedef struct {
    line_t       data;
    bit          err;
    bit          buf_last;
    int unsigned rec_index;
  } exp_line_t;

  seg_t        seg_q[$];
  seg_t        exp_recs[$];
  exp_line_t   exp_lines[$];
  err_evt_t    exp_errs[$];
  int unsigned recs_made;
  int unsigned data_made;
  int unsigned recs_seen;

  function automatic seg_t make_record(seg_kind_e kind, chan_t chan, int unsigned slots,
                                       int unsigned last_beats);
    seg_t record;
    record            = '0;
    record.kind       = kind;
    record.node       = {chan, node_index_t'($urandom())};
    record.first_slot = slot_t'($urandom_range(SlotsPerNode - slots));
    record.slots      = slot_count_t'(slots);
    record.last_beats = beats_t'(last_beats);
    record.pkt_first  = 1'($urandom());
    record.pkt_last   = 1'($urandom());
    record.free_node  = 1'($urandom());
    record.queue      = queue_t'($urandom());
    record.in_port    = port_t'($urandom());
    record.cells      = cells_t'($urandom());
    record.charge     = charge_t'($urandom());
    return record;
  endfunction

  task automatic add_record(seg_t record);
    seg_q.push_back(record);
    exp_recs.push_back(record);
    if (record.kind == SegData) begin
      bit rec_err;
      rec_err = 1'b0;
      data_made++;
      for (int unsigned buffer = 0; buffer < record.slots; buffer++) begin
        int unsigned beats;
        chan_addr_t  addr;
        chan_t       chan;
        bit          buf_err;
        line_t       lines [2];
        chan  = node_chan(record.node);
        addr  = buffer_addr(record.node, slot_t'(record.first_slot + buffer));
        beats = (buffer == record.slots - 1) ? int'(record.last_beats) : BeatsPerBuffer;
        buf_err = 1'b0;
        lines[0] = '0;
        lines[1] = '0;
        for (int unsigned beat = 0; beat < beats; beat++) begin
          if (mem_resp(chan, addr, beat) != AxiRespOkay) begin
            buf_err = 1'b1;
          end
          lines[beat/4][(beat%4)*BeatBits+:BeatBits] = mem_beat(chan, addr, beat);
        end
        for (int unsigned half = 0; half < ((beats > 4) ? 2 : 1); half++) begin
          exp_line_t expected;
          expected.data      = lines[half];
          expected.err       = buf_err;
          expected.buf_last  = (half == ((beats > 4) ? 1 : 0));
          expected.rec_index = recs_made;
          exp_lines.push_back(expected);
        end
        if (buf_err && !rec_err) begin
          err_evt_t event_expected;
          rec_err = 1'b1;
          event_expected.code  = ErrReadResp;
          event_expected.unit  = err_unit_e'(32'(UnitRd0) + Pipe);
          event_expected.queue = record.queue;
          event_expected.node  = record.node;
          exp_errs.push_back(event_expected);
        end
      end
    end
    recs_made++;
  endtask

  task automatic add_random_records(int unsigned count, int unsigned data_pct);
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < data_pct) begin
        int unsigned slots;
        slots = $urandom_range(SlotsPerNode, 1);
        add_record(make_record(SegData, chan_t'($urandom()), slots, $urandom_range(8, 1)));
      end else begin
        add_record(make_record((pick % 2 == 0) ? SegRelease : SegAbort, chan_t'($urandom()), 1, 8));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_valid <= 1'b0;
    end else begin
      if (seg_valid && seg_ready) begin
        void'(seg_q.pop_front());
      end
      if (!(seg_valid && !seg_ready)) begin
        if (seg_q.size() > (seg_valid && seg_ready ? 0 : 0) && chance(seg_valid_pct)) begin
          seg       <= seg_q[0];
          seg_valid <= 1'b1;
        end else begin
          seg_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sinks and checkers
  // ---------------------------------------------------------------------------
  int unsigned inflight;
  int unsigned inflight_max;
  int unsigned idle;
  int unsigned beats_now;
  int unsigned lines_seen;
  int unsigned errs_seen;
  int unsigned window [$];
  int unsigned window_sum;
  int unsigned window_best;
  int unsigned r_count [NumChannels][1 << AxiIdWidth];
  int unsigned unknown_seen;
  int unsigned queue_peak;
  int unsigned used_peak;

  always @(posedge clk) begin
    if (32'(u_dut.g_chan[3].u_chan.req_count) > queue_peak) begin
      queue_peak = 32'(u_dut.g_chan[3].u_chan.req_count);
    end
    if (32'(u_dut.u_rob.used_q) > used_peak) begin
      used_peak = 32'(u_dut.u_rob.used_q);
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      rec_ready  <= 1'b0;
      line_ready <= 1'b0;
    end else begin
      beats_now = 0;
      for (int chan = 0; chan < NumChannels; chan++) begin
        // A buffer is in flight from its burst's AR to its own last beat
        if (ar_valid[chan] && ar_ready[chan]) begin
          inflight += int'(ar[chan].len) / BeatsPerBuffer + 1;
          r_count[chan][ar[chan].id] = 0;
        end
        if (r_valid[chan] && r_ready[chan] && !stray_shown[chan]) begin
          beats_now++;
          if (r[chan].last || (r_count[chan][r[chan].id] % BeatsPerBuffer == BeatsPerBuffer - 1)) begin
            inflight--;
          end
          r_count[chan][r[chan].id]++;
        end
      end
      if (inflight > inflight_max) begin
        inflight_max = inflight;
      end
      if (inflight > ReadsInFlight) begin
        fail($sformatf("%0d reads in flight", inflight));
      end

      window.push_back(beats_now);
      window_sum += beats_now;
      if (window.size() > RateWindow) begin
        window_sum -= window.pop_front();
      end
      if (window_sum > window_best) begin
        window_best = window_sum;
      end

      idle++;
      if (rec_valid && rec_ready) begin
        idle = 0;
        if (exp_recs.size() == 0) begin
          fail("record with none expected");
        end else if (rec != exp_recs[0]) begin
          fail($sformatf("record %0d differs", recs_seen));
        end
        void'(exp_recs.pop_front());
        recs_seen++;
      end

      if (line_valid && line_ready) begin
        exp_line_t expected;
        idle = 0;
        if (exp_lines.size() == 0) begin
          fail("line with none expected");
        end
        expected = exp_lines.pop_front();
        if (line.err != expected.err || line.buf_last != expected.buf_last) begin
          fail($sformatf(
               "line %0d flags err %0b last %0b, expected %0b %0b",
               lines_seen,
               line.err,
               line.buf_last,
               expected.err,
               expected.buf_last
               ));
        end
        if (!expected.err && line.data != expected.data) begin
          fail($sformatf("line %0d data differs", lines_seen));
        end
        if (!(expected.rec_index < recs_seen ||
              (expected.rec_index == recs_seen && rec_valid))) begin
          fail($sformatf("line of record %0d before the record was offered", expected.rec_index));
        end
        lines_seen++;
      end

      if (err_valid && err.code == ErrUnknownId) begin
        if (err.unit != err_unit_e'(32'(UnitRd0) + Pipe)) begin
          fail("unknown ID event from the wrong unit");
        end
        unknown_seen++;
      end else if (err_valid) begin
        if (exp_errs.size() == 0) begin
          fail("error event with none expected");
        end else if (err != exp_errs[0]) begin
          fail("error event differs");
        end
        void'(exp_errs.pop_front());
        errs_seen++;
      end

      if (idle > WatchdogIdle && (exp_recs.size() != 0 || exp_lines.size() != 0)) begin
        fail($sformatf("no progress for %0d clocks", idle));
      end

      rec_ready  <= chance(rec_ready_pct);
      line_ready <= chance(line_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic set_latency(int unsigned low, int unsigned high);
    for (int chan = 0; chan < NumChannels; chan++) begin
      lat_min[chan] = low;
      lat_max[chan] = high;
    end
  endtask

  task automatic reset_dut(int unsigned clocks);
    rst_n = 1'b0;
    repeat (clocks) @(posedge clk);
    seg_q.delete();
    exp_recs.delete();
    exp_lines.delete();
    exp_errs.delete();
    recs_made = 0;
    recs_seen = 0;
    inflight  = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_drained(string phase);
    while (exp_recs.size() != 0 || exp_lines.size() != 0 || seg_q.size() != 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (exp_errs.size() != 0) begin
      fail($sformatf("%s: %0d error events missing", phase, exp_errs.size()));
    end
    if (inflight != 0) begin
      fail($sformatf("%s: %0d reads left in flight", phase, inflight));
    end
  endtask

  // Slot n holds the n-th buffer since reset
  task automatic flip_rob(int unsigned slot, int unsigned beat, int unsigned bit_index);
    case (beat)
      0: u_dut.u_rob.g_bank[0].u_ram.mem_q[slot][bit_index] ^= 1'b1;
      1: u_dut.u_rob.g_bank[1].u_ram.mem_q[slot][bit_index] ^= 1'b1;
      2: u_dut.u_rob.g_bank[2].u_ram.mem_q[slot][bit_index] ^= 1'b1;
      3: u_dut.u_rob.g_bank[3].u_ram.mem_q[slot][bit_index] ^= 1'b1;
      4: u_dut.u_rob.g_bank[4].u_ram.mem_q[slot][bit_index] ^= 1'b1;
      5: u_dut.u_rob.g_bank[5].u_ram.mem_q[slot][bit_index] ^= 1'b1;
      6: u_dut.u_rob.g_bank[6].u_ram.mem_q[slot][bit_index] ^= 1'b1;
      default: u_dut.u_rob.g_bank[7].u_ram.mem_q[slot][bit_index] ^= 1'b1;
    endcase
  endtask

  task automatic expect_ecc(err_code_e code, seg_t record);
    err_evt_t event_expected;
    event_expected.code  = code;
    event_expected.unit  = err_unit_e'(32'(UnitRd0) + Pipe);
    event_expected.queue = record.queue;
    event_expected.node  = record.node;
    exp_errs.push_back(event_expected);
  endtask

  function automatic int unsigned total(int unsigned counts [NumChannels]);
    int unsigned sum;
    sum = 0;
    foreach (counts[chan]) sum += counts[chan];
    return sum;
  endfunction

  task automatic clear_rates();
    window.delete();
    window_sum   = 0;
    window_best  = 0;
    inflight_max = 0;
  endtask

  initial begin
    longint start;
    int unsigned lines_start;
    int unsigned ar_before;
    real burst_rate;
    real line_rate;
    seg_t flipped [8];

    rst_n          = 1'b0;
    failures       = 0;
    cycle          = 0;
    salt           = 32'h1234_5678;
    force_err_chan = -1;
    interleave     = 1'b1;
    ar_ready_pct   = 80;
    r_valid_pct    = 80;
    seg_valid_pct  = 70;
    rec_ready_pct  = 70;
    line_ready_pct = 70;
    err_pct        = 2;
    set_latency(1, 300);
    clear_rates();
    reset_dut(5);

    // Random traffic with errors, interleaving and stalls, one burst per record
    add_random_records(1500, 85);
    wait_drained("random");
    $display("rd: random phase done, %0d records, %0d lines, %0d read errors, in flight max %0d",
             recs_seen, lines_seen, errs_seen, inflight_max);
    if (total(ar_count) != data_made) begin
      fail($sformatf("%0d bursts for %0d data records", total(ar_count), data_made));
    end

    // Responses with unknown IDs between good ones
    stray_pct = 1;
    add_random_records(600, 85);
    wait_drained("unknown ID");
    stray_pct = 0;
    $display("rd: unknown ID phase done, %0d strays sent, %0d events", strays_sent,
             unknown_seen);
    if (strays_sent == 0 || unknown_seen == 0 || unknown_seen > strays_sent ||
        unknown_seen < strays_sent / 2) begin
      fail($sformatf("%0d unknown ID events for %0d strays", unknown_seen, strays_sent));
    end

    // Records taken slowly while lines are always taken
    rec_ready_pct  = 3;
    line_ready_pct = 100;
    add_random_records(300, 70);
    wait_drained("record stall");
    rec_ready_pct  = 70;
    line_ready_pct = 70;
    $display("rd: record stall phase done");

    // Reset under traffic, then a record in the first clock after reset
    add_random_records(400, 85);
    repeat (700) @(posedge clk);
    reset_dut(3);
    seg_valid_pct = 100;
    add_random_records(300, 85);
    wait_drained("reset");
    $display("rd: reset phase done");

    // Burst acceptance and the in-flight limit at 300 clocks of latency
    err_pct        = 0;
    ar_ready_pct   = 100;
    r_valid_pct    = 100;
    rec_ready_pct  = 100;
    line_ready_pct = 0;
    set_latency(300, 300);
    clear_rates();
    for (int unsigned index = 0; index < 120; index++) begin
      add_record(make_record(SegData, chan_t'(index % NumChannels), 8, 8));
    end
    repeat (900) @(posedge clk);
    burst_rate = real'(window_best) / real'(RateWindow);
    $display("rd: burst phase, in flight max %0d, best %0d-clock window %0.2f beats per clock",
             inflight_max, RateWindow, burst_rate);
    if (inflight_max + SlotsPerNode <= ReadsInFlight) begin
      fail($sformatf("in flight reached %0d, limit %0d", inflight_max, ReadsInFlight));
    end
    if (burst_rate < 4.0) begin
      fail($sformatf("burst acceptance %0.2f beats per clock", burst_rate));
    end
    line_ready_pct = 100;
    wait_drained("burst");

    // Streaming at short latency: 3-beat buffers (64-byte frames) and 8-beat
    // buffers, measured once the reorder buffer has filled
    set_latency(4, 8);
    seg_valid_pct = 100;
    for (int unsigned size = 0; size < 2; size++) begin
      for (int unsigned index = 0; index < 8000; index++) begin
        add_record(make_record(SegData, chan_t'($urandom()), 1, (size == 0) ? 3 : 8));
      end
      repeat (3000) @(posedge clk);
      start       = cycle;
      lines_start = lines_seen;
      repeat (2000) @(posedge clk);
      line_rate = real'(lines_seen - lines_start) / real'(cycle - start);
      $display("rd: streaming %0d-beat buffers, %0.3f lines per clock", (size == 0) ? 3 : 8,
               line_rate);
      if (line_rate < ((size == 0) ? 0.80 : 0.90)) begin
        fail($sformatf("streaming rate %0.3f lines per clock", line_rate));
      end
      wait_drained("stream");
    end

    // Fifteen channels stalled, channel 0 keeps issuing
    set_latency(3000, 3000);
    lat_min[0] = 5;
    lat_max[0] = 20;
    seg_valid_pct = 100;
    ar_before = ar_count[0];
    for (int unsigned index = 0; index < 200; index++) begin
      add_record(make_record(
                 SegData,
                 chan_t'((index % 4 == 0) ? $urandom_range(
                     15, 1
                 ) : 0),
                 $urandom_range(
                     8, 1
                 ),
                 $urandom_range(
                     8, 1)
                 ));
    end
    repeat (1500) @(posedge clk);
    $display("rd: stall phase, channel 0 took %0d reads while fifteen channels stalled",
             ar_count[0] - ar_before);
    if (ar_count[0] - ar_before < 8) begin
      fail("channel 0 blocked behind stalled channels");
    end
    wait_drained("stall");

    // A channel whose memory takes no AR, as when writes and the other pipe
    // hold its 16 bursts: its queue fills, allocation waits on it, nothing is
    // lost, and everything completes once the memory takes ARs again
    set_latency(20, 40);
    ar_block[3] = 1'b1;
    ar_before   = ar_count[3];
    for (int unsigned index = 0; index < 60; index++) begin
      add_record(make_record(SegData, chan_t'((index % 3 == 0) ? 7 : 3), 1, $urandom_range(8, 1)));
    end
    queue_peak = 0;
    repeat (600) @(posedge clk);
    $display("rd: blocked channel phase, channel 3 queue peaked at %0d bursts, %0d ARs taken",
             queue_peak, ar_count[3] - ar_before);
    if (queue_peak != ctm_rd_pkg::ArQueueDepth || ar_count[3] != ar_before) begin
      fail("blocked channel queue did not fill to its depth");
    end
    ar_block[3] = 1'b0;
    wait_drained("blocked channel");

    // A long burst whose beats trickle in, interleaved with other bursts of
    // its channel, and an error on its beat 40. The reorder buffer wraps and
    // reuses the burst's first slot meanwhile, and only the buffer holding
    // the errored beat is marked.
    err_pct        = 0;
    r_pct[4]       = 3;
    line_ready_pct = 100;
    set_latency(20, 40);
    used_peak = 0;
    begin
      seg_t long_record;
      long_record            = make_record(SegData, chan_t'(4), 8, 8);
      long_record.first_slot = '0;
      force_err_chan         = 4;
      force_err_addr         = buffer_addr(long_record.node, slot_t'(5)) + chan_addr_t'(0);
      add_record(long_record);
      for (int unsigned index = 0; index < 4; index++) begin
        add_record(make_record(SegData, chan_t'(4), 1, 8));
      end
      for (int unsigned index = 0; index < ReorderSlots + 200; index++) begin
        add_record(make_record(SegData, chan_t'(8 + index % 8), 1, $urandom_range(8, 1)));
      end
    end
    wait_drained("late error");
    force_err_chan = -1;
    r_pct[4]       = 0;
    $display("rd: late error phase done, reorder buffer peaked at %0d slots", used_peak);
    if (used_peak != ReorderSlots) begin
      fail("the reorder buffer did not wrap during the long burst");
    end

    // Bit flips in reorder slots that have arrived but not drained: a single
    // flip is corrected and logged, a double flip marks its line with error
    err_pct        = 0;
    seg_valid_pct  = 100;
    rec_ready_pct  = 100;
    line_ready_pct = 0;
    set_latency(10, 20);
    reset_dut(3);
    for (int unsigned index = 0; index < 8; index++) begin
      flipped[index] = make_record(SegData, chan_t'(index), 1, 8);
      add_record(flipped[index]);
    end
    repeat (200) @(posedge clk);
    flip_rob(2, 1, 17);
    flip_rob(5, 6, 3);
    flip_rob(5, 6, 200);
    exp_lines[2 * 5 + 1].err = 1'b1;
    expect_ecc(ErrEccSingle, flipped[2]);
    expect_ecc(ErrEccDouble, flipped[5]);
    line_ready_pct = 100;
    wait_drained("reorder SECDED");
    $display("rd: reorder SECDED phase done, one beat corrected and one line marked");

    // One busy channel: its sixteen bursts are out and four more wait, while
    // later records to other channels issue and complete. They fit in the
    // reorder buffer together, so only the channel queues could hold them.
    set_latency(20, 40);
    lat_min[5] = 1500;
    lat_max[5] = 1500;
    start      = cycle;
    ar_before  = total(ar_count) - ar_count[5];
    for (int unsigned index = 0; index < 20; index++) begin
      add_record(make_record(SegData, chan_t'(5), 1, 8));
    end
    for (int unsigned index = 0; index < 150; index++) begin
      add_record(make_record(SegData, chan_t'(6 + index % 10), 1, $urandom_range(8, 1)));
    end
    repeat (1200) @(posedge clk);
    $display("rd: busy channel phase, %0d bursts to other channels while channel 5 waits",
             total(ar_count) - ar_count[5] - ar_before);
    if (total(ar_count) - ar_count[5] - ar_before < 150) begin
      fail("records behind a busy channel did not issue");
    end
    wait_drained("busy channel");

    if (failures == 0) begin
      $display("TEST PASSED rd");
    end
    $finish;
  end

  initial begin
    #2000000;
    fail("cycle limit");
  end

endmodule
