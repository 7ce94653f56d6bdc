// =============================================================================
// ctm_qm_deq_lookup.sv : dequeue op lookup of head state and counts
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_deq_lookup
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_deq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Count writes of this pipe
  input logic        [NumPipes-1:0] cm_valid_i,
  input commit_t     [NumPipes-1:0] commit_i,
  input logic        [NumPipes-1:0] lc_valid_i,
  input logic        [NumPipes-1:0] fr_valid_i,
  input qm_lnk_cnt_t [NumPipes-1:0] lnk_cnt_i,

  // Ops from the scheduler
  input  logic                               op_valid_i,
  input  deq_in_op_t                         op_i,
  output logic                               op_ready_o,
  input  logic       [$clog2(XqDepth+1)-1:0] xq_count_i,

  // Head state write-back
  input logic        wb_valid_i,
  input queue_t      wb_queue_i,
  input head_state_t wb_head_i,

  // Scrub of the head state
  input  logic        scrub_valid_i,
  input  pipe_queue_t scrub_index_i,
  output logic        scrub_ready_o,
  output logic        scrub_single_o,
  output logic        scrub_double_o,
  output pipe_queue_t scrub_err_index_o,

  // Linked count copies for the prepare stage
  input  logic                       linked_rd_en_i,
  input  pipe_queue_t                linked_rd_index_i,
  output pkt_count_t  [NumPipes-1:0] linked_rd_o,

  // Looked-up op, its tag and its error event
  output logic     out_valid_o,
  output deq_xop_t out_xop_o,
  output logic     track_valid_o,
  output deq_tag_t track_tag_o,
  output queue_t   track_queue_o,
  output logic     early_busy_o,
  output logic     err_valid_o,
  output err_evt_t err_o,
  output logic     init_done_o
);

  localparam int unsigned HeadParityWidth = ctm_secded_pkg::parity_width(HeadStateWidth);
  localparam int unsigned HeadCodeWidth = HeadStateWidth + 1 + HeadParityWidth;
  localparam int unsigned FreshWidth = 1 + NodeWidth;
  localparam int unsigned XqCountWidth = $clog2(XqDepth + 1);

  typedef logic [HeadCodeWidth-1:0] head_code_t;

  typedef struct packed {
    logic  toggle;
    node_t node;
  } fresh_copy_t;

  // ---------------------------------------------------------------------------
  // Per-queue RAMs
  // ---------------------------------------------------------------------------
  logic        [6:0] ram_init_done;
  head_state_t       head_init;
  head_code_t        head_init_code;

  logic        f0_fire;
  pipe_queue_t f0_index;
  head_code_t  w_code;
  head_code_t  head_rd_code;
  logic        sc_fire;
  logic        sc_wr;
  pipe_queue_t sc_wr_index;
  head_code_t  sc_wr_code;
  pipe_queue_t wb_index;
  logic        ram_wr_en;
  pipe_queue_t ram_wr_index;
  head_code_t  ram_wr_code;

  pkt_count_t  [NumPipes-1:0] commit_rd;
  fresh_copy_t [NumPipes-1:0] fresh_rd;
  logic        [NumPipes-1:0] fw_valid;
  pipe_queue_t [NumPipes-1:0] fw_index;
  fresh_copy_t [NumPipes-1:0] fw_data;

  always_comb begin
    head_init         = '0;
    head_init.drained = 1'b1;
  end

  ctm_secded_enc #(
    .DataWidth(HeadStateWidth)
  ) u_head_init_enc (
    .data_i(head_init),
    .code_o(head_init_code)
  );

  ctm_secded_enc #(
    .DataWidth(HeadStateWidth)
  ) u_head_enc (
    .data_i(wb_head_i),
    .code_o(w_code)
  );

  ctm_qm_deq_ram #(
    .Depth(PipeQueues),
    .Width(HeadCodeWidth)
  ) u_head_ram (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_data_i(head_init_code),
    .init_done_o(ram_init_done[0]),
    .wr_en_i    (ram_wr_en),
    .wr_addr_i  (ram_wr_index),
    .wr_data_i  (ram_wr_code),
    .rd_en_i    (f0_fire || sc_fire),
    .rd_addr_i  (sc_fire ? scrub_index_i : f0_index),
    .rd_data_o  (head_rd_code)
  );

  // The scrub write-back takes the port only when the executor does not
  assign wb_index     = pipe_queue(wb_queue_i);
  assign ram_wr_en    = wb_valid_i || sc_wr;
  assign ram_wr_index = wb_valid_i ? wb_index : sc_wr_index;
  assign ram_wr_code  = wb_valid_i ? w_code : sc_wr_code;

  for (genvar lane = 0; lane < NumPipes; lane++) begin : g_lane

    // verilator lint_off UNUSEDSIGNAL
    logic        cm_wr_valid;
    pipe_queue_t cm_wr_index;
    pkt_count_t  cm_wr_count;
    logic        cm_wr_toggle;
    logic        cm_wr_flip;
    // verilator lint_on UNUSEDSIGNAL

    ctm_qm_deq_count #(
      .Toggle(1'b0)
    ) u_commit_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ev_valid_i (cm_valid_i[lane]),
      .ev_index_i (pipe_queue(commit_i[lane].queue)),
      .ev_flip_i  (1'b0),
      .wr_valid_o (cm_wr_valid),
      .wr_index_o (cm_wr_index),
      .wr_count_o (cm_wr_count),
      .wr_toggle_o(cm_wr_toggle),
      .wr_flip_o  (cm_wr_flip),
      .rd_en_i    (f0_fire),
      .rd_index_i (f0_index),
      .rd_count_o (commit_rd[lane]),
      .init_done_o(ram_init_done[1+lane])
    );

    ctm_qm_deq_ram #(
      .Depth(PipeQueues),
      .Width(FreshWidth)
    ) u_fresh_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_data_i('0),
      .init_done_o(ram_init_done[3+lane]),
      .wr_en_i    (fw_valid[lane]),
      .wr_addr_i  (fw_index[lane]),
      .wr_data_i  (fw_data[lane]),
      .rd_en_i    (f0_fire),
      .rd_addr_i  (f0_index),
      .rd_data_o  (fresh_rd[lane])
    );

    // verilator lint_off UNUSEDSIGNAL
    pkt_count_t lc_wr_count;
    // verilator lint_on UNUSEDSIGNAL
    logic       lc_wr_valid;
    logic       lc_wr_flip;
    logic       lc_wr_toggle;
    node_t fr_node1_q, fr_node2_q;

    // A fresh broadcast flips its lane's toggle; the fresh table takes the
    // node with the new toggle when the count is written
    ctm_qm_deq_count #(
      .Toggle(1'b1)
    ) u_linked_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ev_valid_i (lc_valid_i[lane]),
      .ev_index_i (pipe_queue(lnk_cnt_i[lane].queue)),
      .ev_flip_i  (fr_valid_i[lane]),
      .wr_valid_o (lc_wr_valid),
      .wr_index_o (fw_index[lane]),
      .wr_count_o (lc_wr_count),
      .wr_toggle_o(lc_wr_toggle),
      .wr_flip_o  (lc_wr_flip),
      .rd_en_i    (linked_rd_en_i),
      .rd_index_i (linked_rd_index_i),
      .rd_count_o (linked_rd_o[lane]),
      .init_done_o(ram_init_done[5+lane])
    );

    always_ff @(posedge clk_i) begin
      fr_node1_q <= lnk_cnt_i[lane].first_node;
      fr_node2_q <= fr_node1_q;
    end

    assign fw_valid[lane]       = lc_wr_valid && lc_wr_flip;
    assign fw_data[lane].toggle = lc_wr_toggle;
    assign fw_data[lane].node   = fr_node2_q;
  end

  assign init_done_o = &ram_init_done;

  // ---------------------------------------------------------------------------
  // Lookup stage 0: accept, read head state and counts
  // ---------------------------------------------------------------------------
  logic f1_valid_q, f2_valid_q, f3_valid_q;
  deq_in_op_t f1_op_q, f2_op_q, f3_op_q;
  logic f1_bypass_q, f2_bypass_q;
  head_state_t f1_bypass_head_q, f2_bypass_head_q;
  lane_events_t cm_now;
  lane_events_t cm_prev1_q, cm_prev2_q;
  event_hits_t f1_commit_inc_q, f2_commit_inc_q;
  event_hits_t                    f0_hits_now;
  event_hits_t                    f0_hits_prev1;
  event_hits_t                    f0_hits_prev2;
  logic        [    NumPipes-1:0] f1_fresh_ov_q;
  fresh_copy_t [    NumPipes-1:0] f1_fresh_val_q;
  head_code_t                     f2_code_q;
  pkt_count_t  [    NumPipes-1:0] f2_commit_q;
  fresh_copy_t [    NumPipes-1:0] f2_fresh_q;
  logic        [XqCountWidth+1:0] xq_claim;

  assign xq_claim   = (XqCountWidth + 2)'(xq_count_i) + (XqCountWidth + 2)'(f1_valid_q) +
                      (XqCountWidth + 2)'(f2_valid_q) + (XqCountWidth + 2)'(f3_valid_q);
  assign op_ready_o = init_done_o && (xq_claim < (XqCountWidth + 2)'(XqDepth));
  assign f0_fire = op_valid_i && op_ready_o;
  assign f0_index = pipe_queue(op_i.queue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= f0_fire;
      f2_valid_q <= f1_valid_q;
      f3_valid_q <= f2_valid_q;
    end
  end

  // Commits of the last two clocks are not yet in the count copies
  always_comb begin
    cm_now.valid = cm_valid_i;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      cm_now.queue[lane] = commit_i[lane].queue;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cm_prev1_q <= '0;
      cm_prev2_q <= '0;
    end else begin
      cm_prev1_q <= cm_now;
      cm_prev2_q <= cm_prev1_q;
    end
  end

  // Writes in the read clock miss the RAM data, so they are caught here.
  // Commits from two clocks before the read on are added to the copies.
  assign f0_hits_now   = event_hits(cm_now, op_i.queue);
  assign f0_hits_prev1 = event_hits(cm_prev1_q, op_i.queue);
  assign f0_hits_prev2 = event_hits(cm_prev2_q, op_i.queue);

  always_ff @(posedge clk_i) begin
    f1_op_q          <= op_i;
    f1_bypass_q      <= wb_valid_i && (wb_queue_i == op_i.queue);
    f1_bypass_head_q <= wb_head_i;
    f1_commit_inc_q  <= f0_hits_prev2 + f0_hits_prev1 + f0_hits_now;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      f1_fresh_ov_q[lane]  <= fw_valid[lane] && (fw_index[lane] == f0_index);
      f1_fresh_val_q[lane] <= fw_data[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup stage 1: register RAM data
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    f2_op_q          <= f1_op_q;
    f2_code_q        <= head_rd_code;
    f2_bypass_q      <= f1_bypass_q;
    f2_bypass_head_q <= f1_bypass_head_q;
    f2_commit_inc_q  <= f1_commit_inc_q + event_hits(cm_now, f1_op_q.queue);
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      f2_commit_q[lane] <= commit_rd[lane];
      if (fw_valid[lane] && (fw_index[lane] == pipe_queue(f1_op_q.queue))) begin
        f2_fresh_q[lane] <= fw_data[lane];
      end else if (f1_fresh_ov_q[lane]) begin
        f2_fresh_q[lane] <= f1_fresh_val_q[lane];
      end else begin
        f2_fresh_q[lane] <= fresh_rd[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup stage 2: decode head state, committed count as the sum of copies
  // ---------------------------------------------------------------------------
  head_state_t                f2_head_raw;
  logic                       f2_single;
  logic                       f2_double;
  event_hits_t                f2_commit_inc;
  pkt_count_t                 f2_committed;
  logic                       f2_now_hit;
  pkt_count_t                 f2_expected_seq;
  pkt_count_t  [NumPipes-1:0] cm_seq;
  fresh_copy_t [NumPipes-1:0] f2_fresh;
  deq_tag_t                   tag_q;
  head_state_t                f3_head_q;
  logic                       f3_single_q;
  logic                       f3_double_q;
  pkt_count_t                 f3_committed_q;
  fresh_copy_t [NumPipes-1:0] f3_fresh_q;
  deq_tag_t                   f3_tag_q;

  ctm_secded_dec #(
    .DataWidth(HeadStateWidth)
  ) u_head_dec (
    .code_i      (f2_code_q),
    .data_o      (f2_head_raw),
    .err_single_o(f2_single),
    .err_double_o(f2_double)
  );

  always_comb begin
    f2_commit_inc = f2_commit_inc_q + event_hits(cm_now, f2_op_q.queue);
    f2_committed  = f2_commit_q[0] + f2_commit_q[1] + pkt_count_t'(f2_commit_inc);
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      cm_seq[lane]   = commit_i[lane].seq;
      f2_fresh[lane] = f2_fresh_q[lane];
      if (fw_valid[lane] && (fw_index[lane] == pipe_queue(f2_op_q.queue))) begin
        f2_fresh[lane] = fw_data[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (f2_valid_q) begin
      tag_q <= tag_q + deq_tag_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Scrub
  // ---------------------------------------------------------------------------
  // A scrub read takes a clock without an op and is decoded in the op's stage.
  // The corrected word is written back unless the executor wrote that queue
  // in or after the clock of the read.
  head_code_t  sc_fixed_code;
  logic        sc_room;
  logic        sc_ret;
  pipe_queue_t sc_ret_index;
  logic        sc_fix_valid;

  // verilator lint_off UNUSEDSIGNAL
  logic sc_kept;
  logic sc_fix_parts;
  // verilator lint_on UNUSEDSIGNAL

  assign scrub_ready_o = init_done_o && !op_valid_i && sc_room;
  assign sc_fire       = scrub_valid_i && scrub_ready_o;

  ctm_secded_enc #(
    .DataWidth(HeadStateWidth)
  ) u_scrub_enc (
    .data_i(f2_head_raw),
    .code_o(sc_fixed_code)
  );

  ctm_qm_fix_queue #(
    .key_t  (pipe_queue_t),
    .data_t (head_code_t),
    .Parts  (1),
    .Writers(1),
    .Latency(2),
    .Depth  (4)
  ) u_fix_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_valid_i  (wb_valid_i),
    .wr_key_i    (wb_index),
    .wr_parts_i  (1'b1),
    .rd_room_o   (sc_room),
    .rd_fire_i   (sc_fire),
    .rd_key_i    (scrub_index_i),
    .ret_valid_o (sc_ret),
    .ret_key_o   (sc_ret_index),
    .ret_parts_i (f2_single),
    .ret_data_i  (sc_fixed_code),
    .ret_kept_o  (sc_kept),
    .head_valid_o(sc_fix_valid),
    .head_key_o  (sc_wr_index),
    .head_data_o (sc_wr_code),
    .head_parts_o(sc_fix_parts),
    .head_done_i (sc_wr)
  );

  assign sc_wr             = sc_fix_valid && !wb_valid_i;
  assign scrub_single_o    = sc_ret && f2_single;
  assign scrub_double_o    = sc_ret && f2_double;
  assign scrub_err_index_o = sc_ret_index;

  always_ff @(posedge clk_i) begin
    f3_op_q        <= f2_op_q;
    f3_tag_q       <= tag_q;
    f3_head_q      <= f2_bypass_q ? f2_bypass_head_q : f2_head_raw;
    f3_single_q    <= !f2_bypass_q && f2_single;
    f3_double_q    <= !f2_bypass_q && f2_double;
    f3_committed_q <= f2_committed;
    f3_fresh_q     <= f2_fresh;
  end

  // ---------------------------------------------------------------------------
  // Lookup stage 3: head decision and read of the head entry
  // ---------------------------------------------------------------------------
  deq_xop_t                f3_xop;
  logic                    f3_fresh_found;
  node_t                   f3_fresh_node;
  logic     [NumPipes-1:0] f3_toggles;
  logic     [NumPipes-1:0] f3_pending;
  logic                    f3_avail;
  logic                    f3_err_valid;
  err_evt_t                f3_err;

  always_comb begin
    // At most one fresh chain is pending, on the lane whose toggle moved
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      f3_toggles[lane] = f3_fresh_q[lane].toggle;
    end
    f3_pending     = f3_toggles ^ f3_head_q.fresh_seen;
    f3_fresh_found = (f3_pending != '0);
    f3_fresh_node  = f3_fresh_q[0].node;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      if (f3_pending[lane]) begin
        f3_fresh_node = f3_fresh_q[lane].node;
      end
    end
    f3_avail = (f3_committed_q != f3_head_q.consumed);

    f3_xop           = '0;
    f3_xop.ctl       = f3_op_q.ctl;
    f3_xop.queue     = f3_op_q.queue;
    f3_xop.tag       = f3_tag_q;
    f3_xop.deficit   = f3_op_q.deficit;
    f3_xop.committed = f3_committed_q;
    f3_xop.head      = f3_head_q;
    f3_xop.fault     = f3_double_q;

    f3_err_valid = 1'b0;
    f3_err       = '0;
    f3_err.unit  = UnitQm;
    f3_err.queue = f3_op_q.queue;
    f3_err.node  = f3_head_q.node;

    if (f3_double_q) begin
      f3_err_valid = 1'b1;
      f3_err.code  = ErrEccDouble;
    end else if (!f3_head_q.broken && f3_avail) begin
      if (f3_head_q.drained) begin
        // First packet after a drain starts a fresh chain at slot 0
        f3_xop.head.drained    = 1'b0;
        f3_xop.head.fresh_seen = f3_toggles;
        f3_xop.head.node       = f3_fresh_node;
        f3_xop.head.slot       = '0;
        f3_xop.head.base       = '0;
        f3_xop.head.cached     = 1'b0;
        f3_xop.need_read       = f3_fresh_found;
        f3_xop.fault           = !f3_fresh_found;
        if (!f3_fresh_found) begin
          f3_err_valid = 1'b1;
          f3_err.code  = ErrCountRange;
        end
      end else begin
        f3_xop.need_read = !f3_head_q.cached || (f3_head_q.cov != f3_committed_q);
      end
      if (f3_single_q && !f3_err_valid) begin
        f3_err_valid = 1'b1;
        f3_err.code  = ErrEccSingle;
      end
    end else if (f3_single_q) begin
      f3_err_valid = 1'b1;
      f3_err.code  = ErrEccSingle;
    end
  end

  assign out_valid_o = f3_valid_q;
  assign out_xop_o = f3_xop;
  assign track_valid_o = f2_valid_q;
  assign track_tag_o = tag_q;
  assign track_queue_o = f2_op_q.queue;
  assign early_busy_o  = (f1_valid_q && (f1_op_q.queue == op_i.queue)) ||
                         (f2_valid_q && (f2_op_q.queue == op_i.queue));
  assign err_valid_o = f3_valid_q && f3_err_valid;
  assign err_o = f3_err;

  `CTM_ASSERT_KNOWN(lookup_out_valid_known, out_valid_o)
  `CTM_ASSERT(lookup_scrub_apart, !(sc_fire && f0_fire))
  `CTM_ASSERT(lookup_scrub_slot, sc_ret |-> !f2_valid_q)
  `CTM_COVER(lookup_scrub_fix, sc_wr)
  assign f2_now_hit      = event_hits(cm_now, f2_op_q.queue) != '0;
  assign f2_expected_seq = event_seq(cm_valid_i, cm_now.queue, cm_seq, f2_op_q.queue);
  `CTM_ASSERT(lookup_commit_sum_is_seq,
              (f2_valid_q && f2_now_hit) |-> (f2_committed == f2_expected_seq))
  `CTM_COVER(lookup_head_bypass, f1_valid_q && f1_bypass_q)
  `CTM_COVER(lookup_head_reread, f3_valid_q && f3_xop.need_read && !f3_head_q.drained)
  `CTM_ASSERT(lookup_one_fresh_chain, f3_valid_q |-> $onehot0(f3_pending))
  `CTM_ASSERT(lookup_fresh_after_drain,
              (f3_valid_q && !f3_double_q && !f3_head_q.drained) |-> (f3_pending == '0))
  `CTM_COVER(lookup_fresh_lane1, f3_valid_q && f3_head_q.drained && f3_pending[1])
  `CTM_COVER(lookup_fresh_head, f3_valid_q && f3_head_q.drained && f3_xop.need_read)

endmodule
