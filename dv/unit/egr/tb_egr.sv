// =============================================================================
// tb_egr.sv : egress unit test with a stored-packet model
// =============================================================================

`timescale 1ns / 1ps

`ifdef TB_EGR_EVENTS
module tb_egr_events;
`else
module tb_egr;
`endif

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

`ifdef TB_EGR_EVENTS
  localparam string TestName = "egr_events";
`else
  localparam string TestName = "egr";
`endif

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  localparam int unsigned Watchdog = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.302 clk = ~clk;

  logic                             rec_valid;
  seg_t                             rec;
  logic                             rec_ready;
  logic                             line_valid;
  rd_line_t                         line;
  logic                             line_ready;
  logic                             m_tvalid;
  logic                             m_tready;
  logic         [     LineBits-1:0] m_tdata;
  logic         [   TkeepWidth-1:0] m_tkeep;
  logic                             m_tlast;
  logic         [    PortWidth-1:0] m_tdest;
  logic         [TuserOutWidth-1:0] m_tuser;
  poison_wr_t   [PoisonWrLanes-1:0] poison_wr;
  logic                             cor_valid;
  deficit_cor_t                     cor;
  logic                             rel_valid;
  adm_rel_t                         rel;
  logic                             free_valid;
  node_t                            free_node;
  logic                             free_ready;
  logic                             err_valid;
  err_evt_t                         err;

  ctm_egr #(
    .Pipe(0)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .rec_valid_i   (rec_valid),
    .rec_i         (rec),
    .rec_ready_o   (rec_ready),
    .line_valid_i  (line_valid),
    .line_i        (line),
    .line_ready_o  (line_ready),
    .m_tvalid_o    (m_tvalid),
    .m_tready_i    (m_tready),
    .m_tdata_o     (m_tdata),
    .m_tkeep_o     (m_tkeep),
    .m_tlast_o     (m_tlast),
    .m_tdest_o     (m_tdest),
    .m_tuser_o     (m_tuser),
    .poison_wr_i   (poison_wr),
    .cor_valid_o   (cor_valid),
    .cor_o         (cor),
    .rel_valid_o   (rel_valid),
    .rel_o         (rel),
    .free_valid_o  (free_valid),
    .free_node_o   (free_node),
    .free_ready_i  (free_ready),
    .err_valid_o   (err_valid),
    .err_o         (err)
  );

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  string       first_error = "";
  longint      cycle = 0;

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED %s: watchdog at cycle %0d", TestName, cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected results
  // ---------------------------------------------------------------------------
  typedef byte unsigned bytes_t[];

  typedef struct {
    bytes_t data;
    bit     err;
    bit     ecn;
    bit     ecn_known;
    int     queue;
    int     in_port;
    int     cells;
    int     delta;
  } exp_pkt_t;

  typedef struct {
    int node;
    int after_pkts;
  } exp_free_t;

  exp_pkt_t  exp_pkts          [$];
  exp_free_t exp_frees         [$];
  int        exp_hdr_errs = 0;
  int        exp_ecc_single = 0;
  int        exp_ecc_double = 0;
  int        got_hdr_errs = 0;
  int        got_ecc_single = 0;
  int        got_ecc_double = 0;
  int        pkts_done = 0;
  int        pkts_sent = 0;

  // ---------------------------------------------------------------------------
  // Source model: records and lines as the read path offers them
  // ---------------------------------------------------------------------------
  typedef struct {
    line_t data;
    bit    err;
    bit    buf_last;
    int    rec_index;
  } src_line_t;

  seg_t        src_recs         [$];
  seg_t        pend_recs        [$];
  src_line_t   src_lines        [$];
  int          recs_pushed = 0;
  int          recs_popped = 0;
  int          valid_pct = 100;
  int          ready_pct = 100;
  int          free_ready_pct = 100;
  bit          free_long_stalls = 1'b1;
  int          free_stall_left = 0;
  longint      free_held_clocks = 0;
  longint      frees_seen = 0;
  int          next_node = 1;
  int          pkts_started = 0;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid  <= 1'b0;
      line_valid <= 1'b0;
      m_tready   <= 1'b0;
      free_ready <= 1'b0;
    end else begin
      if (rec_valid && rec_ready) begin
        void'(src_recs.pop_front());
        recs_popped++;
      end
      if (line_valid && line_ready) begin
        void'(src_lines.pop_front());
      end
      // Records: offered in order; a record once offered stays offered
      if (src_recs.size() > 0 && (rec_valid && !rec_ready || int'($urandom % 100) < valid_pct)) begin
        rec_valid <= 1'b1;
        rec       <= src_recs[0];
      end else begin
        rec_valid <= 1'b0;
      end
      // Lines of a record only once that record has been offered
      line_valid <= 1'b0;
      if (src_lines.size() > 0) begin
        int idx;
        bit offered;
        idx = src_lines[0].rec_index;
        offered = (idx < recs_popped) ||
                  (idx == recs_popped && src_recs.size() > 0 && rec_valid && !rec_ready);
        if ((line_valid && !line_ready) || (offered && int'($urandom % 100) < valid_pct)) begin
          line_valid    <= 1'b1;
          line.data     <= src_lines[0].data;
          line.err      <= src_lines[0].err;
          line.buf_last <= src_lines[0].buf_last;
        end
      end
      m_tready <= (int'($urandom % 100) < ready_pct);
      // Free ready: random per clock, with occasional long stalls
      if (free_stall_left > 0) begin
        free_stall_left--;
        free_ready <= 1'b0;
      end else if (free_long_stalls && free_ready_pct < 100 && $urandom % 500 == 0) begin
        free_stall_left = rand_range(10, 120);
        free_ready <= 1'b0;
      end else begin
        free_ready <= (int'($urandom % 100) < free_ready_pct);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot poison bits as the write path keeps them
  // ---------------------------------------------------------------------------
  // Words are written on lane 2, one per clock. A packet's records are offered
  // only after the words of its nodes are written, as a commit follows the
  // write of its bit.
  typedef struct {
    int           node;
    poison_code_t code;
  } bit_write_t;

  logic       [SlotsPerNode-1:0] node_bits [int];
  bit                            node_flipped[int];
  bit_write_t                    bit_writes[$];
  int                            ecc_flips = 0;
  bit                            clearing = 1'b0;

  function automatic poison_code_t poison_encode(logic [SlotsPerNode-1:0] bits);
    logic [PoisonCodeWidth-SlotsPerNode-2:0] parity;
    parity = '0;
    for (int i = 0; i < SlotsPerNode; i++) begin
      if (bits[i]) parity ^= ($bits(parity))'(ctm_secded_pkg::data_position(i));
    end
    return {^{bits, parity}, parity, bits};
  endfunction

  function automatic void write_bits(int node, int flips);
    poison_code_t code;
    int           first;
    code  = poison_encode(node_bits[node]);
    first = rand_range(0, PoisonCodeWidth - 1);
    for (int i = 0; i < flips; i++) code[(first+i)%PoisonCodeWidth] ^= 1'b1;
    node_flipped[node] = (flips != 0);
    bit_writes.push_back('{node: node, code: code});
  endfunction

  always @(negedge clk) begin
    if (clearing) begin
      // clear_all_bits drives the lanes
    end else begin
    poison_wr[0].valid <= 1'b0;
    poison_wr[1].valid <= 1'b0;
    poison_wr[2].valid <= 1'b0;
    if (bit_writes.size() != 0) begin
      bit_write_t w;
      w = bit_writes.pop_front();
      poison_wr[2].valid <= 1'b1;
      poison_wr[2].node  <= node_t'(w.node);
      poison_wr[2].code  <= w.code;
    end
    end
  end

  // Every node is cleared once, three banks per clock, as after allocation
  task automatic clear_all_bits();
    clearing = 1'b1;
    for (int index = 0; index < NodesPerChan; index++) begin
      for (int chan = 0; chan < NumChannels; chan += PoisonWrLanes) begin
        @(negedge clk);
        for (int lane = 0; lane < PoisonWrLanes; lane++) begin
          int node;
          node                     = (((chan + lane) % NumChannels) << NodeIndexWidth) + index;
          node_bits[node]          = '0;
          poison_wr[lane].valid <= 1'b1;
          poison_wr[lane].node  <= node_t'(node);
          poison_wr[lane].code  <= poison_encode('0);
        end
      end
    end
    @(negedge clk);
    for (int lane = 0; lane < PoisonWrLanes; lane++) poison_wr[lane].valid <= 1'b0;
    clearing = 1'b0;
  endtask

  task automatic flush_records();
    if (bit_writes.size() != 0) begin
      while (bit_writes.size() != 0) @(negedge clk);
      @(negedge clk);
    end
    while (pend_recs.size() != 0) src_recs.push_back(pend_recs.pop_front());
  endtask

  // ---------------------------------------------------------------------------
  // Packet builder
  // ---------------------------------------------------------------------------
  typedef enum int {
    FaultNone,
    FaultLineErr,
    FaultPoison,
    FaultAbort,
    FaultHeaderBit,
    FaultHeaderLength,
    FaultHeaderBeats,
    FaultHeaderNear,
    FaultHeaderIdent
  } fault_e;

  function automatic int new_node();
    int node;
    node      = next_node;
    next_node = (next_node + 37) % NumNodes;
    if (next_node == 0) next_node = 1;
    if (node_bits[node] != '0 || node_flipped[node]) begin
      node_bits[node] = '0;
      write_bits(node, 0);
    end
    return node;
  endfunction

  // Builds one packet into the source queues and its expected result
  task automatic add_packet(int length, fault_e fault, bit poison_early);
    byte unsigned stored      [];
    pkt_header_t  header;
    int           queue;
    int           in_port;
    int           ecn;
    int           charge;
    int           cells;
    int           last_beats;
    int           slot;
    int           node;
    int           buffer;
    int           abort_after;
    int           records;
    int           lines_sent;
    int           err_line;
    bit           hdr_ok;
    bit           poisoned;
    int           eff_len;
    int           first_node;
    int           first_slot;
    exp_pkt_t     e;

    queue   = rand_range(0, (NumQueues / 2) - 1);
    in_port = rand_range(0, 3);
    ecn     = rand_range(0, 1);
    charge  = length + rand_range(-40, 40);
    if (charge < 1) charge = 1;
    cells      = int'(pkt_cells(len_t'(length)));
    last_beats = int'(pkt_last_beats(len_t'(length)));

    // Stored image: header, packet bytes, filler to the end of the last beat
    stored     = new[(cells - 1) * BufferBytes + last_beats * BeatBytes];
    header     = make_header(len_t'(length), queue_t'(queue), port_t'(in_port), ecn[0]);
    if (fault == FaultHeaderBit) begin
      int bit_index;
      bit_index = rand_range(0, 63);
      header    = pkt_header_t'(128'(header) ^ (128'(1) << bit_index));
    end
    if (fault == FaultHeaderLength) begin
      // A self-consistent header whose length disagrees with the records
      int other;
      other  = length + ((length > 600) ? -300 : 300);
      header = make_header(len_t'(other), queue_t'(queue), port_t'(in_port), ecn[0]);
    end
    if (fault == FaultHeaderIdent) begin
      // A self-consistent header naming another queue or ingress port
      if ($urandom % 2 == 0) begin
        header = make_header(len_t'(length), queue_t'(queue ^ 1), port_t'(in_port), ecn[0]);
      end else begin
        header = make_header(len_t'(length), queue_t'(queue), port_t'(in_port ^ 1), ecn[0]);
      end
    end
    if (fault == FaultHeaderBeats || fault == FaultHeaderNear) begin
      // Beats: same buffers, other beat count. Near: same buffers and beats,
      // so the header agrees with the records and gives the length.
      int other;
      other = length;
      for (int step = 1; step <= 255; step++) begin
        for (int k = 0; k < 2; k++) begin
          int cand;
          bit beats_differ;
          cand = length + ((k == 0) ? step : -step);
          if (other == length && cand >= 1 && cand <= MaxPacketBytes && pkt_cells(
              len_t'(cand)
            ) == cells_t'(cells)) begin
            beats_differ = (pkt_last_beats(len_t'(cand)) != beats_t'(last_beats));
            if (beats_differ == (fault == FaultHeaderBeats)) other = cand;
          end
        end
      end
      header = make_header(len_t'(other), queue_t'(queue), port_t'(in_port), ecn[0]);
    end
    for (int i = 0; i < stored.size(); i++) begin
      stored[i] = (i < HeaderBytes) ? 8'(128'(header) >> (8 * i)) : 8'($urandom);
    end

    // Expected framing from the specification
    hdr_ok  = (fault == FaultNone) || (fault == FaultLineErr) || (fault == FaultPoison) ||
              (fault == FaultAbort) ||
              (pkt_cells(len_t'(header.length)) == cells_t'(cells) &&
      pkt_last_beats(len_t'(header.length)) == beats_t'(last_beats) && header.check == header_check(
      len_t'(header.length), queue_t'(header.queue), header.in_port, header.ecn) && header.queue ==
      16'(queue) && header.in_port == port_t'(in_port) && header.zero == '0 && header.pad == '0 &&
      header.rsvd == '0 && header.length != 0 && header.length <= MaxPacketBytes);
    eff_len = hdr_ok ? int'(header.length) : (cells - 1) * BufferBytes + last_beats * BeatBytes - HeaderBytes;

    // Records, one per node
    first_node = new_node();
    first_slot = rand_range(0, 7);
    node = first_node;
    slot = first_slot;
    buffer = 0;
    records = 0;
    lines_sent = 0;
    abort_after = -1;
    if (fault == FaultAbort) begin
      // Break the chain after the first or a later record
      int total_records;
      total_records = (first_slot + cells + 7) / 8;
      abort_after   = (total_records > 1) ? rand_range(1, total_records - 1) : -1;
    end
    err_line = (fault == FaultLineErr) ? rand_range(0, (stored.size() + 127) / 128 - 1) : -1;

    poisoned = (fault == FaultPoison);
    if (poisoned) begin
      node_bits[first_node][first_slot] = 1'b1;
    end
    if (poisoned || ecc_flips != 0) begin
      write_bits(first_node, ecc_flips);
    end
    if (ecc_flips == 1) exp_ecc_single++;
    if (ecc_flips == 2) begin
      exp_ecc_double++;
      poisoned = 1'b1;
    end

    while (buffer < cells) begin
      seg_t r;
      int   slots;
      slots = 8 - slot;
      if (slots > cells - buffer) slots = cells - buffer;
      r            = '0;
      r.kind       = SegData;
      r.node       = node_t'(node);
      r.first_slot = slot_t'(slot);
      r.slots      = slot_count_t'(slots);
      r.pkt_first  = (buffer == 0);
      r.pkt_last   = (buffer + slots == cells);
      r.last_beats = r.pkt_last ? beats_t'(last_beats) : beats_t'(8);
      r.free_node  = (slot + slots == 8) || ($urandom % 4 == 0);
      r.queue      = queue_t'(queue);
      r.in_port    = port_t'(in_port);
      r.cells      = cells_t'(cells);
      r.charge     = charge_t'(charge);
      push_record(r);
      // Lines of each buffer
      for (int b = buffer; b < buffer + slots; b++) begin
        int beats;
        int nlines;
        beats  = (b == cells - 1) ? last_beats : 8;
        nlines = (beats > 4) ? 2 : 1;
        for (int l = 0; l < nlines; l++) begin
          src_line_t sl;
          sl.data = '0;
          for (int k = 0; k < LineBytes; k++) begin
            int pos;
            pos = b * BufferBytes + l * LineBytes + k;
            if (l * 4 + k / BeatBytes < beats && pos < stored.size()) begin
              sl.data[8*k+:8] = stored[pos];
            end
          end
          sl.err       = (lines_sent == err_line);
          sl.buf_last  = (l == nlines - 1);
          sl.rec_index = recs_pushed - 1;
          src_lines.push_back(sl);
          lines_sent++;
        end
      end
      if (r.free_node) begin
        exp_frees.push_back('{node: node, after_pkts: pkts_started + 1});
      end
      records++;
      buffer += slots;
      slot = (slot + slots) % 8;
      if (slot == 0) node = new_node();
      if (records == abort_after) begin
        seg_t a;
        a           = r;
        a.kind      = SegAbort;
        a.pkt_first = 1'b0;
        a.pkt_last  = 1'b1;
        a.node      = node_t'(node);
        a.free_node = 1'b1;
        push_record(a);
        exp_frees.push_back('{node: node, after_pkts: pkts_started + 1});
        break;
      end
    end

    // Expected beats
    e.queue     = queue;
    e.in_port   = in_port;
    e.cells     = cells;
    // A header that disagrees with the records leaves the content undefined
    e.ecn       = ecn[0];
    e.ecn_known = hdr_ok;
    if (abort_after > 0) begin
      e.data = new[lines_sent * LineBytes - HeaderBytes];
      for (int i = 0; i < e.data.size(); i++) e.data[i] = stored[i+HeaderBytes];
      e.err   = 1'b1;
      e.delta = e.data.size() - charge;
    end else begin
      e.data = new[eff_len];
      for (int i = 0; i < eff_len; i++) e.data[i] = stored[i+HeaderBytes];
      e.err   = !hdr_ok || (fault == FaultLineErr) || poisoned;
      e.delta = eff_len - charge;
      if (!hdr_ok) exp_hdr_errs++;
    end
    exp_pkts.push_back(e);
    pkts_started++;
    flush_records();
  endtask

  task automatic push_record(seg_t r);
    pend_recs.push_back(r);
    recs_pushed++;
  endtask

  task automatic add_release();
    seg_t r;
    int   node;
    node        = new_node();
    r           = '0;
    r.kind      = SegRelease;
    r.node      = node_t'(node);
    r.free_node = 1'b1;
    push_record(r);
    exp_frees.push_back('{node: node, after_pkts: pkts_started});
    flush_records();
  endtask

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  int beat_index = 0;
  bit checking = 1'b1;

  always @(posedge clk) begin
    if (rst_n && m_tvalid && m_tready && checking) begin
      if (exp_pkts.size() == 0) begin
        fail("beat with no packet expected");
      end else begin
        exp_pkt_t e;
        int       base;
        int       count;
        e     = exp_pkts[0];
        base  = beat_index * LineBytes;
        count = e.data.size() - base;
        if (count > LineBytes) count = LineBytes;
        if (m_tlast != (base + LineBytes >= e.data.size())) begin
          fail($sformatf(
               "packet %0d beat %0d: tlast %0b, length %0d",
               pkts_done,
               beat_index,
               m_tlast,
               e.data.size()
               ));
        end
        for (int k = 0; k < LineBytes; k++) begin
          if (m_tkeep[k] != (k < count)) begin
            fail($sformatf("packet %0d beat %0d: tkeep byte %0d", pkts_done, beat_index, k));
            break;
          end
          if (k < count && m_tdata[8*k+:8] != e.data[base+k]) begin
            fail($sformatf(
                 "packet %0d beat %0d: byte %0d is %0h, expected %0h",
                 pkts_done,
                 beat_index,
                 k,
                 m_tdata[8*k+:8],
                 e.data[base+k]
                 ));
            break;
          end
        end
        if (m_tuser[QueueWidth-1:0] != queue_t'(e.queue) || m_tdest != queue_port(
            queue_t'(e.queue)
          )) begin
          fail($sformatf("packet %0d: queue or tdest wrong", pkts_done));
        end
        if (e.ecn_known && m_tuser[QueueWidth] != e.ecn)
          fail($sformatf("packet %0d: ecn wrong", pkts_done));
        if (m_tlast && m_tuser[QueueWidth+1] != e.err) begin
          fail($sformatf(
               "packet %0d: err %0b, expected %0b", pkts_done, m_tuser[QueueWidth+1], e.err));
        end
        beat_index++;
        if (m_tlast) begin
          beat_index = 0;
          pkts_done++;
        end
      end
    end
  end

  // Corrections and releases, one per packet in order
  exp_pkt_t done_fifo[$];
  bit       free_held = 1'b0;
  node_t    free_held_node;
  always @(posedge clk) begin
    if (rst_n && m_tvalid && m_tready && m_tlast && checking && exp_pkts.size() > 0) begin
      done_fifo.push_back(exp_pkts.pop_front());
    end
    if (rst_n && cor_valid) begin
      if (!rel_valid) fail("correction without release");
      if (done_fifo.size() == 0) begin
        fail("correction with no finished packet");
      end else begin
        exp_pkt_t e;
        e = done_fifo.pop_front();
        if (cor.queue != queue_t'(e.queue) || int'(cor.delta) != e.delta) begin
          fail($sformatf(
               "correction queue %0h delta %0d, expected %0h %0d",
               cor.queue,
               cor.delta,
               e.queue,
               e.delta
               ));
        end
        if (rel.queue != queue_t'(e.queue) || int'(rel.in_port) != e.in_port ||
            int'(rel.cells) != e.cells) begin
          fail("release fields wrong");
        end
      end
    end
    // A free offered and not taken must be offered again unchanged
    if (rst_n && free_held && (!free_valid || free_node != free_held_node)) begin
      fail($sformatf("free of node %0h withdrawn or changed before it was accepted",
                     free_held_node));
    end
    free_held      = rst_n && free_valid && !free_ready;
    free_held_node = free_node;
    if (free_held) free_held_clocks++;
    if (rst_n && free_valid && free_ready) begin
      frees_seen++;
      if (exp_frees.size() == 0) begin
        fail($sformatf("unexpected free of node %0h", free_node));
      end else begin
        exp_free_t f;
        f = exp_frees.pop_front();
        if (int'(free_node) != f.node)
          fail($sformatf("free of node %0h, expected %0h", free_node, f.node));
        if (pkts_done < f.after_pkts) begin
          fail($sformatf("node %0h freed before its packet left", free_node));
        end
      end
    end
    if (rst_n && err_valid) begin
      if (err.code == ErrHeader && err.unit == UnitEgr0) got_hdr_errs++;
      else if (err.code == ErrEccSingle && err.unit == UnitEgr0) got_ecc_single++;
      else if (err.code == ErrEccDouble && err.unit == UnitEgr0) got_ecc_double++;
      else fail($sformatf("unexpected error event %0d", err.code));
    end
  end

  // ---------------------------------------------------------------------------
  // Test phases
  // ---------------------------------------------------------------------------
  function automatic int random_length();
    int pick;
    pick = rand_range(0, 99);
    if (pick < 40) return rand_range(1, 240);
    if (pick < 75) return rand_range(241, 1600);
    if (pick < 90) return rand_range(1601, MaxPacketBytes);
    return rand_range(0, 1) ? MaxPacketBytes : rand_range(1, 3) * 256 - 16 + rand_range(-2, 2);
  endfunction

  task automatic wait_drained(int limit, string name);
    int clocks;
    clocks = 0;
    while ((exp_pkts.size() != 0 || exp_frees.size() != 0 || src_recs.size() != 0) && clocks < limit) begin
      @(posedge clk);
      clocks++;
    end
    repeat (10) @(posedge clk);
    if (exp_pkts.size() != 0) fail($sformatf("%s: %0d packets not sent", name, exp_pkts.size()));
    if (exp_frees.size() != 0) fail($sformatf("%s: %0d frees missing", name, exp_frees.size()));
  endtask

  task automatic phase_random(int count, int vpct, int rpct, int fpct);
    $display("[%0d] phase: random packets, valid %0d%%, ready %0d%%, free ready %0d%%", cycle,
             vpct, rpct, fpct);
    valid_pct      = vpct;
    ready_pct      = rpct;
    free_ready_pct = fpct;
    for (int i = 0; i < count; i++) begin
      fault_e fault;
      int     pick;
      pick = rand_range(0, 99);
      fault = (pick < 6) ? FaultLineErr : (pick < 11) ? FaultPoison : (pick < 16) ? FaultAbort :
              (pick < 20) ? FaultHeaderBit : (pick < 23) ? FaultHeaderLength :
              (pick < 26) ? FaultHeaderBeats : (pick < 30) ? FaultHeaderNear :
              (pick < 32) ? FaultHeaderIdent : FaultNone;
      while (src_recs.size() > 64) @(posedge clk);
      add_packet(random_length(), fault, 1'b0);
      if ($urandom % 8 == 0) add_release();
    end
    wait_drained(200000, "random");
  endtask

  // Back-to-back packets, the lengths taken in turn. A packet needs one clock
  // per stored line, because the first line of each packet is taken in the
  // flush clock of the one before.
  task automatic phase_rate(int lengths[$]);
    longint start;
    longint start_cycle;
    real    rate;
    real    need;
    string  name;
    int     clocks_per_round;
    name = "";
    clocks_per_round = 0;
    foreach (lengths[i]) begin
      name = {name, (i == 0) ? "" : "/", $sformatf("%0d", lengths[i])};
      clocks_per_round += (lengths[i] + HeaderBytes + LineBytes - 1) / LineBytes;
    end
    // Free ready is random, so the rate also shows that short free stalls stay
    // inside the release queue
    $display("[%0d] phase: %s-byte packets back to back, free ready 60%%", cycle, name);
    valid_pct        = 100;
    ready_pct        = 100;
    free_ready_pct   = 60;
    free_long_stalls = 1'b0;
    for (int i = 0; i < 2000 / clocks_per_round; i++)
      foreach (lengths[j]) add_packet(lengths[j], FaultNone, 1'b0);
    repeat (50) @(posedge clk);
    start       = pkts_done;
    start_cycle = cycle;
    repeat (1000) @(posedge clk);
    rate = real'(pkts_done - start) / real'(cycle - start_cycle);
    need = 0.99 * real'(lengths.size()) / real'(clocks_per_round);
    $display("  packets per clock %0.3f", rate);
    if (rate < need)
      fail($sformatf("%s-byte packet rate %0.3f below %0d per %0d clocks", name, rate,
                     lengths.size(), clocks_per_round));
    free_long_stalls = 1'b1;
    wait_drained(20000, "rate");
  endtask

  // Free ready held low: packets flow until the release and wait queues fill,
  // then the stream stops, and every free arrives in order once ready returns
  task automatic phase_free_stall();
    int     sent_before;
    longint frees_before;
    int     sent_stalled;
    $display("[%0d] phase: free ready held low", cycle);
    valid_pct      = 100;
    ready_pct      = 100;
    free_ready_pct = 0;
    repeat (3) @(posedge clk);
    sent_before  = pkts_done;
    frees_before = frees_seen;
    for (int i = 0; i < 400; i++) begin
      add_packet(rand_range(1, 700), FaultNone, 1'b0);
      if ($urandom % 4 == 0) add_release();
    end
    repeat (3000) @(posedge clk);
    sent_stalled = pkts_done - sent_before;
    $display("  packets sent while frees were refused %0d, frees accepted %0d", sent_stalled,
             frees_seen - frees_before);
    if (frees_seen != frees_before) fail("free accepted while ready was low");
    if (sent_stalled == 0) fail("stream stopped at once when frees were refused");
    if (exp_pkts.size() == 0) fail("stream never stopped while frees were refused");
    free_ready_pct = 100;
    wait_drained(40000, "free stall");
  endtask

  // Thirty poisoned packets wait behind held records, far more than any
  // table of packets would hold, and every one must leave with an error EOP
  task automatic phase_poison_many();
    $display("[%0d] phase: thirty poisoned packets outstanding", cycle);
    valid_pct = 0;
    ready_pct = 100;
    for (int i = 0; i < 30; i++) add_packet(rand_range(1, 600), FaultPoison, 1'b0);
    repeat (20) @(posedge clk);
    valid_pct = 100;
    wait_drained(20000, "poison many");
    valid_pct = 60;
    ready_pct = 70;
    for (int i = 0; i < 200; i++) begin
      while (src_recs.size() > 64) @(posedge clk);
      add_packet(random_length(), ($urandom % 2) ? FaultPoison : FaultNone, 1'b0);
    end
    wait_drained(40000, "poison mix");
  endtask

  // Check-bit errors in the poison word of a packet's first node: a single
  // error is corrected and leaves the packet as it was, a double error sends
  // it with an error EOP
  task automatic phase_poison_ecc();
    $display("[%0d] phase: check-bit errors in poison words", cycle);
    valid_pct = 100;
    ready_pct = 100;
    for (int i = 0; i < 100; i++) begin
      fault_e fault;
      fault     = ($urandom % 3 == 0) ? FaultPoison : FaultNone;
      ecc_flips = rand_range(0, 2);
      while (src_recs.size() > 16) @(posedge clk);
      add_packet(random_length(), fault, 1'b0);
      repeat (4) @(posedge clk);
    end
    ecc_flips = 0;
    wait_drained(40000, "poison ecc");
    if (got_ecc_single != exp_ecc_single || got_ecc_double != exp_ecc_double) begin
      fail($sformatf("check-bit events single %0d double %0d, expected %0d %0d", got_ecc_single,
                     got_ecc_double, exp_ecc_single, exp_ecc_double));
    end
  endtask

  // Header errors and corrected check-bit errors in the same clocks. The event
  // stream must end once both sources stop.
  task automatic phase_event_collision();
    int busy;
    $display("[%0d] phase: header errors beside check-bit errors", cycle);
    valid_pct      = 100;
    ready_pct      = 100;
    free_ready_pct = 100;
    ecc_flips      = 1;
    for (int i = 0; i < 200; i++) begin
      while (src_recs.size() > 64) @(posedge clk);
      add_packet(rand_range(1, 100), (i % 2) ? FaultHeaderBit : FaultNone, 1'b0);
    end
    ecc_flips = 0;
    wait_drained(20000, "event collision");
    repeat (20) @(posedge clk);
    busy = 0;
    repeat (100) begin
      @(posedge clk);
      busy += int'(err_valid);
    end
    if (busy != 0) begin
      fail($sformatf("error events logged in %0d of 100 clocks after both sources stopped", busy));
    end
    if (got_ecc_single == 0) fail("no corrected check-bit error logged");
  endtask

  initial begin
    poison_wr = '0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    clear_all_bits();
    repeat (5) @(posedge clk);

`ifdef TB_EGR_EVENTS
    phase_event_collision();
