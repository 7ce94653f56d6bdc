// =============================================================================
// tb_rd.sv : read path testbench with reordering memory models
// =============================================================================

`ifdef TB_RD_D
module tb_rd_d;
`else
module tb_rd;
`endif

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  localparam int unsigned Pipe = 1;
  localparam int unsigned MaxBursts = 16;
  localparam int unsigned WatchdogIdle = 20000;
  localparam int unsigned RateWindow = 64;
  localparam int unsigned HoldClocks = ctm_rd_pkg::ReadBurstHold;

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
  logic   [            1:0] burst_packets;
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
    .burst_packets_i(burst_packets),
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
  chan_addr_t  force_err_end;
  int unsigned seg_gap;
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
    if (int'(chan) == force_err_chan && chan_addr_t'(addr + beat * 32) >= force_err_addr &&
        chan_addr_t'(addr + beat * 32) <= force_err_end) begin
      return key[21] ? AxiRespSlverr : AxiRespDecerr;
    end
    if ((key % 1000) < err_pct * 10) begin
      return key[20] ? AxiRespSlverr : AxiRespDecerr;
    end
    return AxiRespOkay;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI slaves, one per channel
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // Burst checker
  // ---------------------------------------------------------------------------
  // Every AR must start at a waiting data record of its channel and cover
  // records of that node that the burst rule allows to share a burst, in
  // slot order and up to the limit of the phase
  typedef struct {
    seg_t        record;
    int unsigned index;
  } data_rec_t;

  data_rec_t   data_exp      [NumChannels][$];
  int unsigned data_index;
  int unsigned burst_limit;
  logic [63:0] r_end_mask    [NumChannels][1 << AxiIdWidth];
  int unsigned ar_records;
  int unsigned ar_shared;
  int unsigned ar_multi;
  int unsigned ar_apart;
  int unsigned beats_dropped;
  int unsigned last_records  [NumChannels];

  // A whole packet of one buffer, the only record that shares a burst
  function automatic bit one_buffer_packet(seg_t record);
    return record.slots == 1 && record.pkt_first && record.pkt_last;
  endfunction

  function automatic bit joinable(data_rec_t first, data_rec_t prev, data_rec_t next);
    return one_buffer_packet(first.record) && one_buffer_packet(next.record) &&
           !prev.record.free_node && next.record.node == prev.record.node &&
           32'(next.record.first_slot) == 32'(prev.record.first_slot) + 1 &&
           next.index > prev.index;
  endfunction

  task automatic check_ar(int chan, axi_a_t request);
    data_rec_t   first;
    int          start;
    int unsigned records;
    int unsigned buffers;
    int unsigned kept;
    bit          found;
    logic [63:0] ends;
    int          picked[$];
    start = -1;
    foreach (data_exp[chan][index]) begin
      if (start < 0 &&
          request.addr == buffer_addr(data_exp[chan][index].record.node,
                                      data_exp[chan][index].record.first_slot)) begin
        start = index;
      end
    end
    if (start < 0) begin
      fail($sformatf("AR on channel %0d starts at no waiting record", chan));
      return;
    end
    first = data_exp[chan][start];
    picked.push_back(start);
    found   = 1'b0;
    buffers = int'(first.record.slots);
    records = 1;
    if (8 * (buffers - 1) + int'(first.record.last_beats) - 1 == int'(request.len)) begin
      found = 1'b1;
    end
    for (int index = start + 1; !found && records < 3 && index < data_exp[chan].size(); index++) begin
      if (joinable(first, data_exp[chan][picked[$]], data_exp[chan][index])) begin
        picked.push_back(index);
        records++;
        buffers++;
        if (8 * (buffers - 1) + int'(data_exp[chan][index].record.last_beats) - 1 ==
            int'(request.len)) begin
          found = 1'b1;
        end
      end
    end
    if (!found) begin
      fail($sformatf("AR on channel %0d of %0d beats matches no records", chan, request.len + 1));
      return;
    end
    if (records > burst_limit) begin
      fail($sformatf("AR over %0d records, limit %0d", records, burst_limit));
    end
    // Last kept beat of every buffer
    ends = '0;
    kept = 0;
    if (records == 1) begin
      for (int unsigned buffer = 0; buffer < first.record.slots; buffer++) begin
        ends[8*buffer+((buffer+1 == first.record.slots) ? int'(first.record.last_beats) - 1 : 7)] = 1'b1;
      end
      kept = int'(request.len) + 1;
      if (first.record.slots > 1) begin
        ar_multi++;
      end
    end else begin
      foreach (picked[index]) begin
        ends[8*index+int'(data_exp[chan][picked[index]].record.last_beats)-1] = 1'b1;
        kept += int'(data_exp[chan][picked[index]].record.last_beats);
      end
      ar_shared++;
      if (data_exp[chan][picked[$]].index - first.index != records - 1) begin
        ar_apart++;
      end
    end
    beats_dropped += int'(request.len) + 1 - kept;
    r_end_mask[chan][request.id] = ends;
    last_records[chan] = records;
    ar_records += records;
    for (int index = picked.size() - 1; index >= 0; index--) begin
      data_exp[chan].delete(picked[index]);
    end
  endtask

  // Bursts the rule forms from records sent back to back, or one per record
  function automatic int unsigned expected_bursts(seg_t records[$], int unsigned limit);
    int unsigned bursts;
    int unsigned open;
    bursts = 0;
    open   = 0;
    for (int index = 0; index < records.size(); index++) begin
      if (open != 0 && open < limit && one_buffer_packet(records[index]) &&
          one_buffer_packet(records[index-1]) && !records[index-1].free_node &&
          records[index].node == records[index-1].node &&
          32'(records[index].first_slot) == 32'(records[index-1].first_slot) + 1) begin
        open++;
      end else begin
        bursts++;
        open = one_buffer_packet(records[index]) ? 1 : limit;
      end
    end
    return bursts;
  endfunction

  int unsigned ar_count    [NumChannels];
  logic        [NumChannels-1:0] stray_shown;
  int unsigned ar_beats    [NumChannels];
  int unsigned strays_sent;
  int unsigned early_chan;
  int unsigned early_wanted;
  int unsigned early_sent;
  int unsigned early_hits;
  int unsigned early_misses;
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
    bit     early_shown;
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
        early_shown = 1'b0;
        slave_ar_ready <= 1'b0;
        slave_r_valid <= 1'b0;
      end else begin
        if (r_valid[chan] && r_ready[chan] && shown == -2) begin
          if (early_shown) begin
            if (ar_valid[chan] && !ar_ready[chan] && ar[chan].id == slave_r.id) begin
              early_hits++;
            end else begin
              early_misses++;
            end
            early_shown = 1'b0;
          end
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
          check_ar(chan, ar[chan]);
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
          if (int'(early_chan) == chan && early_sent < early_wanted && ar_valid[chan] &&
              !ar_ready[chan]) begin
            // Stray on the ID of the AR that waits
            slave_r.id <= ar[chan].id;
            slave_r.resp <= AxiRespOkay;
            slave_r.last <= 1'b1;
            slave_r.data <= {8{$urandom()}};
            slave_r_valid <= 1'b1;
            slave_stray <= 1'b1;
            shown = -2;
            early_shown = 1'b1;
            early_sent++;
          end else if (stray_pct != 0 && chance(stray_pct)) begin
            axi_id_t stray;
            bit      clash;
            // Half of the strays use an idle tag, half set bits above the tag
            stray = axi_id_t'({pipe_t'(Pipe), 3'($urandom_range(1)) * 3'($urandom_range(7, 1)),
                               4'($urandom())});
            clash = ar_valid[chan] && (ar[chan].id == stray);
            // A stray on an idle tag is sent only while an AR waits. Otherwise
            // the block may grant an AR on that tag in this very clock, and the
            // stray would be a beat of that read if the memory took the AR first.
            if ((stray[AxiIdWidth-2:ctm_rd_pkg::ReadTagWidth] == '0) && !ar_valid[chan]) begin
              clash = 1'b1;
            end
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
  int unsigned gap_left;

  function automatic seg_t make_record(seg_kind_e kind, chan_t chan, int unsigned slots,
                                       int unsigned last_beats);
    seg_t record;
    record            = '0;
    record.kind       = kind;
    record.node       = {chan, node_index_t'($urandom())};
    record.first_slot = slot_t'($urandom_range(SlotsPerNode - slots));
    record.slots      = slot_count_t'(slots);
    record.last_beats = beats_t'(last_beats);
    record.pkt_first  = (slots == 1) ? 1'b1 : 1'($urandom());
    record.pkt_last   = (slots == 1) ? 1'b1 : 1'($urandom());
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
      data_exp[node_chan(record.node)].push_back('{record, data_index});
      data_index++;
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

  // Records over consecutive slots of one node, most of one buffer
  task automatic add_node_run(chan_t chan, int unsigned multi_pct, ref seg_t made[$]);
    node_t node;
    int unsigned slot;
    node = {chan, node_index_t'($urandom())};
    slot = 0;
    while (slot < SlotsPerNode) begin
      seg_t        record;
      int unsigned slots;
      bit          last;
      slots = 1;
      if (SlotsPerNode - slot >= 2 && chance(multi_pct)) begin
        slots = $urandom_range((SlotsPerNode - slot >= 3) ? 3 : 2, 2);
      end
      record            = make_record(SegData, chan, slots, $urandom_range(8, 1));
      record.node       = node;
      record.first_slot = slot_t'(slot);
      // The part of a longer packet in one buffer of this node
      if (slots == 1 && chance(10)) begin
        record.pkt_first = 1'b0;
        record.pkt_last  = 1'(chance(50));
      end
      // Half of the runs free their node with the last record
      last             = (slot + slots == SlotsPerNode) || chance(10);
      record.free_node = last && chance(50);
      add_record(record);
      made.push_back(record);
      slot += slots;
      if (last) begin
        break;
      end
    end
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
        gap_left = seg_gap;
      end
      if (!(seg_valid && !seg_ready)) begin
        if (gap_left != 0) begin
          gap_left--;
          seg_valid <= 1'b0;
        end else if (seg_q.size() > 0 && chance(seg_valid_pct)) begin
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
  int unsigned unknown_chan [NumChannels];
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
          if (r_end_mask[chan][r[chan].id][r_count[chan][r[chan].id]]) begin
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
        if (err.queue != '0 || node_index_t'(err.node) != '0) begin
          fail("unknown ID event with a queue or node index");
        end
        unknown_seen++;
        unknown_chan[node_chan(err.node)]++;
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
    foreach (data_exp[chan]) data_exp[chan].delete();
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

  // ---------------------------------------------------------------------------
  // Shared burst phases
  // ---------------------------------------------------------------------------
  // Records three clocks apart join, and the reorder buffer, which drains one
  // line per clock, never fills, so the bursts follow from the records alone
  task automatic stream_defaults();
    seg_gap        = 2;
    err_pct        = 0;
    stray_pct      = 0;
    ar_ready_pct   = 100;
    r_valid_pct    = 100;
    seg_valid_pct  = 100;
    rec_ready_pct  = 100;
    line_ready_pct = 100;
    force_err_chan = -1;
    foreach (ar_block[chan]) ar_block[chan] = 1'b0;
    foreach (r_pct[chan]) r_pct[chan] = 0;
    set_latency(20, 80);
  endtask

  task automatic check_bursts(string phase, int unsigned ar_start, int unsigned expected);
    if (total(ar_count) - ar_start != expected) begin
      fail($sformatf("%s: %0d bursts, the rule gives %0d", phase, total(ar_count) - ar_start,
                     expected));
    end
  endtask

  // Runs of records in one node, with errors on kept and dropped beats
  task automatic phase_shared();
    seg_t        made       [$];
    int unsigned ar_start;
    int unsigned shared;
    int unsigned dropped;
    int unsigned multi;
    stream_defaults();
    err_pct = 2;
    ar_start  = total(ar_count);
    shared  = ar_shared;
    dropped = beats_dropped;
    multi   = ar_multi;
    for (int unsigned run = 0; run < 300; run++) begin
      add_node_run(chan_t'($urandom()), 25, made);
    end
    wait_drained("shared");
    check_bursts("shared", ar_start, expected_bursts(made, burst_limit));
    $display("rd: shared phase done, %0d records in %0d bursts, %0d shared, %0d beats dropped, %0d multi-buffer bursts",
             made.size(), total(ar_count) - ar_start, ar_shared - shared, beats_dropped - dropped,
             ar_multi - multi);
    if (ReadBurstPackets > 1 && (ar_shared == shared || beats_dropped == dropped)) begin
      fail("no shared burst with dropped beats");
    end
    if (ar_multi == multi) begin
      fail("no record of two or more buffers");
    end
  endtask

  // Records two and HoldClocks clocks apart join, one and four clocks more
  // do not
  task automatic phase_gaps();
    int unsigned gaps[4] = '{1, HoldClocks - 1, HoldClocks, HoldClocks + 3};
    stream_defaults();
    foreach (gaps[index]) begin
      seg_t        made   [$];
      int unsigned ar_start;
      ar_start  = total(ar_count);
      seg_gap = gaps[index];
      for (int unsigned run = 0; run < 20; run++) begin
        add_node_run(chan_t'($urandom()), 0, made);
      end
      wait_drained("gaps");
      check_bursts($sformatf("records %0d clocks apart", seg_gap + 1), ar_start,
                   expected_bursts(made, (seg_gap < HoldClocks) ? burst_limit : 1));
    end
    seg_gap = 0;
    $display("rd: gap phase done");
  endtask

  // Runs of four nodes interleaved record by record, as the operations of
  // several queues arrive, join within each node
  task automatic phase_interleaved();
    seg_t        made  [$];
    seg_t        runs  [4][$];
    int unsigned ar_start;
    int unsigned apart;
    int unsigned expected;
    stream_defaults();
    ar_start = total(ar_count);
    apart    = ar_apart;
    expected = 0;
    for (int unsigned round = 0; round < 40; round++) begin
      int unsigned left;
      for (int unsigned run = 0; run < 4; run++) begin
        node_t node;
        runs[run].delete();
        node = {chan_t'($urandom()), node_index_t'($urandom())};
        for (int unsigned slot = 0; slot < SlotsPerNode; slot++) begin
          seg_t record;
          record            = make_record(SegData, node_chan(node), 1, $urandom_range(3, 1));
          record.node       = node;
          record.first_slot = slot_t'(slot);
          record.free_node  = (slot == SlotsPerNode - 1) && chance(50);
          runs[run].push_back(record);
        end
        expected += expected_bursts(runs[run], burst_limit);
      end
      do begin
        left = 0;
        for (int unsigned run = 0; run < 4; run++) begin
          for (int unsigned count = $urandom_range(3, 1); count > 0 && runs[run].size() != 0;
               count--) begin
            add_record(runs[run][0]);
            made.push_back(runs[run].pop_front());
          end
          left += runs[run].size();
        end
      end while (left != 0);
    end
    wait_drained("interleaved");
    check_bursts("interleaved", ar_start, expected);
    $display("rd: interleaved phase done, %0d records in %0d bursts, %0d over records apart",
             made.size(), total(ar_count) - ar_start, ar_apart - apart);
    if (ReadBurstPackets > 1 && ar_apart == apart) begin
      fail("no burst over records apart");
    end
  endtask

  // Three 64-byte packets in one node with an error on a kept beat of the
  // middle one, on a dropped beat, and on every beat
  task automatic phase_errors();
    string cases[3] = '{"kept beat", "dropped beat", "every beat"};
    stream_defaults();
    foreach (cases[index]) begin
      node_t node;
      node           = {chan_t'(4), node_index_t'($urandom())};
      case (index)
        0:       error_window(node, 1, 1, 1, 1);
        1:       error_window(node, 1, 5, 1, 5);
        default: error_window(node, 0, 0, 2, 7);
      endcase
      for (int unsigned slot = 0; slot < 3; slot++) begin
        add_record(node_record(node, slot, 1, 1'b0));
      end
      wait_drained(cases[index]);
      $display("rd: error on a %s done, %0d read errors so far", cases[index], errs_seen);
    end
    force_err_chan = -1;
  endtask

  // A one-buffer packet of a node record at a given slot
  // Errors on the beats of one node from one slot and beat to another
  task automatic error_window(node_t node, int unsigned first_slot, int unsigned first_beat,
                              int unsigned last_slot, int unsigned last_beat);
    force_err_chan = node_chan(node);
    force_err_addr = buffer_addr(node, slot_t'(first_slot)) + chan_addr_t'(first_beat * 32);
    force_err_end  = buffer_addr(node, slot_t'(last_slot)) + chan_addr_t'(last_beat * 32);
  endtask

  function automatic seg_t node_record(node_t node, int unsigned slot, int unsigned slots,
                                       bit free_node);
    seg_t record;
    record            = make_record(SegData, node_chan(node), slots, 3);
    record.node       = node;
    record.first_slot = slot_t'(slot);
    record.pkt_first  = 1'b1;
    record.pkt_last   = 1'b1;
    record.free_node  = free_node;
    return record;
  endfunction

  // Waits for the bursts of a channel once the last record is taken
  task automatic expect_bursts_by(string name, int unsigned chan, int unsigned ar_start,
                                  int unsigned bursts, int unsigned bound);
    int unsigned delay;
    wait (seg_q.size() == 0);
    delay = 0;
    while (ar_count[chan] < ar_start + bursts && delay < HoldClocks + 40) begin
      @(posedge clk);
      delay++;
    end
    $display("rd: %s, %0d bursts %0d clocks after the last record", name, bursts, delay);
    if (delay > bound) begin
      fail($sformatf("%s: bursts %0d clocks after the last record", name, delay));
    end
  endtask

  // A burst that can no longer grow leaves at once: a one-buffer packet
  // followed in its node by a packet of three buffers or by a packet that
  // skips a slot, and a packet whose node is freed behind it
  task automatic phase_passed();
    node_t       node;
    int unsigned ar_start;
    stream_defaults();
    set_latency(20, 40);
    for (int unsigned round = 0; round < 4; round++) begin
      node     = {chan_t'(7), node_index_t'($urandom())};
      ar_start = ar_count[7];
      add_record(node_record(node, 2, 1, 1'b0));
      add_record(node_record(node, 3, 3, 1'b0));
      expect_bursts_by("three-buffer packet behind a one-buffer packet", 7, ar_start, 2, 10);
      wait_drained("three-buffer packet behind");

      node     = {chan_t'(7), node_index_t'($urandom())};
      ar_start = ar_count[7];
      add_record(node_record(node, 0, 1, 1'b0));
      add_record(node_record(node, 2, 1, 1'b0));
      expect_bursts_by("packet behind a skipped slot", 7, ar_start, 1, 10);
      wait_drained("skipped slot");

      node     = {chan_t'(7), node_index_t'($urandom())};
      ar_start = ar_count[7];
      add_record(node_record(node, 0, 1, 1'b0));
      add_record(node_record(node, 1, 1, 1'b1));
      expect_bursts_by("node freed behind its second packet", 7, ar_start, 1, 10);
      wait_drained("node freed");
      if (ReadBurstPackets > 1 && last_records[7] != 2) begin
        fail("freed node did not share its burst");
      end
    end
    $display("rd: passed burst phase done");
  endtask

  // Every entry open and a record for a full channel queue: no entry is
  // pushed early, since the record could not take it
  task automatic phase_evict_blocked();
    int unsigned ar_start;
    stream_defaults();
    set_latency(20, 40);
    ar_block[9] = 1'b1;
    for (int unsigned index = 0; index < ctm_rd_pkg::ArQueueDepth + 1; index++) begin
      add_record(make_record(SegData, chan_t'(9), 1, 3));
    end
    repeat (100) @(posedge clk);
    if (32'(u_dut.g_chan[9].u_chan.req_count) != ctm_rd_pkg::ArQueueDepth) begin
      fail("channel 9 queue not full");
    end
    ar_start = total(ar_count) - ar_count[9];
    seg_gap  = 0;
    for (int unsigned index = 0; index < ctm_rd_pkg::OpenBurstsShared; index++) begin
      node_t node;
      node = {chan_t'((index < 9) ? index : index + 1), node_index_t'(index + 100)};
      if (index >= NumChannels - 1) begin
        node = {chan_t'(index - NumChannels + 1), node_index_t'(index + 100)};
      end
      add_record(node_record(node, 0, 1, 1'b0));
    end
    add_record(make_record(SegData, chan_t'(9), 1, 3));
    wait (seg_q.size() == 0);
    repeat (2) @(posedge clk);
    repeat (20) @(posedge clk);
    $display("rd: blocked record with every entry open, %0d bursts in the next 20 clocks",
             total(ar_count) - ar_count[9] - ar_start);
    if (ReadBurstPackets > 1 && total(ar_count) - ar_count[9] != ar_start) begin
      fail("open burst pushed for a record that could not be allocated");
    end
    ar_block[9] = 1'b0;
    wait_drained("blocked record with every entry open");
  endtask

  // Two nodes interleaved record by record with an error on a record reached
  // through the slot of a record end: a kept beat of the second and of the
  // third record, and every beat of the second. Only the buffer of that
  // packet ends with error.
  task automatic phase_joined_error();
    string cases[3] = '{"kept beat, second record", "kept beat, third record",
                        "every beat, second record"};
    stream_defaults();
    set_latency(20, 40);
    foreach (cases[index]) begin
      node_t       node;
      node_t       other;
      int unsigned apart;
      int unsigned errors;
      node           = {chan_t'(4), node_index_t'($urandom())};
      other          = {chan_t'(5), node_index_t'($urandom())};
      case (index)
        0:       error_window(node, 1, 1, 1, 1);
        1:       error_window(node, 2, 2, 2, 2);
        default: error_window(node, 1, 0, 1, 7);
      endcase
      apart  = ar_apart;
      errors = errs_seen;
      for (int unsigned slot = 0; slot < 3; slot++) begin
        add_record(node_record(node, slot, 1, 1'b0));
        if (slot < 2) begin
          add_record(node_record(other, slot, 1, 1'b0));
        end
      end
      wait_drained(cases[index]);
      $display("rd: error on a joined record, %s done", cases[index]);
      if (ReadBurstPackets > 1 && ar_apart == apart) begin
        fail($sformatf("%s: no burst over records apart", cases[index]));
      end
      if (errs_seen != errors + 1) begin
        fail($sformatf("%s: %0d read errors", cases[index], errs_seen - errors));
      end
    end
    force_err_chan = -1;
  endtask

  // A shared burst held 300 clocks with release records of its node and a
  // flush marker behind it
  task automatic phase_flush();
    node_t node;
    seg_t  marker;
    stream_defaults();
    lat_min[6] = 300;
    lat_max[6] = 300;
    node       = {chan_t'(6), node_index_t'($urandom())};
    for (int unsigned slot = 0; slot < 3; slot++) begin
      seg_t record;
      record            = make_record(SegData, chan_t'(6), 1, $urandom_range(8, 1));
      record.node       = node;
      record.first_slot = slot_t'(slot);
      record.free_node  = 1'b0;
      add_record(record);
    end
    for (int unsigned slot = 0; slot < 2; slot++) begin
      seg_t release_record;
      release_record      = make_record(SegRelease, chan_t'(6), 1, 8);
      release_record.node = node;
      add_record(release_record);
    end
    marker = make_record(SegMarker, chan_t'(6), 1, 8);
    add_record(marker);
    add_random_records(100, 60);
    wait_drained("flush");
    $display("rd: flush phase done");
  endtask

  // End lists of a burst, legal and not, given to the end check of a read
  // channel (ends_ok, the condition of the chan_req_ends and chan_head_ends
  // assertions). A push of an illegal list would fire the assertion and end
  // the test, so the check is called directly. It must agree with the rule:
  // every end before the last buffer, the first at buffer 0, and each later
  // end behind a valid earlier one in a higher buffer.
  task automatic phase_end_list();
    ctm_rd_pkg::rd_req_t probe_req;
    int unsigned         rejected;
    int unsigned         accepted;
    logic                checked;
    rejected = 0;
    accepted = 0;
    for (int unsigned trial = 0; trial < 4000; trial++) begin
      logic expected;
      probe_req         = '0;
      probe_req.buffers = slot_count_t'($urandom_range(1, SlotsPerNode));
      for (int unsigned index = 0; index < ctm_rd_pkg::BurstEnds; index++) begin
        probe_req.ends[index].valid  = ($urandom_range(0, 2) != 0);
        probe_req.ends[index].buffer = ($urandom_range(0, 1) == 0) ? slot_t'(index) :
                                                                     slot_t'($urandom());
        probe_req.ends[index].last_beat = ctm_rd_pkg::beat_index_t'($urandom());
      end
      expected = 1'b1;
      for (int unsigned index = 0; index < ctm_rd_pkg::BurstEnds; index++) begin
        if (probe_req.ends[index].valid) begin
          if (int'(probe_req.ends[index].buffer) + 1 >= int'(probe_req.buffers)) begin
            expected = 1'b0;
          end
          if (index == 0 && probe_req.ends[0].buffer != '0) begin
            expected = 1'b0;
          end
          if (index > 0 && (!probe_req.ends[index-1].valid ||
                            probe_req.ends[index].buffer <= probe_req.ends[index-1].buffer)) begin
            expected = 1'b0;
          end
        end
      end
      checked = u_dut.g_chan[0].u_chan.ends_ok(probe_req.ends, probe_req.buffers);
      if (checked !== expected) begin
        fail($sformatf("end list check gave %0b, the rule %0b", checked, expected));
      end
      if (expected) begin
        accepted++;
      end else begin
        rejected++;
      end
    end
    $display("rd: end list phase done, %0d lists accepted, %0d rejected", accepted, rejected);
  endtask

  // Reset while shared bursts are in flight. The memory models drop their
  // bursts in reset, so no beat of an earlier burst returns after it.
  task automatic phase_reset();
    seg_t made[$];
    stream_defaults();
    set_latency(100, 200);
    for (int unsigned run = 0; run < 40; run++) begin
      add_node_run(chan_t'($urandom()), 10, made);
    end
    repeat (150) @(posedge clk);
    reset_dut(3);
    for (int unsigned run = 0; run < 30; run++) begin
      add_node_run(chan_t'($urandom()), 10, made);
    end
    wait_drained("reset in a burst");
    $display("rd: reset in a burst done");
  endtask

  // An open burst leaves after its hold while the next record waits for a
  // full channel queue
  task automatic phase_blocked_close();
    node_t       node;
    int unsigned delay;
    int unsigned ar_start;
    stream_defaults();
    set_latency(20, 40);
    ar_block[9] = 1'b1;
    for (int unsigned index = 0; index < ctm_rd_pkg::ArQueueDepth + 1; index++) begin
      add_record(make_record(SegData, chan_t'(9), 1, 3));
    end
    repeat (100) @(posedge clk);
    if (32'(u_dut.g_chan[9].u_chan.req_count) != ctm_rd_pkg::ArQueueDepth) begin
      fail("channel 9 queue not full");
    end
    ar_start = ar_count[2];
    node   = {chan_t'(2), node_index_t'($urandom())};
    for (int unsigned slot = 0; slot < 2; slot++) begin
      seg_t record;
      record            = make_record(SegData, chan_t'(2), 1, 3);
      record.node       = node;
      record.first_slot = slot_t'(slot);
      record.free_node  = 1'b0;
      add_record(record);
    end
    add_record(make_record(SegData, chan_t'(9), 1, 3));
    wait (seg_q.size() == 0);
    delay = 0;
    while (ar_count[2] == ar_start && delay < HoldClocks + 40) begin
      @(posedge clk);
      delay++;
    end
    $display("rd: blocked channel close, AR on channel 2 %0d clocks after the next record", delay);
    if (delay > HoldClocks + 4) begin
      fail($sformatf("burst waited %0d clocks behind a full channel queue", delay));
    end
    ar_block[9] = 1'b0;
    wait_drained("blocked close");
  endtask

  // A joinable record held by a full reorder buffer: the open burst leaves
  // after the hold and the record takes a burst of its own
  task automatic phase_rob_full_hold();
    node_t       node;
    int unsigned free;
    int unsigned delay;
    int unsigned ar_start;
    stream_defaults();
    set_latency(10, 20);
    line_ready_pct = 0;
    for (int unsigned index = 0; index < ReorderSlots / SlotsPerNode - 1; index++) begin
      add_record(make_record(SegData, chan_t'(index % 12), 8, 8));
    end
    for (int unsigned round = 0; round < 6; round++) begin
      repeat (600) @(posedge clk);
      free = ReorderSlots - 32'(u_dut.u_rob.used_q);
      if (free <= 1) begin
        break;
      end
      for (int unsigned index = 0; index < free - 1; index++) begin
        add_record(make_record(SegData, chan_t'(index % 12), 1, 8));
      end
    end
    if (free != 1) begin
      fail($sformatf("reorder buffer left with %0d free slots", free));
    end
    ar_start = ar_count[12];
    node   = {chan_t'(12), node_index_t'($urandom())};
    for (int unsigned slot = 0; slot < 2; slot++) begin
      seg_t record;
      record            = make_record(SegData, chan_t'(12), 1, 3);
      record.node       = node;
      record.first_slot = slot_t'(slot);
      record.free_node  = 1'b0;
      add_record(record);
    end
    wait (seg_q.size() == 0);
    delay = 0;
    while (ar_count[12] == ar_start && delay < HoldClocks + 40) begin
      @(posedge clk);
      delay++;
    end
    repeat (50) @(posedge clk);
    $display("rd: full reorder buffer, burst left %0d clocks after its record", delay);
    if (ar_count[12] != ar_start + 1 || last_records[12] != 1) begin
      fail("held burst did not leave alone");
    end
    line_ready_pct = 100;
    wait_drained("reorder buffer full");
  endtask

  // A stray beat with RLAST on the ID of an AR that the block presents and the
  // memory holds back. The beat must be dropped and logged as an unknown ID of
  // its channel, and the lines must carry the burst's own beats that follow.
  task automatic phase_early_stray();
    int unsigned slots [4] = '{1, 1, 1, 3};
    int unsigned beats [4] = '{1, 3, 8, 8};
    int unsigned chan;
    int unsigned rounds;
    int unsigned hits;
    int unsigned events;
    int unsigned events_all;
    stream_defaults();
    set_latency(4, 20);
    chan       = 10;
    rounds     = 0;
    hits       = early_hits;
    events     = unknown_chan[chan];
    events_all = unknown_seen;
    early_chan = chan;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      foreach (slots[index]) begin
        ar_block[chan] = 1'b1;
        repeat (2) @(posedge clk);
        add_record(make_record(SegData, chan_t'(chan), slots[index], beats[index]));
        wait (ar_valid[chan]);
        early_wanted++;
        wait (early_hits + early_misses == early_wanted);
        repeat (8) @(posedge clk);
        ar_block[chan] = 1'b0;
        wait_drained("stray before its AR is taken");
        rounds++;
      end
    end
    early_chan = NumChannels;
    $display("rd: stray before its AR is taken, %0d strays, %0d while the AR waited, %0d unknown ID events on channel %0d",
             early_sent, early_hits - hits, unknown_chan[chan] - events, chan);
    if (early_hits - hits != rounds || early_misses != 0) begin
      fail($sformatf("%0d of %0d strays taken while their AR waited", early_hits - hits, rounds));
    end
    if (unknown_chan[chan] - events != rounds || unknown_seen - events_all != rounds) begin
      fail($sformatf("%0d unknown ID events on channel %0d and %0d in all for %0d strays",
                     unknown_chan[chan] - events, chan, unknown_seen - events_all, rounds));
    end
  endtask

  // Sharing turned off by the register
  task automatic phase_sharing_off();
    seg_t        made  [$];
    int unsigned ar_start;
    int unsigned shared;
    stream_defaults();
    burst_packets = 2'd1;
    burst_limit   = 1;
    ar_start        = total(ar_count);
    shared        = ar_shared;
    for (int unsigned run = 0; run < 100; run++) begin
      add_node_run(chan_t'($urandom()), 10, made);
    end
    wait_drained("sharing off");
    check_bursts("sharing off", ar_start, made.size());
    if (ar_shared != shared) begin
      fail("shared burst with sharing off");
    end
    burst_packets = 2'(ReadBurstPackets);
    burst_limit   = ReadBurstPackets;
    $display("rd: sharing off phase done, %0d records in %0d bursts", made.size(),
             total(ar_count) - ar_start);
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
    early_chan     = NumChannels;
    cycle          = 0;
    salt           = 32'h1234_5678;
    force_err_chan = -1;
    interleave     = 1'b1;
    burst_packets  = 2'(ReadBurstPackets);
    burst_limit    = ReadBurstPackets;
    seg_gap        = 0;
    gap_left       = 0;
    data_index     = 0;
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
    if (ar_records != data_made) begin
      fail($sformatf("bursts over %0d records for %0d data records", ar_records, data_made));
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
      force_err_end          = force_err_addr;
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

    phase_shared();
    phase_interleaved();
    phase_gaps();
    phase_errors();
    phase_joined_error();
    phase_passed();
    phase_flush();
    phase_reset();
    phase_blocked_close();
    phase_evict_blocked();
    phase_rob_full_hold();
    phase_sharing_off();
    phase_early_stray();
    phase_end_list();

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
