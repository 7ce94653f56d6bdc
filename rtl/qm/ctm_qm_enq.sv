// =============================================================================
// ctm_qm_enq.sv : enqueue pipeline, two packets per clock
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_enq
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
  import ctm_adm_pkg::AdmLatency;
(
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i,

  // Admission results
  input  logic      [NumPipes-1:0] enq_valid_i,
  input  adm_res_t  [NumPipes-1:0] enq_i,
  output logic                     enq_ready_o,
  output logic      [EnqLanes-1:0] node_ret_valid_o,
  output node_res_t [EnqLanes-1:0] node_ret_o,

  // Node allocation
  input  logic  [NumPipes-1:0] alloc_valid_i,
  input  node_t [NumPipes-1:0] alloc_node_i,
  output logic  [NumPipes-1:0] alloc_take_o,

  // Write plans and commits
  output logic     [NumPipes-1:0] plan_valid_o,
  output wr_plan_t [NumPipes-1:0] plan_o,
  input  logic     [NumPipes-1:0] plan_ready_i,
  input  logic     [NumPipes-1:0] commit_valid_i,

  // Tail state
  output logic     [EnqLanes-1:0] tail_rd_en_o,
  output queue_t   [EnqLanes-1:0] tail_rd_queue_o,
  input  logic     [EnqLanes-1:0] tail_rd_valid_i,
  input  qm_tail_t [EnqLanes-1:0] tail_rd_tail_i,
  input  epoch_t   [EnqLanes-1:0] tail_rd_epoch_i,
  input  logic     [EnqLanes-1:0] tail_rd_bad_i,
  output logic     [EnqLanes-1:0] tail_wr_en_o,
  output queue_t   [EnqLanes-1:0] tail_wr_queue_o,
  output qm_tail_t [EnqLanes-1:0] tail_wr_tail_o,

  // Link memory writes
  output logic        [EnqLanes-1:0] link_wr_valid_o,
  output qm_link_wr_t [EnqLanes-1:0] link_wr_o,
  input  logic                       link_wr_ready_i,

  // To the dequeue pipes
  output logic         [  EnqLanes-1:0] lnk_cnt_valid_o,
  output qm_lnk_cnt_t  [  EnqLanes-1:0] lnk_cnt_o,
  output qm_inflight_t [QmInflight-1:0] inflight_o,

  // Admitted packets waiting for their tail read, and those leaving the wait
  output logic [EnqFifoCountWidth-1:0] waiting_o,
  output logic [                  1:0] issued_o,

  // Nodes taken and not yet written, for the link scrub
  output logic  [EnqLanes-1:0] unwritten_o,
  output node_t [EnqLanes-1:0] unwritten_node_o
);

  localparam int unsigned EnqCountWidth = $clog2(EnqFifoDepth + 1);
  localparam int unsigned PlanCountWidth = $clog2(PlanFifoDepth + 1);
  localparam int unsigned SlotCountWidth = $clog2(ReadSlots + 1);
  localparam int unsigned FwdSources = (HistoryGroups + 1) * EnqLanes;

  // Ready follows the registered count, which misses the results of the
  // requests of this clock and of the AdmLatency clocks before it, two per
  // clock, so that many entries must be free while ready is high.
  localparam int unsigned EnqReadyRoom = NumPipes * (AdmLatency + 1);

  if (EnqReadyRoom > EnqFifoDepth) begin : g_room_check
    $error("ctm_qm_enq: the enqueue FIFO cannot hold the admission results in flight");
  end

  typedef qm_fwd_t [EnqLanes-1:0] fwd_group_t;

  // ---------------------------------------------------------------------------
  // Enqueue FIFO of accepted results, pipe 0 first
  // ---------------------------------------------------------------------------
  logic     [     NumPipes-1:0] fifo_push;
  logic     [              1:0] fifo_pop_count;
  logic     [     EnqLanes-1:0] head_valid;
  adm_res_t [     EnqLanes-1:0] head_pkt;
  logic     [EnqCountWidth-1:0] fifo_count;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_accept
    assign fifo_push[pipe] = enq_valid_i[pipe] && enq_i[pipe].accept;
  end

  ctm_qm_enq_fifo #(
    .Depth  (EnqFifoDepth),
    .Width  ($bits(adm_res_t)),
    .NumPush(NumPipes),
    .NumPop (EnqLanes)
  ) u_enq_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (fifo_push),
    .push_data_i (enq_i),
    .pop_count_i (fifo_pop_count),
    .head_valid_o(head_valid),
    .head_data_o (head_pkt),
    .count_o     (fifo_count)
  );

  assign enq_ready_o = init_done_i &&
                       ((EnqCountWidth'(EnqFifoDepth) - fifo_count) >=
                        EnqCountWidth'(EnqReadyRoom));

  // ---------------------------------------------------------------------------
  // Tail read issue into read slots
  // ---------------------------------------------------------------------------
  logic                                           issue;
  logic                                           s3_take;
  logic       [ SlotCountWidth-1:0]               slot_count_q;
  read_slot_t                                     slot_wr_q;
  read_slot_t                                     slot_rd_q;
  logic       [      ReadSlots-1:0]               slot_used_q;
  logic       [      ReadSlots-1:0]               slot_ready_q;
  logic       [      ReadSlots-1:0][EnqLanes-1:0] slot_lane_q;
  adm_res_t   [      ReadSlots-1:0][EnqLanes-1:0] slot_pkt_q;
  qm_tail_t   [      ReadSlots-1:0][EnqLanes-1:0] slot_tail_q;
  epoch_t     [      ReadSlots-1:0][EnqLanes-1:0] slot_epoch_q;
  logic       [      ReadSlots-1:0][EnqLanes-1:0] slot_bad_q;
  logic       [TailReadLatency-1:0]               ret_valid_q;
  read_slot_t [TailReadLatency-1:0]               ret_slot_q;

  assign issue          = init_done_i && head_valid[0] &&
                          ((slot_count_q < SlotCountWidth'(ReadSlots)) || s3_take);
  assign fifo_pop_count = issue ? (head_valid[1] ? 2'd2 : 2'd1) : 2'd0;
  assign waiting_o = fifo_count;
  assign issued_o = fifo_pop_count;

  for (genvar lane = 0; lane < EnqLanes; lane++) begin : g_rd
    assign tail_rd_en_o[lane]    = issue && head_valid[lane];
    assign tail_rd_queue_o[lane] = head_pkt[lane].queue;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
      slot_wr_q    <= '0;
      slot_rd_q    <= '0;
      slot_used_q  <= '0;
      slot_ready_q <= '0;
      slot_lane_q  <= '0;
      ret_valid_q  <= '0;
      ret_slot_q   <= '0;
    end else begin
      slot_count_q <= slot_count_q + SlotCountWidth'(issue) - SlotCountWidth'(s3_take);
      ret_valid_q  <= {ret_valid_q[TailReadLatency-2:0], issue};
      ret_slot_q   <= {ret_slot_q[TailReadLatency-2:0], slot_wr_q};
      if (ret_valid_q[TailReadLatency-1]) begin
        slot_ready_q[ret_slot_q[TailReadLatency-1]] <= 1'b1;
      end
      if (s3_take) begin
        slot_rd_q               <= slot_rd_q + read_slot_t'(1);
        slot_used_q[slot_rd_q]  <= 1'b0;
        slot_ready_q[slot_rd_q] <= 1'b0;
      end
      if (issue) begin
        slot_wr_q               <= slot_wr_q + read_slot_t'(1);
        slot_used_q[slot_wr_q]  <= 1'b1;
        slot_ready_q[slot_wr_q] <= 1'b0;
        slot_lane_q[slot_wr_q]  <= head_valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      slot_pkt_q[slot_wr_q] <= head_pkt;
    end
    if (ret_valid_q[TailReadLatency-1]) begin
      slot_tail_q[ret_slot_q[TailReadLatency-1]]  <= tail_rd_tail_i;
      slot_epoch_q[ret_slot_q[TailReadLatency-1]] <= tail_rd_epoch_i;
      slot_bad_q[ret_slot_q[TailReadLatency-1]]   <= tail_rd_bad_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot stage: head slot, forwarding, start and node count per packet
  // ---------------------------------------------------------------------------
  logic                                          ret_now;
  logic                                          s3_ready;
  logic        [     EnqLanes-1:0]               s3_lane;
  adm_res_t    [     EnqLanes-1:0]               s3_pkt;
  qm_tail_t    [     EnqLanes-1:0]               s3_tail;
  epoch_t      [     EnqLanes-1:0]               s3_epoch;
  logic        [     EnqLanes-1:0]               s3_bad;
  qm_fwd_t     [   FwdSources-1:0]               fwd_source;
  qm_tail_t    [     EnqLanes-1:0]               calc_tail;
  logic        [     EnqLanes-1:0]               calc_bad;
  qm_ctx_t     [     EnqLanes-1:0]               calc_ctx;
  qm_tail_t                                      calc_next;
  // verilator lint_off UNUSEDSIGNAL
  qm_tail_t                                      calc_next_last;
  // verilator lint_on UNUSEDSIGNAL
  qm_ctx_t     [     EnqLanes-1:0]               load_ctx;
  logic                                          chained;
  commit_tag_t                                   tag_q;
  logic        [OutstandWidth-1:0]               outstanding_q;
  logic        [OutstandWidth-1:0]               outstanding_add;
  logic        [OutstandWidth-1:0]               outstanding_release;
  logic                                          tag_room;
  logic                                          s4_free;
  fwd_group_t                                    s4_final;
  fwd_group_t  [HistoryGroups-1:0]               history;
  logic        [HistoryGroups-1:0][EnqLanes-1:0] history_valid_q;
  queue_t      [HistoryGroups-1:0][EnqLanes-1:0] history_queue_q;
  qm_tail_t    [HistoryGroups-1:0][EnqLanes-1:0] history_tail_q;

  assign ret_now  = ret_valid_q[TailReadLatency-1] && (ret_slot_q[TailReadLatency-1] == slot_rd_q);
  assign s3_ready = slot_used_q[slot_rd_q] && (slot_ready_q[slot_rd_q] || ret_now);
  assign s3_lane  = slot_lane_q[slot_rd_q];
  assign s3_pkt   = slot_pkt_q[slot_rd_q];
  assign s3_tail  = ret_now ? tail_rd_tail_i : slot_tail_q[slot_rd_q];
  assign s3_epoch = ret_now ? tail_rd_epoch_i : slot_epoch_q[slot_rd_q];
  assign s3_bad   = ret_now ? tail_rd_bad_i : slot_bad_q[slot_rd_q];

  // Newest first: the node stage, then the groups that left it. A tail read
  // misses the writes of the group leaving the node stage in its clock, of the
  // group entering it, and of the other read slots, so the history keeps one
  // group more than there are slots.
  always_comb begin
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      fwd_source[lane] = s4_final[EnqLanes-1-lane];
      for (int unsigned group = 0; group < HistoryGroups; group++) begin
        fwd_source[(group+1)*EnqLanes+lane] = history[group][EnqLanes-1-lane];
      end
    end
  end

  logic [EnqLanes-1:0] fwd_from_stage;
  logic [EnqLanes-1:0] fwd_from_oldest;

  always_comb begin
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      calc_tail[lane]       = s3_tail[lane];
      calc_bad[lane]        = s3_bad[lane];
      fwd_from_stage[lane]  = 1'b0;
      fwd_from_oldest[lane] = 1'b0;
      for (int source = int'(FwdSources) - 1; source >= 0; source--) begin
        if (fwd_source[source].valid && (fwd_source[source].queue == s3_pkt[lane].queue)) begin
          calc_tail[lane]       = fwd_source[source].tail;
          calc_bad[lane]        = 1'b0;
          fwd_from_stage[lane]  = (source < int'(EnqLanes));
          fwd_from_oldest[lane] = (source >= int'(FwdSources - EnqLanes));
        end
      end
    end
  end

  // Two packets of one queue in a group are chained through lane 0's result
  assign chained = s3_lane[1] && (s3_pkt[1].queue == s3_pkt[0].queue);

  ctm_qm_enq_calc u_calc0 (
    .tail_i (calc_tail[0]),
    .epoch_i(s3_epoch[0]),
    .bad_i  (calc_bad[0]),
    .pkt_i  (s3_pkt[0]),
    .ctx_o  (calc_ctx[0]),
    .next_o (calc_next)
  );

  // A chained lane 1 gets its sums from adders beside lane 0's, so that no
  // adder follows another in this stage. The chained tail carries no sums.
  qm_tail_t                       chain_tail;
  logic                           lane0_single;
  logic       [CumBytesWidth-1:0] chain_base_bytes;
  logic       [CumCellsWidth-1:0] chain_base_cells;
  logic       [CumBytesWidth-1:0] chain_bytes;
  logic       [CumCellsWidth-1:0] chain_cells;
  pkt_count_t                     chain_seq;

  always_comb begin
    chain_tail                = calc_next;
    chain_tail.count          = '0;
    chain_tail.body.cum_bytes = '0;
    chain_tail.body.cum_cells = '0;
  end

  assign lane0_single = (calc_ctx[0].records == record_count_t'(1));
  assign chain_base_bytes = (calc_ctx[0].mode == StartContinue) ? calc_tail[0].body.cum_bytes : '0;
  assign chain_base_cells = (calc_ctx[0].mode == StartContinue) ? calc_tail[0].body.cum_cells : '0;
  assign chain_bytes      = lane0_single ?
                            (chain_base_bytes + CumBytesWidth'(s3_pkt[0].length) +
                             CumBytesWidth'(s3_pkt[1].length)) :
                            CumBytesWidth'(s3_pkt[1].length);
  assign chain_cells      = lane0_single ?
                            (chain_base_cells + CumCellsWidth'(s3_pkt[0].cells) +
                             CumCellsWidth'(s3_pkt[1].cells)) :
                            CumCellsWidth'(s3_pkt[1].cells);
  assign chain_seq = calc_tail[0].count + pkt_count_t'(2);

  ctm_qm_enq_calc u_calc1 (
    .tail_i (chained ? chain_tail : calc_tail[1]),
    .epoch_i(s3_epoch[1]),
    .bad_i  (chained ? 1'b0 : calc_bad[1]),
    .pkt_i  (s3_pkt[1]),
    .ctx_o  (calc_ctx[1]),
    .next_o (calc_next_last)
  );

  always_comb begin
    load_ctx            = calc_ctx;
    load_ctx[0].tag     = tag_q;
    load_ctx[1].tag     = tag_q + commit_tag_t'(1);
    load_ctx[1].chained = chained;
    if (chained) begin
      load_ctx[1].seq                = chain_seq;
      load_ctx[1].old_body.cum_bytes = calc_next.body.cum_bytes;
      load_ctx[1].old_body.cum_cells = calc_next.body.cum_cells;
      if (calc_ctx[1].mode == StartContinue) begin
        load_ctx[1].body_first.cum_bytes = chain_bytes;
        load_ctx[1].body_first.cum_cells = chain_cells;
      end
    end
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      load_ctx[lane].valid = s3_take && s3_lane[lane];
    end
  end

  // At most CommitTags packets between plan and commit
  assign tag_room = (int'(outstanding_q) + $countones(s3_lane)) <= int'(CommitTags);
  assign s3_take  = s3_ready && s4_free && tag_room;

  // ---------------------------------------------------------------------------
  // Node stage
  // ---------------------------------------------------------------------------
  logic        [EnqLanes-1:0]      lane_valid;
  logic        [EnqLanes-1:0]      lane_active;
  logic        [EnqLanes-1:0]      lane_last;
  logic        [EnqLanes-1:0][1:0] lane_alloc_need;
  logic        [EnqLanes-1:0][1:0] lane_write_need;
  pipe_t       [EnqLanes-1:0]      lane_pipe;
  queue_t      [EnqLanes-1:0]      lane_queue;
  logic        [EnqLanes-1:0]      lane_chained;
  logic        [EnqLanes-1:0]      lane_go;
  logic        [EnqLanes-1:0]      lane_finish;
  logic        [EnqLanes-1:0]      lane_clear;
  node_t       [EnqLanes-1:0][1:0] lane_alloc_node;
  logic        [EnqLanes-1:0][1:0] lane_take;
  wr_plan_t    [EnqLanes-1:0]      lane_record;
  qm_link_wr_t [EnqLanes-1:0][1:0] lane_link_wr;
  qm_tail_t    [EnqLanes-1:0]      lane_tail;
  qm_lnk_cnt_t [EnqLanes-1:0]      lane_lnk_cnt;
  node_res_t   [EnqLanes-1:0]      lane_nodes;
  logic        [EnqLanes-1:0]      lane_unwritten;
  node_t       [EnqLanes-1:0]      lane_unwritten_node;
  logic        [NumPipes-1:0]      plan_room;
  logic                            s4_depart;
  logic        [         1:0]      avail_after0;

  for (genvar lane = 0; lane < EnqLanes; lane++) begin : g_lane
    ctm_qm_enq_step u_step (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .load_i           (s3_take || s4_depart),
      .ctx_i            (load_ctx[lane]),
      .valid_o          (lane_valid[lane]),
      .active_o         (lane_active[lane]),
      .last_o           (lane_last[lane]),
      .alloc_need_o     (lane_alloc_need[lane]),
      .write_need_o     (lane_write_need[lane]),
      .pipe_o           (lane_pipe[lane]),
      .queue_o          (lane_queue[lane]),
      .chained_o        (lane_chained[lane]),
      .go_i             (lane_go[lane]),
      .alloc_node_i     (lane_alloc_node[lane]),
      .chain_node_i     ((lane == 0) ? '0 : s4_final[0].tail.node),
      .record_o         (lane_record[lane]),
      .link_wr_o        (lane_link_wr[lane]),
      .tail_o           (lane_tail[lane]),
      .lnk_cnt_o        (lane_lnk_cnt[lane]),
      .nodes_o          (lane_nodes[lane]),
      .final_o          (s4_final[lane]),
      .unwritten_valid_o(lane_unwritten[lane]),
      .unwritten_node_o (lane_unwritten_node[lane])
    );

    assign lane_finish[lane] = lane_go[lane] && lane_last[lane];
    assign lane_clear[lane]  = !lane_active[lane] || lane_finish[lane];
  end

  // Take up to two offered nodes, lane 0 first. A single take goes to the
  // node offered longer, because a node held in its slot keeps its channel out
  // of the allocator's choice and would otherwise leave the free nodes piled
  // up in that one channel.
  function automatic logic [1:0] take_for(logic [1:0] avail, logic [1:0] need, logic older);
    logic [1:0] take;
    case (need)
      2'd0:    take = 2'b00;
      2'd1:    take = (&avail) ? (older ? 2'b10 : 2'b01) : avail;
      default: take = 2'b11;
    endcase
    return take;
  endfunction

  function automatic logic take_ok(logic [1:0] avail, logic [1:0] need);
    logic ok;
    case (need)
      2'd0:    ok = 1'b1;
      2'd1:    ok = |avail;
      default: ok = &avail;
    endcase
    return ok;
  endfunction

  function automatic node_t first_taken(logic take_first, node_t [1:0] nodes);
    return take_first ? nodes[0] : nodes[1];
  endfunction

  logic       go0;
  logic [1:0] lane_fits;
  logic       lane1_write_room;
  logic       go1;
  logic       chain_merge;
  logic       merge_drop;
  logic       lane1_order;
  logic [2:0] writes0;

  // Slot offered longer, while both are offered
  logic       alloc_older_q;
  logic [1:0] alloc_kept;

  assign alloc_kept = alloc_valid_i & ~alloc_take_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_older_q <= 1'b0;
    end else if (alloc_kept == 2'b01) begin
      alloc_older_q <= 1'b0;
    end else if (alloc_kept == 2'b10) begin
      alloc_older_q <= 1'b1;
    end
  end

  assign lane_take[0] = take_for(alloc_valid_i, lane_alloc_need[0], alloc_older_q);
  assign lane_fits[0] = take_ok(alloc_valid_i, lane_alloc_need[0]);
  assign go0 = lane_active[0] && lane_fits[0] && link_wr_ready_i && plan_room[lane_pipe[0]];
  assign avail_after0 = alloc_valid_i & ~(go0 ? lane_take[0] : 2'b00);

  // Lane 1 waits for lane 0 on a shared queue or pipe, and shares the two
  // link write ports with it. When a chained lane 1 starts in the clock that
  // lane 0 ends, its first write covers lane 0's last node, so lane 0's last
  // write is dropped.
  assign chain_merge = go0 && lane_last[0] && lane_active[1] && lane_chained[1];
  assign writes0 = go0 ? (3'(lane_write_need[0]) - 3'(chain_merge)) : 3'd0;
  assign lane1_order  = !(lane_chained[1] || (lane_pipe[1] == lane_pipe[0])) ||
                        !lane_active[0] || (go0 && lane_last[0]);
  assign lane_take[1] = take_for(avail_after0, lane_alloc_need[1], alloc_older_q);
  assign lane_fits[1] = take_ok(avail_after0, lane_alloc_need[1]);
  assign lane1_write_room = (writes0 + 3'(lane_write_need[1])) <= 3'd2;
  assign go1 = lane_active[1] && lane_fits[1] && link_wr_ready_i && plan_room[lane_pipe[1]] &&
               lane1_order && lane1_write_room;
  assign lane_go = {go1, go0};
  assign merge_drop = chain_merge && go1;

  always_comb begin
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      lane_alloc_node[lane][0] = first_taken(lane_take[lane][0], alloc_node_i);
      lane_alloc_node[lane][1] = alloc_node_i[1];
    end
  end

  assign alloc_take_o = (lane_go[0] ? lane_take[0] : 2'b00) | (lane_go[1] ? lane_take[1] : 2'b00);
  assign s4_depart    = lane_valid[0] && (&lane_clear);
  assign s4_free      = !lane_valid[0] || s4_depart;

  // ---------------------------------------------------------------------------
  // Forwarding history of the groups that left the node stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else if (s4_depart) begin
      history_valid_q[0] <= {s4_final[1].valid, s4_final[0].valid};
      for (int unsigned group = 1; group < HistoryGroups; group++) begin
        history_valid_q[group] <= history_valid_q[group-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_depart) begin
      for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
        history_queue_q[0][lane] <= s4_final[lane].queue;
        history_tail_q[0][lane]  <= s4_final[lane].tail;
      end
      for (int unsigned group = 1; group < HistoryGroups; group++) begin
        history_queue_q[group] <= history_queue_q[group-1];
        history_tail_q[group]  <= history_tail_q[group-1];
      end
    end
  end

  always_comb begin
    for (int unsigned group = 0; group < HistoryGroups; group++) begin
      for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
        history[group][lane].valid = history_valid_q[group][lane];
        history[group][lane].queue = history_queue_q[group][lane];
        history[group][lane].tail  = history_tail_q[group][lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Link writes, packed onto the two ports in lane order
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [1:0] port;
    port            = '0;
    link_wr_valid_o = '0;
    link_wr_o       = '0;
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      for (int unsigned write = 0; write < 2; write++) begin
        if (lane_go[lane] && (write < 32'(lane_write_need[lane])) && (port < 2'd2) &&
            !((lane == 0) && merge_drop && (write == 32'(lane_write_need[0]) - 1))) begin
          link_wr_valid_o[port[0]] = 1'b1;
          link_wr_o[port[0]]       = lane_link_wr[lane][write];
          port                     = port + 2'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Successors not yet written, registered for the link scrub
  // ---------------------------------------------------------------------------
  logic  [EnqLanes-1:0] unwritten_valid_q;
  node_t [EnqLanes-1:0] unwritten_node_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unwritten_valid_q <= '0;
    end else begin
      unwritten_valid_q <= lane_unwritten;
    end
  end

  always_ff @(posedge clk_i) begin
    unwritten_node_q <= lane_unwritten_node;
  end

  assign unwritten_o      = unwritten_valid_q;
  assign unwritten_node_o = unwritten_node_q;

  // ---------------------------------------------------------------------------
  // Tail writes, linked counts and reservation returns
  // ---------------------------------------------------------------------------
  node_res_t [NodeRetDelay-1:0][EnqLanes-1:0] ret_nodes_q;
  logic      [NodeRetDelay-1:0][EnqLanes-1:0] ret_nodes_valid_q;

  for (genvar lane = 0; lane < EnqLanes; lane++) begin : g_out
    assign tail_wr_en_o[lane]    = lane_finish[lane];
    assign tail_wr_queue_o[lane] = lane_queue[lane];
    assign tail_wr_tail_o[lane]  = lane_tail[lane];
    assign lnk_cnt_valid_o[lane] = lane_finish[lane];
    assign lnk_cnt_o[lane]       = lane_lnk_cnt[lane];
  end

  // Returned once the taken nodes show in the free count of the allocator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_nodes_valid_q <= '0;
    end else begin
      ret_nodes_valid_q[0] <= lane_finish;
      for (int unsigned stage = 1; stage < NodeRetDelay; stage++) begin
        ret_nodes_valid_q[stage] <= ret_nodes_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ret_nodes_q[0] <= lane_nodes;
    for (int unsigned stage = 1; stage < NodeRetDelay; stage++) begin
      ret_nodes_q[stage] <= ret_nodes_q[stage-1];
    end
  end

  assign node_ret_valid_o = ret_nodes_valid_q[NodeRetDelay-1];
  assign node_ret_o       = ret_nodes_q[NodeRetDelay-1];

  // ---------------------------------------------------------------------------
  // Commit tags
  // ---------------------------------------------------------------------------
  assign outstanding_add     = s3_take ? OutstandWidth'($countones(s3_lane)) : '0;
  assign outstanding_release = OutstandWidth'($countones(commit_valid_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q         <= '0;
      outstanding_q <= '0;
    end else begin
      if (s3_take) begin
        tag_q <= tag_q + commit_tag_t'($countones(s3_lane));
      end
      outstanding_q <= outstanding_q + outstanding_add - outstanding_release;
    end
  end

  // ---------------------------------------------------------------------------
  // Write plan FIFOs, one per ingress pipe
  // ---------------------------------------------------------------------------
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_plan
    logic [      EnqLanes-1:0] push;
    logic [PlanCountWidth-1:0] count;

    for (genvar lane = 0; lane < EnqLanes; lane++) begin : g_lane_push
      assign push[lane] = lane_go[lane] && (lane_pipe[lane] == pipe_t'(pipe));
    end

    ctm_qm_enq_fifo #(
      .Depth  (PlanFifoDepth),
      .Width  ($bits(wr_plan_t)),
      .NumPush(EnqLanes),
      .NumPop (1)
    ) u_plan_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .push_data_i (lane_record),
      .pop_count_i (plan_valid_o[pipe] && plan_ready_i[pipe]),
      .head_valid_o(plan_valid_o[pipe]),
      .head_data_o (plan_o[pipe]),
      .count_o     (count)
    );

    assign plan_room[pipe] = (PlanCountWidth'(PlanFifoDepth) - count) >= PlanCountWidth'(EnqLanes);
  end

  // ---------------------------------------------------------------------------
  // Enqueues between tail read and linked count
  // ---------------------------------------------------------------------------
  // The FIFO head is listed even before its read issues, which only delays a
  // drain decision.
  always_comb begin
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      inflight_o[lane].valid = head_valid[lane];
      inflight_o[lane].queue = head_pkt[lane].queue;
      for (int unsigned slot = 0; slot < ReadSlots; slot++) begin
        inflight_o[EnqLanes*(slot+1)+lane].valid = slot_used_q[slot] && slot_lane_q[slot][lane];
        inflight_o[EnqLanes*(slot+1)+lane].queue = slot_pkt_q[slot][lane].queue;
      end
      inflight_o[EnqLanes*(ReadSlots+1)+lane].valid = lane_active[lane];
      inflight_o[EnqLanes*(ReadSlots+1)+lane].queue = lane_queue[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions and cover points
  // ---------------------------------------------------------------------------
  `CTM_COVER(enq_cover_chained, s3_take && chained)
  `CTM_COVER(enq_cover_chain_merge, merge_drop)
  `CTM_ASSERT(
      enq_merge_same_node,
      merge_drop |-> (lane_link_wr[1][0].node == lane_link_wr[0][lane_write_need[0]-2'd1].node))
  `CTM_COVER(enq_cover_fwd_node_stage, s3_take && (fwd_from_stage != '0))
  `CTM_COVER(enq_cover_fwd_oldest, s3_take && (fwd_from_oldest != '0))
  `CTM_COVER(enq_cover_tag_stall, s3_ready && s4_free && !tag_room)
  `CTM_COVER(enq_cover_append_both, lane_go[0] && lane_go[1] && (lane_write_need[0] == 2'd2))
  `CTM_ASSERT(enq_inflight_size, QmInflight == EnqLanes * (ReadSlots + 2))
  `CTM_ASSERT(enq_no_push_before_init, !init_done_i |-> (fifo_push == '0))
  `CTM_ASSERT(enq_tail_return, tail_rd_valid_i[0] == ret_valid_q[TailReadLatency-1])
  `CTM_ASSERT(enq_tail_return_lane1, tail_rd_valid_i[1] |-> tail_rd_valid_i[0])
  `CTM_ASSERT(enq_lane0_first, lane_valid[1] |-> lane_valid[0])
  `CTM_ASSERT(enq_lane0_unchained, lane_valid[0] |-> !lane_chained[0])
  `CTM_ASSERT(enq_outstanding_range, int'(outstanding_q) <= int'(CommitTags))
  `CTM_ASSERT(enq_take_offered, (alloc_take_o & ~alloc_valid_i) == '0)
  `CTM_ASSERT(enq_take_older, (&alloc_valid_i) && $onehot(alloc_take_o)
                              |-> alloc_take_o[alloc_older_q])
  `CTM_COVER(enq_cover_take_second, (&alloc_valid_i) && (alloc_take_o == 2'b10))
  `CTM_ASSERT(enq_slot_count, int'(slot_count_q) <= int'(ReadSlots))
  `CTM_ASSERT(enq_lane1_after_lane0, lane_go[1] && lane_chained[1] |-> lane_clear[0])
  `CTM_ASSERT(enq_link_ready, (link_wr_valid_o != '0) |-> link_wr_ready_i)

  // Every successor taken is listed from the next clock until its write
  node_t [EnqLanes-1:0] successor;
  node_t [EnqLanes-1:0] successor_q;

  always_ff @(posedge clk_i) begin
    successor_q <= successor;
  end

  for (genvar lane = 0; lane < EnqLanes; lane++) begin : g_unwritten_chk
    assign successor[lane] = lane_link_wr[lane][lane_write_need[lane]-2'd1].entry.next;

    `CTM_ASSERT(enq_unwritten_listed,
                (lane_go[lane] && !lane_last[lane]) |=>
                (lane_unwritten[lane] && (lane_unwritten_node[lane] == successor_q[lane])))
  end

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_chk
    `CTM_ASSERT(
        enq_plan_hold,
        plan_valid_o[pipe] && !plan_ready_i[pipe] |=> plan_valid_o[pipe] && $stable(plan_o[pipe]))
  end

endmodule