`else
    phase_rate('{64});
    phase_rate('{113});
    phase_rate('{129});
    phase_rate('{257});
    phase_rate('{1500});
    phase_rate('{129, 64});
    phase_rate('{257, 64, 64});
    phase_random(1500, 100, 100, 100);
    phase_random(1500, 100, 100, 40);
    phase_random(1500, 60, 50, 70);
    phase_random(800, 90, 20, 30);
    phase_free_stall();
    phase_poison_many();
    phase_poison_ecc();

    // Reset in mid-traffic, then traffic again
    $display("[%0d] phase: reset with packets in flight", cycle);
    valid_pct = 90;
    ready_pct = 70;
    for (int i = 0; i < 50; i++) add_packet(random_length(), FaultNone, 1'b0);
    repeat (300) @(posedge clk);
    checking = 1'b0;
    rst_n    = 1'b0;
    repeat (3) @(posedge clk);
    src_recs.delete();
    pend_recs.delete();
    src_lines.delete();
    exp_pkts.delete();
    exp_frees.delete();
    done_fifo.delete();
    recs_pushed  = 0;
    recs_popped  = 0;
    pkts_done    = 0;
    pkts_started = 0;
    beat_index   = 0;
    @(negedge clk);
    rst_n    = 1'b1;
    checking = 1'b1;
    phase_random(500, 80, 80, 50);

    if (got_hdr_errs != exp_hdr_errs) begin
      fail($sformatf("header errors logged %0d, expected %0d", got_hdr_errs, exp_hdr_errs));
    end
`endif
    $display("header errors %0d, check-bit errors %0d and %0d, frees %0d, clocks a free was held %0d",
             got_hdr_errs, got_ecc_single, got_ecc_double, frees_seen, free_held_clocks);
    if (errors == 0) begin
      $display("TEST PASSED %s", TestName);
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", TestName, errors, first_error);
    end
    $finish;
  end

endmodule
