// =============================================================================
// ctm_rd.sv : buffer reads and reorder into segment order
// =============================================================================

`include "ctm_assert.svh"

module ctm_rd
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_rd_pkg::*;
#(
  parameter int unsigned Pipe = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Segment records from the dequeue pipeline
  input  logic seg_valid_i,
  input  seg_t seg_i,
  output logic seg_ready_o,

  // Packets per read burst, from the register
  input burst_count_t burst_packets_i,

  // AXI4 read channels
  output logic   [NumChannels-1:0] ar_valid_o,
  output axi_a_t [NumChannels-1:0] ar_o,
  input  logic   [NumChannels-1:0] ar_ready_i,
  input  logic   [NumChannels-1:0] r_valid_i,
  input  axi_r_t [NumChannels-1:0] r_i,
  output logic   [NumChannels-1:0] r_ready_o,

  // Records and lines to egress
  output logic     rec_valid_o,
  output seg_t     rec_o,
  input  logic     rec_ready_i,
  output logic     line_valid_o,
  output rd_line_t line_o,
  input  logic     line_ready_i,

  // Errors
  output logic      err_valid_o,
  output err_evt_t  err_o,
  output evt_lost_t err_lost_o
);

  localparam int unsigned OpenBursts = (ReadBurstPackets > 1) ? OpenBurstsShared : 1;
  localparam int unsigned OpenIndexWidth = (OpenBursts > 1) ? $clog2(OpenBursts) : 1;

  typedef logic [$clog2(NumChannels+1)-1:0] done_count_t;
  typedef logic [InflightWidth-1:0] inflight_t;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  // Ready stays low until the first clock after reset, so nothing is taken
  // while the control state is still being reset.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  logic                                      seg_take;
  logic                                      recq_full;
  logic                                      data_full;
  logic                                      data_empty;
  rec_seq_t                                  intake_seq_q;
  rd_data_rec_t                              data_in;
  rd_data_rec_t                              data_head;
  logic                                      data_pop;
  logic         [$clog2(DataRecDepth+1)-1:0] data_count;

  assign seg_ready_o = active_q && !recq_full && !data_full;
  assign seg_take    = seg_valid_i && seg_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_seq_q <= '0;
    end else if (seg_take) begin
      intake_seq_q <= intake_seq_q + rec_seq_t'(1);
    end
  end

  ctm_rd_recq #(
    .Depth   (RecQueueDepth),
    .Width   ($bits(seg_t)),
    .OutDepth(3)
  ) u_recq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (seg_take),
    .push_data_i(seg_i),
    .full_o     (recq_full),
    .valid_o    (rec_valid_o),
    .data_o     (rec_o),
    .ready_i    (rec_ready_i)
  );

  assign data_in.node       = seg_i.node;
  assign data_in.first_slot = seg_i.first_slot;
  assign data_in.slots      = seg_i.slots;
  assign data_in.last_beats = seg_i.last_beats;
  assign data_in.whole      = seg_i.pkt_first && seg_i.pkt_last;
  assign data_in.free_node  = seg_i.free_node;
  assign data_in.queue      = seg_i.queue;
  assign data_in.seq        = intake_seq_q;

  ctm_fifo #(
    .Depth(DataRecDepth),
    .Width($bits(rd_data_rec_t))
  ) u_data_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (seg_take && (seg_i.kind == SegData)),
    .push_data_i(data_in),
    .full_o     (data_full),
    .pop_i      (data_pop),
    .pop_data_o (data_head),
    .empty_o    (data_empty),
    .count_o    (data_count)
  );

  // ---------------------------------------------------------------------------
  // Slot allocation, one buffer per clock
  // ---------------------------------------------------------------------------
  // Every buffer takes the next reorder slot in record order. A burst names
  // the slot of its first buffer and, for each record that joined it, the
  // slot of that record, so the records of one burst need not be neighbours
  // in the record stream.
  typedef logic [OpenIndexWidth-1:0] open_index_t;
  typedef logic [$clog2(ArQueueDepth+1)-1:0] req_count_t;
  typedef logic [$clog2(ArQueueDepth+OpenBursts+1)-1:0] room_count_t;

  logic                          alloc;
  logic                          alloc_new;
  logic                          alloc_join;
  logic                          alloc_more;
  logic                          rob_alloc_ready;
  rob_slot_t                     rob_alloc_slot;
  rd_desc_t                      alloc_desc;
  slot_t                         buffer_index_q;
  chan_t                         buffer_chan;
  logic                          buffer_final;
  beat_index_t                   buffer_last_beat;
  logic                          head_new;
  logic                          head_single;
  logic                          head_joins;
  logic                          head_room;
  logic        [NumChannels-1:0] req_push;
  logic        [NumChannels-1:0] req_full;
  req_count_t  [NumChannels-1:0] req_count;
  rd_req_t                       req;

  assign buffer_chan = node_chan(data_head.node);
  assign buffer_final = (slot_count_t'(buffer_index_q) + slot_count_t'(1) == data_head.slots);
  assign buffer_last_beat = buffer_final ? beat_index_t'(data_head.last_beats - beats_t'(1)) :
                                     beat_index_t'(BeatsPerBuffer - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_index_q <= '0;
    end else if (alloc) begin
      buffer_index_q <= buffer_final ? '0 : buffer_index_q + slot_t'(1);
    end
  end

  assign alloc_desc.queue = data_head.queue;
  assign alloc_desc.node  = data_head.node;

  // ---------------------------------------------------------------------------
  // Open bursts
  // ---------------------------------------------------------------------------
  // A record joins an open burst only when it and every record already in
  // it are whole packets of one buffer each. A packet of two or more buffers
  // keeps its own burst, also for its part in a new node that fills one
  // buffer, and the line rate of the larger frames is unchanged.
  typedef struct packed {
    chan_t                   chan;
    node_t                   node;
    rob_slot_t               slot;
    slot_t                   buffer;
    slot_count_t             buffers;
    beat_index_t             last_beat;
    burst_count_t            records;
    burst_count_t            limit;
    rd_end_t [BurstEnds-1:0] ends;
  } open_burst_t;

  logic        [OpenBursts-1:0]                open_valid_q;
  logic        [OpenBursts-1:0]                open_sealed_q;
  logic        [OpenBursts-1:0][HoldWidth-1:0] open_hold_q;
  open_burst_t [OpenBursts-1:0]                open_q;
  open_index_t                                 current_q;

  logic         [OpenBursts-1:0] open_node;
  logic         [OpenBursts-1:0] open_match;
  logic         [OpenBursts-1:0] open_passed;
  logic         [OpenBursts-1:0] open_busy;
  logic         [OpenBursts-1:0] open_held;
  logic         [OpenBursts-1:0] open_due;
  logic         [OpenBursts-1:0] open_push;
  logic         [OpenBursts-1:0] open_avail;
  logic                          join_found;
  open_index_t                   join_index;
  logic                          due_found;
  open_index_t                   due_index;
  logic                          evict;
  open_index_t                   evict_index;
  logic                          push;
  open_index_t                   push_index;
  logic                          free_found;
  open_index_t                   free_index;
  logic                          need_entry;
  room_count_t                   chan_open;
  burst_count_t                  record_limit;
  logic                          seal_new;
  logic                          seal_join;

  // The limit is taken when a burst opens, so a new value applies between bursts
  assign record_limit = (ReadBurstPackets > 1) ? burst_packets_i : burst_count_t'(1);

  assign head_new    = !data_empty && (buffer_index_q == '0);
  assign head_single = (data_head.slots == slot_count_t'(1)) && data_head.whole;

  // Joining burst
  always_comb begin
    for (int entry = 0; entry < OpenBursts; entry++) begin
      open_node[entry]  = open_valid_q[entry] && (open_q[entry].node == data_head.node);
      open_match[entry] = open_node[entry] && !open_sealed_q[entry] &&
                          (slot_count_t'(data_head.first_slot) ==
                           slot_count_t'(open_q[entry].buffer) + open_q[entry].buffers);
    end
  end

  always_comb begin
    join_found = 1'b0;
    join_index = '0;
    for (int entry = OpenBursts - 1; entry >= 0; entry--) begin
      if (open_match[entry]) begin
        join_found = 1'b1;
        join_index = open_index_t'(entry);
      end
    end
  end

  assign head_joins = head_new && head_single && join_found;
  assign need_entry = head_new && !head_joins;

  // A record of the node that does not join a burst ends its growth, since
  // records of one node arrive in slot order
  always_comb begin
    for (int entry = 0; entry < OpenBursts; entry++) begin
      open_passed[entry] = head_new && open_node[entry] &&
                           !(head_joins && (join_index == open_index_t'(entry)));
    end
  end

  // Pushed bursts. One burst per clock goes to its channel queue: a sealed
  // burst or one whose hold ran out, in turn, and otherwise, when a record
  // that can be allocated needs an entry and every entry is open, the one
  // held longest. Taking the due bursts in turn keeps a burst that reopens
  // every clock in a low entry from holding back the others.
  always_comb begin
    for (int entry = 0; entry < OpenBursts; entry++) begin
      open_busy[entry] = (buffer_index_q != '0) && (current_q == open_index_t'(entry));
      open_held[entry] = (open_hold_q[entry] == HoldWidth'(ReadBurstHold - 1)) &&
                         !(alloc_join && (join_index == open_index_t'(entry)));
      open_due[entry]  = open_valid_q[entry] && !open_busy[entry] &&
                         (open_sealed_q[entry] || open_held[entry]);
    end
  end

  logic [OpenBursts-1:0] due_grant;
  logic                  unused_due_grant;

  assign unused_due_grant = ^due_grant;

  ctm_rr_arb #(
    .NumReq(OpenBursts)
  ) u_due_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (open_due),
    .advance_i    (1'b1),
    .grant_o      (due_grant),
    .grant_idx_o  (due_index),
    .grant_valid_o(due_found)
  );

  always_comb begin
    evict_index = '0;
    for (int entry = 1; entry < OpenBursts; entry++) begin
      if (open_hold_q[entry] > open_hold_q[evict_index]) begin
        evict_index = open_index_t'(entry);
      end
    end
  end

  assign evict      = need_entry && (&open_valid_q) && head_room && rob_alloc_ready;
  assign push       = due_found || evict;
  assign push_index = due_found ? due_index : evict_index;

  always_comb begin
    for (int entry = 0; entry < OpenBursts; entry++) begin
      open_push[entry]  = push && (push_index == open_index_t'(entry));
      open_avail[entry] = !open_valid_q[entry] || open_push[entry];
    end
  end

  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    for (int entry = OpenBursts - 1; entry >= 0; entry--) begin
      if (open_avail[entry]) begin
        free_found = 1'b1;
        free_index = open_index_t'(entry);
      end
    end
  end

  // The first buffer of a burst reserves an entry of its channel queue, so
  // an open burst always finds room when it is pushed
  always_comb begin
    chan_open = '0;
    for (int entry = 0; entry < OpenBursts; entry++) begin
      chan_open += room_count_t'(open_valid_q[entry] && (open_q[entry].chan == buffer_chan));
    end
  end

  assign head_room = (room_count_t'(req_count[buffer_chan]) + chan_open <
                      room_count_t'(ArQueueDepth));

  assign alloc_join = head_joins && rob_alloc_ready;
  assign alloc_more = !data_empty && (buffer_index_q != '0) && rob_alloc_ready;
  assign alloc_new  = need_entry && free_found && head_room && rob_alloc_ready;
  assign alloc      = alloc_new || alloc_join || alloc_more;
  assign data_pop   = alloc && buffer_final;

  // No record joins a burst whose last buffer is slot 7, that holds the
  // limit, that holds a record of two or more buffers, or whose node is
  // freed behind its last record
  assign seal_new = buffer_final && (!head_single || (record_limit <= burst_count_t'(1)) ||
                                     (data_head.first_slot == slot_t'(SlotsPerNode - 1)) ||
                                     data_head.free_node);
  assign seal_join = (open_q[join_index].records + burst_count_t'(1) >=
                      open_q[join_index].limit) ||
                     (data_head.first_slot == slot_t'(SlotsPerNode - 1)) || data_head.free_node;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q  <= '0;
      open_sealed_q <= '0;
      open_hold_q   <= '0;
      current_q     <= '0;
    end else begin
      for (int entry = 0; entry < OpenBursts; entry++) begin
        if (alloc_new && (free_index == open_index_t'(entry))) begin
          open_valid_q[entry]  <= 1'b1;
          open_sealed_q[entry] <= seal_new;
          open_hold_q[entry]   <= '0;
        end else if (alloc_more && (current_q == open_index_t'(entry))) begin
          open_sealed_q[entry] <= buffer_final;
          open_hold_q[entry]   <= '0;
        end else if (alloc_join && (join_index == open_index_t'(entry))) begin
          open_sealed_q[entry] <= seal_join;
          open_hold_q[entry]   <= '0;
        end else if (open_push[entry]) begin
          open_valid_q[entry]  <= 1'b0;
          open_sealed_q[entry] <= 1'b0;
          open_hold_q[entry]   <= '0;
        end else begin
          if (open_passed[entry]) begin
            open_sealed_q[entry] <= 1'b1;
          end
          if (open_valid_q[entry] && (open_hold_q[entry] != HoldWidth'(ReadBurstHold - 1))) begin
            open_hold_q[entry] <= open_hold_q[entry] + HoldWidth'(1);
          end
        end
      end
      if (alloc_new) begin
        current_q <= free_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < OpenBursts; entry++) begin
      if (alloc_new && (free_index == open_index_t'(entry))) begin
        open_q[entry].chan      <= buffer_chan;
        open_q[entry].node      <= data_head.node;
        open_q[entry].slot      <= rob_alloc_slot;
        open_q[entry].buffer    <= data_head.first_slot;
        open_q[entry].buffers   <= slot_count_t'(1);
        open_q[entry].last_beat <= buffer_last_beat;
        open_q[entry].records   <= burst_count_t'(1);
        open_q[entry].limit     <= record_limit;
        open_q[entry].ends      <= '0;
      end else if (alloc_more && (current_q == open_index_t'(entry))) begin
        open_q[entry].buffers   <= open_q[entry].buffers + slot_count_t'(1);
        open_q[entry].last_beat <= buffer_last_beat;
      end else if (alloc_join && (join_index == open_index_t'(entry))) begin
        open_q[entry].buffers   <= open_q[entry].buffers + slot_count_t'(1);
        open_q[entry].last_beat <= buffer_last_beat;
        open_q[entry].records   <= open_q[entry].records + burst_count_t'(1);
        for (int index = 0; index < BurstEnds; index++) begin
          if (open_q[entry].records == burst_count_t'(index + 1)) begin
            open_q[entry].ends[index].valid <= 1'b1;
            open_q[entry].ends[index].buffer <= slot_t'(open_q[entry].buffers - slot_count_t'(1));
            open_q[entry].ends[index].last_beat <= open_q[entry].last_beat;
            open_q[entry].ends[index].next_slot <= rob_alloc_slot;
          end
        end
      end
    end
  end

  assign req.slot      = open_q[push_index].slot;
  assign req.index     = node_index(open_q[push_index].node);
  assign req.buffer    = open_q[push_index].buffer;
  assign req.buffers   = open_q[push_index].buffers;
  assign req.last_beat = open_q[push_index].last_beat;
  assign req.ends      = open_q[push_index].ends;

  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      req_push[chan] = push && (open_q[push_index].chan == chan_t'(chan));
    end
  end

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  logic        [NumChannels-1:0]               issue_req;
  logic        [NumChannels-1:0]               issue_grant;
  rd_req_t     [NumChannels-1:0]               issue_head;
  logic        [NumChannels-1:0]               done;
  rob_slot_t   [NumChannels-1:0]               done_slot;
  logic        [NumChannels-1:0]               unknown;
  logic        [NumChannels-1:0]               beat_valid;
  rob_slot_t   [NumChannels-1:0]               beat_slot;
  beat_index_t [NumChannels-1:0]               beat_index;
  logic        [NumChannels-1:0]               beat_err;
  logic        [NumChannels-1:0][BeatBits-1:0] beat_data;
  logic        [NumChannels-1:0]               beat_pop;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    ctm_rd_chan #(
      .Pipe(Pipe),
      .Chan(chan)
    ) u_chan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_i     (active_q),
      .req_push_i   (req_push[chan]),
      .req_i        (req),
      .req_full_o   (req_full[chan]),
      .req_count_o  (req_count[chan]),
      .issue_req_o  (issue_req[chan]),
      .issue_grant_i(issue_grant[chan]),
      .issue_head_o (issue_head[chan]),
      .ar_valid_o   (ar_valid_o[chan]),
      .ar_o         (ar_o[chan]),
      .ar_ready_i   (ar_ready_i[chan]),
      .r_valid_i    (r_valid_i[chan]),
      .r_i          (r_i[chan]),
      .r_ready_o    (r_ready_o[chan]),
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
  end

  // ---------------------------------------------------------------------------
  // Read issue under the in-flight limit
  // ---------------------------------------------------------------------------
  // The limit counts buffers from the grant of their burst, a clock before
  // its AR, until their own last R beat. Completions are summed a clock
  // late, so the count errs high for one clock. Far from the limit every
  // waiting channel issues at once, so the oldest burst never waits for the
  // arbiter behind younger bursts of other channels. Near it one channel
  // issues per clock.
  inflight_t                             inflight_q;
  inflight_t                             inflight_left;
  inflight_t                             issue_count;
  inflight_t                             bulk_count;
  inflight_t                             single_count;
  done_count_t                           done_count_q;
  logic                                  inflight_ok;
  logic                                  bulk_ok;
  logic        [        NumChannels-1:0] single_grant;
  logic                                  single_valid;
  logic        [$clog2(NumChannels)-1:0] single_chan;

  assign inflight_ok = (inflight_q <= inflight_t'(OneIssueLimit));
  assign bulk_ok     = (inflight_q <= inflight_t'(BulkIssueLimit));

  ctm_rr_arb #(
    .NumReq(NumChannels)
  ) u_issue_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (issue_req),
    .advance_i    (inflight_ok && !bulk_ok),
    .grant_o      (single_grant),
    .grant_idx_o  (single_chan),
    .grant_valid_o(single_valid)
  );

  always_comb begin
    if (bulk_ok) begin
      issue_grant = issue_req;
    end else if (inflight_ok) begin
      issue_grant = single_grant;
    end else begin
      issue_grant = '0;
    end
  end

  // Both candidate counts are summed from the requests, and the limit only
  // selects between them, so the compare on inflight_q stays off the adders.
  inflight_t [NumChannels-1:0] request_buffers;

  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      request_buffers[chan] = issue_req[chan] ? inflight_t'(issue_head[chan].buffers) : '0;
    end
  end

  assign bulk_count    = sum_tree(request_buffers);
  assign single_count  = single_valid ? inflight_t'(issue_head[single_chan].buffers) : '0;
  assign issue_count   = bulk_ok ? bulk_count : (inflight_ok ? single_count : '0);
  assign inflight_left = inflight_q - inflight_t'(done_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q   <= '0;
      done_count_q <= '0;
    end else begin
      inflight_q   <= inflight_left + issue_count;
      done_count_q <= count_done(done);
    end
  end

  // Balanced tree, since a running sum would chain sixteen adders
  function automatic inflight_t sum_tree(inflight_t [NumChannels-1:0] parts);
    for (int step = 1; step < NumChannels; step *= 2) begin
      for (int chan = 0; chan + step < NumChannels; chan += 2 * step) begin
        parts[chan] = parts[chan] + parts[chan+step];
      end
    end
    return parts[0];
  endfunction

  function automatic done_count_t count_done(logic [NumChannels-1:0] flags);
    done_count_t total;
    total = '0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      total += done_count_t'(flags[chan]);
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Reorder buffer
  // ---------------------------------------------------------------------------
  logic                     rob_line_valid;
  logic      [LineBits-1:0] rob_line_data;
  logic                     rob_line_err;
  logic                     rob_line_buf_last;
  rec_seq_t                 rob_line_seq;
  logic                     rob_err_valid;
  err_code_e                rob_err_code;
  logic      [         1:0] rob_err_kind;
  rd_desc_t                 rob_err_desc;

  ctm_rd_rob #(
    .NumSlots (ReorderSlots),
    .NumChans (NumChannels),
    .BeatWidth(BeatBits),
    .TagBits  (RecSeqWidth),
    .DescBits ($bits(rd_desc_t)),
    .LineDepth(LineQueueDepth)
  ) u_rob (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_valid_i    (alloc),
    .alloc_last_beat_i(buffer_last_beat),
    .alloc_tag_i      (data_head.seq),
    .alloc_desc_i     (alloc_desc),
    .alloc_ready_o    (rob_alloc_ready),
    .alloc_slot_o     (rob_alloc_slot),
    .beat_valid_i     (beat_valid),
    .beat_slot_i      (beat_slot),
    .beat_index_i     (beat_index),
    .beat_err_i       (beat_err),
    .beat_data_i      (beat_data),
    .beat_pop_o       (beat_pop),
    .line_valid_o     (rob_line_valid),
    .line_data_o      (rob_line_data),
    .line_err_o       (rob_line_err),
    .line_buf_last_o  (rob_line_buf_last),
    .line_tag_o       (rob_line_seq),
    .line_pop_i       (line_valid_o && line_ready_i),
    .err_valid_o      (rob_err_valid),
    .err_kind_o       (rob_err_kind),
    .err_desc_o       (rob_err_desc)
  );

  // ---------------------------------------------------------------------------
  // Line release behind the record stream
  // ---------------------------------------------------------------------------
  // A record's lines are shown only once the record itself has been offered on
  // rec_o, while the drain may already have moved them into the line queue.
  rec_seq_t rec_seq_q;
  rec_seq_t seq_behind;
  logic     line_offered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_seq_q <= '0;
    end else if (rec_valid_o && rec_ready_i) begin
      rec_seq_q <= rec_seq_q + rec_seq_t'(1);
    end
  end

  assign seq_behind   = rec_seq_q - rob_line_seq;
  assign line_offered = (seq_behind == '0) ? rec_valid_o : !seq_behind[RecSeqWidth-1];

  assign line_valid_o    = rob_line_valid && line_offered;
  assign line_o.data     = rob_line_data;
  assign line_o.err      = rob_line_err;
  assign line_o.buf_last = rob_line_buf_last;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  always_comb begin
    case (rob_err_kind)
      2'd1:    rob_err_code = ErrEccSingle;
      2'd2:    rob_err_code = ErrEccDouble;
      default: rob_err_code = ErrReadResp;
    endcase
  end

  // Reorder buffer events go first. An unknown read ID is held per channel
  // until the port is free, and a second one on a held channel is merged and
  // counted as lost.
  logic [        NumChannels-1:0] unknown_q;
  logic [        NumChannels-1:0] unknown_grant;
  logic [$clog2(NumChannels)-1:0] unknown_chan;
  logic                           unknown_valid;

  ctm_rr_arb #(
    .NumReq(NumChannels)
  ) u_unknown_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (unknown_q),
    .advance_i    (!rob_err_valid),
    .grant_o      (unknown_grant),
    .grant_idx_o  (unknown_chan),
    .grant_valid_o(unknown_valid)
  );

  logic [NumChannels-1:0] unknown_merged;

  assign unknown_merged = unknown & unknown_q & ~(rob_err_valid ? '0 : unknown_grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unknown_q  <= '0;
      err_lost_o <= '0;
    end else begin
      unknown_q  <= (unknown_q & ~(rob_err_valid ? '0 : unknown_grant)) | unknown;
      err_lost_o <= evt_lost_t'($countones(unknown_merged));
    end
  end

  always_comb begin
    err_valid_o = rob_err_valid || unknown_valid;
    err_o.unit  = err_unit_e'(32'(UnitRd0) + Pipe);
    if (rob_err_valid) begin
      err_o.code  = rob_err_code;
      err_o.queue = rob_err_desc.queue;
      err_o.node  = rob_err_desc.node;
    end else begin
      err_o.code  = ErrUnknownId;
      err_o.queue = '0;
      err_o.node  = {chan_t'(unknown_chan), node_index_t'(0)};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic seg_data;
  logic seg_slots_ok;
  logic seg_beats_ok;

  assign seg_data     = seg_valid_i && (seg_i.kind == SegData);
  assign seg_beats_ok = (seg_i.last_beats != '0) && (32'(seg_i.last_beats) <= BeatsPerBuffer);

  assign seg_slots_ok = (seg_i.slots != '0) && (32'(seg_i.slots) <= SlotsPerNode) &&
                        (32'(seg_i.first_slot) + 32'(seg_i.slots) <= SlotsPerNode);

  `CTM_ASSERT(rd_seg_slots, seg_data |-> seg_slots_ok)
  `CTM_ASSERT(rd_seg_beats, seg_data |-> seg_beats_ok)
  `CTM_ASSERT(rd_rec_hold, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))
  `CTM_ASSERT(rd_line_hold, line_valid_o && !line_ready_i |=> line_valid_o && $stable(line_o))
  `CTM_ASSERT(rd_data_fifo_bound, 32'(data_count) <= DataRecDepth)
  `CTM_ASSERT(rd_inflight_limit, inflight_q <= inflight_t'(ReadsInFlight))
  `CTM_ASSERT(rd_issue_single, !bulk_ok |-> $onehot0(issue_grant))
  `CTM_ASSERT(rd_issue_arb_index, single_valid |-> single_grant[single_chan])
  `CTM_ASSERT(rd_line_after_record, line_valid_o |-> (seq_behind < rec_seq_t'(RecQueueDepth + 8)))
  `CTM_ASSERT_KNOWN(rd_seg_ready_known, seg_ready_o)
  `CTM_ASSERT_KNOWN(rd_rec_valid_known, rec_valid_o)
  `CTM_ASSERT_KNOWN(rd_line_valid_known, line_valid_o)
  `CTM_ASSERT_KNOWN(rd_err_valid_known, err_valid_o)
  `CTM_COVER(rd_inflight_full, inflight_q > inflight_t'(OneIssueLimit))

  // Burst forming
  for (genvar entry = 0; entry < OpenBursts; entry++) begin : g_open_check
    logic records_ok;

    assign records_ok = (open_q[entry].records != '0) &&
                        ((open_q[entry].records <= open_q[entry].limit) ||
                         (open_q[entry].records == 2'd1));

    `CTM_ASSERT(rd_burst_records, open_valid_q[entry] |-> records_ok)
    `CTM_ASSERT(rd_burst_in_node,
                open_valid_q[entry] |->
                (32'(open_q[entry].buffer) + 32'(open_q[entry].buffers) <= SlotsPerNode))
    `CTM_ASSERT(rd_burst_shared_single,
                open_valid_q[entry] && (open_q[entry].records > 2'd1) |->
                (open_q[entry].buffers == slot_count_t'(open_q[entry].records)))
  end

  `CTM_ASSERT(rd_burst_one_match, $onehot0(open_match))
  `CTM_ASSERT(rd_burst_room, (req_push & req_full) == '0)
  `CTM_ASSERT(rd_burst_push_whole, push |-> !open_busy[push_index] && open_valid_q[push_index])
  `CTM_ASSERT(rd_burst_join_open, alloc_join |-> open_valid_q[join_index] && !open_push[join_index])
  `CTM_ASSERT(rd_burst_new_free, alloc_new |-> open_avail[free_index])
  `CTM_COVER(rd_burst_shared, push && (open_q[push_index].records == 2'd3))
  `CTM_COVER(rd_burst_hold_close, push && !open_sealed_q[push_index] && due_found)
  `CTM_COVER(rd_burst_evict, push && !due_found)
  `CTM_COVER(
      rd_burst_apart,
      alloc_join && (open_q[join_index].slot + rob_slot_t'(open_q[join_index].buffers) != rob_alloc_slot))
  `CTM_COVER(rd_unknown_id, |unknown)

`ifndef SYNTHESIS
  // Open burst progress. A burst is due at most ReadBurstHold - 1 clocks
  // after its last buffer and then waits for at most every other entry.
  logic [OpenBursts-1:0][7:0] open_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_age_q <= '0;
    end else begin
      for (int entry = 0; entry < OpenBursts; entry++) begin
        if (!open_valid_q[entry] || open_busy[entry] ||
            (alloc_new && (free_index == open_index_t'(entry))) ||
            (alloc_join && (join_index == open_index_t'(entry)))) begin
          open_age_q[entry] <= '0;
        end else if (open_age_q[entry] != 8'hff) begin
          open_age_q[entry] <= open_age_q[entry] + 8'd1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < OpenBursts; entry++) begin : g_open_age
    `CTM_ASSERT(rd_burst_leaves,
                open_valid_q[entry] |-> (32'(open_age_q[entry]) < ReadBurstHold + OpenBursts))
  end

  // Issue count against the buffers of the granted heads
  `CTM_ASSERT(rd_issue_count, issue_count == grant_buffers(issue_grant))

  function automatic inflight_t grant_buffers(logic [NumChannels-1:0] grant);
    inflight_t total;
    total = '0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (grant[chan]) begin
        total += inflight_t'(issue_head[chan].buffers);
      end
    end
    return total;
  endfunction

  // Reads in flight by slot, from AR to last R beat
  logic [ReorderSlots-1:0] slot_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (done[chan]) begin
          slot_busy_q[done_slot[chan]] <= 1'b0;
        end
      end
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (issue_grant[chan]) begin
          for (int buffer = 0; buffer < SlotsPerNode; buffer++) begin
            if (slot_count_t'(buffer) < issue_head[chan].buffers) begin
              slot_busy_q[buffer_slot(issue_head[chan].slot, issue_head[chan].ends,
                                      slot_t'(buffer))] <= 1'b1;
            end
          end
        end
      end
    end
  end

  rd_slot_reuse :
  assert property (@(posedge clk_i) !(rst_ni && alloc) || !slot_busy_q[rob_alloc_slot])
  else $error("%m: rd_slot_reuse");

  rd_r_to_busy_slot :
  assert property (@(posedge clk_i) !(rst_ni && |done) || ((done & ~busy_of(done_slot)) == '0))
  else $error("%m: rd_r_to_busy_slot");

  rd_inflight_count :
  assert property (@(posedge clk_i) !rst_ni || ($countones(slot_busy_q) <= ReadsInFlight))
  else $error("%m: rd_inflight_count");

  function automatic logic [NumChannels-1:0] busy_of(rob_slot_t [NumChannels-1:0] slots);
    for (int chan = 0; chan < NumChannels; chan++) begin
      busy_of[chan] = slot_busy_q[slots[chan]];
    end
  endfunction
`endif

endmodule
