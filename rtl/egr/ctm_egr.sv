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

  input logic    poison_valid_i,
  input poison_t poison_i,

  output logic         cor_valid_o,
  output deficit_cor_t cor_o,
  output logic         rel_valid_o,
  output adm_rel_t     rel_o,
  output logic         free_valid_o,
  output node_t        free_node_o,

  output logic     err_valid_o,
  output err_evt_t err_o
);

  // ---------------------------------------------------------------------------
  // Local types and sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned LineIndexWidth = 7;
  localparam int unsigned RecLinesWidth = 5;
  localparam int unsigned PktSeqWidth = 6;
  localparam int unsigned FreeDepth = 16;
  localparam int unsigned ByteCountWidth = 8;
  localparam int unsigned SignedLenWidth = LenWidth + 2;
  localparam int unsigned HeldBits = LineBits - 8 * HeaderBytes;

  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic [RecLinesWidth-1:0] rec_lines_t;
  typedef logic [PktSeqWidth-1:0] pkt_seq_t;
  typedef logic [ByteCountWidth-1:0] byte_count_t;
  typedef logic signed [SignedLenWidth-1:0] signed_len_t;

  typedef struct packed {
    node_t    node;
    pkt_seq_t seq;
  } free_evt_t;

  // Line entering the framing stage with what the packet state needs
  typedef struct packed {
    logic        abort;
    logic        first;
    logic        last;
    line_index_t index;
    logic        line_err;
    logic        poisoned;
    queue_t      queue;
    port_t       in_port;
    cells_t      cells;
    charge_t     charge;
    node_t       node;
    beats_t      last_beats;
    logic        hdr_match;
    len_t        hdr_len;
    beats_t      hdr_last_beats;
    logic        hdr_ecn;
  } s1_meta_t;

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
  logic       rec_take;
  logic       free_full;
  logic       free_room;
  logic       free_push;
  free_evt_t  free_push_evt;
  pkt_seq_t   started_q;
  pkt_seq_t   done_q;
  logic       poison_hit;
  logic       poison_full;

  assign line_take    = cur_valid_q && (cur_q.kind == SegData) && line_valid_i && s1_free;
  assign abort_take   = cur_valid_q && (cur_q.kind == SegAbort) && s1_free;
  assign cur_done     = abort_take || (line_take && (cur_left_q == rec_lines_t'(1)));
  assign rec_ready_o  = (!cur_valid_q || cur_done) && free_room;
  assign rec_take     = rec_valid_i && rec_ready_o;
  assign line_ready_o = cur_valid_q && (cur_q.kind == SegData) && s1_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      started_q   <= '0;
    end else begin
      if (rec_take) begin
        cur_valid_q <= (rec_i.kind != SegRelease);
      end else if (cur_done) begin
        cur_valid_q <= 1'b0;
      end
      if (rec_take && (rec_i.kind == SegData) && rec_i.pkt_first) begin
        started_q <= started_q + pkt_seq_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_take) begin
      cur_q.kind       <= rec_i.kind;
      cur_q.pkt_last   <= rec_i.pkt_last;
      cur_q.queue      <= rec_i.queue;
      cur_q.in_port    <= rec_i.in_port;
      cur_q.cells      <= rec_i.cells;
      cur_q.charge     <= rec_i.charge;
      cur_q.node       <= rec_i.node;
      cur_q.last_beats <= rec_i.last_beats;
      cur_left_q       <= record_lines(rec_i.slots, rec_i.last_beats);
      cur_first_line_q <= rec_i.pkt_first;
      cur_poisoned_q   <= poison_hit;
    end else if (line_take) begin
      cur_left_q       <= cur_left_q - rec_lines_t'(1);
      cur_first_line_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Poisoned packets
  // ---------------------------------------------------------------------------
  ctm_egr_poison u_poison (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .insert_i     (poison_valid_i),
    .insert_node_i(poison_i.node),
    .insert_slot_i(poison_i.slot),
    .insert_full_o(poison_full),
    .lookup_i     (rec_take && (rec_i.kind == SegData) && rec_i.pkt_first),
    .lookup_node_i(rec_i.node),
    .lookup_slot_i(rec_i.first_slot),
    .lookup_hit_o (poison_hit)
  );

  // ---------------------------------------------------------------------------
  // Node releases, in record order behind the packets before them
  // ---------------------------------------------------------------------------
  // Each free carries the count of packets started when its record was taken
  // and leaves once that many packets have sent their last beat.
  free_evt_t free_head;
  logic      free_empty;
  logic      free_pop;
  pkt_seq_t  free_wait;

  assign free_push          = rec_take && ((rec_i.kind == SegRelease) || rec_i.free_node);
  assign free_push_evt.node = rec_i.node;
  assign free_push_evt.seq  = started_q + pkt_seq_t'((rec_i.kind == SegData) && rec_i.pkt_first);
  assign free_wait          = free_head.seq - done_q;
  assign free_pop           = !free_empty && ((free_wait == '0) || free_wait[PktSeqWidth-1]);

  logic [$clog2(FreeDepth+1)-1:0] free_count;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_o <= 1'b0;
      free_node_o  <= '0;
    end else begin
      free_valid_o <= free_pop;
      if (free_pop) begin
        free_node_o <= free_head.node;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: line capture and header check
  // ---------------------------------------------------------------------------
  pkt_header_t header;
  len_t        header_len;
  logic        header_match;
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
      (header.in_port == cur_q.in_port) && (
      header.check == header_check(header_len, queue_t'(header.queue), header.in_port, header.ecn));

    s1_next.abort = abort_take;
    s1_next.first = cur_first_line_q;
    s1_next.last = cur_q.pkt_last && (cur_left_q == rec_lines_t'(1));
    s1_next.index = cur_first_line_q ? '0 : line_index_q + line_index_t'(1);
    s1_next.line_err = line_i.err;
    s1_next.poisoned = cur_poisoned_q;
    s1_next.queue = cur_q.queue;
    s1_next.in_port = cur_q.in_port;
    s1_next.cells = cur_q.cells;
    s1_next.charge = cur_q.charge;
    s1_next.node = cur_q.node;
    s1_next.last_beats = cur_q.last_beats;
    s1_next.hdr_match = header_match;
    s1_next.hdr_len = header_len;
    s1_next.hdr_last_beats = pkt_last_beats(header_len);
    s1_next.hdr_ecn = header.ecn;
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
        line_index_q <= s1_next.index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_take || abort_take) begin
      s1_q      <= s1_next;
      s1_data_q <= line_i.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: packet state and beat assembly
  // ---------------------------------------------------------------------------
  // Output beat j holds stored bytes 16 + 128j up to 143 + 128j, so it is sent
  // when line j + 1 arrives. The last line sends its own beat one clock later
  // (flush) when it still holds packet bytes past its first sixteen.
  logic                       out_valid_q;
  logic                       out_free;
  logic                       flush_q;
  byte_count_t                flush_bytes_q;
  logic        [HeldBits-1:0] held_q;
  logic                       held_valid_q;

  queue_t                     pkt_queue_q;
  port_t                      pkt_in_port_q;
  cells_t                     pkt_cells_q;
  charge_t                    pkt_charge_q;
  node_t                      pkt_node_q;
  logic                       pkt_err_q;
  logic                       pkt_hdr_match_q;
  len_t                       pkt_hdr_len_q;
  beats_t                     pkt_hdr_last_beats_q;
  logic                       pkt_ecn_q;
  signed_len_t                pkt_len_q;

  assign out_free = !out_valid_q || m_tready_i;
  assign s2_take  = s1_valid_q && out_free && !flush_q;

  // Packet view of this line: fields of the first line come straight from
  // stage 1, later lines use the packet state
  queue_t      cur_pkt_queue;
  port_t       cur_pkt_in_port;
  cells_t      cur_pkt_cells;
  charge_t     cur_pkt_charge;
  node_t       cur_pkt_node;
  logic        cur_pkt_err;
  logic        cur_hdr_match;
  len_t        cur_hdr_len;
  beats_t      cur_hdr_last_beats;
  logic        cur_ecn;
  logic        hdr_ok;
  signed_len_t rec_len;
  signed_len_t eff_len;
  signed_len_t own_bytes;
  logic        own_beat;
  byte_count_t last_bytes;

  always_comb begin
    if (s1_q.first) begin
      cur_pkt_queue      = s1_q.queue;
      cur_pkt_in_port    = s1_q.in_port;
      cur_pkt_cells      = s1_q.cells;
      cur_pkt_charge     = s1_q.charge;
      cur_pkt_node       = s1_q.node;
      cur_pkt_err        = s1_q.poisoned || s1_q.line_err;
      cur_hdr_match      = s1_q.hdr_match;
      cur_hdr_len        = s1_q.hdr_len;
      cur_hdr_last_beats = s1_q.hdr_last_beats;
      cur_ecn            = s1_q.hdr_match && s1_q.hdr_ecn;
    end else begin
      cur_pkt_queue      = pkt_queue_q;
      cur_pkt_in_port    = pkt_in_port_q;
      cur_pkt_cells      = pkt_cells_q;
      cur_pkt_charge     = pkt_charge_q;
      cur_pkt_node       = pkt_node_q;
      cur_pkt_err        = pkt_err_q || (!s1_q.abort && s1_q.line_err);
      cur_hdr_match      = pkt_hdr_match_q;
      cur_hdr_len        = pkt_hdr_len_q;
      cur_hdr_last_beats = pkt_hdr_last_beats_q;
      cur_ecn            = pkt_ecn_q;
    end

    // Length: the header's when it agrees with the records, else what the
    // buffers and beats of the records hold
    hdr_ok = cur_hdr_match && (cur_hdr_last_beats == s1_q.last_beats);
    rec_len    = signed_len_t'({cur_pkt_cells - cells_t'(1), 8'h00}) +
                 signed_len_t'({s1_q.last_beats, 5'b00000}) - signed_len_t'(HeaderBytes);
    eff_len = hdr_ok ? signed_len_t'(cur_hdr_len) : rec_len;
    own_bytes = eff_len - signed_len_t'({s1_q.index, 7'b0000000});
    own_beat = !own_bytes[SignedLenWidth-1] && (own_bytes != '0);
    last_bytes = own_beat ? byte_count_t'(own_bytes) :
                 byte_count_t'(own_bytes + signed_len_t'(LineBytes));
  end

  // Beat assembly
  logic                         beat_valid;
  line_t                        beat_data;
  logic        [TkeepWidth-1:0] beat_keep;
  logic                         beat_last;
  logic                         beat_err;
  signed_len_t                  beat_len;
  logic                         flush_d;
  byte_count_t                  flush_bytes_d;

  always_comb begin
    beat_valid    = 1'b0;
    beat_data     = {s1_data_q[8*HeaderBytes-1:0], held_q};
    beat_keep     = '1;
    beat_last     = 1'b0;
    beat_err      = cur_pkt_err;
    beat_len      = eff_len;
    flush_d       = flush_q;
    flush_bytes_d = flush_bytes_q;

    if (flush_q) begin
      beat_valid = out_free;
      beat_data  = {{(8 * HeaderBytes) {1'b0}}, held_q};
      beat_keep  = keep_bytes(flush_bytes_q);
      beat_last  = 1'b1;
      beat_err   = pkt_err_q;
      beat_len   = pkt_len_q;
      if (out_free) begin
        flush_d = 1'b0;
      end
    end else if (s2_take && s1_q.abort) begin
      beat_valid = held_valid_q;
      beat_data  = {{(8 * HeaderBytes) {1'b0}}, held_q};
      beat_keep  = keep_bytes(byte_count_t'(LineBytes - HeaderBytes));
      beat_last  = 1'b1;
      beat_err   = 1'b1;
      beat_len   = (signed_len_t'(pkt_cells_q) <<< 8) - signed_len_t'(HeaderBytes);
    end else if (s2_take && s1_q.first && s1_q.last) begin
      beat_valid = 1'b1;
      beat_data  = {{(8 * HeaderBytes) {1'b0}}, s1_data_q[LineBits-1:8*HeaderBytes]};
      beat_keep  = keep_bytes(last_bytes);
      beat_last  = 1'b1;
      beat_err   = cur_pkt_err || !hdr_ok;
    end else if (s2_take && !s1_q.first) begin
      beat_valid = 1'b1;
      if (s1_q.last) begin
        if (own_beat) begin
          flush_d       = 1'b1;
          flush_bytes_d = last_bytes;
        end else begin
          beat_keep = keep_bytes(last_bytes);
          beat_last = 1'b1;
          beat_err  = cur_pkt_err || !hdr_ok;
        end
      end
    end
  end

  // Packet state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q      <= 1'b0;
      held_valid_q <= 1'b0;
      pkt_err_q    <= 1'b0;
    end else begin
      flush_q <= flush_d;
      if (s2_take) begin
        held_valid_q <= !s1_q.abort && !s1_q.last;
        pkt_err_q    <= cur_pkt_err || (s1_q.last && !hdr_ok);
      end else if (flush_q && out_free) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_take) begin
      held_q               <= s1_data_q[LineBits-1:8*HeaderBytes];
      pkt_queue_q          <= cur_pkt_queue;
      pkt_in_port_q        <= cur_pkt_in_port;
      pkt_cells_q          <= cur_pkt_cells;
      pkt_charge_q         <= cur_pkt_charge;
      pkt_node_q           <= cur_pkt_node;
      pkt_hdr_match_q      <= cur_hdr_match;
      pkt_hdr_len_q        <= cur_hdr_len;
      pkt_hdr_last_beats_q <= cur_hdr_last_beats;
      pkt_ecn_q            <= cur_ecn;
      pkt_len_q            <= eff_len;
    end
    if (flush_d && !flush_q) begin
      flush_bytes_q <= flush_bytes_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  typedef struct packed {
    queue_t      queue;
    port_t       in_port;
    cells_t      cells;
    charge_t     charge;
    signed_len_t length;
  } out_meta_t;

  line_t                      out_data_q;
  logic      [TkeepWidth-1:0] out_keep_q;
  logic                       out_last_q;
  logic                       out_err_q;
  logic                       out_ecn_q;
  out_meta_t                  out_meta_q;
  queue_t                     beat_queue;
  logic                       beat_ecn;

  assign beat_queue = (s2_take && s1_q.first) ? s1_q.queue : pkt_queue_q;
  assign beat_ecn   = (s2_take && s1_q.first) ? cur_ecn : pkt_ecn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= beat_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && beat_valid) begin
      out_data_q         <= beat_data;
      out_keep_q         <= beat_keep;
      out_last_q         <= beat_last;
      out_err_q          <= beat_last && beat_err;
      out_ecn_q          <= beat_ecn;
      out_meta_q.queue   <= beat_queue;
      out_meta_q.in_port <= (s2_take && s1_q.first) ? s1_q.in_port : pkt_in_port_q;
      out_meta_q.cells   <= (s2_take && s1_q.first) ? s1_q.cells : pkt_cells_q;
      out_meta_q.charge  <= (s2_take && s1_q.first) ? s1_q.charge : pkt_charge_q;
      out_meta_q.length  <= beat_len;
    end
  end

  assign m_tvalid_o = out_valid_q;
  assign m_tdata_o  = out_data_q;
  assign m_tkeep_o  = out_keep_q;
  assign m_tlast_o  = out_last_q;
  assign m_tdest_o  = queue_port(out_meta_q.queue);
  assign m_tuser_o  = {out_err_q, out_ecn_q, out_meta_q.queue};

  // ---------------------------------------------------------------------------
  // Completion: correction, release and packet count
  // ---------------------------------------------------------------------------
  logic                        sent_last;
  signed_len_t                 delta_wide;
  logic signed [CorrWidth-1:0] delta_sat;

  assign sent_last  = out_valid_q && m_tready_i && out_last_q;
  assign delta_wide = out_meta_q.length - signed_len_t'({1'b0, out_meta_q.charge});

  // The charge is 16 bits, so the difference only saturates for a broken record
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
      cor_o.queue   <= out_meta_q.queue;
      cor_o.delta   <= delta_sat;
      rel_o.queue   <= out_meta_q.queue;
      rel_o.in_port <= out_meta_q.in_port;
      rel_o.cells   <= out_meta_q.cells;
    end
  end

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  // A header mismatch and a full poison table in one clock are both kept; the
  // second waits a clock. A new event meeting a waiting one of its kind is
  // counted as lost.
  logic            hdr_err;
  logic            hdr_wait_q;
  err_evt_t        hdr_evt_q;
  logic            full_wait_q;
  err_evt_t        full_evt_q;
  logic            err_valid_q;
  err_evt_t        err_q;
  logic     [15:0] err_lost_q;

  assign hdr_err = s2_take && !s1_q.abort && s1_q.last && !hdr_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_wait_q  <= 1'b0;
      full_wait_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_lost_q  <= '0;
      hdr_evt_q   <= '0;
      full_evt_q  <= '0;
      err_q       <= '0;
    end else begin
      err_valid_q <= hdr_wait_q || full_wait_q;
      if (hdr_wait_q) begin
        err_q <= hdr_evt_q;
      end else if (full_wait_q) begin
        err_q <= full_evt_q;
      end
      hdr_wait_q  <= hdr_err || (hdr_wait_q && full_wait_q);
      full_wait_q <= poison_full || (full_wait_q && hdr_wait_q);
      if (hdr_err) begin
        hdr_evt_q.code  <= ErrHeader;
        hdr_evt_q.unit  <= err_unit_e'(32'(UnitEgr0) + Pipe);
        hdr_evt_q.queue <= cur_pkt_queue;
        hdr_evt_q.node  <= cur_pkt_node;
      end
      if (poison_full) begin
        full_evt_q.code  <= ErrPoisonFull;
        full_evt_q.unit  <= err_unit_e'(32'(UnitEgr0) + Pipe);
        full_evt_q.queue <= poison_i.queue;
        full_evt_q.node  <= poison_i.node;
      end
      if (((hdr_err && hdr_wait_q && full_wait_q) ||
           (poison_full && full_wait_q && !hdr_wait_q)) && (err_lost_q != '1)) begin
        err_lost_q <= err_lost_q + 16'd1;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic in_packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (m_tvalid_o && m_tready_i) begin
      in_packet_q <= !m_tlast_o;
    end
  end

  `CTM_ASSERT(egr_tvalid_hold, (m_tvalid_o && !m_tready_i) |=> m_tvalid_o)
  `CTM_ASSERT(egr_tdata_hold, (m_tvalid_o && !m_tready_i) |=> $stable
                              ({m_tdata_o, m_tkeep_o, m_tlast_o, m_tdest_o, m_tuser_o}))
  `CTM_ASSERT(
    egr_tkeep_contiguous,
    m_tvalid_o |-> ((m_tkeep_o & (m_tkeep_o + TkeepWidth'(1))) == '0) && (m_tkeep_o != '0))
  `CTM_ASSERT(egr_tkeep_full_inside, (m_tvalid_o && !m_tlast_o) |-> (m_tkeep_o == '1))
  `CTM_ASSERT(egr_no_interleave, (m_tvalid_o && in_packet_q) |-> (m_tuser_o[QueueWidth-1:0] == $past
                                 (m_tuser_o[QueueWidth-1:0])))
  `CTM_ASSERT(egr_line_for_data, (line_valid_i && line_ready_o) |-> (cur_q.kind == SegData))
  `CTM_ASSERT(
    egr_buffer_end,
    line_take |-> (line_i.buf_last == ((cur_left_q == rec_lines_t'(1)) || (cur_left_q[0] == (cur_q.last_beats > beats_t'(BeatsPerLine))))))
  `CTM_ASSERT(egr_abort_in_packet, abort_take |-> !cur_first_line_q)
  `CTM_ASSERT(egr_free_room, free_push |-> (!free_full || free_pop))
  `CTM_ASSERT(egr_no_lost_error, err_lost_q == '0)
  `CTM_ASSERT(
    egr_packet_order,
    (rec_take && (rec_i.kind == SegData) && rec_i.pkt_first) |-> (!cur_valid_q || cur_q.pkt_last || cur_q.kind == SegAbort))
  `CTM_ASSERT_KNOWN(egr_tvalid_known, m_tvalid_o)
  `CTM_ASSERT_KNOWN(egr_free_known, free_valid_o)

endmodule
