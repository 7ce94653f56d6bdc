// =============================================================================
// ctm_rd_chan.sv : read bursts and returns of one channel
// =============================================================================

`include "ctm_assert.svh"

module ctm_rd_chan
  import ctm_pkg::*;
  import ctm_rd_pkg::*;
#(
  parameter int unsigned Pipe = 0,
  parameter int unsigned Chan = 0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic active_i,

  // Bursts from the slot allocator
  input  logic                                 req_push_i,
  input  rd_req_t                              req_i,
  output logic                                 req_full_o,
  output logic    [$clog2(ArQueueDepth+1)-1:0] req_count_o,

  // Issue arbitration
  output logic    issue_req_o,
  input  logic    issue_grant_i,
  output rd_req_t issue_head_o,

  // AXI read address
  output logic   ar_valid_o,
  output axi_a_t ar_o,
  input  logic   ar_ready_i,

  // AXI read data
  input  logic      r_valid_i,
  input  axi_r_t    r_i,
  output logic      r_ready_o,
  output logic      done_o,
  output rob_slot_t done_slot_o,
  output logic      unknown_o,

  // Skid head to the reorder buffer
  output logic                       beat_valid_o,
  output rob_slot_t                  beat_slot_o,
  output beat_index_t                beat_index_o,
  output logic                       beat_err_o,
  output logic        [BeatBits-1:0] beat_data_o,
  input  logic                       beat_pop_i
);

  localparam int unsigned SkidDepth = 2;

  typedef struct packed {
    rob_slot_t           slot;
    beat_index_t         beat;
    logic                err;
    logic [BeatBits-1:0] data;
  } skid_beat_t;

  // ---------------------------------------------------------------------------
  // Burst queue
  // ---------------------------------------------------------------------------
  rd_req_t                              req_head;
  logic                                 req_empty;
  logic    [$clog2(ArQueueDepth+1)-1:0] req_count;

  ctm_fifo #(
    .Depth(ArQueueDepth),
    .Width($bits(rd_req_t))
  ) u_req_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (req_push_i),
    .push_data_i(req_i),
    .full_o     (req_full_o),
    .pop_i      (issue_grant_i),
    .pop_data_o (req_head),
    .empty_o    (req_empty),
    .count_o    (req_count)
  );

  assign req_count_o = req_count;

  // ---------------------------------------------------------------------------
  // Outstanding burst table, indexed by read tag
  // ---------------------------------------------------------------------------
  typedef logic [$clog2(ChanReadLimit+1)-1:0] entry_count_t;

  logic        [ChanReadLimit-1:0]                entry_valid_q;
  rob_slot_t   [ChanReadLimit-1:0]                entry_slot_q;
  burst_beat_t [ChanReadLimit-1:0]                entry_count_q;
  burst_beat_t [ChanReadLimit-1:0]                entry_last_q;
  rd_end_t     [ChanReadLimit-1:0][BurstEnds-1:0] entry_ends_q;

  logic                            table_full;
  read_tag_t                       free_tag;
  read_tag_t                       r_tag;
  logic                            r_tag_ok;
  logic        [ChanReadLimit-1:0] match;
  logic                            hit;
  burst_beat_t                     hit_count;
  logic                            hit_last;
  logic                            hit_buffer_end;
  rob_slot_t                       hit_slot;
  slot_t                           hit_buffer;
  beat_index_t                     hit_beat;
  logic                            hit_end;
  logic                            hit_keep;
  logic                            r_take;
  logic                            r_hit;
  logic                            beat_push;
  burst_beat_t                     head_last;
  logic                            ar_valid_q;
  axi_a_t                          ar_q;
  read_tag_t                       ar_tag;
  logic        [ChanReadLimit-1:0] accepted;

  assign head_last = burst_beat_t'({req_head.buffers - slot_count_t'(1), 3'b000}) +
                     burst_beat_t'(req_head.last_beat);

  // An entry takes beats only once its AR has been accepted. A grant waits
  // for the AR before it, so the entry of the waiting AR is the only one held
  // and not yet accepted.
  assign ar_tag = ar_q.id[ReadTagWidth-1:0];

  always_comb begin
    for (int entry = 0; entry < ChanReadLimit; entry++) begin
      accepted[entry] = entry_valid_q[entry] && !(ar_valid_q && (ar_tag == read_tag_t'(entry)));
      match[entry]    = r_tag_ok && accepted[entry] && (r_tag == read_tag_t'(entry));
    end
  end

  always_comb begin
    free_tag = '0;
    for (int tag = ChanReadLimit - 1; tag >= 0; tag--) begin
      if (!entry_valid_q[tag]) begin
        free_tag = read_tag_t'(tag);
      end
    end
  end

  // A tag whose entry is idle or still waits for its AR, or an ID with bits
  // set above the tag, is unknown. Its beat is taken and dropped, so the channel never hangs on it.
  assign r_tag      = r_i.id[ReadTagWidth-1:0];
  assign r_tag_ok   = (r_i.id[AxiIdWidth-2:ReadTagWidth] == '0);
  assign hit        = |match;
  assign hit_count  = entry_count_q[r_tag];
  assign hit_last   = (hit_count == entry_last_q[r_tag]);
  assign hit_buffer = hit_count[BurstBeatWidth-1:BeatIndexWidth];
  assign hit_beat   = hit_count[BeatIndexWidth-1:0];
  assign r_take     = r_valid_i && r_ready_o;
  assign r_hit      = r_take && hit;

  // A buffer after a record end takes its slot from the record that follows
  assign hit_slot = buffer_slot(entry_slot_q[r_tag], entry_ends_q[r_tag], hit_buffer);

  // Beats past the end of a record inside a shared burst are dropped here
  always_comb begin
    hit_keep = 1'b1;
    hit_end  = 1'b0;
    for (int index = 0; index < BurstEnds; index++) begin
      if (entry_ends_q[r_tag][index].valid && (entry_ends_q[r_tag][index].buffer == hit_buffer)) begin
        hit_keep = hit_keep && (hit_beat <= entry_ends_q[r_tag][index].last_beat);
        hit_end  = hit_end || (hit_beat == entry_ends_q[r_tag][index].last_beat);
      end
    end
  end

  assign hit_buffer_end = hit_last || hit_end || (hit_beat == '1);
  assign beat_push      = r_hit && hit_keep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_slot_q  <= '0;
      entry_count_q <= '0;
      entry_last_q  <= '0;
      entry_ends_q  <= '0;
    end else begin
      for (int entry = 0; entry < ChanReadLimit; entry++) begin
        if (issue_grant_i && (free_tag == read_tag_t'(entry))) begin
          entry_valid_q[entry] <= 1'b1;
          entry_slot_q[entry]  <= req_head.slot;
          entry_count_q[entry] <= '0;
          entry_last_q[entry]  <= head_last;
          entry_ends_q[entry]  <= req_head.ends;
        end else if (r_hit && match[entry]) begin
          if (hit_last) begin
            entry_valid_q[entry] <= 1'b0;
          end else begin
            entry_count_q[entry] <= entry_count_q[entry] + burst_beat_t'(1);
          end
        end
      end
    end
  end

  // The full flag comes from a registered count of entries in use, because
  // the issue request feeds the in-flight sum of all channels in one clock.
  entry_count_t used_q;
  entry_count_t used_d;
  logic         table_full_q;
  logic         retire;

  assign retire = r_hit && hit_last;
  assign used_d = used_q + entry_count_t'(issue_grant_i) - entry_count_t'(retire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      table_full_q <= 1'b0;
    end else begin
      used_q       <= used_d;
      table_full_q <= (used_d == entry_count_t'(ChanReadLimit));
    end
  end

  assign table_full = table_full_q;

  assign done_o      = beat_push && hit_buffer_end;
  assign done_slot_o = hit_slot;

  logic unknown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unknown_q <= 1'b0;
    end else begin
      unknown_q <= r_take && !hit;
    end
  end

  assign unknown_o = unknown_q;

  // ---------------------------------------------------------------------------
  // Address register
  // ---------------------------------------------------------------------------
  assign issue_req_o  = !req_empty && !ar_valid_q && !table_full;
  assign issue_head_o = req_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (issue_grant_i) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_grant_i) begin
      ar_q.id   <= axi_id_t'({pipe_t'(Pipe), (AxiIdWidth - 1)'(free_tag)});
      ar_q.addr <= buffer_addr({chan_t'(Chan), req_head.index}, req_head.buffer);
      ar_q.len  <= AxiLenWidth'(head_last);
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  // ---------------------------------------------------------------------------
  // Skid buffer
  // ---------------------------------------------------------------------------
  skid_beat_t                           skid_in;
  skid_beat_t                           skid_head;
  logic                                 skid_full;
  logic                                 skid_empty;
  logic       [$clog2(SkidDepth+1)-1:0] skid_count;

  assign skid_in.slot = hit_slot;
  assign skid_in.beat = hit_beat;
  assign skid_in.err  = (r_i.resp != AxiRespOkay);
  assign skid_in.data = r_i.data;

  ctm_fifo #(
    .Depth(SkidDepth),
    .Width($bits(skid_beat_t))
  ) u_skid_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (beat_push),
    .push_data_i(skid_in),
    .full_o     (skid_full),
    .pop_i      (beat_pop_i),
    .pop_data_o (skid_head),
    .empty_o    (skid_empty),
    .count_o    (skid_count)
  );

  assign r_ready_o    = active_i && !skid_full;
  assign beat_valid_o = !skid_empty;
  assign beat_slot_o  = skid_head.slot;
  assign beat_index_o = skid_head.beat;
  assign beat_err_o   = skid_head.err;
  assign beat_data_o  = skid_head.data;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(chan_grant_requested, issue_grant_i |-> issue_req_o)
  `CTM_ASSERT(chan_req_no_overflow, req_push_i |-> (32'(req_count) < ArQueueDepth))
  logic req_in_node;

  assign req_in_node = (req_i.buffers != '0) &&
                       (32'(req_i.buffer) + 32'(req_i.buffers) <= SlotsPerNode);

  `CTM_ASSERT(chan_req_in_node, req_push_i |-> req_in_node)
  `CTM_ASSERT(chan_ar_stable, ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_o))
  `CTM_ASSERT(chan_r_pipe, r_valid_i |-> (r_i.id[AxiIdWidth-1] == pipe_t'(Pipe)))
  `CTM_ASSERT(chan_tag_free, issue_grant_i |-> !entry_valid_q[free_tag])
  `CTM_ASSERT(chan_r_one_entry, $onehot0(match))
  `CTM_ASSERT(chan_used_count, 32'(used_q) == $countones(entry_valid_q))
  `CTM_ASSERT(chan_full_flag, table_full_q == (&entry_valid_q))
  `CTM_ASSERT(chan_ar_entry, ar_valid_o |-> entry_valid_q[ar_tag])
  `CTM_ASSERT(chan_r_after_ar, r_take && ar_valid_o && (r_i.id == ar_o.id) |-> !hit)

`ifndef SYNTHESIS
  // R checks on flopped flags, so the sampled inputs and the table agree
  logic r_last_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_last_bad_q <= 1'b0;
    end else begin
      r_last_bad_q <= r_hit && (r_i.last != hit_last);
    end
  end

  `CTM_ASSERT(chan_r_last, !r_last_bad_q)
`endif
  `CTM_ASSERT(chan_skid_bound, 32'(skid_count) <= SkidDepth)

  // Record ends of a shared burst
  logic req_ends_ok;
  logic head_ends_ok;

  assign req_ends_ok  = ends_ok(req_i.ends, req_i.buffers);
  assign head_ends_ok = ends_ok(req_head.ends, req_head.buffers);

  `CTM_ASSERT(chan_req_ends, req_push_i |-> req_ends_ok)
  `CTM_ASSERT(chan_head_ends, issue_grant_i |-> head_ends_ok)
  `CTM_ASSERT(chan_first_last_kept, r_hit && ((hit_count == '0) || hit_last) |-> hit_keep)
  `CTM_ASSERT(chan_drop_not_pushed, r_hit && !hit_keep |-> !beat_push && !done_o)
  `CTM_COVER(chan_beat_dropped, r_hit && !hit_keep)
  `CTM_COVER(chan_shared_burst, issue_grant_i && req_head.ends[BurstEnds-1].valid)

  // Ends lie in increasing buffers before the last one, the first end at the
  // first buffer, and a later end only behind an earlier one
  function automatic logic ends_ok(rd_end_t [BurstEnds-1:0] ends, slot_count_t buffers);
    logic ok;
    ok = 1'b1;
    for (int index = 0; index < BurstEnds; index++) begin
      if (ends[index].valid) begin
        ok = ok && (slot_count_t'(ends[index].buffer) + slot_count_t'(1) < buffers);
        if (index == 0) begin
          ok = ok && (ends[index].buffer == '0);
        end else begin
          ok = ok && ends[index-1].valid && (ends[index].buffer > ends[index-1].buffer);
        end
      end
    end
    return ok;
  endfunction
  `CTM_ASSERT_KNOWN(chan_ar_valid_known, ar_valid_o)
  `CTM_ASSERT_KNOWN(chan_r_ready_known, r_ready_o)
  `CTM_COVER(chan_table_full, table_full && !req_empty)
  `CTM_COVER(chan_multi_buffer, issue_grant_i && (req_head.buffers > slot_count_t'(1)))

endmodule
