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
  parameter int unsigned Chan = 0
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  output logic                          init_done_o,

  // Frees of this channel's nodes, one per lane
  input  logic        [NumPipes-1:0]    free_valid_i,
  input  node_index_t [NumPipes-1:0]    free_index_i,
  output bitmap_res_t [NumPipes-1:0]    free_res_o,
  output logic        [NumPipes-1:0]    free_keep_o,
  input  logic                          free_open_i,
  output logic                          free_room_o,

  // Checked nodes for allocation
  output logic                          ready_valid_o,
  output node_index_t                   ready_index_o,
  input  logic                          ready_pop_i,
  input  logic        [NumPipes-1:0]    slot_valid_i,
  input  node_index_t [NumPipes-1:0]    slot_index_i,
  input  logic        [TakenCount-1:0]  taken_valid_i,
  input  node_index_t [TakenCount-1:0]  taken_index_i,
  output logic                          check_fail_o,
  output node_index_t                   check_fail_index_o,

  // Overflow stack in link memory
  output logic                          spill_req_o,
  output logic                          refill_req_o,
  output node_index_t                   stack_top_o,
  output node_index_t                   spill_index_o,
  input  logic                          stack_grant_i,
  input  logic                          refill_rsp_valid_i,
  input  lnk_aux_rsp_t                  refill_rsp_i,

  // Loss of the lists after a bad pop
  output logic                          lost_o,
  output logic                          loss_o,
  output node_index_t                   loss_index_o,
  output chan_count_t                   loss_count_o,

  // Occupancy
  output chan_count_t                   free_count_o
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  node_index_t [CacheDepth-1:0] cache_q;
  logic [CachePtrWidth-1:0]     cache_head_q;
  logic [CacheCountWidth-1:0]   cache_count_q;

  node_index_t [ReadyDepth-1:0] ready_q;
  logic [ReadyPtrWidth-1:0]     ready_head_q;
  logic [ReadyCountWidth-1:0]   ready_count_q;
  logic [1:0]                   inflight_q;

  chan_count_t                  fresh_q;
  node_index_t                  top_q;
  chan_count_t                  depth_q;
  logic                         pending_q;
  logic                         lost_q;
  chan_count_t                  free_count_q;

  logic                         bitmap_init_done;

  // ---------------------------------------------------------------------------
  // Allocation check issue
  // ---------------------------------------------------------------------------
  logic        check_issue;
  logic        check_from_cache;
  logic        check_lane;
  node_index_t check_index;
  logic        room;
  bitmap_op_t  [NumPipes-1:0] bitmap_op;
  bitmap_res_t [NumPipes-1:0] bitmap_res;

  assign room             = ({1'b0, ready_count_q} + ReadyCountWidth'(inflight_q)) <
                            (ReadyCountWidth + 1)'(ReadyDepth);
  assign check_from_cache = (cache_count_q != '0);
  assign check_issue      = bitmap_init_done && !lost_q && room &&
                            !(free_valid_i[0] && free_valid_i[1]) &&
                            (check_from_cache || (fresh_q < chan_count_t'(NodesPerChan)));
  assign check_index      = check_from_cache ? cache_q[cache_head_q] :
                                               fresh_q[NodeIndexWidth-1:0];
  assign check_lane       = !free_valid_i[1];

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      bitmap_op[lane].valid     = free_valid_i[lane];
      bitmap_op[lane].check     = 1'b0;
      bitmap_op[lane].range_err = ({1'b0, free_index_i[lane]} >= fresh_q);
      bitmap_op[lane].index     = free_index_i[lane];
      if (check_issue && check_lane == lane[0]) begin
        bitmap_op[lane].valid     = 1'b1;
        bitmap_op[lane].check     = 1'b1;
        bitmap_op[lane].range_err = 1'b0;
        bitmap_op[lane].index     = check_index;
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
      hold_index[entry] = ready_q[ready_head_q + ReadyPtrWidth'(entry)];
    end
    for (int unsigned slot = 0; slot < NumPipes; slot++) begin
      hold_valid[ReadyDepth + slot] = slot_valid_i[slot];
      hold_index[ReadyDepth + slot] = slot_index_i[slot];
    end
    for (int unsigned taken = 0; taken < TakenCount; taken++) begin
      hold_valid[ReadyDepth + NumPipes + taken] = taken_valid_i[taken];
      hold_index[ReadyDepth + NumPipes + taken] = taken_index_i[taken];
    end
  end

  ctm_bufm_bitmap u_bitmap (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .op_i         (bitmap_op),
    .hold_valid_i (hold_valid),
    .hold_index_i (hold_index),
    .res_o        (bitmap_res),
    .init_done_o  (bitmap_init_done)
  );

  assign init_done_o = bitmap_init_done;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic        check_done;
  logic        check_ok;
  node_index_t check_done_index;

  always_comb begin
    check_done       = (bitmap_res[0].valid && bitmap_res[0].check) ||
                       (bitmap_res[1].valid && bitmap_res[1].check);
    check_ok         = bitmap_res[0].check ? bitmap_res[0].ok : bitmap_res[1].ok;
    check_done_index = bitmap_res[0].check ? bitmap_res[0].index : bitmap_res[1].index;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      free_res_o[lane]       = bitmap_res[lane];
      free_res_o[lane].valid = bitmap_res[lane].valid && !bitmap_res[lane].check;
    end
  end

  assign check_fail_o       = check_done && !check_ok && !lost_q;
  assign check_fail_index_o = check_done_index;

  // ---------------------------------------------------------------------------
  // Stack grant and refill response
  // ---------------------------------------------------------------------------
  logic        spill;
  logic        refill;
  logic        refill_done;
  logic        refill_bad;
  logic        loss;
  node_index_t spill_index;

  assign spill_req_o  = bitmap_init_done && !lost_q && !pending_q &&
                        (cache_count_q >= CacheCountWidth'(SpillMark));
  assign refill_req_o = bitmap_init_done && !lost_q && !pending_q &&
                        (cache_count_q <= CacheCountWidth'(RefillMark)) && (depth_q != '0);
  assign spill        = stack_grant_i && spill_req_o;
  assign refill       = stack_grant_i && refill_req_o;
  assign spill_index  = cache_q[cache_head_q +
                                 CachePtrWidth'(check_issue && check_from_cache)];

  // A pop whose successor left the channel is treated as a double error
  assign refill_bad   = refill_rsp_i.err_double ||
                        ((depth_q > chan_count_t'(1)) && (node_chan(refill_rsp_i.next) !=
                                                          chan_t'(Chan)));
  assign refill_done  = refill_rsp_valid_i && !refill_bad;
  assign loss         = refill_rsp_valid_i && refill_bad;

  assign stack_top_o   = top_q;
  assign spill_index_o = spill_index;

  // ---------------------------------------------------------------------------
  // Cache pushes in order: refilled node, lane 0, lane 1
  // ---------------------------------------------------------------------------
  logic [CacheCountWidth-1:0] cache_pops;
  logic [CacheCountWidth-1:0] cache_space;
  logic [CacheCountWidth-1:0] cache_pushes;
  node_index_t [2:0]          push_index;
  logic [2:0]                 push_valid;

  always_comb begin
    cache_pops  = CacheCountWidth'(check_issue && check_from_cache) +
                  CacheCountWidth'(spill);
    cache_space = CacheCountWidth'(CacheDepth) - cache_count_q + cache_pops;

    push_index[0] = top_q;
    push_index[1] = free_res_o[0].index;
    push_index[2] = free_res_o[1].index;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      free_keep_o[lane] = free_res_o[lane].valid && free_res_o[lane].ok && !lost_q;
    end
    push_valid   = {free_keep_o, refill_done};
    cache_pushes = CacheCountWidth'(refill_done) + CacheCountWidth'(free_keep_o[0]) +
                   CacheCountWidth'(free_keep_o[1]);
  end

  // ---------------------------------------------------------------------------
  // Free admission
  // ---------------------------------------------------------------------------
  // A free accepted now reaches the cache three clocks later, and the free
  // ready output is a register. The cache is therefore kept able to take every
  // free in the bitmap pipeline, the two the open flag lets in during this
  // clock, two more for the next clock and one refill, counting no pop.
  logic [FlightWidth-1:0]     flight_q;
  logic [FlightWidth-1:0]     flight_in;
  logic [FlightWidth-1:0]     flight_out;
  logic [CacheCountWidth:0]   committed;

  always_comb begin
    flight_in  = FlightWidth'(free_valid_i[0]) + FlightWidth'(free_valid_i[1]);
    flight_out = FlightWidth'(free_res_o[0].valid) + FlightWidth'(free_res_o[1].valid);
    committed  = {1'b0, cache_count_q} + (CacheCountWidth + 1)'(flight_q) +
                 (CacheCountWidth + 1)'(flight_in) + (CacheCountWidth + 1)'(RefillReserve) +
                 (free_open_i ? (CacheCountWidth + 1)'(NumPipes) : '0);
  end

  assign free_room_o = (committed + (CacheCountWidth + 1)'(NumPipes)) <=
                       (CacheCountWidth + 1)'(CacheDepth);

  // ---------------------------------------------------------------------------
  // List state
  // ---------------------------------------------------------------------------
  chan_count_t free_count_next;

  always_comb begin
    free_count_next = free_count_q + chan_count_t'(free_keep_o[0]) +
                      chan_count_t'(free_keep_o[1]) - chan_count_t'(check_fail_o) -
                      chan_count_t'(ready_pop_i);
  end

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
      ready_count_q <= ready_count_q + ReadyCountWidth'(check_done && check_ok) -
                       ReadyCountWidth'(ready_pop_i);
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
        free_count_q  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned push = 0; push < 3; push++) begin
      if (push_valid[push]) begin
        logic [CacheCountWidth-1:0] offset;
        offset = cache_count_q;
        for (int unsigned prior = 0; prior < push; prior++) begin
          offset = offset + CacheCountWidth'(push_valid[prior]);
        end
        cache_q[cache_head_q + CachePtrWidth'(offset)] <= push_index[push];
      end
    end
    if (check_done && check_ok) begin
      ready_q[ready_head_q + ReadyPtrWidth'(ready_count_q)] <= check_done_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ready_valid_o = (ready_count_q != '0) && !lost_q;
  assign ready_index_o = ready_q[ready_head_q];
  assign lost_o        = lost_q;
  assign loss_o        = loss;
  assign loss_index_o  = top_q;
  assign loss_count_o  = free_count_next;
  assign free_count_o  = free_count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef CTM_BUFM_MODEL
  // Every free node of a working channel sits in exactly one list
  chan_count_t listed;
  assign listed = chan_count_t'(cache_count_q) + depth_q + chan_count_t'(ready_count_q) +
                  chan_count_t'(inflight_q) + (chan_count_t'(NodesPerChan) - fresh_q);
  chan_free_count_listed : assert property (@(posedge clk_i)
    !rst_ni || lost_q || free_count_q == listed);
`endif

  `CTM_ASSERT(chan_ready_bound, ({1'b0, ready_count_q} + ReadyCountWidth'(inflight_q)) <=
                                (ReadyCountWidth + 1)'(ReadyDepth))
  `CTM_ASSERT(chan_cache_bound, cache_count_q <= CacheCountWidth'(CacheDepth))
  `CTM_ASSERT(chan_cache_room, cache_pushes <= cache_space)
  `CTM_ASSERT(chan_flight_bound, flight_q <= FlightWidth'(2 * NumPipes))
  `CTM_ASSERT(chan_outstanding_bound, ({1'b0, cache_count_q} + (CacheCountWidth + 1)'(flight_q) +
                                      (CacheCountWidth + 1)'(flight_in) +
                                      (CacheCountWidth + 1)'(pending_q)) <=
                                     (CacheCountWidth + 1)'(CacheDepth))
  `CTM_ASSERT(chan_pop_when_ready, ready_pop_i |-> ready_valid_o)
  `CTM_ASSERT(chan_refill_expected, refill_rsp_valid_i |-> pending_q)
  `CTM_ASSERT(chan_no_stack_with_refill, !(spill_req_o && refill_req_o))
  `CTM_ASSERT(chan_fresh_bound, fresh_q <= chan_count_t'(NodesPerChan))

endmodule
