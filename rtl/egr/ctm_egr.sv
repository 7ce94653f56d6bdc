// =============================================================================
// ctm_egr.sv : egress framing, header strip and release
// =============================================================================

`include "ctm_assert.svh"

module ctm_egr
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
#(
  parameter int unsigned Pipe = 0
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic     rec_valid_i,
  input  seg_t     rec_i,
  output logic     rec_ready_o,
  input  logic     line_valid_i,
  input  rd_line_t line_i,
  output logic     line_ready_o,

  output logic                     m_tvalid_o,
  input  logic                     m_tready_i,
  output logic [     LineBits-1:0] m_tdata_o,
  output logic [   TkeepWidth-1:0] m_tkeep_o,
  output logic                     m_tlast_o,
  output logic [    PortWidth-1:0] m_tdest_o,
  output logic [TuserOutWidth-1:0] m_tuser_o,

  input poison_wr_t [PoisonWrLanes-1:0] poison_wr_i,

  output logic         cor_valid_o,
  output deficit_cor_t cor_o,
  output logic         rel_valid_o,
  output adm_rel_t     rel_o,
  output logic         free_valid_o,
  output node_t        free_node_o,
  input  logic         free_ready_i,
  output logic         marker_valid_o,
  output marker_t      marker_o,

  output logic      err_valid_o,
  output err_evt_t  err_o,
  output evt_lost_t err_lost_o
);

  // ---------------------------------------------------------------------------
  // Local types and sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned LineIndexWidth = 7;
  localparam int unsigned RecLinesWidth = 5;
  localparam int unsigned PktSeqWidth = 6;
  localparam int unsigned FreeDepth = 16;
  localparam int unsigned ReleaseDepth = 8;
  localparam int unsigned ByteCountWidth = 8;
  localparam int unsigned SignedLenWidth = LenWidth + 2;
  localparam int unsigned HeldBits = LineBits - 8 * HeaderBytes;

  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic [RecLinesWidth-1:0] rec_lines_t;
  typedef logic [PktSeqWidth-1:0] pkt_seq_t;
  typedef logic [ByteCountWidth-1:0] byte_count_t;
  typedef logic signed [SignedLenWidth-1:0] signed_len_t;

  typedef struct packed {
    logic     marker;
    marker_t  mark;
    node_t    node;
    pkt_seq_t seq;
  } free_evt_t;

  // Line entering the framing stage, with its length arithmetic done
  typedef struct packed {
    logic        abort;
    logic        first;
    logic        last;
    logic        line_err;
    logic        poisoned;
    queue_t      queue;
    port_t       in_port;
    cells_t      cells;
    charge_t     charge;
    node_t       node;
    logic        hdr_ok;
    logic        ecn;
    signed_len_t length;
    signed_len_t own;
  } s1_meta_t;

  // Beat waiting for the stream, with what its packet's completion needs
  typedef struct packed {
    line_t                 data;
    logic [TkeepWidth-1:0] keep;
    logic                  last;
    logic                  err;
    logic                  ecn;
    queue_t                queue;
    port_t                 in_port;
    cells_t                cells;
    charge_t               charge;
    signed_len_t           length;
  } out_beat_t;

  // Fields of the record whose lines are being taken
  typedef struct packed {
    seg_kind_e kind;
    logic      pkt_last;
    queue_t    queue;
    port_t     in_port;
    cells_t    cells;
    charge_t   charge;
    node_t     node;
    beats_t    last_beats;
  } cur_rec_t;

  function automatic rec_lines_t record_lines(slot_count_t slots, beats_t last_beats);
    return rec_lines_t'({slots - slot_count_t'(1), 1'b0}) +
           ((last_beats > beats_t'(BeatsPerLine)) ? rec_lines_t'(2) : rec_lines_t'(1));
  endfunction

  function automatic logic [TkeepWidth-1:0] keep_bytes(byte_count_t count);
    logic [TkeepWidth-1:0] keep;
    for (int unsigned idx = 0; idx < TkeepWidth; idx++) begin
      keep[idx] = (byte_count_t'(idx) < count);
    end
    return keep;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------
  // Nothing is taken from the read path while reset is asserted
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Record stage and poison lookup
  // ---------------------------------------------------------------------------
  // A record waits one clock or more in this stage while its packet's slot
  // bit is read, so the current record below takes it with the bit known.
  logic                            pre_valid_q;
  seg_t                            pre_q;
  logic                            pre_ready;
  logic                            pre_load;
  logic                            lookup;
  poison_code_t                    lookup_code;
  logic         [SlotsPerNode-1:0] lookup_bits;
  logic                            lookup_single;
  logic                            lookup_double;
  logic                            lookup_q;
  logic                            poison_hit;
  logic                            rec_take;

  assign rec_ready_o = running_q && pre_ready;
  assign pre_load    = rec_valid_i && rec_ready_o;
  assign lookup      = pre_load && (rec_i.kind == SegData) && rec_i.pkt_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
      lookup_q    <= 1'b0;
    end else begin
      if (pre_load) begin
        pre_valid_q <= 1'b1;
        lookup_q    <= lookup;
      end else if (rec_take) begin
        pre_valid_q <= 1'b0;
        lookup_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre_load) begin
      pre_q <= rec_i;
    end
  end

  ctm_egr_poison u_poison (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .wr_i     (poison_wr_i),
    .rd_en_i  (lookup),
    .rd_node_i(rec_i.node),
    .rd_code_o(lookup_code)
  );

  ctm_secded_dec #(
    .DataWidth(SlotsPerNode)
  ) u_lookup_dec (
    .code_i      (lookup_code),
    .data_o      (lookup_bits),
    .err_single_o(lookup_single),
    .err_double_o(lookup_double)
  );

  // A double error leaves the bit unknown, so the packet is taken as poisoned
  assign poison_hit = lookup_bits[pre_q.first_slot] || lookup_double;

  // ---------------------------------------------------------------------------
  // Current record
  // ---------------------------------------------------------------------------
  logic       cur_valid_q;
  cur_rec_t   cur_q;
  rec_lines_t cur_left_q;
  logic       cur_first_line_q;
  logic       cur_poisoned_q;
  logic       s1_free;
  logic       line_take;
  logic       abort_take;
  logic       cur_done;
  logic       free_full;
  logic       free_room;
  logic       free_push;
  free_evt_t  free_push_evt;
  pkt_seq_t   started_q;
  pkt_seq_t   done_q;

  assign line_take    = cur_valid_q && (cur_q.kind == SegData) && line_valid_i && s1_free;
  assign abort_take   = cur_valid_q && (cur_q.kind == SegAbort) && s1_free;
  assign cur_done     = abort_take || (line_take && (cur_left_q == rec_lines_t'(1)));
  assign rec_take     = pre_valid_q && (!cur_valid_q || cur_done) && free_room;
  assign pre_ready    = !pre_valid_q || rec_take;
  assign line_ready_o = running_q && cur_valid_q && (cur_q.kind == SegData) && s1_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      started_q   <= '0;
    end else begin
      if (rec_take) begin
        cur_valid_q <= (pre_q.kind == SegData) || (pre_q.kind == SegAbort);
      end else if (cur_done) begin
        cur_valid_q <= 1'b0;
      end
      if (rec_take && (pre_q.kind == SegData) && pre_q.pkt_first) begin
        started_q <= started_q + pkt_seq_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_take) begin
      cur_q.kind       <= pre_q.kind;
      cur_q.pkt_last   <= pre_q.pkt_last;
      cur_q.queue      <= pre_q.queue;
      cur_q.in_port    <= pre_q.in_port;
      cur_q.cells      <= pre_q.cells;
      cur_q.charge     <= pre_q.charge;
      cur_q.node       <= pre_q.node;
      cur_q.last_beats <= pre_q.last_beats;
      cur_left_q       <= record_lines(pre_q.slots, pre_q.last_beats);
      cur_first_line_q <= pre_q.pkt_first;
      cur_poisoned_q   <= lookup_q && poison_hit;
    end else if (line_take) begin
      cur_left_q       <= cur_left_q - rec_lines_t'(1);
      cur_first_line_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Node releases, in record order behind the packets before them
  // ---------------------------------------------------------------------------
  // Each free waits with the count of packets started when its record was
  // taken, and moves to the release queue once that many packets have sent
  // their last beat. The release queue feeds the manager and absorbs its
  // back-pressure. Beat assembly stops only while that queue is full, which
  // also bounds how far the sent count can run past a waiting free.
  free_evt_t free_head;
  logic      free_empty;
  logic      free_pop;
  pkt_seq_t  free_wait;
  logic      rel_full;
  logic      rel_empty;
  logic      rel_pop;

  logic [   $clog2(FreeDepth+1)-1:0] free_count;
  logic [$clog2(ReleaseDepth+1)-1:0] rel_count;

  assign free_push = rec_take &&
                     ((pre_q.kind == SegRelease) || (pre_q.kind == SegMarker) || pre_q.free_node);
  assign free_push_evt.marker = (pre_q.kind == SegMarker);
  assign free_push_evt.mark.queue = pre_q.queue;
  assign free_push_evt.mark.audit = pre_q.pkt_first;
  assign free_push_evt.node = pre_q.node;
  assign free_push_evt.seq = started_q + pkt_seq_t'((pre_q.kind == SegData) && pre_q.pkt_first);
  assign free_wait = free_head.seq - done_q;
  assign free_pop = !free_empty && !rel_full && ((free_wait == '0) || free_wait[PktSeqWidth-1]);
  assign free_room = (32'(free_count) < FreeDepth);

  ctm_fifo #(
    .Depth(FreeDepth),
    .Width($bits(free_evt_t))
  ) u_free_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (free_push),
    .push_data_i(free_push_evt),
    .full_o     (free_full),
    .pop_i      (free_pop),
    .pop_data_o (free_head),
    .empty_o    (free_empty),
    .count_o    (free_count)
  );

  // A marker waits behind the frees before it and is then reported
  // verilator lint_off UNUSEDSIGNAL
  free_evt_t rel_head;
  // verilator lint_on UNUSEDSIGNAL

  assign rel_pop = !rel_empty && (rel_head.marker || free_ready_i);

  ctm_fifo #(
    .Depth(ReleaseDepth),
    .Width($bits(free_evt_t))
  ) u_release_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (free_pop),
    .push_data_i(free_head),
    .full_o     (rel_full),
    .pop_i      (rel_pop),
    .pop_data_o (rel_head),
    .empty_o    (rel_empty),
    .count_o    (rel_count)
  );

  assign free_valid_o   = !rel_empty && !rel_head.marker;
  assign free_node_o    = rel_head.node;
  assign marker_valid_o = !rel_empty && rel_head.marker;
  assign marker_o       = rel_head.mark;

  // ---------------------------------------------------------------------------
  // Stage 1: line capture, header check and length
  // ---------------------------------------------------------------------------
  // The length used for framing is the header's when the header agrees with the
  // records, else what the records' buffers and beats hold. For the last line
  // (index k) the bytes past its first sixteen are length - 128k, where 128k
  // only touches the bits above bit 6.
  pkt_header_t header;
  len_t        header_len;
  logic        header_match;
  logic        phdr_match_q;
  len_t        phdr_len_q;
  logic        phdr_ecn_q;
  logic        sel_match;
  len_t        sel_len;
  logic        sel_ecn;
  signed_len_t rec_len;
  logic        hdr_ok;
  line_index_t line_index;
  line_index_t line_index_q;
  logic        s1_valid_q;
  s1_meta_t    s1_q;
  line_t       s1_data_q;
  s1_meta_t    s1_next;
  logic        s2_take;

  assign s1_free = !s1_valid_q || s2_take;

  always_comb begin
    header = pkt_header_t'(line_i.data[8*HeaderBytes-1:0]);
    header_len = len_t'(header.length);
    header_match = (header.zero == '0) && (header.pad == '0) && (header.rsvd == '0) &&
                   (header.length != '0) && (header.length <= 16'(MaxPacketBytes)) &&
                   (pkt_cells(header_len) == cur_q.cells) && (header.queue == 16'(cur_q.queue)) &&
        (header.in_port == cur_q.in_port) &&
        (header.check ==
         header_check(header_len, queue_t'(header.queue), header.in_port, header.ecn));

    sel_match = cur_first_line_q ? header_match : phdr_match_q;
    sel_len = cur_first_line_q ? header_len : phdr_len_q;
    sel_ecn = cur_first_line_q ? header.ecn : phdr_ecn_q;
    hdr_ok = sel_match && (pkt_last_beats(sel_len) == cur_q.last_beats);
    rec_len    = signed_len_t'({cur_q.cells - cells_t'(1), 8'h00}) +
                 signed_len_t'({cur_q.last_beats, 5'b00000}) - signed_len_t'(HeaderBytes);
    line_index = cur_first_line_q ? '0 : line_index_q + line_index_t'(1);

    s1_next.abort = abort_take;
    s1_next.first = cur_first_line_q;
    s1_next.last = cur_q.pkt_last && (cur_left_q == rec_lines_t'(1));
    s1_next.line_err = line_i.err;
    s1_next.poisoned = cur_poisoned_q;
    s1_next.queue = cur_q.queue;
    s1_next.in_port = cur_q.in_port;
    s1_next.cells = cur_q.cells;
    s1_next.charge = cur_q.charge;
    s1_next.node = cur_q.node;
    s1_next.hdr_ok = hdr_ok;
    s1_next.ecn = sel_match && sel_ecn;
    s1_next.length = hdr_ok ? signed_len_t'(sel_len) : rec_len;
    s1_next.own = {
      s1_next.length[SignedLenWidth-1:7] - (SignedLenWidth - 7)'(line_index), s1_next.length[6:0]
    };
    if (abort_take) begin
      // The held line closes the packet with its 112 bytes. The length is what
      // the lines taken framed, because the correction must match the wire.
      s1_next.length = signed_len_t'({line_index, 7'b0000000}) - signed_len_t'(HeaderBytes);
      s1_next.own    = signed_len_t'(LineBytes - HeaderBytes);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      line_index_q <= '0;
    end else begin
      if (line_take || abort_take) begin
        s1_valid_q <= 1'b1;
      end else if (s2_take) begin
        s1_valid_q <= 1'b0;
      end
      if (line_take) begin
        line_index_q <= line_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_take || abort_take) begin
      s1_q      <= s1_next;
      s1_data_q <= line_i.data;
    end
    if (line_take && cur_first_line_q) begin
      phdr_match_q <= header_match;
      phdr_len_q   <= header_len;
      phdr_ecn_q   <= header.ecn;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: beat assembly
  // ---------------------------------------------------------------------------
  // Output beat j holds stored bytes 16 + 128j up to 143 + 128j, so it is sent
  // when line j + 1 arrives. The last line sends its own beat one clock later
  // (flush) when it still holds packet bytes past its first sixteen. The next
  // packet's first line is taken in the flush clock, which reloads the packet
  // fields that the flush beat reads, so the beat is formed from the old
  // registers. A one-line packet taken there flushes its own beat a clock later.
  logic                       out_room;
  logic                       flush_q;
  byte_count_t                flush_bytes_q;
  logic        [HeldBits-1:0] held_q;
  logic                       held_valid_q;

  queue_t      pkt_queue_q;
  port_t       pkt_in_port_q;
  cells_t      pkt_cells_q;
  charge_t     pkt_charge_q;
  node_t       pkt_node_q;
  logic        pkt_err_q;
  logic        pkt_ecn_q;
  signed_len_t pkt_len_q;

  assign s2_take = s1_valid_q && out_room && (!flush_q || s1_q.first);

  // Packet view: the first line brings the packet's fields, later lines use
  // the packet state
  queue_t      view_queue;
  port_t       view_in_port;
  cells_t      view_cells;
  charge_t     view_charge;
  node_t       view_node;
  logic        view_err;
  logic        view_ecn;
  logic        own_beat;
  byte_count_t last_bytes;

  always_comb begin
    if (s1_q.first) begin
      view_queue   = s1_q.queue;
      view_in_port = s1_q.in_port;
      view_cells   = s1_q.cells;
      view_charge  = s1_q.charge;
      view_node    = s1_q.node;
      view_err     = s1_q.poisoned || s1_q.line_err;
      view_ecn     = s1_q.ecn;
    end else begin
      view_queue   = pkt_queue_q;
      view_in_port = pkt_in_port_q;
      view_cells   = pkt_cells_q;
      view_charge  = pkt_charge_q;
      view_node    = pkt_node_q;
      view_err     = pkt_err_q || (!s1_q.abort && s1_q.line_err);
      view_ecn     = pkt_ecn_q;
    end
    own_beat = !s1_q.own[SignedLenWidth-1] && (s1_q.own != '0);
    last_bytes = own_beat ? byte_count_t'(s1_q.own) :
                 byte_count_t'(s1_q.own) + byte_count_t'(LineBytes);
  end

  logic        beat_valid;
  out_beat_t   beat;
  logic        flush_d;
  byte_count_t flush_bytes_d;

  always_comb begin
    beat_valid    = 1'b0;
    beat.data     = {s1_data_q[8*HeaderBytes-1:0], held_q};
    beat.keep     = '1;
    beat.last     = 1'b0;
    beat.err      = 1'b0;
    beat.ecn      = view_ecn;
    beat.queue    = view_queue;
    beat.in_port  = view_in_port;
    beat.cells    = view_cells;
    beat.charge   = view_charge;
    beat.length   = s1_q.length;
    flush_d       = flush_q;
    flush_bytes_d = flush_bytes_q;

    if (flush_q) begin
      beat_valid   = out_room;
      beat.data    = {{(8 * HeaderBytes) {1'b0}}, held_q};
      beat.keep    = keep_bytes(flush_bytes_q);
      beat.last    = 1'b1;
      beat.err     = pkt_err_q;
      beat.ecn     = pkt_ecn_q;
      beat.queue   = pkt_queue_q;
      beat.in_port = pkt_in_port_q;
      beat.cells   = pkt_cells_q;
      beat.charge  = pkt_charge_q;
      beat.length  = pkt_len_q;
      if (out_room) begin
        flush_d = 1'b0;
      end
      if (s2_take && s1_q.last) begin
        flush_d       = 1'b1;
        flush_bytes_d = last_bytes;
      end
    end else if (s2_take && s1_q.abort) begin
      beat_valid = held_valid_q;
      beat.data  = {{(8 * HeaderBytes) {1'b0}}, held_q};
      beat.keep  = keep_bytes(byte_count_t'(s1_q.own));
      beat.last  = 1'b1;
      beat.err   = 1'b1;
    end else if (s2_take && s1_q.first && s1_q.last) begin
      beat_valid = 1'b1;
      beat.data  = {{(8 * HeaderBytes) {1'b0}}, s1_data_q[LineBits-1:8*HeaderBytes]};
      beat.keep  = keep_bytes(last_bytes);
      beat.last  = 1'b1;
      beat.err   = view_err || !s1_q.hdr_ok;
    end else if (s2_take && !s1_q.first) begin
      beat_valid = 1'b1;
      if (s1_q.last) begin
        if (own_beat) begin
          flush_d       = 1'b1;
          flush_bytes_d = last_bytes;
        end else begin
          beat.keep = keep_bytes(last_bytes);
          beat.last = 1'b1;
          beat.err  = view_err || !s1_q.hdr_ok;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q      <= 1'b0;
      held_valid_q <= 1'b0;
      pkt_err_q    <= 1'b0;
    end else begin
      flush_q <= flush_d;
      if (s2_take) begin
        held_valid_q <= !s1_q.abort && !s1_q.last;
        pkt_err_q    <= view_err || (s1_q.last && !s1_q.hdr_ok);
      end else if (flush_q && out_room) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_take) begin
      held_q        <= s1_data_q[LineBits-1:8*HeaderBytes];
      pkt_queue_q   <= view_queue;
      pkt_in_port_q <= view_in_port;
      pkt_cells_q   <= view_cells;
      pkt_charge_q  <= view_charge;
      pkt_node_q    <= view_node;
      pkt_ecn_q     <= view_ecn;
      pkt_len_q     <= s1_q.length;
    end
    if (flush_d) begin
      flush_bytes_q <= flush_bytes_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  // Two entries let a beat be formed every clock while the stage only looks at
  // the buffer's own count, so no ready path runs from m_tready_i upstream.
  out_beat_t       out_head;
  logic            out_empty;
  logic            out_full;
  logic            out_pop;
  logic      [1:0] out_count;

  assign out_room = !out_full && !rel_full;
  assign out_pop  = !out_empty && m_tready_i;

  ctm_fifo #(
    .Depth(2),
    .Width($bits(out_beat_t))
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (beat_valid),
    .push_data_i(beat),
    .full_o     (out_full),
    .pop_i      (out_pop),
    .pop_data_o (out_head),
    .empty_o    (out_empty),
    .count_o    (out_count)
  );

  assign m_tvalid_o = !out_empty;
  assign m_tdata_o  = out_head.data;
  assign m_tkeep_o  = out_head.keep;
  assign m_tlast_o  = out_head.last;
  assign m_tdest_o  = queue_port(out_head.queue);
  assign m_tuser_o  = {out_head.last && out_head.err, out_head.ecn, out_head.queue};

  // ---------------------------------------------------------------------------
  // Completion: correction, release and packet count
  // ---------------------------------------------------------------------------
  logic                        sent_last;
  signed_len_t                 delta_wide;
  logic signed [CorrWidth-1:0] delta_sat;

  assign sent_last  = out_pop && out_head.last;
  assign delta_wide = out_head.length - signed_len_t'({1'b0, out_head.charge});

  // The difference only saturates for a record whose charge is out of range
  always_comb begin
    if (delta_wide > signed_len_t'(16'sh7FFF)) begin
      delta_sat = 16'sh7FFF;
    end else if (delta_wide < -signed_len_t'(16'sh7FFF)) begin
      delta_sat = -16'sh7FFF;
    end else begin
      delta_sat = CorrWidth'(delta_wide);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cor_valid_o <= 1'b0;
      rel_valid_o <= 1'b0;
      done_q      <= '0;
    end else begin
      cor_valid_o <= sent_last;
      rel_valid_o <= sent_last;
      if (sent_last) begin
        done_q <= done_q + pkt_seq_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sent_last) begin
      cor_o.queue   <= out_head.queue;
      cor_o.delta   <= delta_sat;
      rel_o.queue   <= out_head.queue;
      rel_o.in_port <= out_head.in_port;
      rel_o.cells   <= out_head.cells;
    end
  end

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  localparam int unsigned EventDepth = 2;

  logic           hdr_err;
  logic     [1:0] evt_valid;
  err_evt_t [1:0] evt;
  logic     [1:0] evt_lost;

  assign hdr_err = s2_take && !s1_q.abort && s1_q.last && !s1_q.hdr_ok;

  logic ecc_err;

  assign ecc_err = rec_take && lookup_q && (lookup_single || lookup_double);

  always_comb begin
    evt_valid    = {ecc_err, hdr_err};
    evt[0].code  = ErrHeader;
    evt[0].unit  = err_unit_e'(32'(UnitEgr0) + Pipe);
    evt[0].queue = view_queue;
    evt[0].node  = view_node;
    evt[1].code  = lookup_double ? ErrEccDouble : ErrEccSingle;
    evt[1].unit  = err_unit_e'(32'(UnitEgr0) + Pipe);
    evt[1].queue = pre_q.queue;
    evt[1].node  = pre_q.node;
  end

  ctm_evt_queue #(
    .Pushes(2),
    .Depth (EventDepth)
  ) u_evt_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(evt_valid),
    .push_evt_i  (evt),
    .pop_valid_o (err_valid_o),
    .pop_evt_o   (err_o),
    .pop_ready_i (1'b1),
    .lost_o      (evt_lost)
  );

  assign err_lost_o = evt_lost_t'(evt_lost);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic   in_packet_q;
  queue_t sent_queue_q;
  logic   tx_stall;
  logic   free_stall;
  logic   buffer_ends;
  logic   rec_opens_packet;
  logic   cur_packet_closed;

  assign tx_stall          = m_tvalid_o && !m_tready_i;
  assign free_stall        = free_valid_o && !free_ready_i;
  assign rec_opens_packet  = rec_take && (pre_q.kind == SegData) && pre_q.pkt_first;
  assign cur_packet_closed = !cur_valid_q || cur_q.pkt_last || cur_q.kind == SegAbort;

  assign buffer_ends = (cur_left_q == rec_lines_t'(1)) ||
                       (cur_left_q[0] == (cur_q.last_beats > beats_t'(BeatsPerLine)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q  <= 1'b0;
      sent_queue_q <= '0;
    end else if (m_tvalid_o && m_tready_i) begin
      in_packet_q  <= !m_tlast_o;
      sent_queue_q <= out_head.queue;
    end
  end

  `CTM_ASSERT(egr_tvalid_hold, (m_tvalid_o && !m_tready_i) |=> m_tvalid_o)
  `CTM_ASSERT(egr_tdata_hold, tx_stall |=> $stable({m_tdata_o, m_tkeep_o, m_tlast_o, m_tdest_o,
                                                    m_tuser_o}))
  `CTM_ASSERT(
      egr_tkeep_contiguous,
      m_tvalid_o |-> ((m_tkeep_o & (m_tkeep_o + TkeepWidth'(1))) == '0) && (m_tkeep_o != '0))
  `CTM_ASSERT(egr_tkeep_full_inside, (m_tvalid_o && !m_tlast_o) |-> (m_tkeep_o == '1))
  `CTM_ASSERT(egr_no_interleave, (m_tvalid_o && in_packet_q) |-> (out_head.queue == sent_queue_q))
  `CTM_ASSERT(egr_out_room, beat_valid |-> !out_full)
  `CTM_ASSERT(egr_out_count, 32'(out_count) <= 2)
  `CTM_ASSERT(egr_line_for_data, (line_valid_i && line_ready_o) |-> (cur_q.kind == SegData))
  `CTM_ASSERT(egr_buffer_end, line_take |-> (line_i.buf_last == buffer_ends))
  `CTM_ASSERT(egr_abort_in_packet, abort_take |-> !cur_first_line_q)
  `CTM_ASSERT(egr_free_room, free_push |-> (!free_full || free_pop))
  `CTM_COVER(egr_err_lost, err_lost_o != '0)
  `CTM_ASSERT(egr_packet_order, rec_opens_packet |-> cur_packet_closed)
  `CTM_ASSERT_KNOWN(egr_tvalid_known, m_tvalid_o)
  `CTM_ASSERT(egr_free_hold, free_stall |=> (free_valid_o && $stable(free_node_o)))
  `CTM_ASSERT(egr_free_window,
              !free_empty |-> (free_wait < pkt_seq_t'(16)) || (free_wait >= pkt_seq_t'(40)))
  `CTM_ASSERT(egr_release_count, 32'(rel_count) <= ReleaseDepth)
  `CTM_COVER(egr_free_stalled, free_valid_o && !free_ready_i && !free_empty)
  `CTM_COVER(egr_release_full, rel_full)
  `CTM_ASSERT_KNOWN(egr_free_known, free_valid_o)

endmodule
