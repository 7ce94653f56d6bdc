// =============================================================================
// ctm_qm_deq_bl.sv : backlog events, coalesced and ordered after ops
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_deq_bl
  import ctm_pkg::*;
  import ctm_qm_deq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Commits of this pipe, in the clock their count is written
  input logic   [NumPipes-1:0] push_valid_i,
  input queue_t [NumPipes-1:0] push_queue_i,

  // Ops past the count sample, until their response
  input  logic     track_valid_i,
  input  deq_tag_t track_tag_i,
  input  queue_t   track_queue_i,
  input  logic     retire_valid_i,
  input  deq_tag_t retire_tag_i,
  input  queue_t   query_queue_i,
  output logic     query_busy_o,

  output logic   bl_valid_o,
  output queue_t bl_queue_o,

  // Room for the commits the reorder buffer may retire
  output logic room_o
);

  localparam int unsigned EntryWidth = $clog2(BlDepth);
  localparam int unsigned FreeWidth = $clog2(BlDepth + 1);

  typedef logic [EntryWidth-1:0] entry_idx_t;

  // ---------------------------------------------------------------------------
  // Ops in flight
  // ---------------------------------------------------------------------------
  logic   [DeqTags-1:0] fly_valid_q;
  queue_t               fly_queue_q [DeqTags];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fly_valid_q <= '0;
    end else begin
      if (retire_valid_i) begin
        fly_valid_q[retire_tag_i] <= 1'b0;
      end
      if (track_valid_i) begin
        fly_valid_q[track_tag_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_valid_i) begin
      fly_queue_q[track_tag_i] <= track_queue_i;
    end
  end

  // A commit not seen by an op still in flight waits for that op's response.
  // The op answering in this clock is not waited on: its response leaves
  // next clock, and so does the earliest event.
  logic     [NumPipes-1:0] fly_hit;
  deq_tag_t                fly_tag [NumPipes];

  always_comb begin
    query_busy_o = 1'b0;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      fly_hit[lane] = 1'b0;
      fly_tag[lane] = '0;
    end
    for (int unsigned tag = 0; tag < DeqTags; tag++) begin
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        if (fly_valid_q[tag] && (fly_queue_q[tag] == push_queue_i[lane]) &&
            !(retire_valid_i && (retire_tag_i == deq_tag_t'(tag)))) begin
          fly_hit[lane] = 1'b1;
          fly_tag[lane] = deq_tag_t'(tag);
        end
      end
      if (fly_valid_q[tag] && (fly_queue_q[tag] == query_queue_i) &&
          !(retire_valid_i && (retire_tag_i == deq_tag_t'(tag)))) begin
        query_busy_o = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending events
  // ---------------------------------------------------------------------------
  logic [BlDepth-1:0] ent_valid_q, ent_valid_d;
  logic [BlDepth-1:0] ent_wait_q, ent_wait_d;
  queue_t   ent_queue_q[BlDepth];
  queue_t   ent_queue_d[BlDepth];
  deq_tag_t ent_tag_q  [BlDepth];
  deq_tag_t ent_tag_d  [BlDepth];

  logic       emit;
  entry_idx_t emit_idx;
  logic       bl_valid_d;
  queue_t     bl_queue_d;

  // Oldest position first is not needed: ctm_sch only counts activations
  always_comb begin
    emit     = 1'b0;
    emit_idx = '0;
    for (int idx = BlDepth - 1; idx >= 0; idx--) begin
      if (ent_valid_q[idx] && !ent_wait_q[idx]) begin
        emit     = 1'b1;
        emit_idx = entry_idx_t'(idx);
      end
    end
    bl_valid_d = emit;
    bl_queue_d = ent_queue_q[emit_idx];
  end

  logic       [NumPipes-1:0] push_merge;
  entry_idx_t                merge_idx   [NumPipes];
  logic       [NumPipes-1:0] push_alloc;
  entry_idx_t                alloc_idx   [NumPipes];
  logic       [NumPipes-1:0] alloc_found;
  logic       [ BlDepth-1:0] taken;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      push_merge[lane] = 1'b0;
      merge_idx[lane]  = '0;
      for (int unsigned idx = 0; idx < BlDepth; idx++) begin
        if (ent_valid_q[idx] && (ent_queue_q[idx] == push_queue_i[lane]) &&
            !(emit && (emit_idx == entry_idx_t'(idx)))) begin
          push_merge[lane] = push_valid_i[lane];
          merge_idx[lane]  = entry_idx_t'(idx);
        end
      end
    end
    push_alloc[0] = push_valid_i[0] && !push_merge[0];
    push_alloc[1] = push_valid_i[1] && !push_merge[1] &&
                    !(push_valid_i[0] && (push_queue_i[0] == push_queue_i[1]));

    taken = ent_valid_q;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      alloc_found[lane] = 1'b0;
      alloc_idx[lane]   = '0;
      for (int idx = BlDepth - 1; idx >= 0; idx--) begin
        if (!taken[idx]) begin
          alloc_found[lane] = 1'b1;
          alloc_idx[lane]   = entry_idx_t'(idx);
        end
      end
      if (push_alloc[lane] && alloc_found[lane]) begin
        taken[alloc_idx[lane]] = 1'b1;
      end
    end
  end

  always_comb begin
    ent_valid_d = ent_valid_q;
    ent_wait_d  = ent_wait_q;
    ent_queue_d = ent_queue_q;
    ent_tag_d   = ent_tag_q;

    if (emit) begin
      ent_valid_d[emit_idx] = 1'b0;
    end
    for (int unsigned idx = 0; idx < BlDepth; idx++) begin
      if (retire_valid_i && (ent_tag_q[idx] == retire_tag_i)) begin
        ent_wait_d[idx] = 1'b0;
      end
    end

    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      if (push_merge[lane] && fly_hit[lane]) begin
        ent_wait_d[merge_idx[lane]] = 1'b1;
        ent_tag_d[merge_idx[lane]]  = fly_tag[lane];
      end
      if (push_alloc[lane] && alloc_found[lane]) begin
        ent_valid_d[alloc_idx[lane]] = 1'b1;
        ent_wait_d[alloc_idx[lane]]  = fly_hit[lane];
        ent_queue_d[alloc_idx[lane]] = push_queue_i[lane];
        ent_tag_d[alloc_idx[lane]]   = fly_tag[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
      ent_wait_q  <= '0;
      bl_valid_o  <= 1'b0;
    end else begin
      ent_valid_q <= ent_valid_d;
      ent_wait_q  <= ent_wait_d;
      bl_valid_o  <= bl_valid_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit room
  // ---------------------------------------------------------------------------
  // Room is granted one clock after it is measured and the reorder buffer
  // output is CommitDelay clocks behind its grant, so up to two commits a
  // clock over CommitDelay + 1 clocks land after the measurement, and two
  // more in the clock they need the room.
  logic [FreeWidth-1:0] free_count;

  always_comb begin
    free_count = '0;
    for (int unsigned idx = 0; idx < BlDepth; idx++) begin
      free_count = free_count + FreeWidth'(!ent_valid_q[idx]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_o <= 1'b0;
    end else begin
      room_o <= (free_count >= FreeWidth'(BlReserve));
    end
  end

  always_ff @(posedge clk_i) begin
    ent_queue_q <= ent_queue_d;
    ent_tag_q   <= ent_tag_d;
    bl_queue_o  <= bl_queue_d;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(bl_no_overflow,
              !((push_alloc[0] && !alloc_found[0]) || (push_alloc[1] && !alloc_found[1])))
  `CTM_COVER(bl_room_low, !room_o)
  `CTM_ASSERT(bl_held_within_tags, $countones(ent_valid_q & ent_wait_q) <= DeqTags)
  logic track_retiring;

  assign track_retiring = retire_valid_i && (retire_tag_i == track_tag_i);

  `CTM_ASSERT(bl_track_free, track_valid_i |-> !fly_valid_q[track_tag_i] || track_retiring)
  `CTM_ASSERT(bl_retire_tracked, retire_valid_i |-> fly_valid_q[retire_tag_i])
  `CTM_ASSERT_KNOWN(bl_valid_known, bl_valid_o)
  `CTM_COVER(bl_event_waits, push_valid_i[0] && fly_hit[0])

endmodule
