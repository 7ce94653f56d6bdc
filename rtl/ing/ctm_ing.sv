// =============================================================================
// ctm_ing.sv : ingress pipe receive and buffer-aligned staging
// =============================================================================

`include "ctm_assert.svh"

module ctm_ing
  import ctm_pkg::*;
#(
  parameter int unsigned Pipe = 0
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         init_done_i,
  input  logic                         s_tvalid_i,
  output logic                         s_tready_o,
  input  logic      [    LineBits-1:0] s_tdata_i,
  input  logic      [  TkeepWidth-1:0] s_tkeep_i,
  input  logic                         s_tlast_i,
  input  logic      [TuserInWidth-1:0] s_tuser_i,
  output logic                         adm_req_valid_o,
  output adm_req_t                     adm_req_o,
  input  logic                         adm_ready_i,
  output logic                         eop_pending_o,
  input  logic                         peer_pending_i,
  input  logic                         adm_res_valid_i,
  input  adm_res_t                     adm_res_i,
  input  logic                         stg_rd_en_i,
  input  stg_line_t                    stg_rd_line_i,
  output line_t                        stg_rd_data_o,
  output logic                         stg_rd_err_o,
  input  logic                         stg_done_i,
  output logic                         err_valid_o,
  output err_evt_t                     err_o,
  output evt_lost_t                    err_lost_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned PtrWidth = StageLineWidth + 1;
  localparam int unsigned BeatIdxWidth = 7;
  localparam int unsigned ByteIdxWidth = $clog2(LineBytes);
  localparam int unsigned MaxBeats = MaxPacketBytes / LineBytes;
  localparam int unsigned CarryBits = HeaderBytes * 8;
  localparam int unsigned TailByte = LineBytes - HeaderBytes;
  localparam int unsigned TailEntries = 4;
  localparam int unsigned TailPtrWidth = 2;
  localparam int unsigned TailCountWidth = 3;
  localparam int unsigned StagePackets = StageLines / 2;
  localparam int unsigned PacketCountWidth = $clog2(StagePackets + 1);
  localparam int unsigned LinesPerBeat = 3;

  typedef logic [PtrWidth-1:0] stg_ptr_t;
  typedef logic [BeatIdxWidth-1:0] beat_idx_t;
  typedef logic [ByteIdxWidth-1:0] byte_idx_t;
  typedef logic [CarryBits-1:0] carry_t;

  typedef struct packed {
    stg_line_t start;
    cells_t    cells;
  } stg_pkt_t;

  // ---------------------------------------------------------------------------
  // Beat decode
  // ---------------------------------------------------------------------------
  logic      beat_go;
  logic      first_beat;
  beat_idx_t beat_idx;
  logic      user_err;
  queue_t    beat_queue;
  port_t     beat_port;
  logic      beat_ect;
  logic      keep_full;
  logic      keep_tail_ok;
  logic      over_len;
  logic      bad_so_far;
  logic      bad_eop;
  logic      good_eop;
  logic      write_line;
  logic      tail_line;
  line_t     beat_data;
  byte_idx_t last_byte;

  logic      in_pkt_q;
  beat_idx_t beat_idx_q;
  logic      drop_q;
  queue_t    pkt_queue_q;
  port_t     pkt_port_q;
  logic      pkt_ect_q;
  carry_t    carry_q;

  stg_ptr_t wr_ptr_q;
  stg_ptr_t wr_ptr_d;
  stg_ptr_t pkt_start_q;
  stg_ptr_t pkt_start_d;
  stg_ptr_t free_ptr_q;
  stg_ptr_t used_lines;
  logic     room;

  logic      eop_valid_q;
  logic      eop_sent;
  logic      eop_hold;
  queue_t    eop_queue_q;
  port_t     eop_port_q;
  logic      eop_ect_q;
  beat_idx_t eop_beat_q;
  byte_idx_t eop_byte_q;
  stg_line_t eop_start_q;
  stg_ptr_t  eop_lines_q;
  len_t      eop_length;
  cells_t    eop_cells;

  logic [TailCountWidth-1:0] tail_count_q;
  logic                      release_wait;

  assign beat_go    = s_tvalid_i && s_tready_o;
  assign first_beat = !in_pkt_q;
  assign user_err   = s_tuser_i[TuserInWidth-2];
  assign beat_ect   = first_beat ? s_tuser_i[TuserInWidth-1] : pkt_ect_q;
  assign beat_idx   = first_beat ? '0 : beat_idx_q;
  assign beat_queue = first_beat ? s_tuser_i[QueueWidth-1:0] : pkt_queue_q;
  assign beat_port  = first_beat ? s_tuser_i[QueueWidth+:PortWidth] : pkt_port_q;

  assign keep_full = &s_tkeep_i;
  assign keep_tail_ok = s_tkeep_i[0] &&
                        ((s_tkeep_i[TkeepWidth-1:1] & ~s_tkeep_i[TkeepWidth-2:0]) == '0);
  assign over_len = (beat_idx == beat_idx_t'(MaxBeats));
  assign bad_so_far = (!first_beat && drop_q) || over_len || (!s_tlast_i && !keep_full);
  assign bad_eop = s_tlast_i && (bad_so_far || user_err || !keep_tail_ok);
  assign good_eop = beat_go && s_tlast_i && !bad_eop;
  assign write_line = beat_go && !bad_so_far && !bad_eop;
  assign tail_line = good_eop && s_tkeep_i[TailByte];

  // Bytes outside tkeep are zeroed so that stale data never reaches memory
  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < LineBytes; byte_idx++) begin
      beat_data[8*byte_idx+:8] = s_tdata_i[8*byte_idx+:8] & {8{s_tkeep_i[byte_idx]}};
    end
  end

  // Last kept byte, valid for a contiguous tkeep
  always_comb begin
    logic [TkeepWidth-1:0] edge_bits;
    edge_bits = s_tkeep_i & ~{1'b0, s_tkeep_i[TkeepWidth-1:1]};
    last_byte = '0;
    for (int unsigned byte_idx = 0; byte_idx < TkeepWidth; byte_idx++) begin
      last_byte = last_byte | (edge_bits[byte_idx] ? byte_idx_t'(byte_idx) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Packet state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pkt_q    <= 1'b0;
      beat_idx_q  <= '0;
      drop_q      <= 1'b0;
      pkt_queue_q <= '0;
      pkt_port_q  <= '0;
      pkt_ect_q   <= 1'b0;
    end else if (beat_go) begin
      in_pkt_q    <= !s_tlast_i;
      beat_idx_q  <= over_len ? beat_idx : beat_idx + beat_idx_t'(1);
      drop_q      <= bad_so_far;
      pkt_queue_q <= beat_queue;
      pkt_port_q  <= beat_port;
      pkt_ect_q   <= beat_ect;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_go) begin
      carry_q <= beat_data[LineBits-1-:CarryBits];
    end
  end

  // ---------------------------------------------------------------------------
  // Staging space
  // ---------------------------------------------------------------------------
  // A beat takes its own line and, at EOP, the tail line and the pad to an
  // even line, so three free lines are required to accept any beat.
  always_comb begin
    wr_ptr_d    = wr_ptr_q;
    pkt_start_d = pkt_start_q;
    if (beat_go) begin
      if (bad_eop) begin
        wr_ptr_d = pkt_start_q;
      end else if (good_eop) begin
        wr_ptr_d    = (wr_ptr_q + stg_ptr_t'(2) + stg_ptr_t'(s_tkeep_i[TailByte])) & ~stg_ptr_t'(1);
        pkt_start_d = wr_ptr_d;
      end else if (!bad_so_far) begin
        wr_ptr_d = wr_ptr_q + stg_ptr_t'(1);
      end
    end
  end

  assign used_lines = wr_ptr_q - free_ptr_q;
  assign room       = (used_lines <= stg_ptr_t'(StageLines - LinesPerBeat));
  assign eop_sent   = eop_valid_q && adm_ready_i;

  // Both pipes stop while either pipe's request waits, so no packet can end
  // behind a waiting one and reach admission in the same clock. The peer's
  // term comes straight from its request register.
  assign eop_hold = (eop_valid_q || peer_pending_i) && !adm_ready_i;

  assign s_tready_o = init_done_i && room && (tail_count_q != TailCountWidth'(TailEntries)) &&
                      !eop_hold && !release_wait;

  // ---------------------------------------------------------------------------
  // Line write stage
  // ---------------------------------------------------------------------------
  logic      line_valid_q;
  stg_line_t line_addr_q;
  line_t     line_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
      line_addr_q  <= '0;
    end else begin
      line_valid_q <= write_line;
      line_addr_q  <= wr_ptr_q[StageLineWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_line) begin
      line_data_q <= {beat_data[LineBits-CarryBits-1:0], first_beat ? carry_t'(0) : carry_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Tail lines
  // ---------------------------------------------------------------------------
  // A packet whose last beat holds more than 112 bytes needs one more line
  // than it has beats. That line waits here for a clock with no beat write,
  // and reads of it are served from here until it reaches the RAM.
  logic      [ TailEntries-1:0] tail_valid_q;
  stg_line_t [ TailEntries-1:0] tail_addr_q;
  stg_line_t [ TailEntries-1:0] tail_start_q;
  carry_t    [ TailEntries-1:0] tail_data_q;
  logic      [TailPtrWidth-1:0] tail_wr_q;
  logic      [TailPtrWidth-1:0] tail_rd_q;
  logic                         tail_pop;

  assign tail_pop = !line_valid_q && (tail_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= '0;
      tail_addr_q  <= '0;
      tail_start_q <= '0;
      tail_wr_q    <= '0;
      tail_rd_q    <= '0;
      tail_count_q <= '0;
    end else begin
      if (tail_line) begin
        tail_valid_q[tail_wr_q] <= 1'b1;
        tail_addr_q[tail_wr_q]  <= stg_line_t'(wr_ptr_q + stg_ptr_t'(1));
        tail_start_q[tail_wr_q] <= pkt_start_q[StageLineWidth-1:0];
        tail_wr_q               <= tail_wr_q + TailPtrWidth'(1);
      end
      if (tail_pop) begin
        tail_valid_q[tail_rd_q] <= 1'b0;
        tail_rd_q               <= tail_rd_q + TailPtrWidth'(1);
      end
      tail_count_q <= tail_count_q + TailCountWidth'(tail_line) - TailCountWidth'(tail_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tail_line) begin
      tail_data_q[tail_wr_q] <= beat_data[LineBits-1-:CarryBits];
    end
  end

  // ---------------------------------------------------------------------------
  // Staging RAM, four SECDED words per line
  // ---------------------------------------------------------------------------
  localparam int unsigned CheckWords = 4;
  localparam int unsigned WordBits = LineBits / CheckWords;
  localparam int unsigned CodeBits = WordBits + ctm_secded_pkg::parity_width(WordBits) + 1;

  typedef logic [CheckWords-1:0][CodeBits-1:0] code_line_t;

  logic                        ram_wr_en;
  stg_line_t                   ram_wr_addr;
  line_t                       ram_wr_data;
  code_line_t                  ram_wr_code;
  code_line_t                  ram_rd_code;
  line_t                       ram_rd_data;
  logic       [CheckWords-1:0] word_single;
  logic       [CheckWords-1:0] word_double;

  for (genvar word = 0; word < CheckWords; word++) begin : g_check
    ctm_secded_enc #(
      .DataWidth(WordBits)
    ) u_enc (
      .data_i(ram_wr_data[word*WordBits+:WordBits]),
      .code_o(ram_wr_code[word])
    );

    ctm_secded_dec #(
      .DataWidth(WordBits)
    ) u_dec (
      .code_i      (ram_rd_code[word]),
      .data_o      (ram_rd_data[word*WordBits+:WordBits]),
      .err_single_o(word_single[word]),
      .err_double_o(word_double[word])
    );
  end

  assign ram_wr_en = line_valid_q || tail_pop;
  assign ram_wr_addr = line_valid_q ? line_addr_q : tail_addr_q[tail_rd_q];
  assign ram_wr_data = line_valid_q ? line_data_q :
                       {{(LineBits - CarryBits){1'b0}}, tail_data_q[tail_rd_q]};

  ctm_ram_1r1w #(
    .Depth(StageLines),
    .Width($bits(code_line_t))
  ) u_stage (
    .clk_i    (clk_i),
    .wr_en_i  (ram_wr_en),
    .wr_addr_i(ram_wr_addr),
    .wr_data_i(ram_wr_code),
    .rd_en_i  (stg_rd_en_i),
    .rd_addr_i(stg_rd_line_i),
    .rd_data_o(ram_rd_code)
  );

  // ---------------------------------------------------------------------------
  // Staging read with tail-line bypass
  // ---------------------------------------------------------------------------
  logic   [TailEntries-1:0] tail_hit;
  logic   [TailEntries-1:0] tail_hit_q;
  carry_t                   tail_hit_data;
  logic                     rd_valid_q;
  logic                     rd_hit_q;
  line_t                    rd_data_q;
  logic                     rd_err_q;
  logic                     ecc_single;
  logic                     ecc_double;

  // Lines served from the tail bypass never touch the RAM
  assign ecc_single = rd_valid_q && !rd_hit_q && (word_single != '0);
  assign ecc_double = rd_valid_q && !rd_hit_q && (word_double != '0);

  // Only the entry match is taken in the read clock, because the read address
  // also drives every staging macro. The entry's data is picked a clock
  // later, which is safe since a valid entry is never refilled before then.
  always_comb begin
    for (int unsigned entry = 0; entry < TailEntries; entry++) begin
      tail_hit[entry] = tail_valid_q[entry] && (tail_addr_q[entry] == stg_rd_line_i);
    end
    tail_hit_data = '0;
    for (int unsigned entry = 0; entry < TailEntries; entry++) begin
      tail_hit_data = tail_hit_data | (tail_hit_q[entry] ? tail_data_q[entry] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_hit_q   <= 1'b0;
      tail_hit_q <= '0;
      rd_err_q   <= 1'b0;
    end else begin
      rd_valid_q <= stg_rd_en_i;
      rd_hit_q   <= stg_rd_en_i && (tail_hit != '0);
      tail_hit_q <= stg_rd_en_i ? tail_hit : '0;
      rd_err_q   <= ecc_double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      rd_data_q <= rd_hit_q ? {{(LineBits - CarryBits) {1'b0}}, tail_hit_data} : ram_rd_data;
    end
  end

  assign stg_rd_data_o = rd_data_q;
  assign stg_rd_err_o  = rd_err_q;

  // ---------------------------------------------------------------------------
  // Admission request
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eop_valid_q <= 1'b0;
      eop_queue_q <= '0;
      eop_port_q  <= '0;
      eop_ect_q   <= 1'b0;
      eop_beat_q  <= '0;
      eop_byte_q  <= '0;
      eop_start_q <= '0;
      eop_lines_q <= '0;
    end else if (good_eop) begin
      eop_valid_q <= 1'b1;
      eop_queue_q <= beat_queue;
      eop_port_q  <= beat_port;
      eop_ect_q   <= beat_ect;
      eop_beat_q  <= beat_idx;
      eop_byte_q  <= last_byte;
      eop_start_q <= pkt_start_q[StageLineWidth-1:0];
      eop_lines_q <= wr_ptr_d - pkt_start_q;
    end else if (eop_sent) begin
      eop_valid_q <= 1'b0;
    end
  end

  assign eop_length = len_t'({eop_beat_q, eop_byte_q}) + len_t'(1);
  assign eop_cells  = pkt_cells(eop_length);

  assign adm_req_valid_o    = eop_sent;
  assign eop_pending_o      = eop_valid_q;
  assign adm_req_o.queue    = eop_queue_q;
  assign adm_req_o.in_port  = eop_port_q;
  assign adm_req_o.ect      = eop_ect_q;
  assign adm_req_o.length   = eop_length;
  assign adm_req_o.cells    = eop_cells;
  assign adm_req_o.stg_line = eop_start_q;

  // ---------------------------------------------------------------------------
  // Release in packet order
  // ---------------------------------------------------------------------------
  stg_pkt_t                         pend_push;
  stg_pkt_t                         pend_head;
  logic                             pend_empty;
  logic                             pend_full;
  logic                             verdict_head;
  logic                             verdict_empty;
  logic                             verdict_full;
  logic                             release_go;
  logic                             release_due;
  logic                             release_blocked;
  logic      [PacketCountWidth-1:0] done_count_q;
  logic      [PacketCountWidth-1:0] accept_wait_q;
  stg_line_t                        res_line_q;

  logic [PacketCountWidth-1:0] pend_count;
  logic [PacketCountWidth-1:0] verdict_count;

  assign pend_push.start = eop_start_q;
  assign pend_push.cells = eop_cells;

  ctm_fifo #(
    .Depth(StagePackets),
    .Width($bits(stg_pkt_t))
  ) u_pend (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (eop_sent),
    .push_data_i(pend_push),
    .full_o     (pend_full),
    .pop_i      (release_go),
    .pop_data_o (pend_head),
    .empty_o    (pend_empty),
    .count_o    (pend_count)
  );

  ctm_fifo #(
    .Depth(StagePackets),
    .Width(1)
  ) u_verdict (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (adm_res_valid_i),
    .push_data_i(adm_res_i.accept),
    .full_o     (verdict_full),
    .pop_i      (release_go),
    .pop_data_o (verdict_head),
    .empty_o    (verdict_empty),
    .count_o    (verdict_count)
  );

  // A pending tail line of the head packet must reach the RAM before the
  // packet's lines can be reused. Holding tready for a clock frees the write
  // port for it, because an unbroken beat stream would otherwise never do so.
  assign release_due     = !pend_empty && !verdict_empty && (!verdict_head || (done_count_q != '0));
  assign release_blocked = (tail_count_q != '0) && (tail_start_q[tail_rd_q] == pend_head.start);
  assign release_wait    = release_due && release_blocked;
  assign release_go      = release_due && !release_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q      <= '0;
      pkt_start_q   <= '0;
      free_ptr_q    <= '0;
      done_count_q  <= '0;
      accept_wait_q <= '0;
      res_line_q    <= '0;
    end else begin
      wr_ptr_q    <= wr_ptr_d;
      pkt_start_q <= pkt_start_d;
      if (release_go) begin
        free_ptr_q <= free_ptr_q + stg_ptr_t'({pend_head.cells, 1'b0});
      end
      done_count_q  <= done_count_q + PacketCountWidth'(stg_done_i) -
                       PacketCountWidth'(release_go && verdict_head);
      accept_wait_q <= accept_wait_q + PacketCountWidth'(adm_res_valid_i && adm_res_i.accept) -
                       PacketCountWidth'(release_go && verdict_head);
      if (adm_res_valid_i) begin
        res_line_q <= adm_res_i.stg_line + stg_line_t'({adm_res_i.cells, 1'b0});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Format and check-bit errors
  // ---------------------------------------------------------------------------
  localparam int unsigned EventDepth = 2;

  logic     [1:0] evt_valid;
  err_evt_t [1:0] evt;
  logic     [1:0] evt_lost;

  always_comb begin
    evt_valid    = {ecc_single || ecc_double, beat_go && bad_eop};
    evt[0].code  = ErrPktFormat;
    evt[0].unit  = err_unit_e'(4'(UnitIng0) + 4'(Pipe));
    evt[0].queue = beat_queue;
    evt[0].node  = '0;
    evt[1].code  = ecc_double ? ErrEccDouble : ErrEccSingle;
    evt[1].unit  = err_unit_e'(4'(UnitIng0) + 4'(Pipe));
    evt[1].queue = '0;
    evt[1].node  = '0;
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
  logic unused_res;
  assign unused_res = ^{adm_res_i.ecn, adm_res_i.reason, adm_res_i.queue, adm_res_i.in_port,
                        adm_res_i.length, adm_res_i.nodes, pend_full, verdict_full,
                        pend_count, verdict_count};

  `CTM_ASSERT(ing_tvalid_held, s_tvalid_i && !s_tready_o |=> s_tvalid_i)
  `CTM_ASSERT(ing_tdata_held, s_tvalid_i && !s_tready_o |=> $stable({s_tdata_i, s_tkeep_i,
                                                                     s_tlast_i, s_tuser_i}))
  `CTM_ASSERT(ing_no_ready_before_init, !init_done_i |-> !s_tready_o)
  `CTM_ASSERT(ing_stage_no_overflow, used_lines <= stg_ptr_t'(StageLines))
  `CTM_ASSERT(ing_start_even, pkt_start_q[0] == 1'b0)
  `CTM_ASSERT(ing_start_at_write, first_beat |-> (wr_ptr_q == pkt_start_q))
  `CTM_ASSERT(ing_eop_not_lost, good_eop |-> !(eop_valid_q && !adm_ready_i))
  `CTM_ASSERT(ing_eop_not_behind_peer, good_eop |-> !(peer_pending_i && !adm_ready_i))
  `CTM_ASSERT(ing_eop_held, eop_valid_q && !adm_ready_i |=> eop_valid_q)
  `CTM_ASSERT(ing_req_next_clock, $past(good_eop) && adm_ready_i |-> adm_req_valid_o)
  `CTM_ASSERT(ing_eop_lines, eop_sent |-> (eop_lines_q == stg_ptr_t'({eop_cells, 1'b0})))
  `CTM_ASSERT(ing_req_good_length,
              eop_sent |-> (eop_length != '0) && (eop_length <= len_t'(MaxPacketBytes)))
  `CTM_ASSERT(ing_res_pipe, adm_res_valid_i |-> (adm_res_i.pipe == pipe_t'(Pipe)))
  `CTM_ASSERT(ing_res_in_order, adm_res_valid_i |-> (adm_res_i.stg_line == res_line_q))
  `CTM_ASSERT(ing_res_has_request, adm_res_valid_i |-> (verdict_count < pend_count))
  `CTM_ASSERT(ing_release_at_head,
              release_go |-> (pend_head.start == free_ptr_q[StageLineWidth-1:0]))
  `CTM_ASSERT(ing_done_has_packet, done_count_q <= accept_wait_q)
  `CTM_ASSERT(ing_tail_no_overflow, !(tail_line && (tail_count_q == TailCountWidth'(TailEntries))))
  `CTM_ASSERT(ing_tail_hit_onehot, $onehot0(tail_hit))
  `CTM_ASSERT(ing_tail_hit_kept, stg_rd_en_i && tail_line |-> !tail_hit[tail_wr_q])
  `CTM_ASSERT(ing_read_not_in_write, stg_rd_en_i && line_valid_q |-> (stg_rd_line_i != line_addr_q))
  `CTM_ASSERT_KNOWN(ing_ready_known, s_tready_o)
  `CTM_ASSERT_KNOWN(ing_req_valid_known, adm_req_valid_o)

  `CTM_COVER(ing_cover_tail_bypass, rd_valid_q && rd_hit_q)
  `CTM_COVER(ing_cover_tail_full, tail_count_q == TailCountWidth'(TailEntries))
  `CTM_COVER(ing_cover_release_wait, release_wait)
  `CTM_COVER(ing_cover_stage_full, !room)
  `CTM_COVER(ing_cover_eop_held, eop_valid_q && !adm_ready_i)
  `CTM_COVER(ing_cover_peer_hold, s_tvalid_i && !eop_valid_q && peer_pending_i && !adm_ready_i)
  `CTM_COVER(ing_cover_over_length, beat_go && over_len)
  `CTM_COVER(ing_cover_max_packet, good_eop && (beat_idx == beat_idx_t'(MaxBeats - 1)) && keep_full)

endmodule
