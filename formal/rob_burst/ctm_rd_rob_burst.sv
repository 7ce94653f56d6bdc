// =============================================================================
// ctm_rd_rob_burst.sv : shared read bursts through channels and reorder buffer
// =============================================================================

module ctm_rd_rob_burst
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_rd_pkg::*;
#(
  parameter  int unsigned TagBits    = 2,
  localparam int unsigned NumSlots   = ReorderSlots,
  localparam int unsigned NumChans   = NumChannels,
  localparam int unsigned NumTags    = ChanReadLimit,
  localparam int unsigned NumBeats   = BeatsPerBuffer,
  localparam int unsigned MaxBuffers = ReorderSlots
) (
  input logic clk_i,

  // Allocation and burst forming
  input logic                         alloc_req_i,
  input logic [   BeatIndexWidth-1:0] alloc_last_beat_i,
  input logic                         alloc_final_i,
  input logic                         alloc_join_i,
  input logic [          TagBits-1:0] alloc_tag_i,
  input logic [        ChanWidth-1:0] alloc_chan_i,
  input logic [   NodeIndexWidth-1:0] alloc_index_i,
  input logic [        SlotWidth-1:0] alloc_buffer_i,
  input logic                         close_i,
  input logic                         pick_i,
  input logic [NumBeats*BeatBits-1:0] magic_data_i,

  // Memory
  input logic [NumChans-1:0]                    grant_i,
  input logic [NumChans-1:0]                    ar_ready_i,
  input logic [NumChans-1:0]                    r_valid_i,
  input logic [NumChans-1:0][ReadTagWidth-1:0]  r_tag_i,
  input logic [NumChans-1:0]                    r_rogue_i,
  input logic [NumChans-1:0][  AxiIdWidth-1:0]  r_id_i,
  input logic [NumChans-1:0][             1:0]  r_resp_i,
  input logic [NumChans-1:0][AxiDataWidth-1:0]  r_data_i,

  // Egress
  input logic line_pop_i
);

  localparam int unsigned LineBeats  = BeatsPerLine;
  localparam int unsigned LineDepth  = LineQueueDepth;
  localparam int unsigned LiveBits   = 4;
  localparam int unsigned LiveLimit  = NumSlots + LineDepth + 1;
  localparam int unsigned BufferBits = $clog2(MaxBuffers);
  localparam int unsigned QueueBits  = $clog2(ArQueueDepth + 1);
  localparam int unsigned SkidDepth  = 2;
  localparam int unsigned PerChan    = ArQueueDepth + 1 + NumTags;
  localparam int unsigned NumBursts  = 1 + NumChans * PerChan;

  typedef logic [ReorderSlotWidth-1:0] slot_index_t;
  typedef logic [BeatBits-1:0] beat_t;
  typedef logic [BeatBits+ctm_secded_pkg::parity_width(BeatBits):0] code_t;
  typedef logic [LiveBits-1:0] live_t;
  typedef logic [BufferBits-1:0] buffer_t;
  typedef logic [QueueBits-1:0] queue_count_t;

  // One burst as the allocator forms it, with the last beat of every buffer
  typedef struct packed {
    slot_index_t                  slot;
    node_index_t                  index;
    slot_t                        buffer;
    slot_count_t                  buffers;
    burst_count_t                 records;
    beat_index_t [MaxBuffers-1:0] last;
  } burst_t;

  typedef struct packed {
    slot_index_t slot;
    beat_index_t beat;
    logic        err;
    beat_t       data;
  } skid_entry_t;

  typedef enum logic {
    TrackIdle = 1'b0,
    TrackWait = 1'b1
  } track_e;

  // ---------------------------------------------------------------------------
  // Burst helpers
  // ---------------------------------------------------------------------------
  function automatic burst_beat_t burst_end(burst_t burst);
    buffer_t final_buffer;
    final_buffer = buffer_t'(burst.buffers - slot_count_t'(1));
    return burst_beat_t'({final_buffer, 3'b000}) + burst_beat_t'(burst.last[final_buffer]);
  endfunction

  // The queue entry as ctm_rd builds it: one record end per record but the last
  function automatic rd_req_t burst_req(burst_t burst);
    rd_req_t req;
    req.slot      = burst.slot;
    req.index     = burst.index;
    req.buffer    = burst.buffer;
    req.buffers   = burst.buffers;
    req.last_beat = burst.last[buffer_t'(burst.buffers - slot_count_t'(1))];
    for (int unsigned index = 0; index < BurstEnds; index++) begin
      req.ends[index] = '0;
      if (32'(burst.records) > index + 1) begin
        req.ends[index].valid     = 1'b1;
        req.ends[index].buffer    = slot_t'(index);
        req.ends[index].last_beat = burst.last[index];
        req.ends[index].next_slot = burst.slot + slot_index_t'(index + 1);
      end
    end
    return req;
  endfunction

  function automatic chan_addr_t burst_addr(int unsigned chan, burst_t burst);
    return buffer_addr({chan_t'(chan), burst.index}, burst.buffer);
  endfunction

  // Shared bursts hold one-buffer records only, and a record's inner buffers
  // are read whole
  function automatic logic burst_ok(burst_t burst);
    logic ok;
    ok = (burst.buffers != '0) && (32'(burst.buffers) <= MaxBuffers) &&
         (burst.records != '0) && (32'(burst.records) <= BurstRecordsMax) &&
         ((burst.records == burst_count_t'(1)) ||
          (slot_count_t'(burst.records) == burst.buffers)) &&
         (32'(burst.buffer) + 32'(burst.buffers) <= SlotsPerNode);
    for (int unsigned buffer = 0; buffer + 1 < MaxBuffers; buffer++) begin
      if ((burst.records == burst_count_t'(1)) && (32'(buffer) + 1 < 32'(burst.buffers)) &&
          (burst.last[buffer] != beat_index_t'(NumBeats - 1))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Kept beats of a burst from a beat position on, by slot. The beats of
  // buffer k belong to the slot k past the first, so the claim is rotated.
  typedef logic [NumSlots-1:0][NumBeats-1:0] beat_map_t;

  function automatic beat_map_t burst_claim(burst_t burst, burst_beat_t from);
    beat_map_t claim;
    beat_map_t rotated;
    for (int unsigned buffer = 0; buffer < MaxBuffers; buffer++) begin
      for (int unsigned beat = 0; beat < NumBeats; beat++) begin
        claim[buffer][beat] = (32'(buffer) < 32'(burst.buffers)) &&
                              (beat_index_t'(beat) <= burst.last[buffer]) &&
                              (burst_beat_t'(buffer * NumBeats + beat) >= from);
      end
    end
    rotated = claim;
    for (int unsigned shift = 1; shift < NumSlots; shift++) begin
      if (burst.slot == slot_index_t'(shift)) begin
        rotated = (claim << (shift * NumBeats)) | (claim >> ((NumSlots - shift) * NumBeats));
      end
    end
    return rotated;
  endfunction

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
  // Allocation and open burst
  // ---------------------------------------------------------------------------
  // Buffers take consecutive slots in record order. A record joins the open
  // burst under the rules of ctm_rd, and the burst is queued to its channel
  // in any later clock once its last record is whole.
  logic                 rob_ready;
  slot_index_t          rob_slot;
  logic                 open_q;
  logic                 in_record_q;
  chan_t                open_chan_q;
  burst_t               open_burst_q;
  burst_t               open_next;
  beat_map_t            open_owed_q;
  beat_map_t            open_owed_next;
  logic [NumChans-1:0]  req_full;
  logic [NumChans-1:0]  req_push;
  rd_req_t              req;
  logic                 close;
  logic                 node_room;
  logic                 alloc_more;
  logic                 alloc_join;
  logic                 alloc_new;
  logic                 alloc;
  logic                 alloc_final;
  beat_index_t          alloc_last;

  assign close     = open_q && !in_record_q && close_i && !req_full[open_chan_q];
  assign node_room = (32'(open_burst_q.buffer) + 32'(open_burst_q.buffers) < SlotsPerNode);

  assign alloc_more = alloc_req_i && rob_ready && open_q && in_record_q;
  assign alloc_join = alloc_req_i && rob_ready && open_q && !in_record_q && !close &&
                      alloc_join_i && node_room &&
                      (slot_count_t'(open_burst_q.records) == open_burst_q.buffers) &&
                      (32'(open_burst_q.records) < BurstRecordsMax);
  assign alloc_new  = alloc_req_i && rob_ready && (!open_q || close);
  assign alloc      = alloc_more || alloc_join || alloc_new;

  always_comb begin
    if (alloc_join) begin
      alloc_final = 1'b1;
    end else if (alloc_more) begin
      alloc_final = alloc_final_i ||
                    (32'(open_burst_q.buffers) + 1 == MaxBuffers) ||
                    (32'(open_burst_q.buffer) + 32'(open_burst_q.buffers) + 1 == SlotsPerNode);
    end else begin
      alloc_final = alloc_final_i || (32'(alloc_buffer_i) + 1 == SlotsPerNode);
    end
    alloc_last = alloc_final ? alloc_last_beat_i : beat_index_t'(NumBeats - 1);
  end

  always_comb begin
    open_next = open_burst_q;
    if (alloc_new) begin
      open_next         = '0;
      open_next.slot    = rob_slot;
      open_next.index   = alloc_index_i;
      open_next.buffer  = alloc_buffer_i;
      open_next.buffers = slot_count_t'(1);
      open_next.records = burst_count_t'(1);
      open_next.last[0] = alloc_last;
    end else if (alloc_more || alloc_join) begin
      open_next.last[buffer_t'(open_burst_q.buffers)] = alloc_last;
      open_next.buffers = open_burst_q.buffers + slot_count_t'(1);
      if (alloc_join) begin
        open_next.records = open_burst_q.records + burst_count_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      in_record_q <= 1'b0;
    end else begin
      if (close) begin
        open_q <= 1'b0;
      end
      if (alloc) begin
        open_q      <= 1'b1;
        in_record_q <= !alloc_final;
      end
    end
  end

  // Beats of the open burst still owed, by slot
  always_comb begin
    slot_index_t slot;
    slot = slot_index_t'(open_burst_q.slot + slot_index_t'(open_burst_q.buffers));
    if (alloc_new) begin
      slot = rob_slot;
    end
    open_owed_next = alloc_new ? '0 : open_owed_q;
    for (int unsigned beat = 0; beat < NumBeats; beat++) begin
      if (alloc && (beat_index_t'(beat) <= alloc_last)) begin
        open_owed_next[slot][beat] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    open_burst_q <= open_next;
    open_owed_q  <= open_owed_next;
    if (alloc_new) begin
      open_chan_q <= alloc_chan_i;
    end
  end

  assign req = burst_req(open_burst_q);

  always_comb begin
    for (int unsigned chan = 0; chan < NumChans; chan++) begin
      req_push[chan] = close && (open_chan_q == chan_t'(chan));
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder buffer under proof
  // ---------------------------------------------------------------------------
  logic [NumChans-1:0]                    beat_valid;
  rob_slot_t [NumChans-1:0]               beat_slot;
  beat_index_t [NumChans-1:0]             beat_index;
  logic [NumChans-1:0]                    beat_err;
  logic [NumChans-1:0][BeatBits-1:0]      beat_data;
  logic [NumChans-1:0]                    beat_pop;
  logic                                   line_valid;
  logic [LineBeats*BeatBits-1:0]          line_data;
  logic                                   line_err;
  logic                                   line_buf_last;
  logic [TagBits-1:0]                     line_tag;
  logic                                   line_pop;
  logic                                   err_valid;
  logic [1:0]                             err_kind;
  logic                                   err_desc;

  assign line_pop = line_pop_i && line_valid;

  ctm_rd_rob #(
    .NumSlots (NumSlots),
    .NumChans (NumChans),
    .BeatWidth(BeatBits),
    .TagBits  (TagBits),
    .DescBits (1),
    .LineDepth(LineDepth)
  ) u_rob (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_valid_i    (alloc),
    .alloc_last_beat_i(alloc_last),
    .alloc_tag_i      (alloc_tag_i),
    .alloc_desc_i     (alloc_tag_i[0]),
    .alloc_ready_o    (rob_ready),
    .alloc_slot_o     (rob_slot),
    .beat_valid_i     (beat_valid),
    .beat_slot_i      (beat_slot),
    .beat_index_i     (beat_index),
    .beat_err_i       (beat_err),
    .beat_data_i      (beat_data),
    .beat_pop_o       (beat_pop),
    .line_valid_o     (line_valid),
    .line_data_o      (line_data),
    .line_err_o       (line_err),
    .line_buf_last_o  (line_buf_last),
    .line_tag_o       (line_tag),
    .line_pop_i       (line_pop),
    .err_valid_o      (err_valid),
    .err_kind_o       (err_kind),
    .err_desc_o       (err_desc)
  );

  // ---------------------------------------------------------------------------
  // Tracked buffer
  // ---------------------------------------------------------------------------
  track_e               track_q;
  slot_index_t          tracked_slot_q;
  beat_t [NumBeats-1:0] tracked_data_q;
  beat_index_t          tracked_last_q;
  logic [TagBits-1:0]   tracked_tag_q;
  logic                 tracked_err_q;
  logic                 tracked_half_q;
  live_t                tracked_ahead_q;
  logic                 tracked_live_q;
  logic                 tracked_open;
  logic                 tracked_turn;
  logic                 tracked_pick;
  live_t                live_q;
  logic                 pop_last;
  logic [NumChans-1:0]  tracked_beat_err;
  logic [NumChans-1:0]  tracked_beat_shared;
  logic                 tracked_shared_q;

  assign tracked_open = (track_q == TrackWait);
  assign tracked_turn = tracked_open && (tracked_ahead_q == '0);
  assign tracked_pick = alloc && pick_i && (track_q == TrackIdle);
  assign pop_last     = line_pop && line_buf_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= live_q + live_t'(alloc) - live_t'(pop_last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_q <= TrackIdle;
    end else begin
      if (tracked_pick) begin
        track_q          <= TrackWait;
        tracked_slot_q   <= rob_slot;
        tracked_data_q   <= magic_data_i;
        tracked_last_q   <= alloc_last;
        tracked_tag_q    <= alloc_tag_i;
        tracked_err_q    <= 1'b0;
        tracked_half_q   <= 1'b0;
        tracked_ahead_q  <= live_q - live_t'(pop_last);
        tracked_live_q   <= 1'b1;
        tracked_shared_q <= 1'b0;
      end
      if (tracked_open) begin
        if (|tracked_beat_err) begin
          tracked_err_q <= 1'b1;
        end
        if (|tracked_beat_shared) begin
          tracked_shared_q <= 1'b1;
        end
        if (alloc && (rob_slot == tracked_slot_q)) begin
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

  // ---------------------------------------------------------------------------
  // Channels and memory
  // ---------------------------------------------------------------------------
  // The memory keeps its own record of every burst from the allocator's queue
  // push to its last beat, and knows the slot and beat of each position from
  // the burst's buffers, not from the record ends.
  burst_t [NumChans-1:0][ArQueueDepth-1:0]    queue_q;
  beat_map_t [NumChans-1:0][ArQueueDepth-1:0] queue_owed_q;
  queue_count_t [NumChans-1:0]                queue_count_q;
  logic [NumChans-1:0]                        ar_pend_q;
  burst_t [NumChans-1:0]                      ar_burst_q;
  beat_map_t [NumChans-1:0]                   ar_owed_q;
  logic [NumChans-1:0][NumTags-1:0]           out_q;
  burst_beat_t [NumChans-1:0][NumTags-1:0]    count_q;
  burst_t [NumChans-1:0][NumTags-1:0]         mem_q;
  beat_map_t [NumChans-1:0][NumTags-1:0]      mem_owed_q;

  logic [NumChans-1:0]                     issue_req;
  logic [NumChans-1:0]                     issue_grant;
  logic [NumChans-1:0]                     ar_valid;
  axi_a_t [NumChans-1:0]                   ar;
  logic [NumChans-1:0]                     ar_take;
  read_tag_t [NumChans-1:0]                ar_tag;
  logic [NumChans-1:0]                     r_valid;
  axi_r_t [NumChans-1:0]                   r;
  logic [NumChans-1:0]                     r_ready;
  logic [NumChans-1:0]                     r_take;
  logic [NumChans-1:0]                     done;
  rob_slot_t [NumChans-1:0]                done_slot;
  logic [NumChans-1:0]                     unknown;
  logic [NumChans-1:0][QueueBits-1:0]      req_count;

  // Beat in flight on each channel, as the memory sees it
  logic [NumChans-1:0]                     legit;
  logic [NumChans-1:0]                     rogue;
  burst_t [NumChans-1:0]                   r_burst;
  burst_beat_t [NumChans-1:0]              r_position;
  slot_t [NumChans-1:0]                    r_buffer;
  beat_index_t [NumChans-1:0]              r_beat;
  slot_index_t [NumChans-1:0]              r_slot;
  logic [NumChans-1:0]                     r_kept;
  logic [NumChans-1:0]                     r_final;
  logic [NumChans-1:0]                     r_target;

  for (genvar chan = 0; chan < NumChans; chan++) begin : g_chan
    read_tag_t rogue_tag;
    logic      rogue_ok;

    ctm_rd_chan #(
      .Pipe(0),
      .Chan(chan)
    ) u_chan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_i     (1'b1),
      .req_push_i   (req_push[chan]),
      .req_i        (req),
      .req_full_o   (req_full[chan]),
      .req_count_o  (req_count[chan]),
      .issue_req_o  (issue_req[chan]),
      .issue_grant_i(issue_grant[chan]),
      .issue_head_o (),
      .ar_valid_o   (ar_valid[chan]),
      .ar_o         (ar[chan]),
      .ar_ready_i   (ar_ready_i[chan]),
      .r_valid_i    (r_valid[chan]),
      .r_i          (r[chan]),
      .r_ready_o    (r_ready[chan]),
      .done_o       (done[chan]),
      .done_slot_o  (done_slot[chan]),
      .unknown_o    (unknown[chan]),
      .beat_valid_o (beat_valid[chan]),
      .beat_slot_o  (beat_slot[chan]),
      .beat_index_o (beat_index[chan]),
      .beat_err_o   (beat_err[chan]),
      .beat_data_o  (beat_data[chan]),
      .beat_pop_i   (beat_pop[chan])
    );

    assign issue_grant[chan] = grant_i[chan] && issue_req[chan];
    assign ar_take[chan]     = ar_valid[chan] && ar_ready_i[chan];
    assign ar_tag[chan]      = ar[chan].id[ReadTagWidth-1:0];

    // A beat of an outstanding burst in its order, or a beat whose ID names
    // no burst of the channel
    assign rogue_tag = r_id_i[chan][ReadTagWidth-1:0];
    assign rogue_ok  = !r_id_i[chan][AxiIdWidth-1] &&
                       ((r_id_i[chan][AxiIdWidth-2:ReadTagWidth] != '0) ||
                        (!out_q[chan][rogue_tag] &&
                         !(ar_valid[chan] && (ar_tag[chan] == rogue_tag))));

    assign legit[chan]      = rst_ni && r_valid_i[chan] && !r_rogue_i[chan] &&
                              out_q[chan][r_tag_i[chan]];
    assign rogue[chan]      = rst_ni && r_valid_i[chan] && r_rogue_i[chan] && rogue_ok;
    assign r_burst[chan]    = mem_q[chan][r_tag_i[chan]];
    assign r_position[chan] = count_q[chan][r_tag_i[chan]];
    assign r_buffer[chan]   = r_position[chan][BurstBeatWidth-1:BeatIndexWidth];
    assign r_beat[chan]     = r_position[chan][BeatIndexWidth-1:0];
    assign r_slot[chan]     = r_burst[chan].slot + slot_index_t'(r_buffer[chan]);
    assign r_kept[chan]     = (r_beat[chan] <= r_burst[chan].last[buffer_t'(r_buffer[chan])]);
    assign r_final[chan]    = (r_position[chan] == burst_end(r_burst[chan]));
    assign r_target[chan]   = legit[chan] && r_kept[chan] && tracked_open && tracked_live_q &&
                              (r_slot[chan] == tracked_slot_q);

    assign r_valid[chan]   = legit[chan] || rogue[chan];
    assign r[chan].id      = legit[chan] ? axi_id_t'(r_tag_i[chan]) : r_id_i[chan];
    assign r[chan].data    = r_target[chan] ? tracked_data_q[r_beat[chan]] : r_data_i[chan];
    assign r[chan].resp    = r_resp_i[chan];
    assign r[chan].last    = legit[chan] ? r_final[chan] : 1'b0;
    assign r_take[chan]    = r_valid[chan] && r_ready[chan];

    assign tracked_beat_err[chan] = r_target[chan] && r_take[chan] &&
                                    (r_resp_i[chan] != AxiRespOkay);
    assign tracked_beat_shared[chan] = r_target[chan] && r_take[chan] &&
                                       (r_burst[chan].records > burst_count_t'(1));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        queue_count_q[chan] <= '0;
        ar_pend_q[chan]     <= 1'b0;
        out_q[chan]         <= '0;
      end else begin
        queue_count_q[chan] <= queue_count_q[chan] + queue_count_t'(req_push[chan]) -
                               queue_count_t'(issue_grant[chan]);
        if (issue_grant[chan]) begin
          ar_pend_q[chan] <= 1'b1;
        end else if (ar_take[chan]) begin
          ar_pend_q[chan] <= 1'b0;
          out_q[chan][ar_tag[chan]] <= 1'b1;
        end
        if (legit[chan] && r_take[chan] && r_final[chan]) begin
          out_q[chan][r_tag_i[chan]] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned entry = 0; entry < ArQueueDepth; entry++) begin
        if (issue_grant[chan]) begin
          queue_q[chan][entry]      <= queue_q[chan][(entry+1)%ArQueueDepth];
          queue_owed_q[chan][entry] <= queue_owed_q[chan][(entry+1)%ArQueueDepth];
        end
        if (req_push[chan] && (32'(queue_count_q[chan]) - 32'(issue_grant[chan]) == entry)) begin
          queue_q[chan][entry]      <= open_burst_q;
          queue_owed_q[chan][entry] <= open_owed_q;
        end
      end
      if (issue_grant[chan]) begin
        ar_burst_q[chan] <= queue_q[chan][0];
        ar_owed_q[chan]  <= queue_owed_q[chan][0];
      end
      if (ar_take[chan]) begin
        mem_q[chan][ar_tag[chan]]      <= ar_burst_q[chan];
        mem_owed_q[chan][ar_tag[chan]] <= ar_owed_q[chan];
        count_q[chan][ar_tag[chan]] <= '0;
      end
      if (legit[chan] && r_take[chan] && !r_final[chan]) begin
        count_q[chan][r_tag_i[chan]] <= r_position[chan] + burst_beat_t'(1);
      end
      if (legit[chan] && r_take[chan] && r_kept[chan]) begin
        mem_owed_q[chan][r_tag_i[chan]][r_slot[chan]][r_beat[chan]] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Probes
  // ---------------------------------------------------------------------------
  localparam int unsigned FifoCountBits = $clog2(LineDepth + 1);
  localparam int unsigned FifoPtrBits   = $clog2(LineDepth);
  localparam int unsigned Pending       = LineDepth + 1;

  typedef logic [ReorderSlotWidth:0] ring_t;
  typedef struct packed {
    logic [LineBeats*BeatBits-1:0] data;
    logic                          err;
    logic                          buf_last;
    logic [TagBits-1:0]            tag;
  } line_entry_t;

  slot_index_t                        rob_alloc;
  slot_index_t                        rob_drain;
  ring_t                              rob_used;
  logic                               rob_half;
  logic [NumSlots-1:0][NumBeats-1:0]  rob_arrived;
  logic [NumSlots-1:0]                rob_err;
  beat_index_t [NumSlots-1:0]         rob_last;
  logic [NumBeats-1:0]                rob_wr_valid;
  slot_index_t [NumBeats-1:0]         rob_wr_slot;
  logic [NumBeats-1:0]                rob_wr_err;
  beat_t [NumBeats-1:0]               rob_wr_data;
  code_t [NumBeats-1:0]               rob_bank;
  code_t [NumBeats-1:0]               tracked_code;
  logic [TagBits-1:0]                 rob_tag;
  logic                               rob_s1_valid;
  line_entry_t                        rob_s1_line;
  line_entry_t [LineDepth-1:0]        rob_fifo;
  logic [FifoPtrBits-1:0]             rob_rd_ptr;
  logic [FifoPtrBits-1:0]             rob_wr_ptr;
  logic [FifoCountBits-1:0]           rob_count;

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
      .DataWidth(BeatBits)
    ) u_enc (
      .data_i(tracked_data_q[bank]),
      .code_o(tracked_code[bank])
    );
  end

  for (genvar entry = 0; entry < LineDepth; entry++) begin : g_probe_fifo
    assign rob_fifo[entry] = u_rob.u_line_fifo.mem_q[entry];
  end

  // Channel state: burst queue, address register, table and skid buffer
  logic [NumChans-1:0][ArQueueDepth-1:0]              chan_req_valid;
  rd_req_t [NumChans-1:0][ArQueueDepth-1:0]           chan_req;
  logic [NumChans-1:0][QueueBits-1:0]                 chan_req_count;
  logic [NumChans-1:0][$clog2(ArQueueDepth)-1:0]      chan_req_rd;
  logic [NumChans-1:0][$clog2(ArQueueDepth)-1:0]      chan_req_wr;
  logic [NumChans-1:0]                                chan_ar_valid;
  axi_a_t [NumChans-1:0]                              chan_ar;
  logic [NumChans-1:0][NumTags-1:0]                   entry_valid;
  rob_slot_t [NumChans-1:0][NumTags-1:0]              entry_slot;
  burst_beat_t [NumChans-1:0][NumTags-1:0]            entry_count;
  burst_beat_t [NumChans-1:0][NumTags-1:0]            entry_last;
  rd_end_t [NumChans-1:0][NumTags-1:0][BurstEnds-1:0] entry_ends;
  logic [NumChans-1:0][$clog2(NumTags+1)-1:0]         entry_used;
  logic [NumChans-1:0]                                entry_full;
  logic [NumChans-1:0][SkidDepth-1:0]                 skid_valid;
  skid_entry_t [NumChans-1:0][SkidDepth-1:0]          skid;
  logic [NumChans-1:0][$clog2(SkidDepth+1)-1:0]       skid_count;
  logic [NumChans-1:0][$clog2(SkidDepth)-1:0]         skid_rd;
  logic [NumChans-1:0][$clog2(SkidDepth)-1:0]         skid_wr;
  logic [NumChans-1:0]                                chan_push;
  skid_entry_t [NumChans-1:0]                         chan_push_beat;

  for (genvar chan = 0; chan < NumChans; chan++) begin : g_probe_chan
    assign chan_req_count[chan] = g_chan[chan].u_chan.u_req_fifo.count_q;
    assign chan_req_rd[chan]    = g_chan[chan].u_chan.u_req_fifo.rd_ptr_q;
    assign chan_req_wr[chan]    = g_chan[chan].u_chan.u_req_fifo.wr_ptr_q;
    assign chan_ar_valid[chan]  = g_chan[chan].u_chan.ar_valid_q;
    assign chan_ar[chan]        = g_chan[chan].u_chan.ar_q;
    assign entry_valid[chan]    = g_chan[chan].u_chan.entry_valid_q;
    assign entry_slot[chan]     = g_chan[chan].u_chan.entry_slot_q;
    assign entry_count[chan]    = g_chan[chan].u_chan.entry_count_q;
    assign entry_last[chan]     = g_chan[chan].u_chan.entry_last_q;
    assign entry_ends[chan]     = g_chan[chan].u_chan.entry_ends_q;
    assign entry_used[chan]     = g_chan[chan].u_chan.used_q;
    assign entry_full[chan]     = g_chan[chan].u_chan.table_full_q;
    assign skid_count[chan]     = g_chan[chan].u_chan.u_skid_fifo.count_q;
    assign skid_rd[chan]        = g_chan[chan].u_chan.u_skid_fifo.rd_ptr_q;
    assign skid_wr[chan]        = g_chan[chan].u_chan.u_skid_fifo.wr_ptr_q;
    assign chan_push[chan]      = g_chan[chan].u_chan.beat_push;
    assign chan_push_beat[chan] = g_chan[chan].u_chan.skid_in;

    for (genvar entry = 0; entry < ArQueueDepth; entry++) begin : g_req
      assign chan_req[chan][entry] =
          g_chan[chan].u_chan.u_req_fifo.mem_q[(int'(chan_req_rd[chan]) + entry) % ArQueueDepth];
      assign chan_req_valid[chan][entry] = (32'(chan_req_count[chan]) > entry);
    end

    for (genvar entry = 0; entry < SkidDepth; entry++) begin : g_skid
      assign skid[chan][entry] =
          g_chan[chan].u_chan.u_skid_fifo.mem_q[(int'(skid_rd[chan]) + entry) % SkidDepth];
      assign skid_valid[chan][entry] = (32'(skid_count[chan]) > entry);
    end
  end

  function automatic logic in_ring(slot_index_t slot);
    return ring_t'(slot_index_t'(slot - rob_drain)) < rob_used;
  endfunction

  // ---------------------------------------------------------------------------
  // Every burst the memory still owes beats of
  // ---------------------------------------------------------------------------
  logic [NumBursts-1:0]                               burst_valid;
  burst_t [NumBursts-1:0]                             burst;
  burst_beat_t [NumBursts-1:0]                        burst_from;
  beat_map_t [NumBursts-1:0]                          burst_owed;
  beat_map_t [NumBursts-1:0]                          burst_claims;

  always_comb begin
    burst_valid[0] = open_q;
    burst[0]       = open_burst_q;
    burst_from[0]  = '0;
    burst_owed[0]  = open_owed_q;
    for (int unsigned chan = 0; chan < NumChans; chan++) begin
      for (int unsigned entry = 0; entry < ArQueueDepth; entry++) begin
        burst_valid[1+chan*PerChan+entry] = (32'(queue_count_q[chan]) > entry);
        burst[1+chan*PerChan+entry]       = queue_q[chan][entry];
        burst_from[1+chan*PerChan+entry]  = '0;
        burst_owed[1+chan*PerChan+entry]  = queue_owed_q[chan][entry];
      end
      burst_valid[1+chan*PerChan+ArQueueDepth] = ar_pend_q[chan];
      burst[1+chan*PerChan+ArQueueDepth]       = ar_burst_q[chan];
      burst_from[1+chan*PerChan+ArQueueDepth]  = '0;
      burst_owed[1+chan*PerChan+ArQueueDepth]  = ar_owed_q[chan];
      for (int unsigned tag = 0; tag < NumTags; tag++) begin
        burst_valid[1+chan*PerChan+ArQueueDepth+1+tag] = out_q[chan][tag];
        burst[1+chan*PerChan+ArQueueDepth+1+tag]       = mem_q[chan][tag];
        burst_from[1+chan*PerChan+ArQueueDepth+1+tag]  = count_q[chan][tag];
        burst_owed[1+chan*PerChan+ArQueueDepth+1+tag]  = mem_owed_q[chan][tag];
      end
    end
    for (int unsigned index = 0; index < NumBursts; index++) begin
      burst_claims[index] = burst_valid[index] ? burst_owed[index] : '0;
    end
  end

  // Places of every beat: owed by the memory, in a skid buffer, in the bank
  // write stage, or arrived. Each place is a map over slots and beats, and a
  // beat found in two maps is counted in the duplicate map.
  beat_map_t                         held;
  beat_map_t                         twice;
  logic [NumSlots-1:0][NumBeats-1:0] beat_ok;
  logic [NumSlots-1:0]               slot_busy;

  always_comb begin
    held  = '0;
    twice = '0;
    for (int unsigned index = 0; index < NumBursts; index++) begin
      twice = twice | (held & burst_claims[index]);
      held  = held | burst_claims[index];
    end
    for (int unsigned bank = 0; bank < NumBeats; bank++) begin
      beat_map_t written;
      written = '0;
      written[rob_wr_slot[bank]][bank] = rob_wr_valid[bank];
      twice = twice | (held & written);
      held  = held | written;
    end
    for (int unsigned chan = 0; chan < NumChans; chan++) begin
      for (int unsigned entry = 0; entry < SkidDepth; entry++) begin
        beat_map_t waiting;
        waiting = '0;
        waiting[skid[chan][entry].slot][skid[chan][entry].beat] = skid_valid[chan][entry];
        twice = twice | (held & waiting);
        held  = held | waiting;
      end
    end
    twice = twice | (held & rob_arrived);
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_busy[slot] = (held[slot] != '0);
      for (int unsigned beat = 0; beat < NumBeats; beat++) begin
        logic need;
        need = (beat_index_t'(beat) <= rob_last[slot]);
        if (twice[slot][beat]) begin
          beat_ok[slot][beat] = 1'b0;
        end else if (in_ring(slot_index_t'(slot))) begin
          beat_ok[slot][beat] = need ? (held[slot][beat] || rob_arrived[slot][beat]) :
                                       (rob_arrived[slot][beat] && !held[slot][beat]);
        end else begin
          beat_ok[slot][beat] = !held[slot][beat];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Tracked lines in record order
  logic [LineBeats*BeatBits-1:0] tracked_line;
  logic                          tracked_buf_last;

  always_comb begin
    for (int unsigned beat = 0; beat < LineBeats; beat++) begin
      beat_index_t index;
      index = {tracked_half_q, 2'(beat)};
      if (index <= tracked_last_q) begin
        tracked_line[beat*BeatBits+:BeatBits] = tracked_data_q[index];
      end else begin
        tracked_line[beat*BeatBits+:BeatBits] = '0;
      end
    end
    tracked_buf_last = tracked_half_q || !tracked_last_q[BeatIndexWidth-1];
  end

  burst_tracked_data :
  assert property (@(posedge clk_i)
    !(rst_ni && tracked_turn && line_pop) || (line_data == tracked_line));

  burst_tracked_framing :
  assert property (@(posedge clk_i)
    !(rst_ni && tracked_turn && line_pop) ||
    ((line_buf_last == tracked_buf_last) && (line_tag == tracked_tag_q) &&
     (line_err == tracked_err_q)));

  burst_slot_free :
  assert property (@(posedge clk_i) !(rst_ni && alloc) || !slot_busy[rob_slot]);

  burst_beat_place :
  assert property (@(posedge clk_i) !rst_ni || (&beat_ok));

  burst_live_bound :
  assert property (@(posedge clk_i) !rst_ni || (live_q <= live_t'(LiveLimit)));

  burst_no_line_when_empty :
  assert property (@(posedge clk_i) !(rst_ni && line_valid) || (live_q != '0));

  // A bank write is a kept beat of a buffer in the ring that has not arrived
  logic [NumBeats-1:0] write_ok;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBeats; bank++) begin
      write_ok[bank] = !rob_wr_valid[bank] ||
                       (in_ring(rob_wr_slot[bank]) &&
                        (beat_index_t'(bank) <= rob_last[rob_wr_slot[bank]]) &&
                        !rob_arrived[rob_wr_slot[bank]][bank]);
    end
  end

  burst_write_kept :
  assert property (@(posedge clk_i) !rst_ni || (&write_ok));

  // Each channel keeps exactly the beats the memory's record calls kept, with
  // their slot and beat index, and ends a buffer at its last kept beat
  logic [NumChans-1:0] keep_ok;
  logic [NumChans-1:0] done_ok;
  logic [NumChans-1:0] ar_ok;

  always_comb begin
    for (int unsigned chan = 0; chan < NumChans; chan++) begin
      logic expect_push;
      logic expect_done;
      expect_push = r_take[chan] && legit[chan] && r_kept[chan];
      expect_done = expect_push &&
                    (r_beat[chan] == r_burst[chan].last[buffer_t'(r_buffer[chan])]);
      keep_ok[chan] = (chan_push[chan] == expect_push) &&
                      (!expect_push || ((chan_push_beat[chan].slot == r_slot[chan]) &&
                                        (chan_push_beat[chan].beat == r_beat[chan])));
      done_ok[chan] = (done[chan] == expect_done) &&
                      (!expect_done || (done_slot[chan] == r_slot[chan]));
      ar_ok[chan] = !ar_take[chan] ||
                    ((ar[chan].len == AxiLenWidth'(burst_end(ar_burst_q[chan]))) &&
                     (ar[chan].addr == burst_addr(chan, ar_burst_q[chan])) &&
                     (ar[chan].id[AxiIdWidth-1:ReadTagWidth] == '0) &&
                     !out_q[chan][ar_tag[chan]]);
    end
  end

  burst_keep :
  assert property (@(posedge clk_i) !rst_ni || (&keep_ok));

  burst_done :
  assert property (@(posedge clk_i) !rst_ni || (&done_ok));

  burst_ar :
  assert property (@(posedge clk_i) !rst_ni || (&ar_ok));

  // ---------------------------------------------------------------------------
  // Helper invariants for the induction
  // ---------------------------------------------------------------------------
  // Owed bursts are well formed, and each burst's map of owed beats is the one
  // its buffers, last beats and next position give
  logic shapes_ok;

  always_comb begin
    shapes_ok = 1'b1;
    for (int unsigned index = 0; index < NumBursts; index++) begin
      if (burst_valid[index] &&
          (!burst_ok(burst[index]) || (burst_from[index] > burst_end(burst[index])) ||
           (burst_owed[index] != burst_claim(burst[index], burst_from[index])))) begin
        shapes_ok = 1'b0;
      end
    end
    if (in_record_q && (!open_q || (open_burst_q.records != burst_count_t'(1)) || !node_room ||
                        (32'(open_burst_q.buffers) >= MaxBuffers))) begin
      shapes_ok = 1'b0;
    end
    for (int unsigned buffer = 0; buffer < MaxBuffers; buffer++) begin
      if (in_record_q && (32'(buffer) < 32'(open_burst_q.buffers)) &&
          (open_burst_q.last[buffer] != beat_index_t'(NumBeats - 1))) begin
        shapes_ok = 1'b0;
      end
    end
  end

  // A buffer with kept beats still owed sits in the ring with its own last
  // beat, and the open burst ends at the next slot to allocate
  logic bursts_ok;

  always_comb begin
    bursts_ok = 1'b1;
    for (int unsigned index = 0; index < NumBursts; index++) begin
      for (int unsigned buffer = 0; buffer < MaxBuffers; buffer++) begin
        slot_index_t slot;
        slot = burst[index].slot + slot_index_t'(buffer);
        if (burst_valid[index] && (32'(buffer) < 32'(burst[index].buffers)) &&
            (burst_beat_t'(buffer * NumBeats) + burst_beat_t'(burst[index].last[buffer]) >=
             burst_from[index]) &&
            (!in_ring(slot) || (rob_last[slot] != burst[index].last[buffer]))) begin
          bursts_ok = 1'b0;
        end
      end
    end
    if (open_q && (slot_index_t'(open_burst_q.slot + slot_index_t'(open_burst_q.buffers)) !=
                   rob_alloc)) begin
      bursts_ok = 1'b0;
    end
  end

  // Channel state against the memory's record
  logic [NumChans-1:0] chan_ok;

  always_comb begin
    for (int unsigned chan = 0; chan < NumChans; chan++) begin
      logic [$clog2(NumTags+1)-1:0] used;
      chan_ok[chan] = (chan_req_count[chan] == queue_count_q[chan]) &&
                      (32'(chan_req_count[chan]) <= ArQueueDepth) &&
                      (32'(chan_req_wr[chan]) ==
                       (32'(chan_req_rd[chan]) + 32'(chan_req_count[chan])) % ArQueueDepth) &&
                      (32'(skid_count[chan]) <= SkidDepth) &&
                      (32'(skid_wr[chan]) ==
                       (32'(skid_rd[chan]) + 32'(skid_count[chan])) % SkidDepth) &&
                      (chan_ar_valid[chan] == ar_pend_q[chan]);
      for (int unsigned entry = 0; entry < ArQueueDepth; entry++) begin
        if (chan_req_valid[chan][entry] &&
            (chan_req[chan][entry] != burst_req(queue_q[chan][entry]))) begin
          chan_ok[chan] = 1'b0;
        end
      end
      if (ar_pend_q[chan]) begin
        read_tag_t tag;
        rd_req_t   head;
        tag  = chan_ar[chan].id[ReadTagWidth-1:0];
        head = burst_req(ar_burst_q[chan]);
        if ((chan_ar[chan].len != AxiLenWidth'(burst_end(ar_burst_q[chan]))) ||
            (chan_ar[chan].addr != burst_addr(chan, ar_burst_q[chan])) ||
            (chan_ar[chan].id[AxiIdWidth-1:ReadTagWidth] != '0) ||
            !entry_valid[chan][tag] || out_q[chan][tag] ||
            (entry_slot[chan][tag] != ar_burst_q[chan].slot) ||
            (entry_count[chan][tag] != '0) ||
            (entry_last[chan][tag] != burst_end(ar_burst_q[chan])) ||
            (entry_ends[chan][tag] != head.ends)) begin
          chan_ok[chan] = 1'b0;
        end
      end
      used = '0;
      for (int unsigned tag = 0; tag < NumTags; tag++) begin
        rd_req_t head;
        head = burst_req(mem_q[chan][tag]);
        used = used + $bits(used)'(entry_valid[chan][tag]);
        if (entry_valid[chan][tag] !=
            (out_q[chan][tag] ||
             (ar_pend_q[chan] && (chan_ar[chan].id[ReadTagWidth-1:0] == read_tag_t'(tag))))) begin
          chan_ok[chan] = 1'b0;
        end
        if (out_q[chan][tag] &&
            ((entry_slot[chan][tag] != mem_q[chan][tag].slot) ||
             (entry_count[chan][tag] != count_q[chan][tag]) ||
             (entry_last[chan][tag] != burst_end(mem_q[chan][tag])) ||
             (entry_ends[chan][tag] != head.ends))) begin
          chan_ok[chan] = 1'b0;
        end
      end
      if ((entry_used[chan] != used) || (entry_full[chan] != (&entry_valid[chan]))) begin
        chan_ok[chan] = 1'b0;
      end
    end
  end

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

  // Place and contents of the tracked buffer
  slot_index_t tracked_rank;
  logic        tracked_in_ring;
  logic [2:0]  tracked_lines_left;
  logic        tracked_ok;

  assign tracked_in_ring = tracked_live_q && in_ring(tracked_slot_q);
  assign tracked_rank    = slot_index_t'(tracked_slot_q - rob_drain);

  always_comb begin
    live_t      seen;
    logic       half;
    logic [2:0] found;
    tracked_ok = 1'b1;
    seen       = '0;
    half       = tracked_half_q;
    found      = '0;
    for (int unsigned entry = 0; entry < Pending; entry++) begin
      if (pend_valid[entry] && (seen == tracked_ahead_q)) begin
        found = found + 3'd1;
        if ((pend_line[entry].tag != tracked_tag_q) || (pend_line[entry].err != tracked_err_q) ||
            (pend_line[entry].buf_last != (half || !tracked_last_q[BeatIndexWidth-1]))) begin
          tracked_ok = 1'b0;
        end
        for (int unsigned beat = 0; beat < LineBeats; beat++) begin
          beat_index_t index;
          index = {half, 2'(beat)};
          if (pend_line[entry].data[beat*BeatBits+:BeatBits] !=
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
    tracked_lines_left = 3'(tracked_last_q[BeatIndexWidth-1] ? 2 : 1) - 3'(tracked_half_q);
    if (tracked_half_q && (!tracked_last_q[BeatIndexWidth-1] || (tracked_ahead_q != '0))) begin
      tracked_ok = 1'b0;
    end
    if (tracked_in_ring) begin
      logic err;
      if ((tracked_ahead_q != live_t'(tracked_rank) + pend_last) ||
          (rob_last[tracked_slot_q] != tracked_last_q) || (rob_tag != tracked_tag_q)) begin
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
        if ((beat_index_t'(beat) <= tracked_last_q) && rob_arrived[tracked_slot_q][beat] &&
            (rob_bank[beat] != tracked_code[beat])) begin
          tracked_ok = 1'b0;
        end
        if (rob_wr_valid[beat] && (rob_wr_slot[beat] == tracked_slot_q) &&
            (rob_wr_data[beat] != tracked_data_q[beat])) begin
          tracked_ok = 1'b0;
        end
      end
      err = rob_err[tracked_slot_q];
      for (int unsigned beat = 0; beat < NumBeats; beat++) begin
        err = err || (rob_wr_valid[beat] && (rob_wr_slot[beat] == tracked_slot_q) &&
                      rob_wr_err[beat]);
      end
      for (int unsigned chan = 0; chan < NumChans; chan++) begin
        for (int unsigned entry = 0; entry < SkidDepth; entry++) begin
          if (skid_valid[chan][entry] && (skid[chan][entry].slot == tracked_slot_q)) begin
            err = err || skid[chan][entry].err;
            if (skid[chan][entry].data != tracked_data_q[skid[chan][entry].beat]) begin
              tracked_ok = 1'b0;
            end
          end
        end
      end
      if (err != tracked_err_q) begin
        tracked_ok = 1'b0;
      end
    end else if (found != tracked_lines_left) begin
      tracked_ok = 1'b0;
    end
  end

  burst_inv_ring : assert property (@(posedge clk_i)
    !rst_ni || ((rob_used <= ring_t'(NumSlots)) &&
                (rob_alloc == slot_index_t'(rob_drain + slot_index_t'(rob_used)))));

  burst_inv_shapes : assert property (@(posedge clk_i) !rst_ni || shapes_ok);

  burst_inv_bursts : assert property (@(posedge clk_i) !rst_ni || bursts_ok);

  burst_inv_chan : assert property (@(posedge clk_i) !rst_ni || (&chan_ok));

  burst_inv_half : assert property (@(posedge clk_i)
    !rst_ni || !rob_half ||
    ((rob_used != '0) && rob_last[rob_drain][BeatIndexWidth-1] && (&rob_arrived[rob_drain])));

  burst_inv_lines : assert property (@(posedge clk_i)
    !rst_ni || ((rob_count <= FifoCountBits'(LineDepth)) &&
                (32'(rob_count) + 32'(rob_s1_valid) <= LineDepth) &&
                (32'(rob_rd_ptr) < LineDepth) &&
                (32'(rob_wr_ptr) == (32'(rob_rd_ptr) + 32'(rob_count)) % LineDepth) &&
                (live_q == live_t'(rob_used) + pend_last) && pend_pairs));

  burst_inv_tracked : assert property (@(posedge clk_i) !rst_ni || !tracked_open || tracked_ok);

`ifndef SYNTHESIS
  // Temporal forms
  burst_line_hold_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_valid && !line_pop |=> line_valid && $stable(line_data) && $stable(line_buf_last) &&
                                $stable(line_tag) && $stable(line_err));
  burst_tracked_second_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_turn && line_pop && !line_buf_last |=> tracked_turn && tracked_half_q);
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // Shapes of shared bursts
  logic [NumChans-1:0] cover_three;
  logic [NumChans-1:0] cover_drop;
  logic [NumChans-1:0] cover_drop_err;
  logic [NumChans-1:0] cover_kept_err;
  logic [NumChans-1:0] cover_unknown;
  logic                cover_reuse;

  always_comb begin
    cover_reuse = 1'b0;
    for (int unsigned chan = 0; chan < NumChans; chan++) begin
      cover_three[chan]    = ar_take[chan] && (ar_burst_q[chan].records == burst_count_t'(3));
      cover_drop[chan]     = r_take[chan] && legit[chan] && !r_kept[chan] &&
                             (r_burst[chan].records == burst_count_t'(3)) &&
                             (r_buffer[chan] == slot_t'(1));
      cover_drop_err[chan] = r_take[chan] && legit[chan] && !r_kept[chan] &&
                             (r_resp_i[chan] != AxiRespOkay);
      cover_kept_err[chan] = r_take[chan] && legit[chan] && r_kept[chan] &&
                             (r_burst[chan].records > burst_count_t'(1)) &&
                             (r_buffer[chan] != '0) && (r_resp_i[chan] != AxiRespOkay);
      cover_unknown[chan]  = r_take[chan] && rogue[chan];
      // A slot taken again while its former burst still owes dropped beats of it
      for (int unsigned tag = 0; tag < NumTags; tag++) begin
        for (int unsigned buffer = 0; buffer + 1 < MaxBuffers; buffer++) begin
          if (alloc && out_q[chan][tag] &&
              (32'(buffer) + 1 < 32'(mem_q[chan][tag].buffers)) &&
              (slot_index_t'(mem_q[chan][tag].slot + slot_index_t'(buffer)) == rob_slot) &&
              (count_q[chan][tag] <= burst_beat_t'(buffer * NumBeats + NumBeats - 1))) begin
            cover_reuse = 1'b1;
          end
        end
      end
    end
  end

  burst_cover_three : cover property (@(posedge clk_i) rst_ni && (|cover_three));
  burst_cover_drop : cover property (@(posedge clk_i) rst_ni && (|cover_drop));
  burst_cover_drop_err : cover property (@(posedge clk_i) rst_ni && (|cover_drop_err));
  burst_cover_kept_err : cover property (@(posedge clk_i) rst_ni && (|cover_kept_err));
  burst_cover_unknown : cover property (@(posedge clk_i) rst_ni && (|cover_unknown));
  burst_cover_reuse : cover property (@(posedge clk_i) rst_ni && cover_reuse);
  burst_cover_tracked_err :
  cover property (@(posedge clk_i) rst_ni && tracked_turn && line_pop && line_err);
  burst_cover_tracked_shared :
  cover property (@(posedge clk_i)
    rst_ni && tracked_turn && line_pop && line_buf_last && tracked_shared_q);

  // Error reports and queue counts are not checked here
  logic unused;
  assign unused = err_valid ^ err_desc ^ (|err_kind) ^ (|unknown) ^ (|req_count);

endmodule
