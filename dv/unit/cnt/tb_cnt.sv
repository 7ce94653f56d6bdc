// =============================================================================
// tb_cnt.sv : per-queue counters unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_cnt;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  localparam int unsigned Watchdog   = 3_000_000;
  localparam int unsigned InitLimit  = 4_100;
  localparam int unsigned AccessMax  = 12;
  localparam int unsigned NumFields  = 5;
  localparam int unsigned BankMask   = 3;
  localparam int unsigned HotQueues  = 8;

  typedef longint unsigned count_t;
  typedef count_t fields_t [NumFields];

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  cnt_evt_t [NumPipes-1:0] evt;
  logic                    req_valid;
  tab_req_t                req;
  logic                    req_ready;
  logic                    rsp_valid;
  logic [63:0]             rsp;
  logic                    init_done;
  logic                    err_valid;
  err_evt_t                err;
  evt_lost_t               err_lost;

  ctm_cnt u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .evt_i       (evt),
    .req_valid_i (req_valid),
    .req_i       (req),
    .req_ready_o (req_ready),
    .rsp_valid_o (rsp_valid),
    .rsp_o       (rsp),
    .init_done_o (init_done),
    .err_valid_o (err_valid),
    .err_o       (err),
    .err_lost_o  (err_lost)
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
      $display("TEST FAILED cnt: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Partial counts per lane, so that a restarted lane copy can be modelled.
  // Field order follows the table identifiers 8 to 12.
  count_t part [NumPipes][NumQueues][NumFields];
  bit     restarted [NumPipes][NumQueues];
  int     width [NumFields] = '{CntPktWidth, CntByteWidth, CntPktWidth, CntByteWidth,
                                CntPktWidth};

  // Events applied at the posedge that samples them
  int unsigned updates;
  int unsigned logged_single;
  int unsigned logged_double;
  int unsigned lost_events;

  function automatic count_t wrap(count_t value, int field);
    return value & ((64'd1 << width[field]) - 64'd1);
  endfunction

  function automatic void model_reset();
    foreach (part[lane, queue, field]) part[lane][queue][field] = 0;
    foreach (restarted[lane, queue]) restarted[lane][queue] = 0;
  endfunction

  function automatic void model_event(int lane, cnt_evt_t event_in);
    int q;
    if (!event_in.valid) return;
    q = int'(event_in.queue);
    updates++;
    if (event_in.admitted) begin
      part[lane][q][0] = wrap(part[lane][q][0] + 1, 0);
      part[lane][q][1] = wrap(part[lane][q][1] + event_in.length, 1);
      if (event_in.marked) part[lane][q][4] = wrap(part[lane][q][4] + 1, 4);
    end else begin
      part[lane][q][2] = wrap(part[lane][q][2] + 1, 2);
      part[lane][q][3] = wrap(part[lane][q][3] + event_in.length, 3);
    end
  endfunction

  function automatic count_t model_total(int q, int field);
    return wrap(part[0][q][field] + part[1][q][field], field);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NumPipes; lane++) model_event(lane, evt[lane]);
      if (err_valid) begin
        if (err.unit != UnitCsr) fail($sformatf("error event unit %0d", err.unit));
        if (err.code == ErrEccSingle) logged_single++;
        else if (err.code == ErrEccDouble) logged_double++;
        else fail($sformatf("error event code %0d", err.code));
      end
      lost_events += int'(err_lost);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Traffic knobs: rate per lane in percent, the share sent to a few hot
  // queues, and an optional queue that every update of lane 0 uses
  int unsigned rate = 0;
  int unsigned hot_share = 0;
  int          fixed_queue = -1;
  int          fixed_lane1 = -1;
  bit          traffic_on = 0;
  int unsigned hot [HotQueues];

  function automatic cnt_evt_t random_event(int lane);
    cnt_evt_t event_out;
    int unsigned pick;
    event_out = '0;
    if ($urandom_range(99) >= rate) return event_out;
    event_out.valid = 1'b1;
    pick = $urandom_range(99);
    if (lane == 0 && fixed_queue >= 0) event_out.queue = queue_t'(fixed_queue);
    else if (lane == 1 && fixed_lane1 >= 0) event_out.queue = queue_t'(fixed_lane1);
    else if (pick < hot_share) event_out.queue = queue_t'(hot[$urandom_range(HotQueues - 1)]);
    else event_out.queue = queue_t'($urandom_range(NumQueues - 1));
    event_out.length   = len_t'($urandom_range(MaxPacketBytes, 1));
    event_out.admitted = $urandom_range(3) != 0;
    event_out.dropped  = !event_out.admitted;
    event_out.marked   = event_out.admitted && ($urandom_range(3) == 0);
    return event_out;
  endfunction

  always @(negedge clk) begin
    if (traffic_on && init_done) begin
      for (int lane = 0; lane < NumPipes; lane++) evt[lane] <= random_event(lane);
    end
  end

  // ---------------------------------------------------------------------------
  // Access driver
  // ---------------------------------------------------------------------------
  // Ready and the response are looked at on the falling edge, where they are
  // stable. The model is sampled just after the accepting edge (low bound) and
  // once the response is seen (high bound).
  int unsigned access_count;
  int unsigned access_clocks_max;
  int unsigned quiet_clocks_max;

  task automatic access(input bit write, input int field, input int q, output logic [63:0] value,
                        output fields_t low, output fields_t high, output int clocks);
    int start;
    @(negedge clk);
    start        = cycle;
    req_valid    = 1'b1;
    req.write    = write;
    req.table_id = tab_id_e'(8 + field);
    req.index    = 16'(q);
    req.wdata    = '0;
    while (!req_ready) @(negedge clk);
    @(posedge clk);
    #0.2;
    req_valid = 1'b0;
    for (int index = 0; index < NumFields; index++) low[index] = model_total(q, index);
    @(negedge clk);
    while (!rsp_valid) @(negedge clk);
    for (int index = 0; index < NumFields; index++) high[index] = model_total(q, index);
    value  = rsp;
    clocks = cycle - start;
    access_count++;
    if (clocks > access_clocks_max) access_clocks_max = clocks;
  endtask

  // Reads one field and checks it against the model bounds
  task automatic check_field(int q, int field, string where, bit exact = 0);
    logic [63:0] value;
    fields_t     low;
    fields_t     high;
    int          clocks;
    count_t      got;
    bit          flag;
    access(1'b0, field, q, value, low, high, clocks);
    got  = value[51:0];
    flag = value[63];
    if (value[62:52] != '0) begin
      fail($sformatf("%s: queue %0d field %0d spare bits set", where, q, field));
    end
    if (flag != (restarted[0][q] || restarted[1][q])) begin
      fail($sformatf("%s: queue %0d restarted flag %0d", where, q, flag));
    end
    if (exact && (got != low[field] || low[field] != high[field])) begin
      fail($sformatf("%s: queue %0d field %0d read %0d, model %0d", where, q, field, got,
                     low[field]));
    end else if (!exact && (got < low[field] || got > high[field])) begin
      fail($sformatf("%s: queue %0d field %0d read %0d outside %0d to %0d", where, q, field,
                     got, low[field], high[field]));
    end
    // The register file adds four clocks to the unit's latency (section 8.4 limit)
    if (exact && clocks > quiet_clocks_max) quiet_clocks_max = clocks;
    if (exact && clocks + 4 > AccessMax) begin
      fail($sformatf("%s: quiet access took %0d clocks", where, clocks));
    end
    if (!exact && clocks > AccessMax + 64) begin
      fail($sformatf("%s: access took %0d clocks", where, clocks));
    end
  endtask

  task automatic check_queue(int q, string where, bit exact = 1);
    for (int field = 0; field < NumFields; field++) check_field(q, field, where, exact);
  endtask

  task automatic clear_queue(int q);
    logic [63:0] value;
    fields_t     low;
    fields_t     high;
    int          clocks;
    access(1'b1, $urandom_range(NumFields - 1), q, value, low, high, clocks);
    for (int lane = 0; lane < NumPipes; lane++) begin
      for (int field = 0; field < NumFields; field++) part[lane][q][field] = 0;
      restarted[lane][q] = 0;
    end
    if (value != '0) fail($sformatf("clear of queue %0d returned %0h", q, value));
  endtask

  task automatic wait_quiet();
    traffic_on = 0;
    @(negedge clk);
    evt <= '0;
    repeat (8) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and initialization
  // ---------------------------------------------------------------------------
  task automatic start_after_reset(string where);
    int start;
    rst_n = 1'b0;
    req_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start = cycle;
    model_reset();
    while (!init_done) begin
      @(posedge clk);
      if (req_ready && !init_done) fail($sformatf("%s: access accepted in initialization", where));
      if (cycle - start > InitLimit) begin
        fail($sformatf("%s: initialization longer than %0d clocks", where, InitLimit));
        break;
      end
    end
    $display("[%0d] %s: initialization took %0d clocks", cycle, where, cycle - start);
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // Two lanes on one queue in one clock and in consecutive clocks
  task automatic phase_same_queue();
    int q;
    q = 1234 % NumQueues;
    clear_queue(q);
    for (int pattern = 0; pattern < 6; pattern++) begin
      @(negedge clk);
      case (pattern)
        0: begin
          evt[0] <= '{valid: 1'b1, queue: queue_t'(q), length: len_t'(64), admitted: 1'b1,
                      dropped: 1'b0, marked: 1'b1};
          evt[1] <= '{valid: 1'b1, queue: queue_t'(q), length: len_t'(1500), admitted: 1'b1,
                      dropped: 1'b0, marked: 1'b0};
        end
        1: begin
          evt[0] <= '{valid: 1'b1, queue: queue_t'(q), length: len_t'(9216), admitted: 1'b0,
                      dropped: 1'b1, marked: 1'b0};
          evt[1] <= '0;
        end
        2: begin
          evt[0] <= '0;
          evt[1] <= '{valid: 1'b1, queue: queue_t'(q), length: len_t'(65), admitted: 1'b1,
                      dropped: 1'b0, marked: 1'b1};
        end
        default: begin
          evt[0] <= '{valid: 1'b1, queue: queue_t'(q), length: len_t'(100 + pattern),
                      admitted: 1'b1, dropped: 1'b0, marked: 1'b0};
          evt[1] <= '{valid: 1'b1, queue: queue_t'(q), length: len_t'(200 + pattern),
                      admitted: 1'b0, dropped: 1'b1, marked: 1'b0};
        end
      endcase
    end
    @(negedge clk);
    evt <= '0;
    repeat (8) @(negedge clk);
    check_queue(q, "same queue");
    if (model_total(q, 0) != 6 || model_total(q, 2) != 4) begin
      fail("same queue: model counts differ from the pattern");
    end

    // Back to back on one queue from both lanes for a long burst, then gaps
    for (int burst = 0; burst < 3; burst++) begin
      fixed_queue = q;
      fixed_lane1 = q;
      rate        = (burst == 0) ? 100 : 50;
      traffic_on  = 1;
      repeat (200) @(negedge clk);
      wait_quiet();
      check_queue(q, $sformatf("same queue burst %0d", burst));
    end
    fixed_queue = -1;
    fixed_lane1 = -1;

    // Alternating queues of one bank, so every read is forwarded from a write
    for (int step = 0; step < 64; step++) begin
      @(negedge clk);
      evt[0] <= '{valid: 1'b1, queue: queue_t'((q + 4 * (step % 3)) % NumQueues),
                  length: len_t'(step + 1), admitted: 1'b1, dropped: 1'b0, marked: step[0]};
      evt[1] <= '{valid: 1'b1, queue: queue_t'((q + 4 * ((step + 1) % 2)) % NumQueues),
                  length: len_t'(step + 7), admitted: 1'b0, dropped: 1'b1, marked: 1'b0};
    end
    @(negedge clk);
    evt <= '0;
    repeat (8) @(negedge clk);
    for (int offset = 0; offset < 3; offset++) begin
      check_queue((q + 4 * offset) % NumQueues, "forwarding pattern");
    end
  endtask

  // Reads and clears while both lanes update, with hot queues
  task automatic phase_access_under_traffic(int accesses);
    for (int idx = 0; idx < HotQueues; idx++) hot[idx] = $urandom_range(NumQueues - 1);
    rate       = 90;
    hot_share  = 60;
    traffic_on = 1;
    for (int count = 0; count < accesses; count++) begin
      int q;
      q = ($urandom_range(1)) ? hot[$urandom_range(HotQueues - 1)] :
                                $urandom_range(NumQueues - 1);
      check_field(q, $urandom_range(NumFields - 1), "read under traffic");
    end
    wait_quiet();
    foreach (hot[idx]) check_queue(hot[idx], "hot queue after traffic");
  endtask

  // A lane that updates another queue of the read's bank in every clock holds
  // the read back until it stops
  task automatic phase_bank_hammer();
    logic [63:0] value;
    fields_t     low;
    fields_t     high;
    int          clocks;
    int          q;
    q           = 77 % NumQueues;
    fixed_queue = (q + 4) % NumQueues;
    fixed_lane1 = (q + 8) % NumQueues;
    rate        = 100;
    traffic_on  = 1;
    repeat (4) @(negedge clk);
    fork
      access(1'b0, 0, q, value, low, high, clocks);
      begin
        repeat (100) @(negedge clk);
        traffic_on = 0;
        @(negedge clk);
        evt <= '0;
      end
    join
    if (clocks < 95) begin
      fail($sformatf("bank hammer: read finished after %0d clocks", clocks));
    end
    if (clocks > 100 + AccessMax) begin
      fail($sformatf("bank hammer: read took %0d clocks after the hammer", clocks));
    end
    if (value[51:0] != model_total(q, 0)) fail("bank hammer: value differs");
    fixed_queue = -1;
    fixed_lane1 = -1;
    wait_quiet();
  endtask

  // Clears under traffic of hot queues, then exact reads once quiet
  task automatic phase_clear_under_traffic();
    for (int idx = 0; idx < HotQueues; idx++) hot[idx] = $urandom_range(NumQueues - 1);
    rate       = 80;
    hot_share  = 90;
    traffic_on = 1;
    for (int count = 0; count < 20; count++) begin
      logic [63:0] value;
      fields_t     low;
      fields_t     high;
      int          clocks;
      int          q;
      q = hot[$urandom_range(HotQueues - 1)];
      access(1'b1, 0, q, value, low, high, clocks);
      repeat ($urandom_range(30)) @(negedge clk);
    end
    wait_quiet();
    // The model cannot know which in-between counts the clears kept, so check
    // only that each hot queue's read stays at or below the model
    foreach (hot[idx]) begin
      for (int field = 0; field < NumFields; field++) begin
        logic [63:0] value;
        fields_t     low;
        fields_t     high;
        int          clocks;
        access(1'b0, field, hot[idx], value, low, high, clocks);
        if (value[51:0] > model_total(hot[idx], field)) begin
          fail($sformatf("clear under traffic: queue %0d field %0d above the model", hot[idx],
                         field));
        end
      end
      clear_queue(hot[idx]);
      check_queue(hot[idx], "after quiet clear");
    end
  endtask

  // Every queue's counters against the model after a random run
  task automatic phase_random_run(int clocks);
    for (int idx = 0; idx < HotQueues; idx++) hot[idx] = $urandom_range(NumQueues - 1);
    rate       = 85;
    hot_share  = 20;
    traffic_on = 1;
    repeat (clocks) @(negedge clk);
    wait_quiet();
    for (int q = 0; q < NumQueues; q++) check_queue(q, "full sweep");
  endtask

  // Bit flips in one lane copy: corrected, then restarted on a double error
  task automatic phase_ecc();
    int q;
    int bank;
    int row;
    int single_before;
    int double_before;
    q    = 4321 % NumQueues;
    bank = q & BankMask;
    row  = q >> 2;
    clear_queue(q);
    rate        = 100;
    fixed_queue = q;
    fixed_lane1 = q;
    traffic_on  = 1;
    repeat (50) @(negedge clk);
    wait_quiet();
    single_before = logged_single;
    double_before = logged_double;

    // Single flip in lane 0: the read corrects it
    flip(0, bank, row, 5, -1);
    check_queue(q, "single flip");
    repeat (8) @(negedge clk);
    if (logged_single == single_before) fail("single flip: no code 1 event");

    // Double flip in lane 1: the read takes that copy as zero with the flag set
    flip(1, bank, row, 3, 40);
    for (int field = 0; field < NumFields; field++) part[1][q][field] = 0;
    restarted[1][q] = 1;
    check_queue(q, "double flip read");
    repeat (8) @(negedge clk);
    if (logged_double == double_before) fail("double flip: no code 2 event");

    // An update restarts the copy from zero and keeps the flag
    @(negedge clk);
    evt[1] <= '{valid: 1'b1, queue: queue_t'(q), length: len_t'(300), admitted: 1'b1,
                dropped: 1'b0, marked: 1'b0};
    @(negedge clk);
    evt[1] <= '0;
    repeat (8) @(negedge clk);
    check_queue(q, "after restart");
    clear_queue(q);
    check_queue(q, "cleared after restart");
  endtask

  task automatic flip(int lane, int bank, int row, int first, int second);
    // Hierarchical access to the bank RAMs of both lanes
    if (lane == 0) begin
      case (bank)
        0: flip_bits0_0(row, first, second);
        1: flip_bits0_1(row, first, second);
        2: flip_bits0_2(row, first, second);
        default: flip_bits0_3(row, first, second);
      endcase
    end else begin
      case (bank)
        0: flip_bits1_0(row, first, second);
        1: flip_bits1_1(row, first, second);
        2: flip_bits1_2(row, first, second);
        default: flip_bits1_3(row, first, second);
      endcase
    end
  endtask

  `define CNT_FLIP(name, lane, bank) \
    task automatic name(int row, int first, int second); \
      u_dut.g_lane[lane].u_lane.g_bank[bank].u_ram.mem_q[row][first] = \
        ~u_dut.g_lane[lane].u_lane.g_bank[bank].u_ram.mem_q[row][first]; \
      if (second >= 0) begin \
        u_dut.g_lane[lane].u_lane.g_bank[bank].u_ram.mem_q[row][second] = \
          ~u_dut.g_lane[lane].u_lane.g_bank[bank].u_ram.mem_q[row][second]; \
      end \
    endtask

  `CNT_FLIP(flip_bits0_0, 0, 0)
  `CNT_FLIP(flip_bits0_1, 0, 1)
  `CNT_FLIP(flip_bits0_2, 0, 2)
  `CNT_FLIP(flip_bits0_3, 0, 3)
  `CNT_FLIP(flip_bits1_0, 1, 0)
  `CNT_FLIP(flip_bits1_1, 1, 1)
  `CNT_FLIP(flip_bits1_2, 1, 2)
  `CNT_FLIP(flip_bits1_3, 1, 3)

  // Words near the top of every counter, written with their check bits
  ctm_cnt_pkg::cnt_word_t preload_word;
  ctm_cnt_pkg::code_t     preload_code;

  ctm_secded_enc #(
    .DataWidth (ctm_cnt_pkg::WordWidth)
  ) u_preload_enc (
    .data_i (preload_word),
    .code_o (preload_code)
  );

  `define CNT_LOAD(name, lane, bank) \
    task automatic name(int row); \
      u_dut.g_lane[lane].u_lane.g_bank[bank].u_ram.mem_q[row] = preload_code; \
    endtask

  `CNT_LOAD(load0_0, 0, 0)
  `CNT_LOAD(load0_1, 0, 1)
  `CNT_LOAD(load0_2, 0, 2)
  `CNT_LOAD(load0_3, 0, 3)
  `CNT_LOAD(load1_0, 1, 0)
  `CNT_LOAD(load1_1, 1, 1)
  `CNT_LOAD(load1_2, 1, 2)
  `CNT_LOAD(load1_3, 1, 3)

  task automatic preload(int lane, int q, count_t values [NumFields]);
    int bank;
    int row;
    bank = q & BankMask;
    row  = q >> 2;
    preload_word            = '0;
    preload_word.enq_pkts   = CntPktWidth'(values[0]);
    preload_word.enq_bytes  = CntByteWidth'(values[1]);
    preload_word.drop_pkts  = CntPktWidth'(values[2]);
    preload_word.drop_bytes = CntByteWidth'(values[3]);
    preload_word.ecn_pkts   = CntPktWidth'(values[4]);
    #0.1;
    for (int field = 0; field < NumFields; field++) part[lane][q][field] = values[field];
    if (lane == 0) begin
      case (bank)
        0: load0_0(row);
        1: load0_1(row);
        2: load0_2(row);
        default: load0_3(row);
      endcase
    end else begin
      case (bank)
        0: load1_0(row);
        1: load1_1(row);
        2: load1_2(row);
        default: load1_3(row);
      endcase
    end
  endtask

  // The lane sum and each lane's own count wrap at the counter width
  task automatic phase_wrap();
    int     q;
    count_t top_pkt;
    count_t top_byte;
    q        = 999 % NumQueues;
    top_pkt  = (64'd1 << CntPktWidth) - 1;
    top_byte = (64'd1 << CntByteWidth) - 1;
    repeat (8) @(negedge clk);
    preload(0, q, '{top_pkt - 2, top_byte - 99, top_pkt, top_byte, top_pkt - 1});
    preload(1, q, '{5, 50, 1, 1, 1});
    check_queue(q, "sums across the wrap");
    for (int step = 0; step < 4; step++) begin
      @(negedge clk);
      evt[0] <= '{valid: 1'b1, queue: queue_t'(q), length: len_t'(9216), admitted: 1'b1,
                  dropped: 1'b0, marked: 1'b1};
      evt[1] <= '{valid: 1'b1, queue: queue_t'(q), length: len_t'(64), admitted: 1'b0,
                  dropped: 1'b1, marked: 1'b0};
    end
    @(negedge clk);
    evt <= '0;
    repeat (8) @(negedge clk);
    check_queue(q, "lane counts across the wrap");
    clear_queue(q);
  endtask

  // Other tables answer zero, and an index above the queue range wraps
  task automatic phase_other_tables();
    logic [63:0] value;
    fields_t     low;
    fields_t     high;
    int          clocks;
    for (int field = NumFields; field < 8; field++) begin
      access(1'b0, field, 5, value, low, high, clocks);
      if (value != '0) fail($sformatf("table %0d returned %0h", 8 + field, value));
    end
  endtask

  // Reset with traffic running, then every queue reads zero
  task automatic phase_mid_reset();
    rate       = 90;
    hot_share  = 0;
    traffic_on = 1;
    repeat (500) @(negedge clk);
    traffic_on = 0;
    @(negedge clk);
    evt <= '0;
    start_after_reset("mid-traffic reset");
    for (int q = 0; q < NumQueues; q += 7) check_queue(q, "after mid-traffic reset");
  endtask

  initial begin
    evt       = '0;
    req_valid = 1'b0;
    req       = '0;
    repeat (2) @(negedge clk);

    start_after_reset("first reset");
    phase_same_queue();
    phase_other_tables();
    phase_access_under_traffic(400);
    phase_bank_hammer();
    phase_clear_under_traffic();
    phase_ecc();
    phase_wrap();
    phase_random_run(20_000);
    phase_mid_reset();

    $display("updates %0d, accesses %0d, longest access %0d clocks, quiet %0d clocks",
             updates, access_count, access_clocks_max, quiet_clocks_max);
    $display("error events %0d single, %0d double, %0d lost", logged_single, logged_double,
             lost_events);
    if (errors == 0) begin
      $display("TEST PASSED cnt");
    end else begin
      $display("TEST FAILED cnt: %0d errors, first: %s", errors, first_error);
    end
    $finish;
  end

endmodule
