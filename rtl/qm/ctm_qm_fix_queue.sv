// =============================================================================
// ctm_qm_fix_queue.sv : scrub write-back queue cancelled by owner writes
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_fix_queue #(
  parameter  type         key_t      = logic,
  parameter  type         data_t     = logic,
  parameter  int unsigned Parts      = 1,
  parameter  int unsigned Writers    = 1,
  parameter  int unsigned Latency    = 3,
  parameter  int unsigned Depth      = 4,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Owner writes and the parts each one replaces
  input logic [Writers-1:0]            wr_valid_i,
  input key_t [Writers-1:0]            wr_key_i,
  input logic [Writers-1:0][Parts-1:0] wr_parts_i,

  // Scrub reads and their return
  output logic              rd_room_o,
  input  logic              rd_fire_i,
  input  key_t              rd_key_i,
  output logic              ret_valid_o,
  output key_t              ret_key_o,
  input  logic  [Parts-1:0] ret_parts_i,
  input  data_t             ret_data_i,
  output logic  [Parts-1:0] ret_kept_o,

  // Oldest write-back
  output logic              head_valid_o,
  output key_t              head_key_o,
  output data_t             head_data_o,
  output logic  [Parts-1:0] head_parts_o,
  input  logic  [Parts-1:0] head_done_i
);

  localparam int unsigned SlotWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef logic [Parts-1:0] parts_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SlotWidth-1:0] slot_t;

  function automatic parts_t written(key_t key, logic [Writers-1:0] wr_valid,
                                     key_t [Writers-1:0] wr_key, parts_t [Writers-1:0] wr_parts);
    parts_t parts;
    parts = '0;
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      if (wr_valid[writer] && (wr_key[writer] == key)) begin
        parts |= wr_parts[writer];
      end
    end
    return parts;
  endfunction

  // ---------------------------------------------------------------------------
  // Reads in flight
  // ---------------------------------------------------------------------------
  // A part is dirty once its owner wrote the key in or after the clock of the
  // read, because the read cannot have seen that write.
  logic   [Latency:1] stage_valid_q;
  key_t   [Latency:1] stage_key_q;
  parts_t [Latency:1] stage_dirty_q;
  parts_t [Latency:1] stage_written;
  parts_t             read_written;
  count_t             count_q;
  count_t             used;

  always_comb begin
    read_written = written(rd_key_i, wr_valid_i, wr_key_i, wr_parts_i);
    for (int unsigned stage = 1; stage <= Latency; stage++) begin
      stage_written[stage] = written(stage_key_q[stage], wr_valid_i, wr_key_i, wr_parts_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q[1] <= rd_fire_i;
      for (int unsigned stage = 2; stage <= Latency; stage++) begin
        stage_valid_q[stage] <= stage_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_key_q[1]   <= rd_key_i;
    stage_dirty_q[1] <= read_written;
    for (int unsigned stage = 2; stage <= Latency; stage++) begin
      stage_key_q[stage]   <= stage_key_q[stage-1];
      stage_dirty_q[stage] <= stage_dirty_q[stage-1] | stage_written[stage-1];
    end
  end

  // Every read in flight holds a slot, so a return always finds room
  always_comb begin
    used = count_q;
    for (int unsigned stage = 1; stage <= Latency; stage++) begin
      used = used + count_t'(stage_valid_q[stage]);
    end
  end

  assign rd_room_o   = (used < count_t'(Depth));
  assign ret_valid_o = stage_valid_q[Latency];
  assign ret_key_o   = stage_key_q[Latency];

  // ---------------------------------------------------------------------------
  // Waiting write-backs, oldest in slot 0
  // ---------------------------------------------------------------------------
  key_t   [Depth-1:0] entry_key_q;
  data_t  [Depth-1:0] entry_data_q;
  parts_t [Depth-1:0] entry_parts_q;
  parts_t [Depth-1:0] entry_written;
  parts_t [Depth-1:0] kept_parts;
  parts_t             head_left;
  logic               push;
  logic               pop;
  slot_t              push_slot;

  assign ret_kept_o = ret_parts_i & ~stage_dirty_q[Latency] & ~stage_written[Latency];
  assign push       = ret_valid_o && (ret_kept_o != '0);

  // An owner write drops the parts it replaced from every waiting entry
  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      entry_written[slot] = written(entry_key_q[slot], wr_valid_i, wr_key_i, wr_parts_i);
      kept_parts[slot]    = entry_parts_q[slot] & ~entry_written[slot];
    end
  end

  assign head_valid_o = (kept_parts[0] != '0);
  assign head_key_o   = entry_key_q[0];
  assign head_data_o  = entry_data_q[0];
  assign head_parts_o = kept_parts[0];
  assign head_left    = kept_parts[0] & ~head_done_i;
  assign pop          = (count_q != '0) && (head_left == '0);
  assign push_slot    = slot_t'(count_q - count_t'(pop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      entry_parts_q <= '0;
    end else begin
      count_q <= count_q + count_t'(push) - count_t'(pop);
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (pop) begin
          entry_parts_q[slot] <= (slot + 1 < Depth) ? kept_parts[slot+1] : '0;
        end else if (slot == 0) begin
          entry_parts_q[slot] <= head_left;
        end else begin
          entry_parts_q[slot] <= kept_parts[slot];
        end
      end
      if (push) begin
        entry_parts_q[push_slot] <= ret_kept_o;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      for (int unsigned slot = 0; slot + 1 < Depth; slot++) begin
        entry_key_q[slot]  <= entry_key_q[slot+1];
        entry_data_q[slot] <= entry_data_q[slot+1];
      end
    end
    if (push) begin
      entry_key_q[push_slot]  <= stage_key_q[Latency];
      entry_data_q[push_slot] <= ret_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [Depth-1:0] slot_busy;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      slot_busy[slot] = (entry_parts_q[slot] != '0);
    end
  end

  `CTM_ASSERT(fixq_read_room, rd_fire_i |-> rd_room_o)
  `CTM_ASSERT(fixq_count_bound, count_q <= count_t'(Depth))
  `CTM_ASSERT(fixq_push_fits, push |-> (count_q < count_t'(Depth)) || pop)
  `CTM_ASSERT(fixq_done_at_head, (head_done_i & ~head_parts_o) == '0)
  `CTM_ASSERT(fixq_idle_slots_empty, (slot_busy >> count_q) == '0)
  `CTM_ASSERT_KNOWN(fixq_fire_known, rd_fire_i)
  `CTM_ASSERT_KNOWN(fixq_done_known, head_done_i)
  `CTM_COVER(fixq_full, count_q == count_t'(Depth))
  `CTM_COVER(fixq_return_dirty, ret_valid_o && (ret_parts_i != '0) && (ret_kept_o != ret_parts_i))
  `CTM_COVER(fixq_head_dropped, (count_q != '0) && (kept_parts[0] == '0))

endmodule
