// =============================================================================
// ctm_bufm_formal.sv : free-node conservation harness for ctm_bufm
// =============================================================================

module ctm_bufm_formal
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
#(
  parameter int unsigned LocalDepth = LocalStackDepth
) (
  input logic                          clk_i,
  input node_t                         magic_i,
  input logic         [NumPipes-1:0]   take_i,
  input logic         [NumPipes-1:0]   free_valid_i,
  input node_t        [NumPipes-1:0]   free_node_i,
  input logic      [NumChannels-1:0]   busy_i,
  input logic         [StackPorts-1:0] lnk_ready_i,
  input logic         [StackPorts-1:0] lnk_rsp_go_i,
  input logic         [StackPorts-1:0] lnk_err_i,
  input logic                          audit_start_i,
  input logic         [AuditMarks-1:0] audit_mark_valid_i,
  input node_t        [AuditMarks-1:0] audit_mark_node_i,
  input logic                          audit_sweep_i,
  input logic                          abandon_i
);

  localparam int unsigned RspDepth     = 2;
  localparam int unsigned RspCountBits = 2;
  localparam int unsigned FreeStages   = 4;
  localparam int unsigned HitBits      = 5;
  localparam int unsigned LocalSlots   = (LocalDepth > 0) ? LocalDepth : 1;
  localparam int unsigned LocalWidth   = 3;

  typedef logic [HitBits-1:0] hits_t;

  // ---------------------------------------------------------------------------
  // Reset in the first clock only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic        [NumPipes-1:0] alloc_valid;
  node_t       [NumPipes-1:0] alloc_node;
  logic        [NumPipes-1:0] alloc_take;
  logic        [NumPipes-1:0] free_valid;
  logic        [NumPipes-1:0] free_ready;
  node_count_t                free_nodes;
  logic         [StackPorts-1:0] lnk_req_valid;
  lnk_aux_req_t [StackPorts-1:0] lnk_req;
  logic         [StackPorts-1:0] lnk_req_ready;
  logic         [StackPorts-1:0] lnk_rsp_valid;
  lnk_aux_rsp_t [StackPorts-1:0] lnk_rsp;
  logic                       init_done;
  logic                       err_valid;
  err_evt_t                   err;
  logic                       audit_start;
  logic                       audit_sweep;
  logic                       audit_busy;
  logic                       audit_sweep_done;
  node_count_t                audit_returned;
  logic                       audit_conflict_valid;
  node_t                      audit_conflict_node;
  logic     [NumChannels-1:0] stack_lost;
  logic    [RebuildWidth-1:0] stack_rebuilds;
  logic        [NumPipes-1:0] leaked_free;

  // Takes only of shown nodes, frees only while ready. A sender that holds its
  // free until ready looks the same to the unit, because ready is a register.
  // A shown node may be taken in any clock, also while a stray free of it is
  // still in the bitmap pipeline. A leaked node is never freed, because no
  // queue reaches it any more.
  assign alloc_take = take_i & alloc_valid;
  assign free_valid = free_valid_i & free_ready & ~leaked_free;

  ctm_bufm #(
    .LocalDepth (LocalDepth)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .alloc_valid_o   (alloc_valid),
    .alloc_node_o    (alloc_node),
    .alloc_take_i    (alloc_take),
    .free_valid_i    (free_valid),
    .free_node_i     (free_node_i),
    .free_ready_o    (free_ready),
    .chan_busy_i     (busy_i),
    .free_nodes_o    (free_nodes),
    .lnk_req_valid_o (lnk_req_valid),
    .lnk_req_o       (lnk_req),
    .lnk_req_ready_i (lnk_req_ready),
    .lnk_rsp_valid_i (lnk_rsp_valid),
    .lnk_rsp_i       (lnk_rsp),
    .audit_start_i          (audit_start),
    .audit_mark_valid_i     (audit_mark_valid_i),
    .audit_mark_node_i      (audit_mark_node_i),
    .audit_sweep_i          (audit_sweep),
    .audit_busy_o           (audit_busy),
    .audit_sweep_done_o     (audit_sweep_done),
    .audit_returned_o       (audit_returned),
    .audit_conflict_valid_o (audit_conflict_valid),
    .audit_conflict_node_o  (audit_conflict_node),
    .stack_lost_o           (stack_lost),
    .stack_rebuilds_o       (stack_rebuilds),
    .peek_valid_i           (1'b0),
    .peek_node_i            ('0),
    .peek_ready_o           (),
    .peek_rsp_valid_o       (),
    .peek_used_o            (),
    .init_done_o     (init_done),
    .err_valid_o     (err_valid),
    .err_o           (err)
  );

  // ---------------------------------------------------------------------------
  // Abstract link memory, next field only
  // ---------------------------------------------------------------------------
  // Writes land and reads sample at acceptance. Read responses of each stack
  // port return in order after any delay, and any of them may carry a
  // double-bit error.
  node_t [NumNodes-1:0] lnk_mem_q;

  for (genvar port = 0; port < StackPorts; port++) begin : g_lnk
    lnk_aux_rsp_t [RspDepth-1:0] rsp_q;
    logic [RspCountBits-1:0]     rsp_count_q;
    logic                        rsp_push;
    lnk_aux_rsp_t                rsp_new;

    assign lnk_req_ready[port] = lnk_ready_i[port] && (rsp_count_q < RspCountBits'(RspDepth));
    assign rsp_push            = lnk_req_valid[port] && lnk_req_ready[port] &&
                                 !lnk_req[port].write;
    assign rsp_new.next        = lnk_mem_q[lnk_req[port].node];
    assign rsp_new.err_double  = lnk_err_i[port];
    assign lnk_rsp_valid[port] = (rsp_count_q != '0) && lnk_rsp_go_i[port];
    assign lnk_rsp[port]       = rsp_q[0];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rsp_count_q <= '0;
      end else begin
        rsp_count_q <= rsp_count_q + RspCountBits'(rsp_push) -
                       RspCountBits'(lnk_rsp_valid[port]);
        if (lnk_rsp_valid[port]) begin
          rsp_q[0] <= rsp_q[1];
        end
        if (rsp_push) begin
          rsp_q[rsp_count_q - RspCountBits'(lnk_rsp_valid[port])] <= rsp_new;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < StackPorts; port++) begin
      if (lnk_req_valid[port] && lnk_req_ready[port] && lnk_req[port].write) begin
        lnk_mem_q[lnk_req[port].node] <= lnk_req[port].next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel state, read through the hierarchy
  // ---------------------------------------------------------------------------
  node_index_t [NumChannels-1:0][CacheDepth-1:0] chan_cache;
  logic [NumChannels-1:0][CachePtrWidth-1:0]     chan_cache_head;
  logic [NumChannels-1:0][CacheCountWidth-1:0]   chan_cache_count;
  node_index_t [NumChannels-1:0][ReadyDepth-1:0] chan_ready;
  logic [NumChannels-1:0][ReadyPtrWidth-1:0]     chan_ready_head;
  logic [NumChannels-1:0][ReadyCountWidth-1:0]   chan_ready_count;
  logic [NumChannels-1:0][1:0]                   chan_inflight;
  chan_count_t [NumChannels-1:0]                 chan_fresh;
  node_index_t [NumChannels-1:0]                 chan_top;
  chan_count_t [NumChannels-1:0]                 chan_depth;
  logic [NumChannels-1:0]                        chan_lost;
  chan_count_t [NumChannels-1:0]                 chan_free_count;
  bitmap_op_t [NumChannels-1:0][NumPipes-1:0]    chan_b_op;
  bitmap_op_t [NumChannels-1:0][NumPipes-1:0]    chan_c_op;
  bitmap_op_t [NumChannels-1:0][NumPipes-1:0]    chan_d_op;
  logic [NumChannels-1:0]                        chan_check_fail;
  logic [NumChannels-1:0]                        chan_spill;
  logic [NumChannels-1:0]                        chan_refill_done;
  logic [NumChannels-1:0]                        chan_loss;
  chan_count_t [NumChannels-1:0]                 chan_local_count;
  logic [NumChannels-1:0]                        chan_local_push;
  logic [NumChannels-1:0]                        chan_local_pop;
  logic [NumChannels-1:0]                        chan_local_valid;
  logic [NumChannels-1:0]                        chan_local_double;
  node_index_t [NumChannels-1:0]                 chan_local_index;
  node_index_t [NumChannels-1:0]                 chan_spill_index;
  word_t [NumChannels-1:0]                       chan_ret;
  word_addr_t [NumChannels-1:0]                  chan_ret_addr;
  logic [NumChannels-1:0]                        chan_sweep_done;
  word_t [NumChannels-1:0]                       chan_sweep_release;
  word_addr_t [NumChannels-1:0]                  chan_sweep_addr;
  logic [NumChannels-1:0]                        chan_rebuilt;
  logic [NumChannels-1:0]                        chan_sweep_push;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_probe
    assign chan_cache[chan]         = u_dut.g_chan[chan].u_chan.cache_q;
    assign chan_cache_head[chan]    = u_dut.g_chan[chan].u_chan.cache_head_q;
    assign chan_cache_count[chan]   = u_dut.g_chan[chan].u_chan.cache_count_q;
    assign chan_ready[chan]         = u_dut.g_chan[chan].u_chan.ready_q;
    assign chan_ready_head[chan]    = u_dut.g_chan[chan].u_chan.ready_head_q;
    assign chan_ready_count[chan]   = u_dut.g_chan[chan].u_chan.ready_count_q;
    assign chan_inflight[chan]      = u_dut.g_chan[chan].u_chan.inflight_q;
    assign chan_fresh[chan]         = u_dut.g_chan[chan].u_chan.fresh_q;
    assign chan_top[chan]           = u_dut.g_chan[chan].u_chan.top_q;
    assign chan_depth[chan]         = u_dut.g_chan[chan].u_chan.depth_q;
    assign chan_lost[chan]          = u_dut.g_chan[chan].u_chan.lost_q;
    assign chan_free_count[chan]    = u_dut.g_chan[chan].u_chan.free_count_q;
    assign chan_b_op[chan]          = u_dut.g_chan[chan].u_chan.u_bitmap.b_op_q;
    assign chan_c_op[chan]          = u_dut.g_chan[chan].u_chan.u_bitmap.c_op_q;
    assign chan_d_op[chan]          = u_dut.g_chan[chan].u_chan.u_bitmap.d_op_q;
    assign chan_check_fail[chan]    = u_dut.g_chan[chan].u_chan.check_fail_o;
    assign chan_spill[chan]         = u_dut.g_chan[chan].u_chan.spill;
    assign chan_refill_done[chan]   = u_dut.g_chan[chan].u_chan.refill_done;
    assign chan_loss[chan]          = u_dut.g_chan[chan].u_chan.loss;
    assign chan_local_count[chan]   = u_dut.g_chan[chan].u_chan.local_count;
    assign chan_local_push[chan]    = u_dut.g_chan[chan].u_chan.local_push;
    assign chan_local_pop[chan]     = u_dut.g_chan[chan].u_chan.local_pop;
    assign chan_local_valid[chan]   = u_dut.g_chan[chan].u_chan.local_valid;
    assign chan_local_double[chan]  = u_dut.g_chan[chan].u_chan.local_double;
    assign chan_local_index[chan]   = u_dut.g_chan[chan].u_chan.local_index;
    assign chan_spill_index[chan]   = u_dut.g_chan[chan].u_chan.spill_index;
    assign chan_ret[chan]           = u_dut.g_chan[chan].u_chan.ret_both;
    assign chan_ret_addr[chan]      = u_dut.g_chan[chan].u_chan.ret_addr_q;
    assign chan_sweep_done[chan]    = u_dut.g_chan[chan].u_chan.sweep_done;
    assign chan_sweep_release[chan] = u_dut.g_chan[chan].u_chan.sweep_release;
    assign chan_sweep_addr[chan]    =
        u_dut.g_chan[chan].u_chan.bitmap_res[1].index[NodeIndexWidth-1 -: WordAddrWidth];
    assign chan_rebuilt[chan]       = u_dut.g_chan[chan].u_chan.rebuilt_o;
    assign chan_sweep_push[chan]    = u_dut.g_chan[chan].u_chan.sweep_push;
  end

  // ---------------------------------------------------------------------------
  // On-chip stack contents
  // ---------------------------------------------------------------------------
  // The harness keeps its own copy of every on-chip stack, written and read
  // at the unit's pointer, and a popped node must come out of the RAM and its
  // decoder unchanged. The double-error flag of the decoder is cut to a free
  // variable in the proof, so any pop may discard the channel's lists.
  node_index_t [NumChannels-1:0][LocalSlots-1:0] local_q;
  node_index_t [NumChannels-1:0]                 local_pop_q;
  logic        [NumChannels-1:0]                 local_data_ok;

  always_ff @(posedge clk_i) begin
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      if (chan_local_push[chan]) begin
        local_q[chan][LocalWidth'(chan_local_count[chan])] <= chan_spill_index[chan];
      end
      if (chan_local_pop[chan]) begin
        local_pop_q[chan] <= local_q[chan][LocalWidth'(chan_local_count[chan] -
                                                        chan_count_t'(1))];
      end
    end
  end

  always_comb begin
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      local_data_ok[chan] = !chan_local_valid[chan] || chan_local_double[chan] ||
                            (chan_local_index[chan] == local_pop_q[chan]);
    end
  end

  // ---------------------------------------------------------------------------
  // List sizes of every channel
  // ---------------------------------------------------------------------------
  logic [NumChannels-1:0] chan_inflight_ok;
  logic [NumChannels-1:0] chan_listed_ok;
  node_count_t            listed_total;

  always_comb begin
    listed_total = node_count_t'(u_dut.slot_valid_q[0]) + node_count_t'(u_dut.slot_valid_q[1]);
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      logic [1:0]  checks;
      chan_count_t listed;
      checks = '0;
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        checks = checks + 2'(chan_b_op[chan][lane].valid && chan_b_op[chan][lane].check) +
                 2'(chan_c_op[chan][lane].valid && chan_c_op[chan][lane].check) +
                 2'(chan_d_op[chan][lane].valid && chan_d_op[chan][lane].check);
      end
      listed = chan_count_t'(chan_cache_count[chan]) + chan_depth[chan] +
               chan_local_count[chan] + chan_count_t'(chan_local_valid[chan]) +
               chan_count_t'(chan_ready_count[chan]) + chan_count_t'(chan_inflight[chan]) +
               (chan_count_t'(NodesPerChan) - chan_fresh[chan]);
      // Checks in flight when the lists were lost are refused, and were taken
      // out of the count at the loss
      if (chan_lost[chan]) begin
        listed = listed - chan_count_t'(chan_inflight[chan]);
      end
      chan_inflight_ok[chan] = (checks == chan_inflight[chan]);
      chan_listed_ok[chan]   = (chan_free_count[chan] == listed);
      listed_total         = listed_total + node_count_t'(chan_free_count[chan]);
    end
  end

  // The free count shows the channel counts of the clock before
  node_count_t listed_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_total_q <= node_count_t'(NumNodes);
    end else begin
      listed_total_q <= listed_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked node
  // ---------------------------------------------------------------------------
  // Any one node, chosen at reset, is followed through every list. Its
  // channel's state is picked out of the probes above.
  node_t                          magic_q;
  chan_t                          tracked_chan;
  node_index_t                    tracked_index;
  node_index_t [CacheDepth-1:0]   tracked_cache;
  logic [CachePtrWidth-1:0]       tracked_cache_head;
  logic [CacheCountWidth-1:0]     tracked_cache_count;
  node_index_t [ReadyDepth-1:0]   tracked_ready;
  logic [ReadyPtrWidth-1:0]       tracked_ready_head;
  logic [ReadyCountWidth-1:0]     tracked_ready_count;
  bitmap_op_t [NumPipes-1:0]      tracked_b_op;
  bitmap_op_t [NumPipes-1:0]      tracked_c_op;
  bitmap_op_t [NumPipes-1:0]      tracked_d_op;
  bitmap_res_t [NumPipes-1:0]     tracked_res;
  logic [NumPipes-1:0]            tracked_keep;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      magic_q <= magic_i;
    end
  end

  assign tracked_chan        = node_chan(magic_q);
  assign tracked_index       = node_index(magic_q);
  assign tracked_cache       = chan_cache[tracked_chan];
  assign tracked_cache_head  = chan_cache_head[tracked_chan];
  assign tracked_cache_count = chan_cache_count[tracked_chan];
  assign tracked_ready       = chan_ready[tracked_chan];
  assign tracked_ready_head  = chan_ready_head[tracked_chan];
  assign tracked_ready_count = chan_ready_count[tracked_chan];
  assign tracked_b_op        = chan_b_op[tracked_chan];
  assign tracked_c_op        = chan_c_op[tracked_chan];
  assign tracked_d_op        = chan_d_op[tracked_chan];
  assign tracked_res         = u_dut.chan_free_res[tracked_chan];
  assign tracked_keep        = u_dut.chan_free_keep[tracked_chan];

  // Frees of the tracked node, good while it is allocated and bad otherwise
  logic [NumPipes-1:0]                  tracked_free;
  logic [NumPipes-1:0]                  tracked_good;
  logic [NumPipes-1:0]                  tracked_bad;
  logic [FreeStages-1:0][NumPipes-1:0]  good_q;
  logic [FreeStages-1:0][NumPipes-1:0]  bad_q;
  logic [NumPipes-1:0]                  tracked_take;
  logic                                 owned_q;
  logic                                 owned_d;
  logic                                 leaked_q;
  logic                                 abandon;
  logic                                 tracked_marked;
  logic                                 tracked_returned;
  word_addr_t                           tracked_word;
  logic [WordBitWidth-1:0]              tracked_bit;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      tracked_free[lane] = free_valid[lane] && (free_node_i[lane] == magic_q);
      tracked_take[lane] = alloc_take[lane] && (alloc_node[lane] == magic_q);
    end
    tracked_good[0] = tracked_free[0] && owned_q;
    tracked_good[1] = tracked_free[1] && owned_q && !tracked_good[0];
    tracked_bad     = tracked_free & ~tracked_good;
  end

  // An allocated node may be dropped by its holder at any time, as a queue
  // flush leaves the nodes behind a broken link. It is then leaked until an
  // audit sweep returns it.
  assign tracked_word     = tracked_index[NodeIndexWidth-1 -: WordAddrWidth];
  assign tracked_bit      = tracked_index[WordBitWidth-1:0];
  assign abandon          = abandon_i && owned_q && (tracked_good == '0);
  assign owned_d          = (owned_q && (tracked_good == '0) && !abandon) || (tracked_take != '0);
  assign tracked_returned = chan_sweep_done[tracked_chan] &&
                            chan_sweep_release[tracked_chan][tracked_bit] &&
                            (chan_sweep_addr[tracked_chan] == tracked_word);

  always_comb begin
    tracked_marked = 1'b0;
    for (int unsigned source = 0; source < AuditMarks; source++) begin
      tracked_marked |= audit_mark_valid_i[source] && (audit_mark_node_i[source] == magic_q);
    end
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      leaked_free[lane] = leaked_q && (free_node_i[lane] == magic_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      good_q   <= '0;
      bad_q    <= '0;
      owned_q  <= 1'b0;
      leaked_q <= 1'b0;
    end else begin
      good_q   <= {good_q[FreeStages-2:0], tracked_good};
      bad_q    <= {bad_q[FreeStages-2:0], tracked_bad};
      owned_q  <= owned_d;
      leaked_q <= (leaked_q && !tracked_returned) || abandon;
    end
  end

  // ---------------------------------------------------------------------------
  // Audit sequence
  // ---------------------------------------------------------------------------
  // An audit starts only while none runs. Every node held from the start
  // clock on must be marked after it, as the walk and the release marks do,
  // before the sweep may begin. The unit marks nodes taken after the start
  // itself.
  typedef enum logic [1:0] {
    AuditIdle,
    AuditMarking,
    AuditSweeping
  } audit_phase_e;

  audit_phase_e phase_q;
  logic         needs_mark_q;

  assign audit_start = audit_start_i && (phase_q == AuditIdle) && !audit_busy;
  assign audit_sweep = audit_sweep_i && (phase_q == AuditMarking) && !needs_mark_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q      <= AuditIdle;
      needs_mark_q <= 1'b0;
    end else begin
      if (audit_start) begin
        phase_q <= AuditMarking;
      end else if (audit_sweep) begin
        phase_q <= AuditSweeping;
      end else if ((phase_q == AuditSweeping) && audit_sweep_done) begin
        phase_q <= AuditIdle;
      end
      if (audit_start) begin
        needs_mark_q <= owned_d;
      end else if (tracked_marked || !owned_d) begin
        needs_mark_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Places that hold the tracked node
  // ---------------------------------------------------------------------------
  hits_t hit_fresh;
  hits_t hit_cache;
  hits_t hit_ready;
  hits_t hit_check;
  hits_t hit_stack;
  hits_t hit_local;
  hits_t hit_return;
  hits_t hit_slot;
  hits_t hit_transit;
  hits_t hit_free;
  hits_t hit_total;
  node_t cursor;

  // Next pointer of a stack entry, with the spill write not yet accepted
  function automatic node_t stack_next(node_t node);
    node_t next;
    next = lnk_mem_q[node];
    for (int unsigned port = 0; port < StackPorts; port++) begin
      if (lnk_req_valid[port] && lnk_req[port].write && (lnk_req[port].node == node)) begin
        next = lnk_req[port].next;
      end
    end
    return next;
  endfunction

  always_comb begin
    hit_fresh = hits_t'({1'b0, tracked_index} >= chan_fresh[tracked_chan]);

    hit_cache = '0;
    for (int unsigned entry = 0; entry < CacheDepth; entry++) begin
      hit_cache = hit_cache + hits_t'((CacheCountWidth'(entry) < tracked_cache_count) &&
                  (tracked_cache[tracked_cache_head + CachePtrWidth'(entry)] == tracked_index));
    end

    hit_ready = '0;
    for (int unsigned entry = 0; entry < ReadyDepth; entry++) begin
      hit_ready = hit_ready + hits_t'((ReadyCountWidth'(entry) < tracked_ready_count) &&
                  (tracked_ready[tracked_ready_head + ReadyPtrWidth'(entry)] == tracked_index));
    end

    hit_check = '0;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      hit_check = hit_check +
                  hits_t'(tracked_b_op[lane].valid && tracked_b_op[lane].check &&
                          (tracked_b_op[lane].index == tracked_index)) +
                  hits_t'(tracked_c_op[lane].valid && tracked_c_op[lane].check &&
                          (tracked_c_op[lane].index == tracked_index)) +
                  hits_t'(tracked_d_op[lane].valid && tracked_d_op[lane].check &&
                          (tracked_d_op[lane].index == tracked_index));
    end

    cursor    = {tracked_chan, chan_top[tracked_chan]};
    hit_stack = '0;
    for (int unsigned depth = 0; depth < NodesPerChan; depth++) begin
      hit_stack = hit_stack + hits_t'((chan_count_t'(depth) < chan_depth[tracked_chan]) &&
                                      (cursor == magic_q));
      cursor    = stack_next(cursor);
    end

    hit_local = hits_t'(chan_local_valid[tracked_chan] &&
                        (local_pop_q[tracked_chan] == tracked_index));
    for (int unsigned entry = 0; entry < LocalDepth; entry++) begin
      hit_local = hit_local + hits_t'((chan_count_t'(entry) < chan_local_count[tracked_chan]) &&
                                      (local_q[tracked_chan][entry] == tracked_index));
    end

    hit_return = hits_t'(chan_ret[tracked_chan][tracked_bit] &&
                         (chan_ret_addr[tracked_chan] == tracked_word));

    hit_slot = '0;
    for (int unsigned slot = 0; slot < NumPipes; slot++) begin
      hit_slot = hit_slot + hits_t'(alloc_valid[slot] && (alloc_node[slot] == magic_q));
    end

    hit_transit = '0;
    for (int unsigned stage = 0; stage < FreeStages; stage++) begin
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        hit_transit = hit_transit + hits_t'(good_q[stage][lane]);
      end
    end

    hit_free  = hit_fresh + hit_cache + hit_ready + hit_check + hit_stack + hit_local +
                hit_return;
    hit_total = hits_t'(owned_q) + hits_t'(leaked_q) + hit_slot + hit_transit + hit_free;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A free node of a channel that lost its lists is in none until the rebuild
  bufm_node_once : assert property (@(posedge clk_i)
    !rst_ni || (hit_total == hits_t'(1)) || (chan_lost[tracked_chan] && (hit_total == '0)));

  bufm_take_unowned : assert property (@(posedge clk_i)
    !rst_ni || (tracked_take == '0) || !owned_q);

  bufm_good_free_0 : assert property (@(posedge clk_i)
    !rst_ni || !good_q[FreeStages-1][0] ||
    (tracked_res[0].valid && tracked_res[0].ok && (tracked_res[0].index == tracked_index)));

  bufm_good_free_1 : assert property (@(posedge clk_i)
    !rst_ni || !good_q[FreeStages-1][1] ||
    (tracked_res[1].valid && tracked_res[1].ok && (tracked_res[1].index == tracked_index)));

  bufm_bad_free_0 : assert property (@(posedge clk_i)
    !rst_ni || !bad_q[FreeStages-1][0] ||
    (tracked_res[0].valid && !tracked_res[0].ok && (tracked_res[0].index == tracked_index) &&
     !tracked_keep[0] &&
     ((tracked_res[0].code == ErrDoubleFree) || (tracked_res[0].code == ErrNodeRange))));

  bufm_bad_free_1 : assert property (@(posedge clk_i)
    !rst_ni || !bad_q[FreeStages-1][1] ||
    (tracked_res[1].valid && !tracked_res[1].ok && (tracked_res[1].index == tracked_index) &&
     !tracked_keep[1] &&
     ((tracked_res[1].code == ErrDoubleFree) || (tracked_res[1].code == ErrNodeRange))));

  bufm_check_never_fails : assert property (@(posedge clk_i)
    !rst_ni || (chan_check_fail == '0));

  bufm_inflight_counted : assert property (@(posedge clk_i)
    !rst_ni || (&chan_inflight_ok));

  bufm_chan_listed : assert property (@(posedge clk_i)
    !rst_ni || (&chan_listed_ok));

  bufm_free_total : assert property (@(posedge clk_i)
    !rst_ni || (free_nodes == listed_total_q));

  bufm_slots_differ : assert property (@(posedge clk_i)
    !rst_ni || !(&alloc_valid) || (alloc_node[0] != alloc_node[1]));

  bufm_local_data : assert property (@(posedge clk_i)
    !rst_ni || (&local_data_ok));

`ifndef SYNTHESIS
  // Temporal forms of the free checks
  bufm_good_free_sva_0 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_good[0] |-> ##4 (tracked_res[0].valid && tracked_res[0].ok));
  bufm_good_free_sva_1 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_good[1] |-> ##4 (tracked_res[1].valid && tracked_res[1].ok));
  bufm_bad_free_sva_0 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_bad[0] |-> ##4 (tracked_res[0].valid && !tracked_res[0].ok));
  bufm_bad_free_sva_1 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_bad[1] |-> ##4 (tracked_res[1].valid && !tracked_res[1].ok));
  bufm_take_then_owned_sva : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tracked_take != '0) |=> owned_q);
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  bufm_cover_spill : cover property (@(posedge clk_i) rst_ni && chan_spill[tracked_chan]);
  bufm_cover_stacked : cover property (@(posedge clk_i) rst_ni && (hit_stack != '0));
  bufm_cover_double_free : cover property (@(posedge clk_i) rst_ni && bad_q[FreeStages-1][1] &&
                                           good_q[FreeStages-1][0]);
  bufm_cover_refill : cover property (@(posedge clk_i) rst_ni && chan_refill_done[tracked_chan]);
  bufm_cover_loss : cover property (@(posedge clk_i) rst_ni && chan_loss[tracked_chan]);
  bufm_cover_local_loss : cover property (@(posedge clk_i) rst_ni &&
                                          chan_local_valid[tracked_chan] &&
                                          chan_local_double[tracked_chan]);
  bufm_cover_leak_returned : cover property (@(posedge clk_i) rst_ni && leaked_q &&
                                             tracked_returned);

  // A stray free checked after the node was taken
  bufm_cover_take_race : cover property (@(posedge clk_i) rst_ni && owned_q &&
                                         (bad_q[FreeStages-1] != '0));

`ifndef SYNTHESIS
  // Second allocation of the tracked node, past the proof depth
  logic taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
    end else if (tracked_take != '0) begin
      taken_q <= 1'b1;
    end
  end

  bufm_cover_reuse : cover property (@(posedge clk_i) rst_ni && (tracked_take != '0) && taken_q);
`endif

  // Event port and audit status are not checked here
  logic unused_out;
  assign unused_out = err_valid ^ (^err) ^ (^audit_returned) ^ audit_conflict_valid ^
                      (^audit_conflict_node) ^ (^stack_lost) ^ (^stack_rebuilds) ^
                      (^chan_sweep_push);

endmodule
