// =============================================================================
// ctm_qm_deq_load.sv : executor state of an op as it is taken
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_deq_load
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_deq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                       take_i,
  input deq_xop_t                   op_i,
  input head_entry_t                entry_i,
  input logic                       ctx_ok_i,
  input pkt_count_t  [NumPipes-1:0] linked_i,
  input pkt_count_t                 linked_inc_i,

  input logic        [NumPipes-1:0] lnk_cnt_valid_i,
  input qm_lnk_cnt_t [NumPipes-1:0] lnk_cnt_i,

  output exec_state_t state_o,
  output head_state_t walk_head_o
);

  lane_events_t                lc_now;
  pkt_count_t   [NumPipes-1:0] lc_seq;

  always_comb begin
    lc_now.valid = lnk_cnt_valid_i;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      lc_now.queue[lane] = lnk_cnt_i[lane].queue;
      lc_seq[lane]       = lnk_cnt_i[lane].seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Op load
  // ---------------------------------------------------------------------------
  exec_state_t load_state;
  head_state_t load_head;
  head_state_t walk_head_q;

  always_comb begin
    load_state = '0;
    load_state.valid = 1'b1;
    load_state.ctl = op_i.ctl;
    load_state.quar = op_i.head.quar;
    load_state.queue = op_i.queue;
    load_state.tag = op_i.tag;
    load_state.deficit = op_i.deficit;
    load_state.rem = op_i.deficit;
    load_state.committed = op_i.committed;
    load_state.consumed = op_i.head.consumed;
    load_state.linked = linked_i[0] + linked_i[1] + linked_inc_i +
        pkt_count_t'(event_hits(lc_now, op_i.queue));
    load_state.epoch = op_i.head.epoch;
    load_state.drained = op_i.head.drained;
    load_state.broken = op_i.head.broken || op_i.fault;
    load_state.fresh_seen = op_i.head.fresh_seen;
    load_state.node = op_i.head.node;
    load_state.slot = op_i.head.slot;
    load_state.base = op_i.head.base;
    load_state.ctx_ok = ctx_ok_i;
    load_state.cov = op_i.need_read ? op_i.committed : op_i.head.cov;

    // Head state as an op that takes nothing leaves it, restored after a walk
    load_head        = op_i.head;
    load_head.broken = load_state.broken;
    load_head.cached = ctx_ok_i && !op_i.head.drained;
    load_head.cov    = load_state.cov;
    load_head.entry  = entry_i;
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      walk_head_q <= load_head;
    end
  end

  assign state_o     = load_state;
  assign walk_head_o = walk_head_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic       load_link_hit;
  pkt_count_t load_link_seq;

  assign load_link_hit = event_hits(lc_now, op_i.queue) != '0;
  assign load_link_seq = event_seq(lnk_cnt_valid_i, lc_now.queue, lc_seq, op_i.queue);

  `CTM_ASSERT(exec_load_linked_is_seq,
              (take_i && load_link_hit) |-> (load_state.linked == load_link_seq))

endmodule
