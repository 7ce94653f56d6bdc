// =============================================================================
// ctm_qm_enq_step.sv : node stage of one enqueue lane
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_enq_step
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Context load from the slot stage
  input logic    load_i,
  input qm_ctx_t ctx_i,

  // Needs of the current step
  output logic         valid_o,
  output logic         active_o,
  output logic         last_o,
  output logic   [1:0] alloc_need_o,
  output logic   [1:0] write_need_o,
  output pipe_t        pipe_o,
  output queue_t       queue_o,
  output logic         chained_o,

  // Step grant with the nodes taken for it, first then second
  input logic        go_i,
  input node_t [1:0] alloc_node_i,
  input node_t       chain_node_i,

  // Results of the step
  output wr_plan_t          record_o,
  output qm_link_wr_t [1:0] link_wr_o,
  output qm_tail_t          tail_o,
  output qm_lnk_cnt_t       lnk_cnt_o,
  output node_res_t         nodes_o,
  output qm_fwd_t           final_o,

  // Successor taken by the last step and not yet written
  output logic  unwritten_valid_o,
  output node_t unwritten_node_o
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  qm_ctx_t       ctx_q;
  logic          valid_q;
  logic          done_q;
  record_count_t step_q;
  node_t         cur_node_q;
  node_t         first_node_q;
  node_t         final_node_q;
  stg_line_t     stg_q;

  logic        is_first;
  logic        is_last;
  logic        need_cur;
  logic        need_next;
  node_t       tail_node;
  node_t       cur_node;
  node_t       next_node;
  slot_t       first_slot;
  slot_count_t slots;
  qm_body_t    body;
  qm_body_t    body_mid;
  qm_body_t    body_final;

  assign is_first  = (step_q == '0);
  assign is_last   = (step_q == ctx_q.records - record_count_t'(1));
  assign need_cur  = is_first && (ctx_q.mode != StartContinue);
  assign need_next = !is_last;
  assign tail_node = ctx_q.chained ? chain_node_i : ctx_q.tail_node;

  // ---------------------------------------------------------------------------
  // Nodes of this step
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!is_first) begin
      cur_node = cur_node_q;
    end else if (ctx_q.mode == StartContinue) begin
      cur_node = tail_node;
    end else begin
      cur_node = alloc_node_i[0];
    end
    next_node = need_cur ? alloc_node_i[1] : alloc_node_i[0];
  end

  assign valid_o      = valid_q;
  assign active_o     = valid_q && !done_q;
  assign last_o       = is_last;
  assign alloc_need_o = 2'(need_cur) + 2'(need_next);
  assign write_need_o = (is_first && (ctx_q.mode == StartAppend)) ? 2'd2 : 2'd1;
  assign pipe_o       = ctx_q.pipe;
  assign queue_o      = ctx_q.queue;
  assign chained_o    = ctx_q.chained;
  assign nodes_o      = ctx_q.nodes;

  assign unwritten_valid_o = valid_q && !done_q && !is_first;
  assign unwritten_node_o  = cur_node_q;

  // ---------------------------------------------------------------------------
  // Write plan record
  // ---------------------------------------------------------------------------
  assign first_slot = is_first ? ctx_q.first_slot : '0;
  assign slots      = is_last ? (ctx_q.last_fill - slot_count_t'(first_slot)) :
                                (slot_count_t'(SlotsPerNode) - slot_count_t'(first_slot));

  always_comb begin
    record_o            = '0;
    record_o.node       = cur_node;
    record_o.first_slot = first_slot;
    record_o.slots      = slots;
    record_o.last_beats = is_last ? pkt_last_beats(ctx_q.length) : beats_t'(BeatsPerBuffer);
    record_o.stg_line   = stg_q;
    record_o.pkt_first  = is_first;
    record_o.pkt_last   = is_last;
    record_o.tag        = ctx_q.tag;
    record_o.queue      = ctx_q.queue;
    record_o.in_port    = ctx_q.in_port;
    record_o.length     = ctx_q.length;
    record_o.ecn        = ctx_q.ecn;
    record_o.seq        = ctx_q.seq;
  end

  // ---------------------------------------------------------------------------
  // Link entries: old tail first when a full tail gets a successor
  // ---------------------------------------------------------------------------
  always_comb begin
    body_mid      = '0;
    body_mid.ami  = {SlotsPerNode{ctx_q.pol}};
    body_mid.fill = slot_count_t'(SlotsPerNode);
  end

  always_comb begin
    if (is_first) begin
      body = ctx_q.body_first;
    end else if (is_last) begin
      body = ctx_q.body_last;
    end else begin
      body = body_mid;
    end
  end

  always_comb begin
    link_wr_o[0].node  = cur_node;
    link_wr_o[0].entry = make_entry(need_next ? next_node : '0, ctx_q.queue, body);
    link_wr_o[1]       = link_wr_o[0];
    if (is_first && (ctx_q.mode == StartAppend)) begin
      link_wr_o[0].node  = tail_node;
      link_wr_o[0].entry = make_entry(cur_node, ctx_q.queue, ctx_q.old_body);
    end
  end

  // ---------------------------------------------------------------------------
  // New tail, linked count and forwarding record
  // ---------------------------------------------------------------------------
  assign body_final = (ctx_q.records == record_count_t'(1)) ? ctx_q.body_first : ctx_q.body_last;

  always_comb begin
    tail_o       = '0;
    tail_o.valid = 1'b1;
    tail_o.epoch = ctx_q.epoch;
    tail_o.node  = done_q ? final_node_q : cur_node;
    tail_o.pol   = ctx_q.pol;
    tail_o.count = ctx_q.seq;
    tail_o.body  = body_final;
  end

  assign lnk_cnt_o.queue      = ctx_q.queue;
  assign lnk_cnt_o.seq        = ctx_q.seq;
  assign lnk_cnt_o.fresh      = (ctx_q.mode == StartFresh);
  assign lnk_cnt_o.first_node = is_first ? cur_node : first_node_q;

  assign final_o.valid = valid_q;
  assign final_o.queue = ctx_q.queue;
  assign final_o.tail  = tail_o;

  // ---------------------------------------------------------------------------
  // Step registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      done_q  <= 1'b1;
      step_q  <= '0;
    end else if (load_i) begin
      valid_q <= ctx_i.valid;
      done_q  <= !ctx_i.valid;
      step_q  <= '0;
    end else if (go_i) begin
      step_q <= step_q + record_count_t'(1);
      if (is_last) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      ctx_q <= ctx_i;
      stg_q <= ctx_i.stg_line;
    end else if (go_i) begin
      cur_node_q <= next_node;
      stg_q      <= stg_q + stg_line_t'({slots, 1'b0});
      if (is_first) begin
        first_node_q <= cur_node;
      end
      if (is_last) begin
        final_node_q <= cur_node;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(step_go_active, go_i |-> (valid_q && !done_q))
  `CTM_ASSERT(step_no_load_busy, load_i |-> !(valid_q && !done_q && !(go_i && is_last)))
  `CTM_ASSERT(
      step_records_range,
      valid_q |-> ((ctx_q.records != '0) && (ctx_q.records <= record_count_t'(MaxNodesPerPkt))))
  `CTM_ASSERT(step_slots_range,
              (valid_q && !done_q) |-> ((slots != '0) && (slots <= slot_count_t'(SlotsPerNode))))
  `CTM_ASSERT(step_valid_copy, valid_q |-> ctx_q.valid)
  `CTM_ASSERT(step_first_line, (valid_q && !done_q && is_first) |-> (stg_q == ctx_q.stg_line))
  `CTM_ASSERT(step_cells_fit,
              valid_q |-> ((ctx_q.cells != '0) && (ctx_q.cells <= cells_t'(MaxCells))))
  `CTM_ASSERT(step_alloc_reserved, valid_q |-> (record_count_t'(ctx_q.nodes) >= ctx_q.records))

  logic unwritten_hold;

  assign unwritten_hold = unwritten_valid_o && !go_i;

  `CTM_ASSERT(step_unwritten_taken,
              (go_i && !is_last) |=> (unwritten_valid_o && (unwritten_node_o == $past(next_node))))
  `CTM_ASSERT(step_unwritten_kept, unwritten_hold |=> unwritten_valid_o)
  `CTM_ASSERT(step_unwritten_write,
              (unwritten_valid_o && go_i) |-> (link_wr_o[0].node == unwritten_node_o))

endmodule
