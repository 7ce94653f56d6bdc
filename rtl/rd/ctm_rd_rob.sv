// =============================================================================
// ctm_rd_rob.sv : reorder buffer banked by beat index
// =============================================================================

`include "ctm_assert.svh"

module ctm_rd_rob #(
  parameter  int unsigned NumSlots      = 128,
  parameter  int unsigned NumChans      = 16,
  parameter  int unsigned BeatWidth     = 256,
  parameter  int unsigned TagBits       = 10,
  parameter  int unsigned DescBits      = 32,
  parameter  int unsigned LineDepth     = 3,
  localparam int unsigned SlotBits      = $clog2(NumSlots),
  localparam int unsigned NumBeats      = 8,
  localparam int unsigned BeatIndexBits = 3,
  localparam int unsigned LineBeats     = 4,
  localparam int unsigned LineWidth     = LineBeats * BeatWidth,
  localparam int unsigned CodeWidth     = BeatWidth + ctm_secded_pkg::parity_width(BeatWidth) + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Slot allocation, in read order
  input  logic                     alloc_valid_i,
  input  logic [BeatIndexBits-1:0] alloc_last_beat_i,
  input  logic [      TagBits-1:0] alloc_tag_i,
  input  logic [     DescBits-1:0] alloc_desc_i,
  output logic                     alloc_ready_o,
  output logic [     SlotBits-1:0] alloc_slot_o,

  // Skid heads of the channels
  input  logic [NumChans-1:0]                    beat_valid_i,
  input  logic [NumChans-1:0][     SlotBits-1:0] beat_slot_i,
  input  logic [NumChans-1:0][BeatIndexBits-1:0] beat_index_i,
  input  logic [NumChans-1:0]                    beat_err_i,
  input  logic [NumChans-1:0][    BeatWidth-1:0] beat_data_i,
  output logic [NumChans-1:0]                    beat_pop_o,

  // Lines in slot order
  output logic                 line_valid_o,
  output logic [LineWidth-1:0] line_data_o,
  output logic                 line_err_o,
  output logic                 line_buf_last_o,
  output logic [  TagBits-1:0] line_tag_o,
  input  logic                 line_pop_i,

  // Error reports: a burst with an error response, or a corrected or
  // uncorrectable beat
  output logic                err_valid_o,
  output logic [         1:0] err_kind_o,
  output logic [DescBits-1:0] err_desc_o
);

  localparam logic [1:0] KindResp = 2'd0;
  localparam logic [1:0] KindSingle = 2'd1;
  localparam logic [1:0] KindDouble = 2'd2;

  typedef logic [SlotBits-1:0] slot_index_t;
  typedef logic [BeatIndexBits-1:0] beat_index_t;
  typedef logic [SlotBits:0] ring_count_t;
  typedef logic [$clog2(NumChans)-1:0] chan_index_t;

  typedef struct packed {
    logic [TagBits-1:0]  tag;
    logic [DescBits-1:0] desc;
  } slot_desc_t;

  typedef struct packed {
    logic [LineWidth-1:0] data;
    logic                 err;
    logic                 buf_last;
    logic [TagBits-1:0]   tag;
  } line_entry_t;

  if ((1 << SlotBits) != NumSlots) begin : g_slots_check
    $error("NumSlots must be a power of two");
  end

  // ---------------------------------------------------------------------------
  // Slot ring
  // ---------------------------------------------------------------------------
  slot_index_t                              alloc_ptr_q;
  slot_index_t                              drain_ptr_q;
  ring_count_t                              used_q;
  logic                                     half_q;
  logic        [NumSlots-1:0][NumBeats-1:0] arrived_q;
  logic        [NumSlots-1:0]               err_q;
  beat_index_t [NumSlots-1:0]               last_beat_q;

  logic        alloc;
  logic        issue;
  logic        issue_last;
  logic        release_slot;
  beat_index_t drain_last_beat;
  logic        drain_complete;
  logic        line_space;

  logic [$clog2(LineDepth+1)-1:0] line_count;
  logic                           s1_valid_q;

  assign alloc         = alloc_valid_i && alloc_ready_o;
  assign alloc_ready_o = (used_q != ring_count_t'(NumSlots));
  assign alloc_slot_o  = alloc_ptr_q;

  assign drain_last_beat = last_beat_q[drain_ptr_q];
  assign drain_complete  = &arrived_q[drain_ptr_q];
  assign line_space      = (32'(line_count) + 32'(s1_valid_q)) < LineDepth;
  assign issue           = (used_q != '0) && drain_complete && line_space;
  assign issue_last      = half_q || !drain_last_beat[BeatIndexBits-1];
  assign release_slot    = issue && issue_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      drain_ptr_q <= '0;
      used_q      <= '0;
      half_q      <= 1'b0;
    end else begin
      if (alloc) begin
        alloc_ptr_q <= alloc_ptr_q + slot_index_t'(1);
      end
      if (release_slot) begin
        drain_ptr_q <= drain_ptr_q + slot_index_t'(1);
      end
      used_q <= used_q + ring_count_t'(alloc) - ring_count_t'(release_slot);
      if (issue) begin
        half_q <= !issue_last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank write arbitration
  // ---------------------------------------------------------------------------
  // Each channel head asks for the bank of its beat index, so a clock takes
  // at most one beat per bank and one per channel.
  logic        [NumBeats-1:0]                wr_valid_q;
  slot_index_t [NumBeats-1:0]                wr_slot_q;
  logic        [NumBeats-1:0]                wr_err_q;
  logic        [NumBeats-1:0][BeatWidth-1:0] wr_data_q;
  logic        [NumBeats-1:0][ NumChans-1:0] bank_grant;

  for (genvar bank = 0; bank < NumBeats; bank++) begin : g_bank_arb
    logic        [NumChans-1:0] bank_req;
    chan_index_t                grant_chan;
    logic                       grant_valid;

    for (genvar chan = 0; chan < NumChans; chan++) begin : g_req
      assign bank_req[chan] = beat_valid_i[chan] && (beat_index_i[chan] == beat_index_t'(bank));
    end

    ctm_rr_arb #(
      .NumReq(NumChans)
    ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (bank_req),
      .advance_i    (1'b1),
      .grant_o      (bank_grant[bank]),
      .grant_idx_o  (grant_chan),
      .grant_valid_o(grant_valid)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_valid_q[bank] <= 1'b0;
      end else begin
        wr_valid_q[bank] <= grant_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (grant_valid) begin
        wr_slot_q[bank] <= beat_slot_i[grant_chan];
        wr_err_q[bank]  <= beat_err_i[grant_chan];
        wr_data_q[bank] <= beat_data_i[grant_chan];
      end
    end
  end

  always_comb begin
    beat_pop_o = '0;
    for (int bank = 0; bank < NumBeats; bank++) begin
      beat_pop_o |= bank_grant[bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Arrival and error flags
  // ---------------------------------------------------------------------------
  // Beats a buffer does not have are marked arrived at allocation, so a slot is
  // complete when every flag is set.
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    logic [NumBeats-1:0] hit;

    for (genvar beat = 0; beat < NumBeats; beat++) begin : g_hit
      assign hit[beat] = wr_valid_q[beat] && (wr_slot_q[beat] == slot_index_t'(slot));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arrived_q[slot]   <= '0;
        err_q[slot]       <= 1'b0;
        last_beat_q[slot] <= '0;
      end else if (alloc && (alloc_ptr_q == slot_index_t'(slot))) begin
        for (int beat = 0; beat < NumBeats; beat++) begin
          arrived_q[slot][beat] <= (beat_index_t'(beat) > alloc_last_beat_i);
        end
        err_q[slot]       <= 1'b0;
        last_beat_q[slot] <= alloc_last_beat_i;
      end else begin
        arrived_q[slot] <= arrived_q[slot] | hit;
        if (|(hit & wr_err_q)) begin
          err_q[slot] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data banks and slot descriptors
  // ---------------------------------------------------------------------------
  logic       [NumBeats-1:0][CodeWidth-1:0] bank_rd_data;
  logic       [NumBeats-1:0][CodeWidth-1:0] bank_wr_code;
  slot_desc_t                               alloc_entry;
  slot_desc_t                               drain_entry;

  for (genvar bank = 0; bank < NumBeats; bank++) begin : g_bank
    ctm_secded_enc #(
      .DataWidth(BeatWidth)
    ) u_enc (
      .data_i(wr_data_q[bank]),
      .code_o(bank_wr_code[bank])
    );

    ctm_ram_1r1w #(
      .Depth(NumSlots),
      .Width(CodeWidth)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_valid_q[bank]),
      .wr_addr_i(wr_slot_q[bank]),
      .wr_data_i(bank_wr_code[bank]),
      .rd_en_i  (issue && (half_q == (bank >= LineBeats))),
      .rd_addr_i(drain_ptr_q),
      .rd_data_o(bank_rd_data[bank])
    );
  end

  assign alloc_entry.tag  = alloc_tag_i;
  assign alloc_entry.desc = alloc_desc_i;

  ctm_ram_1r1w #(
    .Depth(NumSlots),
    .Width($bits(slot_desc_t))
  ) u_desc_ram (
    .clk_i    (clk_i),
    .wr_en_i  (alloc),
    .wr_addr_i(alloc_ptr_q),
    .wr_data_i(alloc_entry),
    .rd_en_i  (issue),
    .rd_addr_i(drain_ptr_q),
    .rd_data_o(drain_entry)
  );

  // ---------------------------------------------------------------------------
  // Drain stage
  // ---------------------------------------------------------------------------
  // The beats are decoded in the clock their banks return them. The decoder
  // is a short XOR tree behind the RAM output register, and a separate stage
  // would add a line to every drain.
  logic                                       s1_half_q;
  logic                                       s1_buf_last_q;
  logic                                       s1_err_q;
  beat_index_t                                s1_last_beat_q;
  logic        [LineBeats-1:0][BeatWidth-1:0] s1_data;
  logic        [LineBeats-1:0]                s1_single;
  logic        [LineBeats-1:0]                s1_double;
  line_entry_t                                line_in;
  line_entry_t                                line_head;
  logic                                       line_empty;
  logic                                       line_full;
  logic                                       err_valid_q;
  logic        [          1:0]                err_kind_q;
  logic        [ DescBits-1:0]                err_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_half_q      <= half_q;
      s1_buf_last_q  <= issue_last;
      s1_err_q       <= err_q[drain_ptr_q];
      s1_last_beat_q <= drain_last_beat;
    end
  end

  // Beats past the end of the buffer hold stale codes, so they are neither
  // checked nor sent
  for (genvar beat = 0; beat < LineBeats; beat++) begin : g_dec
    logic [BeatWidth-1:0] data;
    logic                 single;
    logic                 double;
    logic                 live;

    ctm_secded_dec #(
      .DataWidth(BeatWidth)
    ) u_dec (
      .code_i      (bank_rd_data[{s1_half_q, 2'(beat)}]),
      .data_o      (data),
      .err_single_o(single),
      .err_double_o(double)
    );

    assign live            = ({s1_half_q, 2'(beat)} <= s1_last_beat_q);
    assign s1_data[beat]   = live ? data : '0;
    assign s1_single[beat] = live && single;
    assign s1_double[beat] = live && double;
  end

  always_comb begin
    for (int beat = 0; beat < LineBeats; beat++) begin
      line_in.data[beat*BeatWidth+:BeatWidth] = s1_data[beat];
    end
    line_in.err      = s1_err_q || (|s1_double);
    line_in.buf_last = s1_buf_last_q;
    line_in.tag      = drain_entry.tag;
  end

  ctm_fifo #(
    .Depth(LineDepth),
    .Width($bits(line_entry_t))
  ) u_line_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (s1_valid_q),
    .push_data_i(line_in),
    .full_o     (line_full),
    .pop_i      (line_pop_i),
    .pop_data_o (line_head),
    .empty_o    (line_empty),
    .count_o    (line_count)
  );

  assign line_valid_o    = !line_empty;
  assign line_data_o     = line_head.data;
  assign line_err_o      = line_head.err;
  assign line_buf_last_o = line_head.buf_last;
  assign line_tag_o      = line_head.tag;

  // One response report per errored burst, on the first line of its first
  // errored buffer. The buffers of one burst share the allocation tag, and
  // the tag is forgotten once another record drains, so a reused tag reports
  // again. A line reports one event, the response error before an
  // uncorrectable beat before a corrected one.
  logic               err_seen_q;
  logic [TagBits-1:0] err_tag_q;
  logic               resp_report;
  logic               any_report;
  logic [        1:0] report_kind;

  assign resp_report = s1_valid_q && !s1_half_q && s1_err_q &&
                       !(err_seen_q && (err_tag_q == drain_entry.tag));
  assign any_report = resp_report || (s1_valid_q && ((|s1_double) || (|s1_single)));

  always_comb begin
    if (resp_report) begin
      report_kind = KindResp;
    end else if (|s1_double) begin
      report_kind = KindDouble;
    end else begin
      report_kind = KindSingle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_kind_q  <= KindResp;
      err_seen_q  <= 1'b0;
      err_tag_q   <= '0;
    end else begin
      err_valid_q <= any_report;
      err_kind_q  <= report_kind;
      if (resp_report) begin
        err_seen_q <= 1'b1;
        err_tag_q  <= drain_entry.tag;
      end else if (s1_valid_q && (drain_entry.tag != err_tag_q)) begin
        err_seen_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      err_desc_q <= drain_entry.desc;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_kind_o  = err_kind_q;
  assign err_desc_o  = err_desc_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  function automatic logic in_ring(slot_index_t slot);
    slot_index_t offset;
    offset = slot - drain_ptr_q;
    return (ring_count_t'(offset) < used_q);
  endfunction

  `CTM_ASSERT(rob_alloc_ready, alloc_valid_i |-> alloc_ready_o)
  `CTM_ASSERT(rob_used_bound, used_q <= ring_count_t'(NumSlots))
  `CTM_ASSERT(rob_line_no_overflow, s1_valid_q |-> !line_full || line_pop_i)
  `CTM_COVER(rob_ecc_single, s1_valid_q && (|s1_single))
  `CTM_COVER(rob_ecc_double, s1_valid_q && (|s1_double))
  `CTM_ASSERT(rob_pop_nonempty, line_pop_i |-> line_valid_o)
  `CTM_ASSERT(rob_pop_onehot_chan, beat_pop_o == (beat_pop_o & beat_valid_i))

  for (genvar bank = 0; bank < NumBeats; bank++) begin : g_bank_check
    `CTM_ASSERT(rob_beat_to_open_slot, wr_valid_q[bank] |-> in_ring(wr_slot_q[bank]))
    `CTM_ASSERT(rob_beat_once, wr_valid_q[bank] |-> !arrived_q[wr_slot_q[bank]][bank])
    `CTM_ASSERT(rob_beat_not_realloc,
                wr_valid_q[bank] |-> !(alloc && (alloc_ptr_q == wr_slot_q[bank])))
  end

  for (genvar chan = 0; chan < NumChans; chan++) begin : g_chan_check
    logic [NumBeats-1:0] chan_grants;

    for (genvar bank = 0; bank < NumBeats; bank++) begin : g_grant
      assign chan_grants[bank] = bank_grant[bank][chan];
    end

    `CTM_ASSERT(rob_pop_one_bank, $onehot0(chan_grants))
  end

`ifndef SYNTHESIS
  // In-order drain shadow
  logic [        31:0]       alloc_order_q;
  logic [        31:0]       drain_order_q;
  logic [NumSlots-1:0][31:0] slot_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_order_q <= '0;
      drain_order_q <= '0;
    end else begin
      if (alloc) begin
        alloc_order_q             <= alloc_order_q + 32'd1;
        slot_order_q[alloc_ptr_q] <= alloc_order_q;
      end
      if (release_slot) begin
        drain_order_q <= drain_order_q + 32'd1;
      end
    end
  end

  rob_drain_in_order :
  assert property (@(posedge clk_i)
    !(rst_ni && issue) || ((slot_order_q[drain_ptr_q] == drain_order_q) && drain_complete))
  else $error("%m: rob_drain_in_order");
`endif

endmodule
