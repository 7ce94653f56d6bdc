// =============================================================================
// ctm_bufm_chan.sv : free-node lists and bitmap bank of one channel
// =============================================================================

`include "ctm_assert.svh"

// The conservation model is simulated and also read by the formal flow,
// which defines SYNTHESIS to drop the other assertions
`ifndef SYNTHESIS
`define CTM_BUFM_MODEL
`endif
`ifdef FORMAL
`define CTM_BUFM_MODEL
`endif

module ctm_bufm_chan
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
#(
  parameter int unsigned Chan       = 0,
  parameter int unsigned LocalDepth = LocalStackDepth
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,

  // Frees of this channel's nodes, one per lane
  input  logic        [NumPipes-1:0] free_valid_i,
  input  node_index_t [NumPipes-1:0] free_index_i,
  output bitmap_res_t [NumPipes-1:0] free_res_o,
  output logic        [NumPipes-1:0] free_keep_o,
  input  logic                       free_open_i,
  output logic                       free_room_o,

  // Checked nodes for allocation
  output logic                         ready_valid_o,
  output node_index_t                  ready_index_o,
  input  logic                         ready_pop_i,
  input  logic        [  NumPipes-1:0] slot_valid_i,
  input  node_index_t [  NumPipes-1:0] slot_index_i,
  input  logic        [TakenCount-1:0] taken_valid_i,
  input  node_index_t [TakenCount-1:0] taken_index_i,
  output logic                         check_fail_o,
  output err_code_e                    check_fail_code_o,
  output node_index_t                  check_fail_index_o,

  // Overflow stack in link memory
  output logic         spill_req_o,
  output logic         refill_req_o,
  output node_index_t  stack_top_o,
  output node_index_t  spill_index_o,
  input  logic         stack_grant_i,
  input  logic         refill_rsp_valid_i,
  input  lnk_aux_rsp_t refill_rsp_i,

  // Loss of the lists after a bad pop
  output logic        lost_o,
  output logic        loss_o,
  output node_index_t loss_index_o,
  output chan_count_t loss_count_o,

  // Audit marks and sweep
  input  logic        [MarkSources-1:0] mark_valid_i,
  input  node_index_t [MarkSources-1:0] mark_index_i,
  input  logic                          mark_clear_i,
  input  logic                          sweep_start_i,
  output logic                          sweep_busy_o,
  output logic                          sweep_push_o,
  output node_index_t                   sweep_push_index_o,
  output logic                          rebuilt_o,
  output logic                          conflict_o,
  output node_index_t                   conflict_index_o,

  // ECC events of marks, sweeps and the on-chip stack
  output logic        ecc_valid_o,
  output err_code_e   ecc_code_o,
  output node_index_t ecc_index_o,

  // Occupancy
  output chan_count_t free_count_o,

  // Scrub reads of one bitmap word in a lane no other operation uses
  input  logic       peek_valid_i,
  input  word_addr_t peek_addr_i,
  output logic       peek_ready_o,
  output logic       peek_rsp_valid_o,
  output word_t      peek_used_o,
  output logic       peek_error_o
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  node_index_t [     CacheDepth-1:0] cache_q;
  logic        [  CachePtrWidth-1:0] cache_head_q;
  logic        [CacheCountWidth-1:0] cache_count_q;

  node_index_t [     ReadyDepth-1:0] ready_q;
  logic        [  ReadyPtrWidth-1:0] ready_head_q;
  logic        [ReadyCountWidth-1:0] ready_count_q;
  logic        [                1:0] inflight_q;

  chan_count_t fresh_q;
  node_index_t top_q;
  chan_count_t depth_q;
  logic        pending_q;
  logic        lost_q;
  chan_count_t free_count_q;

  // Word with a double-bit error, and the marks and frees seen on it since
  logic       repair_valid;
  logic       repair_ready;
  logic       repair_new;
  word_addr_t repair_addr;
  word_t      repair_mark;
  word_t      repair_free;
  logic       repair_ok;
  logic       repair_here;
  logic       repair_step;
  logic       sweep_end;

  logic bitmap_init_done;

  // ---------------------------------------------------------------------------
  // Audit mark queue
  // ---------------------------------------------------------------------------
  logic        [MarkDepth-1:0] mark_shown;
  mark_entry_t [MarkDepth-1:0] mark_entry;
  logic        [MarkDepth-1:0] mark_freed_q;
  node_index_t [ NumPipes-1:0] mark_lane_index;
  logic        [ NumPipes-1:0] mark_lane_quiet;
  logic                        mark_lost;
  // ---------------------------------------------------------------------------
  // Lane use: frees keep their lane, then check, sweep (lane 1) and marks
  // ---------------------------------------------------------------------------
  logic                       check_issue;
  logic                       check_from_cache;
  logic                       check_lane;
  node_index_t                check_index;
  logic                       room;
  logic                       sweep_issue;
  word_addr_t                 sweep_addr;
  word_t                      sweep_hold;
  logic        [NumPipes-1:0] lane_idle;
  logic        [NumPipes-1:0] mark_lane;
  logic        [NumPipes-1:0] peek_lane;
  bitmap_op_t  [NumPipes-1:0] bitmap_op;
  bitmap_res_t [NumPipes-1:0] bitmap_res;

  logic                         sweep_active_q;
  logic                         sweep_inflight_q;
  logic       [WordAddrWidth:0] sweep_issued_q;
  logic       [WordAddrWidth:0] sweep_done_q;
  logic                         rebuild_q;
  word_t                        ret_release_q;
  word_t                        ret_rebuild_q;
  word_addr_t                   ret_addr_q;

  assign room             = ({1'b0, ready_count_q} + ReadyCountWidth'(inflight_q)) <
                            (ReadyCountWidth + 1)'(ReadyDepth);
  assign check_from_cache = (cache_count_q != '0);
  assign check_issue      = bitmap_init_done && !lost_q && room &&
                            !(free_valid_i[0] && free_valid_i[1]) &&
                            (check_from_cache || (fresh_q < chan_count_t'(NodesPerChan)));
  assign check_index = check_from_cache ? cache_q[cache_head_q] : fresh_q[NodeIndexWidth-1:0];
  assign check_lane = !free_valid_i[1];

  // The repair step of the broken word takes both lanes
  assign repair_ok   = repair_ready && !mark_lost;
  assign repair_here = repair_valid && (sweep_addr == repair_addr);
  assign repair_step = repair_here && rebuild_q && repair_ok;

  assign sweep_addr = sweep_issued_q[WordAddrWidth-1:0];
  assign sweep_issue = sweep_active_q && !sweep_inflight_q &&
                       (sweep_issued_q < (WordAddrWidth + 1)'(BitmapWords)) &&
                       (ret_release_q == '0) && (ret_rebuild_q == '0) &&
                       !free_valid_i[1] && !(check_issue && check_lane) &&
                       !(repair_step && free_valid_i[0]);

  // Marks still queued when the sweep reads their word count as held
  always_comb begin
    sweep_hold = '0;
    for (int unsigned entry = 0; entry < MarkDepth; entry++) begin
      node_index_t index;
      index = mark_entry[entry].index;
      if (mark_shown[entry] && (index[NodeIndexWidth-1-:WordAddrWidth] == sweep_addr)) begin
        sweep_hold[index[WordBitWidth-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    lane_idle[0] = !free_valid_i[0] && !(check_issue && !check_lane) &&
                   !(sweep_issue && repair_step);
    lane_idle[1] = !free_valid_i[1] && !(check_issue && check_lane) && !sweep_issue;
    mark_lane[0] = lane_idle[0] && mark_shown[0];
    mark_lane[1] = lane_idle[1] && (mark_lane[0] ? mark_shown[1] : mark_shown[0]);
    peek_lane[0] = bitmap_init_done && peek_valid_i && lane_idle[0] && !mark_lane[0];
    peek_lane[1] = bitmap_init_done && peek_valid_i && !peek_lane[0] && lane_idle[1] &&
                   !mark_lane[1];
  end

  assign peek_ready_o = |peek_lane;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      bitmap_op[lane].valid     = free_valid_i[lane];
      bitmap_op[lane].check     = 1'b0;
      bitmap_op[lane].mark      = 1'b0;
      bitmap_op[lane].sweep     = 1'b0;
      bitmap_op[lane].peek      = 1'b0;
      bitmap_op[lane].repair    = 1'b0;
      bitmap_op[lane].rebuild   = 1'b0;
      bitmap_op[lane].keep_used = 1'b0;
      bitmap_op[lane].quiet     = 1'b0;
      bitmap_op[lane].range_err = ({1'b0, free_index_i[lane]} >= fresh_q);
      bitmap_op[lane].index     = free_index_i[lane];
      if (check_issue && check_lane == lane[0]) begin
        bitmap_op[lane].valid     = 1'b1;
        bitmap_op[lane].check     = 1'b1;
        bitmap_op[lane].range_err = 1'b0;
        bitmap_op[lane].index     = check_index;
      end else if (mark_lane[lane]) begin
        bitmap_op[lane].valid     = 1'b1;
        bitmap_op[lane].mark      = 1'b1;
        bitmap_op[lane].range_err = 1'b0;
        bitmap_op[lane].quiet     = mark_lane_quiet[lane];
        bitmap_op[lane].index     = mark_lane_index[lane];
      end else if (lane == 0 && sweep_issue && repair_step) begin
        bitmap_op[lane].valid     = 1'b1;
        bitmap_op[lane].repair    = 1'b1;
        bitmap_op[lane].range_err = 1'b0;
        bitmap_op[lane].index     = {sweep_addr, WordBitWidth'(0)};
      end else if (lane == 1 && sweep_issue) begin
        // The broken word lists nothing unless it is repaired
        bitmap_op[lane].valid     = 1'b1;
        bitmap_op[lane].sweep     = 1'b1;
        bitmap_op[lane].repair    = repair_step;
        bitmap_op[lane].rebuild   = rebuild_q && !repair_here;
        bitmap_op[lane].keep_used = mark_lost || repair_here;
        bitmap_op[lane].range_err = 1'b0;
        bitmap_op[lane].index     = {sweep_addr, WordBitWidth'(0)};
      end else if (peek_lane[lane]) begin
        bitmap_op[lane].valid     = 1'b1;
        bitmap_op[lane].peek      = 1'b1;
        bitmap_op[lane].range_err = 1'b0;
        bitmap_op[lane].index     = {peek_addr_i, WordBitWidth'(0)};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bitmap bank
  // ---------------------------------------------------------------------------
  logic        [HoldCount-1:0] hold_valid;
  node_index_t [HoldCount-1:0] hold_index;

  always_comb begin
    for (int unsigned entry = 0; entry < ReadyDepth; entry++) begin
      hold_valid[entry] = (ReadyCountWidth'(entry) < ready_count_q);
      hold_index[entry] = ready_q[ready_head_q+ReadyPtrWidth'(entry)];
    end
    for (int unsigned slot = 0; slot < NumPipes; slot++) begin
      hold_valid[ReadyDepth+slot] = slot_valid_i[slot];
      hold_index[ReadyDepth+slot] = slot_index_i[slot];
    end
    for (int unsigned taken = 0; taken < TakenCount; taken++) begin
      hold_valid[ReadyDepth+NumPipes+taken] = taken_valid_i[taken];
      hold_index[ReadyDepth+NumPipes+taken] = taken_index_i[taken];
    end
  end

  word_t sweep_release;
  word_t sweep_rebuild;

  ctm_bufm_bitmap u_bitmap (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .op_i           (bitmap_op),
    .sweep_hold_i   (sweep_hold),
    .hold_valid_i   (hold_valid),
    .hold_index_i   (hold_index),
    .block_i        (lost_q),
    .mark_clear_i   (mark_clear_i),
    .repair_valid_i (repair_valid),
    .repair_addr_i  (repair_addr),
    .repair_mark_i  (repair_mark),
    .repair_free_i  (repair_free),
    .res_o          (bitmap_res),
    .sweep_release_o(sweep_release),
    .sweep_rebuild_o(sweep_rebuild),
    .peek_valid_o   (peek_rsp_valid_o),
    .peek_used_o    (peek_used_o),
    .peek_error_o   (peek_error_o),
    .init_done_o    (bitmap_init_done)
  );

  assign init_done_o = bitmap_init_done;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic        check_done;
  logic        check_ok;
  node_index_t check_done_index;

  logic sweep_done;

  always_comb begin
    check_done       = (bitmap_res[0].valid && bitmap_res[0].check) ||
                       (bitmap_res[1].valid && bitmap_res[1].check);
    check_ok = bitmap_res[0].check ? bitmap_res[0].ok : bitmap_res[1].ok;
    check_done_index = bitmap_res[0].check ? bitmap_res[0].index : bitmap_res[1].index;
    check_fail_code_o = bitmap_res[0].check ? bitmap_res[0].code : bitmap_res[1].code;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      free_res_o[lane] = bitmap_res[lane];
      free_res_o[lane].valid = bitmap_res[lane].valid && !bitmap_res[lane].check &&
                               !bitmap_res[lane].mark && !bitmap_res[lane].sweep;
    end
  end

  assign check_fail_o       = check_done && !check_ok && !lost_q;
  assign check_fail_index_o = check_done_index;
  assign sweep_done         = bitmap_res[1].valid && bitmap_res[1].sweep;

  // ---------------------------------------------------------------------------
  // On-chip stack, then the overflow stack in link memory
  // ---------------------------------------------------------------------------
  // The on-chip stack takes a spill or gives a refill every clock in every
  // channel. Link memory serves one channel of each stack port per clock, so
  // it is used only past the on-chip stack.
  logic        spill;
  logic        refill;
  logic        refill_done;
  logic        refill_bad;
  chan_t       refill_next_chan;
  logic        loss;
  node_index_t spill_index;
  logic        local_push;
  logic        local_pop;
  logic        local_valid;
  node_index_t local_index;
  logic        local_single;
  logic        local_double;
  logic        local_full;
  chan_count_t local_count;
  logic        local_done;
  logic        stack_push;

  assign spill_index = cache_q[cache_head_q+CachePtrWidth'(check_issue&&check_from_cache)];

  // A lost channel has an empty cache until its rebuild refills it
  assign local_push = bitmap_init_done && !local_full &&
                      (cache_count_q >= CacheCountWidth'(SpillMark));
  assign local_pop  = bitmap_init_done && !lost_q && !pending_q && (local_count != '0) &&
                      (cache_count_q <= CacheCountWidth'(RefillMark));

  if (LocalDepth > 0) begin : g_local
    logic [$clog2(LocalDepth + 1)-1:0] count;

    ctm_bufm_local #(
      .Depth(LocalDepth)
    ) u_local (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (loss),
      .push_i      (local_push),
      .push_index_i(spill_index),
      .pop_i       (local_pop),
      .pop_valid_o (local_valid),
      .pop_index_o (local_index),
      .pop_single_o(local_single),
      .pop_double_o(local_double),
      .count_o     (count),
      .full_o      (local_full)
    );

    assign local_count = chan_count_t'(count);
  end else begin : g_no_local
    assign local_valid  = 1'b0;
    assign local_index  = '0;
    assign local_single = 1'b0;
    assign local_double = 1'b0;
    assign local_count  = '0;
    assign local_full   = 1'b1;
  end

  assign local_done = local_valid && !local_double;

  assign spill_req_o  = bitmap_init_done && !pending_q && local_full &&
                        (cache_count_q >= CacheCountWidth'(SpillMark));
  assign refill_req_o = bitmap_init_done && !lost_q && !pending_q && !local_valid &&
                        (local_count == '0) && (depth_q != '0) &&
                        (cache_count_q <= CacheCountWidth'(RefillMark));
  assign spill = stack_grant_i && spill_req_o;
  assign refill = stack_grant_i && refill_req_o;

  // A pop whose successor left the channel is treated as a double error
  assign refill_next_chan = node_chan(refill_rsp_i.next);
  assign refill_bad = refill_rsp_i.err_double ||
                      ((depth_q > chan_count_t'(1)) && (refill_next_chan != chan_t'(Chan)));
  // A refill that returns after a bitmap loss is dropped with the lists
  assign refill_done = refill_rsp_valid_i && !refill_bad && !lost_q;
  assign loss = (refill_rsp_valid_i && refill_bad && !lost_q) || (local_valid && local_double) ||
                (repair_new && !lost_q) || (sweep_end && rebuild_q && repair_valid);
  assign stack_push = refill_done || local_done;

  assign stack_top_o   = top_q;
  assign spill_index_o = spill_index;

  // ---------------------------------------------------------------------------
  // Conflicts and errors of marks, sweeps and the on-chip stack
  // ---------------------------------------------------------------------------
  always_comb begin
    conflict_o       = 1'b0;
    conflict_index_o = bitmap_res[0].index;
    ecc_valid_o      = local_valid && local_single;
    ecc_code_o       = ErrEccSingle;
    ecc_index_o      = local_index;
    for (int lane = NumPipes - 1; lane >= 0; lane--) begin
      if (bitmap_res[lane].valid && bitmap_res[lane].conflict) begin
        conflict_o       = 1'b1;
        conflict_index_o = bitmap_res[lane].index;
      end
      if (bitmap_res[lane].ecc_single) begin
        ecc_valid_o = 1'b1;
        ecc_code_o  = ErrEccSingle;
        ecc_index_o = bitmap_res[lane].index;
      end
      if (bitmap_res[lane].ecc_double && (bitmap_res[lane].mark || bitmap_res[lane].sweep)) begin
        ecc_valid_o = 1'b1;
        ecc_code_o  = ErrEccDouble;
        ecc_index_o = bitmap_res[lane].index;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Broken bitmap word
  // ---------------------------------------------------------------------------
  ctm_bufm_repair u_repair (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .res_i       (bitmap_res),
    .mark_clear_i(mark_clear_i),
    .valid_o     (repair_valid),
    .ready_o     (repair_ready),
    .new_o       (repair_new),
    .addr_o      (repair_addr),
    .mark_o      (repair_mark),
    .free_o      (repair_free)
  );

  // ---------------------------------------------------------------------------
  // Free admission
  // ---------------------------------------------------------------------------
  // A free accepted now reaches the cache four clocks later, and the free
  // ready output is a register. The cache is therefore kept able to take every
  // free in the bitmap pipeline, the two the open flag lets in during this
  // clock, two more for the next clock and one refill, counting no pop. A
  // node returned by the sweep is listed only when one more entry is free.
  logic [  FlightWidth-1:0] flight_q;
  logic [  FlightWidth-1:0] flight_in;
  logic [  FlightWidth-1:0] flight_out;
  logic [CacheCountWidth:0] committed;

  always_comb begin
    flight_in = FlightWidth'(free_valid_i[0]) + FlightWidth'(free_valid_i[1]);
    flight_out = FlightWidth'(free_res_o[0].valid) + FlightWidth'(free_res_o[1].valid);
    committed  = {1'b0, cache_count_q} + (CacheCountWidth + 1)'(flight_q) +
                 (CacheCountWidth + 1)'(flight_in) + (CacheCountWidth + 1)'(RefillReserve) +
                 (free_open_i ? (CacheCountWidth + 1)'(NumPipes) : '0);
  end

  assign free_room_o = (committed + (CacheCountWidth + 1)'(NumPipes)) <=
                       (CacheCountWidth + 1)'(CacheDepth);

  // ---------------------------------------------------------------------------
  // Sweep returns, lowest node first
  // ---------------------------------------------------------------------------
  logic                     ret_any;
  logic                     ret_discard;
  logic                     sweep_push;
  word_t                    ret_both;
  word_t                    ret_first;
  logic  [WordBitWidth-1:0] ret_bit;

  assign ret_both = ret_release_q | ret_rebuild_q;
  assign ret_any = (ret_both != '0);
  assign ret_first = ret_both & (~ret_both + word_t'(1));
  assign ret_discard = lost_q && !rebuild_q;
  assign sweep_push  = ret_any && !ret_discard &&
                       ((committed + (CacheCountWidth + 1)'(NumPipes + 1)) <=
                        (CacheCountWidth + 1)'(CacheDepth));

  always_comb begin
    ret_bit = '0;
    for (int unsigned bit_index = 0; bit_index < WordBits; bit_index++) begin
      if (ret_first[bit_index]) begin
        ret_bit = WordBitWidth'(bit_index);
      end
    end
  end

  assign sweep_push_o       = sweep_push;
  assign sweep_push_index_o = {ret_addr_q, ret_bit};

  // ---------------------------------------------------------------------------
  // Cache pushes in order: refilled node, lane 0, lane 1, sweep return
  // ---------------------------------------------------------------------------
  localparam int unsigned CachePushes = 4;

  logic        [CacheCountWidth-1:0] cache_pops;
  logic        [CacheCountWidth-1:0] cache_space;
  logic        [CacheCountWidth-1:0] cache_pushes;
  node_index_t [    CachePushes-1:0] push_index;
  logic        [    CachePushes-1:0] push_valid;

  always_comb begin
    cache_pops  = CacheCountWidth'(check_issue && check_from_cache) +
                  CacheCountWidth'(spill) + CacheCountWidth'(local_push);
    cache_space = CacheCountWidth'(CacheDepth) - cache_count_q + cache_pops;

    push_index[0] = local_valid ? local_index : top_q;
    push_index[1] = free_res_o[0].index;
    push_index[2] = free_res_o[1].index;
    push_index[3] = sweep_push_index_o;
    // While a lost channel is rebuilt, a free is listed only in a word the
    // sweep has passed, because the sweep lists the others itself
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      logic swept;
      swept = rebuild_q && sweep_active_q &&
              ({1'b0, free_res_o[lane].index[NodeIndexWidth-1 -: WordAddrWidth]} < sweep_done_q);
      free_keep_o[lane] = free_res_o[lane].valid && free_res_o[lane].ok && (!lost_q || swept);
    end
    push_valid = {sweep_push, free_keep_o, stack_push};
    cache_pushes = CacheCountWidth'(stack_push) + CacheCountWidth'(free_keep_o[0]) +
                   CacheCountWidth'(free_keep_o[1]) + CacheCountWidth'(sweep_push);
  end

  // ---------------------------------------------------------------------------
  // List state
  // ---------------------------------------------------------------------------
  chan_count_t                       free_count_next;
  logic        [ReadyCountWidth-1:0] ready_count_next;

  always_comb begin
    free_count_next  = free_count_q + chan_count_t'(free_keep_o[0]) +
                       chan_count_t'(free_keep_o[1]) + chan_count_t'(sweep_push) -
                       chan_count_t'(check_fail_o) - chan_count_t'(ready_pop_i);
    ready_count_next = ready_count_q + ReadyCountWidth'(check_done && check_ok) -
                       ReadyCountWidth'(ready_pop_i);
  end

  // A lost channel keeps the nodes already checked into its ready list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_head_q  <= '0;
      cache_count_q <= '0;
      ready_head_q  <= '0;
      ready_count_q <= '0;
      inflight_q    <= '0;
      fresh_q       <= '0;
      top_q         <= '0;
      depth_q       <= '0;
      pending_q     <= 1'b0;
      lost_q        <= 1'b0;
      free_count_q  <= chan_count_t'(NodesPerChan);
      flight_q      <= '0;
    end else begin
      flight_q      <= flight_q + flight_in - flight_out;
      cache_head_q  <= cache_head_q + CachePtrWidth'(cache_pops);
      cache_count_q <= cache_count_q - cache_pops + cache_pushes;
      inflight_q    <= inflight_q + 2'(check_issue) - 2'(check_done);
      ready_head_q  <= ready_head_q + ReadyPtrWidth'(ready_pop_i);
      ready_count_q <= ready_count_next;
      free_count_q  <= free_count_next;
      if (check_issue && !check_from_cache) begin
        fresh_q <= fresh_q + chan_count_t'(1);
      end
      if (spill) begin
        top_q   <= spill_index;
        depth_q <= depth_q + chan_count_t'(1);
      end
      if (refill) begin
        pending_q <= 1'b1;
      end
      if (refill_rsp_valid_i) begin
        pending_q <= 1'b0;
      end
      if (refill_done) begin
        top_q   <= node_index(refill_rsp_i.next);
        depth_q <= depth_q - chan_count_t'(1);
      end
      if (loss) begin
        lost_q        <= 1'b1;
        cache_count_q <= '0;
        depth_q       <= '0;
        fresh_q       <= chan_count_t'(NodesPerChan);
        free_count_q  <= chan_count_t'(ready_count_next);
      end
      if (rebuilt_o) begin
        lost_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned push = 0; push < CachePushes; push++) begin
      if (push_valid[push]) begin
        logic [CacheCountWidth-1:0] offset;
        offset = cache_count_q;
        for (int unsigned prior = 0; prior < push; prior++) begin
          offset = offset + CacheCountWidth'(push_valid[prior]);
        end
        cache_q[cache_head_q+CachePtrWidth'(offset)] <= push_index[push];
      end
    end
    if (check_done && check_ok) begin
      ready_q[ready_head_q+ReadyPtrWidth'(ready_count_q)] <= check_done_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Mark queue
  // ---------------------------------------------------------------------------
  ctm_bufm_marks u_marks (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .mark_valid_i(mark_valid_i),
    .mark_index_i(mark_index_i),
    .mark_clear_i(mark_clear_i),
    .free_valid_i(free_valid_i),
    .free_index_i(free_index_i),
    .fresh_i     (fresh_q),
    .shown_o     (mark_shown),
    .entry_o     (mark_entry),
    .freed_o     (mark_freed_q),
    .lane_take_i (mark_lane),
    .lane_index_o(mark_lane_index),
    .lane_quiet_o(mark_lane_quiet),
    .lost_o      (mark_lost)
  );

  // ---------------------------------------------------------------------------
  // Sweep state
  // ---------------------------------------------------------------------------
  // A rebuild that could not repair the broken word ends in a new loss
  assign sweep_end = sweep_active_q && !sweep_inflight_q && !ret_any &&
                     (sweep_issued_q == (WordAddrWidth + 1)'(BitmapWords));
  assign rebuilt_o = sweep_end && rebuild_q && !repair_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q   <= 1'b0;
      sweep_inflight_q <= 1'b0;
      sweep_issued_q   <= '0;
      sweep_done_q     <= '0;
      rebuild_q        <= 1'b0;
      ret_release_q    <= '0;
      ret_rebuild_q    <= '0;
      ret_addr_q       <= '0;
    end else begin
      if (sweep_start_i && !sweep_active_q) begin
        sweep_active_q <= 1'b1;
        sweep_issued_q <= '0;
        sweep_done_q   <= '0;
        rebuild_q      <= lost_q && (!repair_valid || repair_ok);
      end else if (sweep_end) begin
        sweep_active_q <= 1'b0;
        rebuild_q      <= 1'b0;
      end
      if (sweep_issue) begin
        sweep_inflight_q <= 1'b1;
        sweep_issued_q   <= sweep_issued_q + (WordAddrWidth + 1)'(1);
      end
      if (sweep_done) begin
        sweep_inflight_q <= 1'b0;
        sweep_done_q     <= sweep_done_q + (WordAddrWidth + 1)'(1);
        ret_release_q    <= sweep_release;
        ret_rebuild_q    <= sweep_rebuild;
        ret_addr_q       <= bitmap_res[1].index[NodeIndexWidth-1-:WordAddrWidth];
      end else if (ret_discard) begin
        ret_release_q <= '0;
        ret_rebuild_q <= '0;
      end else if (sweep_push) begin
        ret_release_q <= ret_release_q & ~ret_first;
        ret_rebuild_q <= ret_rebuild_q & ~ret_first;
      end
    end
  end

  assign sweep_busy_o = sweep_active_q;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ready_valid_o = (ready_count_q != '0) && !lost_q;
  assign ready_index_o = ready_q[ready_head_q];
  assign lost_o        = lost_q;
  assign loss_o        = loss;
  always_comb begin
    loss_index_o = top_q;
    if (local_valid && local_double) begin
      loss_index_o = '0;
    end else if (repair_valid && !(refill_rsp_valid_i && refill_bad && !lost_q)) begin
      loss_index_o = {repair_addr, WordBitWidth'(0)};
    end
  end
  // The pop of this clock cancels out of the loss count, so it is left out to
  // keep the allocation take off this path
  assign loss_count_o  = free_count_q + chan_count_t'(free_keep_o[0]) +
                         chan_count_t'(free_keep_o[1]) + chan_count_t'(sweep_push) -
                         chan_count_t'(check_fail_o) - chan_count_t'(ready_count_q) -
                         chan_count_t'(check_done && check_ok);
  assign free_count_o = free_count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef CTM_BUFM_MODEL
  // Every free node of a working channel sits in exactly one list
  chan_count_t listed;
  assign listed = chan_count_t'(cache_count_q) + depth_q + local_count +
                  chan_count_t'(local_valid) + chan_count_t'(ready_count_q) +
                  chan_count_t'(inflight_q) + (chan_count_t'(NodesPerChan) - fresh_q);
  chan_free_count_listed :
  assert property (@(posedge clk_i) !rst_ni || lost_q || free_count_q == listed);
`endif

  `CTM_ASSERT(
      chan_ready_bound,
      ({1'b0, ready_count_q} + ReadyCountWidth'(inflight_q)) <= (ReadyCountWidth + 1)'(ReadyDepth))
  `CTM_ASSERT(chan_cache_bound, cache_count_q <= CacheCountWidth'(CacheDepth))
  `CTM_ASSERT(chan_cache_room, cache_pushes <= cache_space)
  `CTM_ASSERT(chan_flight_bound, flight_q <= FlightWidth'(NumPipes * (FreeCheckDelay - 1)))
  `CTM_COVER(chan_mark_freed_waiting, mark_freed_q != '0)
  `CTM_ASSERT(chan_sweep_one, sweep_done |-> sweep_inflight_q)
  `CTM_ASSERT(chan_sweep_room, sweep_done |-> !ret_any)
  `CTM_ASSERT(chan_rebuild_lost, rebuild_q |-> lost_q)
  `CTM_ASSERT(chan_repair_lost, repair_valid |-> lost_q || repair_new)
  `CTM_ASSERT(chan_repair_in_rebuild, bitmap_op[1].repair |-> rebuild_q && !free_valid_i[0])
  `CTM_COVER(chan_repaired, bitmap_res[1].valid && bitmap_res[1].repair)
  `CTM_COVER(chan_repair_refused, sweep_end && rebuild_q && repair_valid)
  `CTM_COVER(chan_rebuilt, rebuilt_o)
  logic [CacheCountWidth:0] outstanding;

  assign outstanding = {1'b0, cache_count_q} + (CacheCountWidth + 1)'(flight_q) +
                       (CacheCountWidth + 1)'(flight_in) + (CacheCountWidth + 1)'(pending_q);

  `CTM_ASSERT(chan_outstanding_bound, outstanding <= (CacheCountWidth + 1)'(CacheDepth))
  `CTM_ASSERT(chan_pop_when_ready, ready_pop_i |-> ready_valid_o)
  `CTM_ASSERT(chan_refill_expected, refill_rsp_valid_i |-> pending_q)
  `CTM_ASSERT(chan_no_stack_with_refill, !(spill_req_o && refill_req_o))
  `CTM_ASSERT(chan_one_stack_push, !(refill_done && local_valid))
  `CTM_ASSERT(chan_one_spill, !(spill && local_push))
  `CTM_ASSERT(chan_fresh_bound, fresh_q <= chan_count_t'(NodesPerChan))

endmodule
