// =============================================================================
// ctm_rd_rob_order.sv : reorder buffer ordering harness, tracked buffer
// =============================================================================

module ctm_rd_rob_order #(
  parameter int unsigned  NumSlots  = 4,
  parameter int unsigned  NumChans  = 2,
  parameter int unsigned  BeatWidth = 1,
  parameter int unsigned  TagBits   = 2,
  localparam int unsigned SlotBits  = $clog2(NumSlots),
  localparam int unsigned IndexBits = 3,
  localparam int unsigned NumBeats  = 8,
  localparam int unsigned LineBeats = 4,
  localparam int unsigned LineDepth = 3
) (
  input logic                                 clk_i,
  input logic                                 alloc_req_i,
  input logic [IndexBits-1:0]                 alloc_last_beat_i,
  input logic [TagBits-1:0]                   alloc_tag_i,
  input logic                                 pick_i,
  input logic [NumBeats-1:0][BeatWidth-1:0]  magic_data_i,
  input logic [NumChans-1:0]                  offer_valid_i,
  input logic [NumChans-1:0][SlotBits-1:0]    offer_slot_i,
  input logic [NumChans-1:0][IndexBits-1:0]   offer_index_i,
  input logic [NumChans-1:0]                  offer_err_i,
  input logic [NumChans-1:0][BeatWidth-1:0]   offer_data_i,
  input logic                                 line_pop_i
);

  localparam int unsigned LiveBits = 4;
  localparam int unsigned LiveLimit = NumSlots + LineDepth + 1;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [IndexBits-1:0] index_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [BeatWidth+ctm_secded_pkg::parity_width(BeatWidth):0] code_t;
  typedef logic [LiveBits-1:0] live_t;

  typedef enum logic {
    TrackIdle = 1'b0,
    TrackWait = 1'b1
  } track_e;

  // ---------------------------------------------------------------------------
  // Reset in the first clock only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  // ---------------------------------------------------------------------------
  // Reorder buffer under proof
  // ---------------------------------------------------------------------------
  logic                               alloc_valid;
  logic                               alloc_ready;
  slot_t                              alloc_slot;
  logic [NumChans-1:0]                head_valid_q;
  slot_t [NumChans-1:0]               head_slot_q;
  index_t [NumChans-1:0]              head_index_q;
  logic [NumChans-1:0]                head_err_q;
  beat_t [NumChans-1:0]               head_data_q;
  logic [NumChans-1:0]                head_pop;
  logic                               line_valid;
  logic [LineBeats*BeatWidth-1:0]     line_data;
  logic                               line_err;
  logic                               line_buf_last;
  logic [TagBits-1:0]                 line_tag;
  logic                               line_pop;
  logic                               err_valid;
  logic                               err_desc;

  // Allocation only when ready, pops only of a shown line
  assign alloc_valid = alloc_req_i && alloc_ready;
  assign line_pop    = line_pop_i && line_valid;

  ctm_rd_rob #(
    .NumSlots  (NumSlots),
    .NumChans  (NumChans),
    .BeatWidth (BeatWidth),
    .TagBits   (TagBits),
    .DescBits  (1),
    .LineDepth (LineDepth)
  ) u_rob (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alloc_valid_i     (alloc_valid),
    .alloc_last_beat_i (alloc_last_beat_i),
    .alloc_tag_i       (alloc_tag_i),
    .alloc_desc_i      (alloc_tag_i[0]),
    .alloc_ready_o     (alloc_ready),
    .alloc_slot_o      (alloc_slot),
    .beat_valid_i      (head_valid_q),
    .beat_slot_i       (head_slot_q),
    .beat_index_i      (head_index_q),
    .beat_err_i        (head_err_q),
    .beat_data_i       (head_data_q),
    .beat_pop_o        (head_pop),
    .line_valid_o      (line_valid),
    .line_data_o       (line_data),
    .line_err_o        (line_err),
    .line_buf_last_o   (line_buf_last),
    .line_tag_o        (line_tag),
    .line_pop_i        (line_pop),
    .err_valid_o       (err_valid),
    .err_desc_o        (err_desc)
  );

  // ---------------------------------------------------------------------------
  // Channel heads
  // ---------------------------------------------------------------------------
  // A head holds one beat until the reorder buffer pops it. Every beat of an
  // allocated buffer is offered exactly once, in any order and on any channel.
  logic [NumSlots-1:0][NumBeats-1:0] open_q;
  logic [NumChans-1:0]               head_load;
  logic [NumChans-1:0]               offer_ok;

  // Tracked buffer
  track_e               track_q;
  slot_t                tracked_slot_q;
  beat_t [NumBeats-1:0] tracked_data_q;
  index_t               tracked_last_q;
  logic [TagBits-1:0]   tracked_tag_q;
  logic                 tracked_err_q;
  logic                 tracked_half_q;
  live_t                tracked_ahead_q;
  logic                 tracked_live_q;
  logic                 tracked_open;
  logic [NumChans-1:0]  head_mark_q;
  logic [NumChans-1:0]  tracked_mark;

  // A head is marked when it holds a beat of the tracked buffer
  assign tracked_open = (track_q == TrackWait);

  for (genvar chan = 0; chan < NumChans; chan++) begin : g_mark
    assign tracked_mark[chan] = tracked_open && tracked_live_q &&
                                (offer_slot_i[chan] == tracked_slot_q);
  end

  always_comb begin
    for (int unsigned chan = 0; chan < NumChans; chan++) begin
      head_load[chan] = !head_valid_q[chan] || head_pop[chan];
      offer_ok[chan]  = offer_valid_i[chan] && open_q[offer_slot_i[chan]][offer_index_i[chan]];
      for (int unsigned other = 0; other < NumChans; other++) begin
        if (head_valid_q[other] && !head_pop[other] &&
            (head_slot_q[other] == offer_slot_i[chan]) &&
            (head_index_q[other] == offer_index_i[chan])) begin
          offer_ok[chan] = 1'b0;
        end
        if ((other < chan) && head_load[other] && offer_ok[other] &&
            (offer_slot_i[other] == offer_slot_i[chan]) &&
            (offer_index_i[other] == offer_index_i[chan])) begin
          offer_ok[chan] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q       <= '0;
      head_valid_q <= '0;
    end else begin
      for (int unsigned chan = 0; chan < NumChans; chan++) begin
        if (head_load[chan]) begin
          head_valid_q[chan] <= offer_ok[chan];
          if (offer_ok[chan]) begin
            open_q[offer_slot_i[chan]][offer_index_i[chan]] <= 1'b0;
          end
        end
      end
      if (alloc_valid) begin
        for (int unsigned beat = 0; beat < NumBeats; beat++) begin
          open_q[alloc_slot][beat] <= (index_t'(beat) <= alloc_last_beat_i);
        end
      end
    end
  end

  // The tracked buffer's beats carry the symbolic words chosen at its allocation
  always_ff @(posedge clk_i) begin
    for (int unsigned chan = 0; chan < NumChans; chan++) begin
      if (head_load[chan]) begin
        head_slot_q[chan]  <= offer_slot_i[chan];
        head_index_q[chan] <= offer_index_i[chan];
        head_err_q[chan]   <= offer_err_i[chan];
        head_mark_q[chan]  <= tracked_mark[chan];
        if (tracked_mark[chan]) begin
          head_data_q[chan] <= tracked_data_q[offer_index_i[chan]];
        end else begin
          head_data_q[chan] <= offer_data_i[chan];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffers between allocation and last line
  // ---------------------------------------------------------------------------
  live_t live_q;
  logic  pop_last;

  assign pop_last = line_pop && line_buf_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= live_q + live_t'(alloc_valid) - live_t'(pop_last);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked buffer
  // ---------------------------------------------------------------------------
  logic                           tracked_pick;
  logic                           tracked_turn;
  logic [LineBeats*BeatWidth-1:0] tracked_line;
  logic                           tracked_buf_last;

  assign tracked_pick = alloc_valid && pick_i && (track_q == TrackIdle);
  assign tracked_turn = tracked_open && (tracked_ahead_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_q <= TrackIdle;
    end else begin
      if (tracked_pick) begin
        track_q   <= TrackWait;
        tracked_slot_q  <= alloc_slot;
        tracked_data_q  <= magic_data_i;
        tracked_last_q  <= alloc_last_beat_i;
        tracked_tag_q   <= alloc_tag_i;
        tracked_err_q   <= 1'b0;
        tracked_half_q  <= 1'b0;
        tracked_ahead_q <= live_q - live_t'(pop_last);
        tracked_live_q  <= 1'b1;
      end
      if (tracked_open) begin
        for (int unsigned chan = 0; chan < NumChans; chan++) begin
          if (head_pop[chan] && head_mark_q[chan] && head_err_q[chan]) begin
            tracked_err_q <= 1'b1;
          end
        end
        if (alloc_valid && (alloc_slot == tracked_slot_q)) begin
          tracked_live_q <= 1'b0;
        end
        if (pop_last && (tracked_ahead_q != '0)) begin
          tracked_ahead_q <= tracked_ahead_q - live_t'(1);
        end
        if (tracked_turn && line_pop) begin
          tracked_half_q <= 1'b1;
          if (line_buf_last) begin
            track_q <= TrackIdle;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned beat = 0; beat < LineBeats; beat++) begin
      index_t index;
      index = {tracked_half_q, 2'(beat)};
      if (index <= tracked_last_q) begin
        tracked_line[beat*BeatWidth+:BeatWidth] = tracked_data_q[index];
      end else begin
        tracked_line[beat*BeatWidth+:BeatWidth] = '0;
      end
    end
    tracked_buf_last = tracked_half_q || !tracked_last_q[IndexBits-1];
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  rob_tracked_data :
  assert property (@(posedge clk_i)
    !(rst_ni && tracked_turn && line_pop) || (line_data == tracked_line));

  rob_tracked_framing :
  assert property (@(posedge clk_i)
    !(rst_ni && tracked_turn && line_pop) ||
    ((line_buf_last == tracked_buf_last) && (line_tag == tracked_tag_q) &&
     (line_err == tracked_err_q)));

  rob_slot_not_reused :
  assert property (@(posedge clk_i) !(rst_ni && alloc_valid) || (open_q[alloc_slot] == '0));

  rob_live_bound :
  assert property (@(posedge clk_i) !rst_ni || (live_q <= live_t'(LiveLimit)));

  rob_no_line_when_empty :
  assert property (@(posedge clk_i) !(rst_ni && line_valid) || (live_q != '0));

  // ---------------------------------------------------------------------------
  // Helper invariants for the induction
  // ---------------------------------------------------------------------------
  // Every beat of a ring slot is in exactly one place (not yet offered, in a
  // channel head, in the bank write stage, or arrived). Lines between the
  // drain and the output are counted by their buffer ends.
  typedef logic [SlotBits:0] ring_t;
  typedef struct packed {
    logic [LineBeats*BeatWidth-1:0] data;
    logic                           err;
    logic                           buf_last;
    logic [TagBits-1:0]             tag;
  } line_entry_t;

  localparam int unsigned FifoCountBits = $clog2(LineDepth + 1);
  localparam int unsigned FifoPtrBits   = $clog2(LineDepth);
  localparam int unsigned Pending       = LineDepth + 1;

  slot_t                         rob_alloc;
  slot_t                         rob_drain;
  ring_t                         rob_used;
  logic                          rob_half;
  logic [NumSlots-1:0][NumBeats-1:0] rob_arrived;
  logic [NumSlots-1:0]           rob_err;
  index_t [NumSlots-1:0]         rob_last;
  logic [NumBeats-1:0]           rob_wr_valid;
  slot_t [NumBeats-1:0]          rob_wr_slot;
  logic [NumBeats-1:0]           rob_wr_err;
  beat_t [NumBeats-1:0]          rob_wr_data;
  code_t [NumBeats-1:0]          rob_bank;
  code_t [NumBeats-1:0]          tracked_code;
  logic [TagBits-1:0]            rob_tag;
  logic                          rob_s1_valid;
  line_entry_t                   rob_s1_line;
  line_entry_t [LineDepth-1:0]   rob_fifo;
  logic [FifoPtrBits-1:0]        rob_rd_ptr;
  logic [FifoPtrBits-1:0]        rob_wr_ptr;
  logic [FifoCountBits-1:0]      rob_count;

  assign rob_alloc    = u_rob.alloc_ptr_q;
  assign rob_drain    = u_rob.drain_ptr_q;
  assign rob_used     = u_rob.used_q;
  assign rob_half     = u_rob.half_q;
  assign rob_arrived  = u_rob.arrived_q;
  assign rob_err      = u_rob.err_q;
  assign rob_last     = u_rob.last_beat_q;
  assign rob_wr_valid = u_rob.wr_valid_q;
  assign rob_wr_slot  = u_rob.wr_slot_q;
  assign rob_wr_err   = u_rob.wr_err_q;
  assign rob_wr_data  = u_rob.wr_data_q;
  assign rob_s1_valid = u_rob.s1_valid_q;
  assign rob_s1_line  = u_rob.line_in;
  assign rob_rd_ptr   = u_rob.u_line_fifo.rd_ptr_q;
  assign rob_wr_ptr   = u_rob.u_line_fifo.wr_ptr_q;
  assign rob_count    = u_rob.u_line_fifo.count_q;
  assign rob_tag      = u_rob.u_desc_ram.mem_q[tracked_slot_q][TagBits:1];

  for (genvar bank = 0; bank < NumBeats; bank++) begin : g_probe_bank
    assign rob_bank[bank] = u_rob.g_bank[bank].u_ram.mem_q[tracked_slot_q];

    ctm_secded_enc #(
      .DataWidth (BeatWidth)
    ) u_enc (
      .data_i (tracked_data_q[bank]),
      .code_o (tracked_code[bank])
    );
  end

  for (genvar entry = 0; entry < LineDepth; entry++) begin : g_probe_fifo
    assign rob_fifo[entry] = u_rob.u_line_fifo.mem_q[entry];
  end

  function automatic logic in_ring(slot_t slot);
    return ring_t'(slot_t'(slot - rob_drain)) < rob_used;
  endfunction

  // Lines in output order, the line queue from its head and then the drain stage
  logic        [Pending-1:0] pend_valid;
  line_entry_t [Pending-1:0] pend_line;
  live_t                     pend_last;

  always_comb begin
    for (int unsigned entry = 0; entry < LineDepth; entry++) begin
      int unsigned index;
      index             = (int'(rob_rd_ptr) + entry) % LineDepth;
      pend_valid[entry] = (FifoCountBits'(entry) < rob_count);
      pend_line[entry]  = rob_fifo[index];
    end
    pend_valid[LineDepth] = rob_s1_valid;
    pend_line[LineDepth]  = rob_s1_line;
    pend_last = '0;
    for (int unsigned entry = 0; entry < Pending; entry++) begin
      pend_last = pend_last + live_t'(pend_valid[entry] && pend_line[entry].buf_last);
    end
  end

  // A first line is followed by its buffer's second line, or that line is
  // still to drain from the ring head
  logic pend_pairs;

  always_comb begin
    pend_pairs = 1'b1;
    for (int unsigned entry = 0; entry < Pending; entry++) begin
      logic next_valid;
      logic next_last;
      next_valid = 1'b0;
      next_last  = 1'b0;
      for (int unsigned later = Pending - 1; later > entry; later--) begin
        if (pend_valid[later]) begin
          next_valid = 1'b1;
          next_last  = pend_line[later].buf_last;
        end
      end
      if (pend_valid[entry] && !pend_line[entry].buf_last) begin
        if (next_valid ? !next_last : !rob_half) begin
          pend_pairs = 1'b0;
        end
      end
    end
  end

  logic [NumSlots-1:0][NumBeats-1:0] beat_ok;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned beat = 0; beat < NumBeats; beat++) begin
        logic [2:0] places;
        logic       need;
        places = 3'(open_q[slot][beat]) + 3'(rob_arrived[slot][beat]) +
                 3'(rob_wr_valid[beat] && (rob_wr_slot[beat] == slot_t'(slot)));
        for (int unsigned chan = 0; chan < NumChans; chan++) begin
          places = places + 3'(head_valid_q[chan] && (head_slot_q[chan] == slot_t'(slot)) &&
                               (head_index_q[chan] == index_t'(beat)));
        end
        need = (index_t'(beat) <= rob_last[slot]);
        if (in_ring(slot_t'(slot))) begin
          beat_ok[slot][beat] = need ? (places == 3'd1) :
                                       ((places == 3'd1) && rob_arrived[slot][beat]);
        end else begin
          beat_ok[slot][beat] = (places == 3'(rob_arrived[slot][beat]));
        end
      end
    end
  end

  // Place and contents of the tracked buffer
  slot_t                    tracked_rank;
  logic                     tracked_in_ring;
  logic [2:0]               tracked_lines_left;
  logic                     tracked_ok;

  assign tracked_in_ring = tracked_live_q && in_ring(tracked_slot_q);
  assign tracked_rank    = slot_t'(tracked_slot_q - rob_drain);

  always_comb begin
    live_t seen;
    logic  half;
    logic [2:0] found;
    tracked_ok  = 1'b1;
    seen  = '0;
    half  = tracked_half_q;
    found = '0;
    for (int unsigned entry = 0; entry < Pending; entry++) begin
      if (pend_valid[entry] && (seen == tracked_ahead_q)) begin
        index_t first;
        found = found + 3'd1;
        if ((pend_line[entry].tag != tracked_tag_q) || (pend_line[entry].err != tracked_err_q) ||
            (pend_line[entry].buf_last != (half || !tracked_last_q[IndexBits-1]))) begin
          tracked_ok = 1'b0;
        end
        for (int unsigned beat = 0; beat < LineBeats; beat++) begin
          index_t index;
          index = {half, 2'(beat)};
          if (pend_line[entry].data[beat*BeatWidth+:BeatWidth] !=
              ((index <= tracked_last_q) ? tracked_data_q[index] : '0)) begin
            tracked_ok = 1'b0;
          end
        end
        half = 1'b1;
      end
      if (pend_valid[entry] && pend_line[entry].buf_last) begin
        seen = seen + live_t'(1);
      end
    end
    tracked_lines_left = 3'(tracked_last_q[IndexBits-1] ? 2 : 1) - 3'(tracked_half_q);
    if (tracked_half_q && (!tracked_last_q[IndexBits-1] || (tracked_ahead_q != '0))) begin
      tracked_ok = 1'b0;
    end
    if (tracked_in_ring) begin
      if ((tracked_ahead_q != live_t'(tracked_rank) + pend_last) ||
          (rob_last[tracked_slot_q] != tracked_last_q) ||
          (rob_tag != tracked_tag_q)) begin
        tracked_ok = 1'b0;
      end
      // The first line may already be out when the second is still to drain
      if (rob_half && (tracked_rank == '0)) begin
        if (found != 3'(!tracked_half_q)) begin
          tracked_ok = 1'b0;
        end
      end else if ((found != '0) || tracked_half_q) begin
        tracked_ok = 1'b0;
      end
      for (int unsigned beat = 0; beat < NumBeats; beat++) begin
        if ((index_t'(beat) <= tracked_last_q) && rob_arrived[tracked_slot_q][beat] &&
            (rob_bank[beat] != tracked_code[beat])) begin
          tracked_ok = 1'b0;
        end
        if (rob_wr_valid[beat] && (rob_wr_slot[beat] == tracked_slot_q) &&
            (rob_wr_data[beat] != tracked_data_q[beat])) begin
          tracked_ok = 1'b0;
        end
      end
      begin
        logic err;
        err = rob_err[tracked_slot_q];
        for (int unsigned beat = 0; beat < NumBeats; beat++) begin
          err = err || (rob_wr_valid[beat] && (rob_wr_slot[beat] == tracked_slot_q) &&
                        rob_wr_err[beat]);
        end
        if (err != tracked_err_q) begin
          tracked_ok = 1'b0;
        end
      end
    end else if (found != tracked_lines_left) begin
      tracked_ok = 1'b0;
    end
    for (int unsigned chan = 0; chan < NumChans; chan++) begin
      if (head_valid_q[chan] && (head_mark_q[chan] !=
          (tracked_open && tracked_live_q && (head_slot_q[chan] == tracked_slot_q)))) begin
        tracked_ok = 1'b0;
      end
      if (head_valid_q[chan] && head_mark_q[chan] &&
          (head_data_q[chan] != tracked_data_q[head_index_q[chan]])) begin
        tracked_ok = 1'b0;
      end
    end
  end

  rob_inv_ring : assert property (@(posedge clk_i)
    !rst_ni || ((rob_used <= ring_t'(NumSlots)) &&
                (rob_alloc == slot_t'(rob_drain + slot_t'(rob_used)))));

  rob_inv_beats : assert property (@(posedge clk_i) !rst_ni || (&beat_ok));

  rob_inv_half : assert property (@(posedge clk_i)
    !rst_ni || !rob_half ||
    ((rob_used != '0) && rob_last[rob_drain][IndexBits-1] && (&rob_arrived[rob_drain])));

  rob_inv_lines : assert property (@(posedge clk_i)
    !rst_ni || ((rob_count <= FifoCountBits'(LineDepth)) &&
                (32'(rob_count) + 32'(rob_s1_valid) <= LineDepth) &&
                (32'(rob_rd_ptr) < LineDepth) &&
                (32'(rob_wr_ptr) == (32'(rob_rd_ptr) + 32'(rob_count)) % LineDepth) &&
                (live_q == live_t'(rob_used) + pend_last) && pend_pairs));

  rob_inv_tracked : assert property (@(posedge clk_i) !rst_ni || !tracked_open || tracked_ok);

`ifndef SYNTHESIS
  // Temporal forms
  rob_line_hold_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_valid && !line_pop |=> line_valid && $stable(
      line_data
  ) && $stable(
      line_buf_last
  ) && $stable(
      line_tag
  ) && $stable(
      line_err
  ));
  rob_tracked_second_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_turn && line_pop && !line_buf_last |=> tracked_turn && tracked_half_q);
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  rob_cover_tracked_two_lines :
  cover property (@(posedge clk_i) rst_ni && tracked_turn && line_pop && tracked_half_q);
  rob_cover_tracked_behind :
  cover property (@(posedge clk_i)
    rst_ni && tracked_turn && line_pop && line_err && (tracked_ahead_q == '0) &&
    (live_q > live_t'(2)));
  rob_cover_full :
  cover property (@(posedge clk_i) rst_ni && !alloc_ready);

  // Err report sideband is not checked here
  logic unused_err;
  assign unused_err = err_valid ^ err_desc;

endmodule
