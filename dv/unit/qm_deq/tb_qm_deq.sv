// =============================================================================
// tb_qm_deq.sv : dequeue pipelines against an enqueue and scheduler model
// =============================================================================

module tb_qm_deq;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_qm_pkg::*;

  // ---------------------------------------------------------------------------
  // Test constants
  // ---------------------------------------------------------------------------
  localparam int QueuesPerPipe = 6;
  localparam int TestQueues    = QueuesPerPipe * NumPipes;
  localparam int EnqStages     = QmInflight / 2;
  localparam int CycleLimit    = 700000;
  localparam int CountHalf     = 1 << (PktCountWidth - 1);
  localparam int PhaseLimit    = 80000;

  typedef struct packed {
    int node;
    int first_slot;
    int slots;
    int last_beats;
    bit first;
    bit last;
  } rec_exp_t;

  class packet_c;
    int       qi;
    int       seq;
    int       len;
    int       cells;
    int       port;
    rec_exp_t recs[$];
    int       rec_idx;
    int       first_node;
    int       first_version;
    bit       committed;
    int       charge;
  endclass

  // ---------------------------------------------------------------------------
  // Clock, reset and the two pipes
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [NumPipes-1:0]           commit_valid;
  commit_t [NumPipes-1:0]        commit;
  logic [NumPipes-1:0]           lnk_cnt_valid;
  qm_lnk_cnt_t [NumPipes-1:0]    lnk_cnt;
  qm_inflight_t [QmInflight-1:0] enq_inflight;
  logic [NumPipes-1:0]           commit_ready;
  logic [1:0]                    room_seen;

  logic [NumPipes-1:0]           drain_valid;
  qm_drain_t [NumPipes-1:0]      drain;
  logic [NumPipes-1:0]           lnk_rd_valid;
  node_t [NumPipes-1:0]          lnk_rd_node;
  logic [NumPipes-1:0]           lnk_rd_ready;
  logic [NumPipes-1:0]           lnk_rsp_valid;
  qm_lnk_rsp_t [NumPipes-1:0]    lnk_rsp;
  logic [NumPipes-1:0]           bl_valid;
  queue_t [NumPipes-1:0]         bl_queue;
  logic [NumPipes-1:0]           op_valid;
  deq_op_t [NumPipes-1:0]        op;
  logic [NumPipes-1:0]           op_ready;
  logic [NumPipes-1:0]           rsp_valid;
  deq_rsp_t [NumPipes-1:0]       rsp;
  logic [NumPipes-1:0]           seg_valid;
  seg_t [NumPipes-1:0]           seg;
  logic [NumPipes-1:0]           seg_ready;
  logic [NumPipes-1:0]           init_done;
  logic [NumPipes-1:0]           ctl_valid;
  qm_ctl_t [NumPipes-1:0]        ctl;
  logic [NumPipes-1:0]           ctl_ready;
  logic [NumPipes-1:0]           ctl_done_valid;
  qm_ctl_done_t [NumPipes-1:0]   ctl_done;
  evt_lost_t [NumPipes-1:0]      err_lost;
  int                            err_lost_count;
  logic [NumPipes-1:0]           scrub_valid;
  logic [NumPipes-1:0][PipeQueueWidth-1:0] scrub_index;
  logic [NumPipes-1:0]           scrub_ready;
  logic [NumPipes-1:0]           walk_mark_valid;
  node_t [NumPipes-1:0]          walk_mark_node;
  logic [NumPipes-1:0]           rel_mark_valid;
  node_t [NumPipes-1:0]          rel_mark_node;
  logic [NumPipes-1:0][DeqCauses-1:0] cause_valid;
  qm_cause_t [NumPipes-1:0][DeqCauses-1:0] cause;
  logic [NumPipes-1:0]           err_valid;
  err_evt_t [NumPipes-1:0]       err;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_dut
    ctm_qm_deq #(
      .Pipe (pipe)
    ) u_deq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .commit_valid_i  (commit_valid),
      .commit_i        (commit),
      .lnk_cnt_valid_i (lnk_cnt_valid),
      .lnk_cnt_i       (lnk_cnt),
      .enq_inflight_i  (enq_inflight),
      .commit_ready_o  (commit_ready[pipe]),
      .drain_valid_o   (drain_valid[pipe]),
      .drain_o         (drain[pipe]),
      .lnk_rd_valid_o  (lnk_rd_valid[pipe]),
      .lnk_rd_node_o   (lnk_rd_node[pipe]),
      .lnk_rd_ready_i  (lnk_rd_ready[pipe]),
      .lnk_rsp_valid_i (lnk_rsp_valid[pipe]),
      .lnk_rsp_i       (lnk_rsp[pipe]),
      .bl_valid_o      (bl_valid[pipe]),
      .bl_queue_o      (bl_queue[pipe]),
      .op_valid_i      (op_valid[pipe]),
      .op_i            (op[pipe]),
      .op_ready_o      (op_ready[pipe]),
      .rsp_valid_o     (rsp_valid[pipe]),
      .rsp_o           (rsp[pipe]),
      .ctl_valid_i      (ctl_valid[pipe]),
      .ctl_i            (ctl[pipe]),
      .ctl_ready_o      (ctl_ready[pipe]),
      .ctl_done_valid_o (ctl_done_valid[pipe]),
      .ctl_done_o       (ctl_done[pipe]),
      .cause_valid_o    (cause_valid[pipe]),
      .cause_o          (cause[pipe]),
      .scrub_valid_i     (scrub_valid[pipe]),
      .scrub_index_i     (scrub_index[pipe]),
      .scrub_ready_o     (scrub_ready[pipe]),
      .walk_mark_valid_o (walk_mark_valid[pipe]),
      .walk_mark_node_o  (walk_mark_node[pipe]),
      .rel_mark_valid_o  (rel_mark_valid[pipe]),
      .rel_mark_node_o   (rel_mark_node[pipe]),
      .seg_valid_o     (seg_valid[pipe]),
      .seg_o           (seg[pipe]),
      .seg_ready_i     (seg_ready[pipe]),
      .init_done_o     (init_done[pipe]),
      .err_valid_o     (err_valid[pipe]),
      .err_o           (err[pipe]),
      .err_lost_o      (err_lost[pipe])
    );
  end

  assign g_dut_op_valid = {g_dut[1].u_deq.u_lookup.op_valid_i, g_dut[0].u_deq.u_lookup.op_valid_i};

  // Bit flips in the head state RAM of a pipe, and scrub write-backs seen
  `define HEAD_WORD(p, b) g_dut[p].u_deq.u_lookup.u_head_ram.g_bank[b].u_ram.mem_q[flip_index / 2]

  always @(posedge clk) begin
    if (flip_go) begin
      case ({flip_pipe[0], flip_index[0]})
        2'b00: begin
          `HEAD_WORD(0, 0)[flip_mask_bit0] <= !`HEAD_WORD(0, 0)[flip_mask_bit0];
          if (flip_mask_bit1 >= 0) `HEAD_WORD(0, 0)[flip_mask_bit1] <= !`HEAD_WORD(0, 0)[flip_mask_bit1];
        end
        2'b01: begin
          `HEAD_WORD(0, 1)[flip_mask_bit0] <= !`HEAD_WORD(0, 1)[flip_mask_bit0];
          if (flip_mask_bit1 >= 0) `HEAD_WORD(0, 1)[flip_mask_bit1] <= !`HEAD_WORD(0, 1)[flip_mask_bit1];
        end
        2'b10: begin
          `HEAD_WORD(1, 0)[flip_mask_bit0] <= !`HEAD_WORD(1, 0)[flip_mask_bit0];
          if (flip_mask_bit1 >= 0) `HEAD_WORD(1, 0)[flip_mask_bit1] <= !`HEAD_WORD(1, 0)[flip_mask_bit1];
        end
        default: begin
          `HEAD_WORD(1, 1)[flip_mask_bit0] <= !`HEAD_WORD(1, 1)[flip_mask_bit0];
          if (flip_mask_bit1 >= 0) `HEAD_WORD(1, 1)[flip_mask_bit1] <= !`HEAD_WORD(1, 1)[flip_mask_bit1];
        end
      endcase
    end
    scrub_fixes += int'(g_dut[0].u_deq.u_lookup.sc_wr) + int'(g_dut[1].u_deq.u_lookup.sc_wr);
    if (rst_n) begin
      err_lost_count += int'(err_lost[0]) + int'(err_lost[1]);
    end
  end

  `undef HEAD_WORD

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  int          cycle;
  int          failures;
  string       first_failure;

  queue_t      queue_id [TestQueues];

  // Enqueue side: tail state, drain epochs, linked and committed counts
  bit          tail_valid [TestQueues];
  int          tail_node [TestQueues];
  int          tail_slot [TestQueues];
  bit          tail_pol [TestQueues];
  int          tail_epoch [TestQueues];
  int          epoch [TestQueues];
  int          linked [TestQueues];
  int          committed [TestQueues];

  // Expected packets in link order, not yet fully dequeued
  packet_c     expect_q [TestQueues][$];
  int          dequeued [TestQueues];

  // Link memory as read by the dequeue side, the enqueue model's own copy,
  // and node ownership
  link_entry_t lmem [NumNodes];
  link_entry_t ment [NumNodes];
  int          node_owner [NumNodes];
  int          node_pending [NumNodes];
  int          node_cum_bytes [NumNodes][$];
  int          node_cum_cells [NumNodes][$];
  int          pool [$];
  int          limbo_node [$];
  int          limbo_time [$];
  int          freed_total;
  int          alloc_total;

  // Enqueue pipeline: stage 0 is the tail read, the last stage broadcasts
  bit          stage_valid [EnqStages][NumPipes];
  packet_c     stage_pkt [EnqStages][NumPipes];
  bit          stage_fresh [EnqStages][NumPipes];
  link_entry_t stage_writes_entry [EnqStages][NumPipes][$];
  int          stage_writes_node [EnqStages][NumPipes][$];

  // Commit order is link order over all queues
  packet_c     rob [$];
  int          rob_time [$];

  // Link read responses per pipe
  link_entry_t lrsp_entry [NumPipes][$];
  bit          lrsp_fault [NumPipes][$];
  bit          lrsp_single [NumPipes][$];

  // Corrected single-bit errors on link reads, by node, until reported
  int          single_per_mille;
  int          single_expect [NumPipes][int];
  int          singles_sent;
  int          singles_seen;
  int          lrsp_due [NumPipes][$];
  int          lrsp_last_due [NumPipes];

  // Scheduler model
  bit          active [TestQueues];
  bit          outstanding [TestQueues];
  int          deficit [TestQueues];
  bit          new_round [TestQueues];
  int          quantum [TestQueues];
  int          op_fifo_qi [NumPipes][$];
  int          op_fifo_deficit [NumPipes][$];
  int          op_fifo_committed [NumPipes][$];
  int          taken_by_rsp [TestQueues];
  int          rsp_packets [TestQueues][$];
  int          rsp_charge [TestQueues][$];
  int          rec_charge [TestQueues][$];
  bit          op_hold [NumPipes];

  // Segment consumer
  int          open_qi [NumPipes];
  int          seg_ready_pct [NumPipes];
  int          records_seen;
  int          releases_seen;
  int          drains_seen;
  int          reads_seen;
  int          ops_seen;
  int          fit_stops_seen;
  int          head_charges_seen;
  int          empties_seen;
  int          spans_seen;
  int          boundary_seen;
  int          boundary_drains;
  int          fresh_after_drain;
  int          parked_releases;
  int          drain_releases;
  int          drain_cycle [TestQueues];
  int          drain_node [TestQueues];

  // Chain faults: a queue whose link read is corrupted stops for good
  bit          dead [TestQueues];
  int          fault_pipe;
  int          fault_node [NumPipes];
  int          faults_armed;
  int          faults_done;
  int          aborts_seen;
  int          fault_errs_seen;
  int          causes_seen;

  // Containment ops: issue queue, ops awaiting their result, and the flush
  // model (nodes in chain order up to the expected break)
  int          ctl_kind [NumPipes][$];
  int          ctl_qi [NumPipes][$];
  int          ctl_wait_kind [NumPipes][$];
  int          ctl_wait_qi [NumPipes][$];
  bit          quar [TestQueues];
  bit          sched_block [TestQueues];
  bit          flushing [TestQueues];
  bit          flush_checked [TestQueues];
  int          flush_chain [TestQueues][$];
  int          flush_break [TestQueues];
  int          flush_released [TestQueues];
  bit          flush_done [TestQueues];
  bit          flush_brk [TestQueues];
  bit          flush_marker [TestQueues];
  int          flush_retries [TestQueues];
  int          flushes_complete;
  int          quar_empty_rsps;
  int          lost_nodes;
  int          force_qi [$];

  // Head state scrub: row per pipe, flipped words, an idle queue with a
  // double-bit flip
  bit          scrub_on;
  bit          scrub_burst = 1'b0;
  int          burst_idle = 0;
  int          burst_reads = 0;
  logic [NumPipes-1:0] g_dut_op_valid;
  bit          scrub_pend [NumPipes];
  int          scrub_row [NumPipes];
  int          scrub_reads;
  bit          head_flipped [queue_t];
  int          head_singles_seen;
  queue_t      scrub_double_queue;
  bit          scrub_double_armed;
  int          scrub_double_causes;
  int          scrub_double_events;
  int          scrub_fixes;
  bit          flip_go;
  int          flip_pipe;
  int          flip_index;
  int          flip_mask_bit0;
  int          flip_mask_bit1;

  // Error event overflow: idle head rows flipped and scrubbed once each
  // while held link responses come back in consecutive clocks
  bit          idle_flipped [queue_t];
  int          idle_rows [NumPipes][$];
  bit          idle_scrub;
  bit          rsp_hold;
  int          idle_reads;
  int          idle_events;

  bit          walk_marked [TestQueues][int];
  bit          walking [TestQueues];
  int          walk_committed [TestQueues];
  int          walk_expect_brk [TestQueues];
  int          walks_complete;
  int          walk_marks;
  int          rel_marks;
  int          rel_marks_base;
  int          freed_base;
  int          op_fifo_quar [NumPipes][$];

  // Output rate measurement
  int          measure_start;
  int          measure_records;
  int          measure_packets;
  int          start_cycle;
  bit          measuring;

  // Traffic control
  int          enq_pct;
  int          len_mode;
  int          queue_mask;
  int          lnk_ready_pct;
  int          lnk_latency_max;
  int          commit_latency_max;
  int          op_pct;
  int          enq_lanes;
  int          commit_lanes;
  int          backlog_limit;
  int          focus_qi;

  // Commit burst to many fresh queues of pipe 0, outside the test queues
  bit          burst;
  int          burst_next;
  int          burst_commits;
  int          burst_events;
  int          burst_seq [queue_t];
  int          burst_pending [queue_t];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void fail(string message);
    failures++;
    if (failures == 1) begin
      first_failure = message;
    end
    if (failures <= 10) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  function automatic int queue_index(queue_t queue);
    for (int qi = 0; qi < TestQueues; qi++) begin
      if (queue_id[qi] == queue) begin
        return qi;
      end
    end
    return -1;
  endfunction

  function automatic int rnd(int limit);
    return (limit <= 0) ? 0 : int'($urandom_range(0, limit - 1));
  endfunction

  function automatic int cells_of(int len);
    return (len + HeaderBytes + BufferBytes - 1) / BufferBytes;
  endfunction

  function automatic int last_beats_of(int len);
    int stored_tail;
    stored_tail = (len + HeaderBytes) % BufferBytes;
    if (stored_tail == 0) begin
      stored_tail = BufferBytes;
    end
    return (stored_tail + BeatBytes - 1) / BeatBytes;
  endfunction

  function automatic int alloc_node(int qi);
    int node;
    if (pool.size() == 0) begin
      fail("node pool empty");
      return 0;
    end
    node = pool.pop_front();
    node_owner[node] = qi;
    node_pending[node] = 0;
    node_cum_bytes[node].delete();
    node_cum_cells[node].delete();
    alloc_total++;
    return node;
  endfunction

  function automatic link_entry_t new_entry(int qi);
    link_entry_t entry;
    entry             = '0;
    entry.owner_valid = 1'b1;
    entry.owner       = queue_id[qi];
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Enqueue placement at the tail read
  // ---------------------------------------------------------------------------
  // The placement follows the storage format; the entries it touches are
  // written to the dequeue side's link memory at the broadcast.
  link_entry_t shadow [int];

  function automatic link_entry_t shadow_get(int node);
    if (!shadow.exists(node)) begin
      shadow[node] = ment[node];
    end
    return shadow[node];
  endfunction

  function automatic void enqueue(int lane, int qi, int len);
    packet_c     pkt;
    bit          fresh;
    int          node;
    int          slot;
    int          left;
    int          take;
    bit          pol;
    link_entry_t entry;

    pkt = new();
    pkt.qi    = qi;
    pkt.len   = len;
    pkt.cells = cells_of(len);
    pkt.port  = rnd(NumPorts);

    fresh = !tail_valid[qi] || (tail_epoch[qi] != epoch[qi]);
    pol   = !tail_pol[qi];
    if (fresh && tail_valid[qi] && (cycle - drain_cycle[qi] <= 4)) begin
      fresh_after_drain++;
    end
    if (fresh) begin
      node = alloc_node(qi);
      slot = 0;
      shadow[node] = new_entry(qi);
    end else begin
      node = tail_node[qi];
      slot = tail_slot[qi];
      if (node_owner[node] != qi) begin
        fail($sformatf("enqueue to q%0d touches node %0d that was released", qi, node));
      end
      if (slot == SlotsPerNode) begin
        int next_node;
        next_node = alloc_node(qi);
        entry = shadow_get(node);
        entry.next = node_t'(next_node);
        shadow[node] = entry;
        shadow[next_node] = new_entry(qi);
        node = next_node;
        slot = 0;
      end
    end

    pkt.first_node = node;
    left = pkt.cells;
    while (left > 0) begin
      rec_exp_t rec;
      take = (left < SlotsPerNode - slot) ? left : SlotsPerNode - slot;
      entry = shadow_get(node);
      for (int s = slot; s < slot + take; s++) begin
        entry.ami[s] = pol;
      end
      if (left == pkt.cells) begin
        entry.in_port[slot] = port_t'(pkt.port);
        entry.cum_bytes += 17'(len);
        entry.cum_cells += 9'(pkt.cells);
      end
      entry.fill = slot_count_t'(slot + take);
      if (take == left) begin
        entry.last_beats[slot + take - 1] = 3'(last_beats_of(len) - 1);
      end
      rec.node       = node;
      rec.first_slot = slot;
      rec.slots      = take;
      rec.last_beats = (take == left) ? last_beats_of(len) : BeatsPerBuffer;
      rec.first      = (left == pkt.cells);
      rec.last       = (take == left);
      pkt.recs.push_back(rec);
      node_pending[node]++;
      left -= take;
      slot += take;
      if (left > 0) begin
        int next_node;
        next_node = alloc_node(qi);
        entry.next = node_t'(next_node);
        shadow[node] = entry;
        shadow[next_node] = new_entry(qi);
        node = next_node;
        slot = 0;
      end else begin
        shadow[node] = entry;
      end
    end
    if (pkt.recs.size() > 1) begin
      spans_seen++;
    end
    if (slot == SlotsPerNode) begin
      boundary_seen++;
    end

    tail_valid[qi] = 1'b1;
    tail_node[qi]  = node;
    tail_slot[qi]  = slot;
    tail_pol[qi]   = pol;
    tail_epoch[qi] = epoch[qi];
    linked[qi]++;
    pkt.seq = linked[qi];
    expect_q[qi].push_back(pkt);

    stage_valid[0][lane] = 1'b1;
    stage_pkt[0][lane]   = pkt;
    stage_fresh[0][lane] = fresh;
    stage_writes_entry[0][lane].delete();
    stage_writes_node[0][lane].delete();
    foreach (shadow[n]) begin
      ment[n] = shadow[n];
      stage_writes_node[0][lane].push_back(n);
      stage_writes_entry[0][lane].push_back(shadow[n]);
    end
    shadow.delete();
  endfunction

  // Lengths per traffic mode
  function automatic int pick_len(int qi);
    int cells;
    case (len_mode)
      0: return 1 + rnd(240);
      1: return 1 + rnd(2000);
      2: return (rnd(3) == 0) ? 2000 + rnd(MaxPacketBytes - 1999) : 1 + rnd(600);
      3: begin
        // End exactly on a node boundary
        if (!tail_valid[qi] || (tail_epoch[qi] != epoch[qi]) ||
            (tail_slot[qi] == SlotsPerNode)) begin
          cells = SlotsPerNode * (1 + rnd(2));
        end else begin
          cells = SlotsPerNode - tail_slot[qi];
        end
        return BufferBytes * cells - HeaderBytes - rnd(200);
      end
      default: return (rnd(4) == 0) ? 1 + rnd(MaxPacketBytes) : 1 + rnd(1500);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Drive phase, at the falling edge
  // ---------------------------------------------------------------------------
  task automatic drive_inputs();
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (scrub_on && !scrub_pend[pipe] && (scrub_burst || (rnd(4) == 0))) begin
        scrub_pend[pipe] = 1'b1;
      end
      scrub_valid[pipe] = scrub_pend[pipe];
      scrub_index[pipe] = PipeQueueWidth'(scrub_row[pipe]);
      if (idle_scrub) begin
        scrub_valid[pipe] = (idle_rows[pipe].size() != 0);
        scrub_index[pipe] = scrub_valid[pipe] ? PipeQueueWidth'(idle_rows[pipe][0]) : '0;
      end
    end
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      ctl_valid[pipe] = (ctl_kind[pipe].size() != 0);
      ctl[pipe]       = '0;
      if (ctl_valid[pipe]) begin
        ctl[pipe].kind  = qm_ctl_kind_e'(ctl_kind[pipe][0]);
        ctl[pipe].queue = queue_id[ctl_qi[pipe][0]];
      end
    end
    // Enqueue pipeline advances; the last stage broadcasts now
    for (int s = EnqStages - 1; s > 0; s--) begin
      for (int lane = 0; lane < NumPipes; lane++) begin
        stage_valid[s][lane]        = stage_valid[s-1][lane];
        stage_pkt[s][lane]          = stage_pkt[s-1][lane];
        stage_fresh[s][lane]        = stage_fresh[s-1][lane];
        stage_writes_entry[s][lane] = stage_writes_entry[s-1][lane];
        stage_writes_node[s][lane]  = stage_writes_node[s-1][lane];
      end
    end
    for (int lane = 0; lane < NumPipes; lane++) begin
      stage_valid[0][lane] = 1'b0;
    end

    lnk_cnt_valid = '0;
    lnk_cnt       = '0;
    for (int lane = 0; lane < NumPipes; lane++) begin
      if (stage_valid[EnqStages-1][lane]) begin
        packet_c pkt;
        pkt = stage_pkt[EnqStages-1][lane];
        foreach (stage_writes_node[EnqStages-1][lane][idx]) begin
          int node;
          node = stage_writes_node[EnqStages-1][lane][idx];
          lmem[node] = stage_writes_entry[EnqStages-1][lane][idx];
          node_cum_bytes[node].push_back(int'(lmem[node].cum_bytes));
          node_cum_cells[node].push_back(int'(lmem[node].cum_cells));
        end
        pkt.first_version        = node_cum_bytes[pkt.first_node].size() - 1;
        lnk_cnt_valid[lane]      = 1'b1;
        lnk_cnt[lane].queue      = queue_id[pkt.qi];
        lnk_cnt[lane].seq        = pkt_count_t'(pkt.seq);
        lnk_cnt[lane].fresh      = stage_fresh[EnqStages-1][lane];
        lnk_cnt[lane].first_node = node_t'(pkt.first_node);
        rob.push_back(pkt);
        rob_time.push_back(cycle + 2 + rnd(commit_latency_max));
      end
    end

    // New enqueues: tail read now, lane 0 first
    if ((&init_done) && (force_qi.size() != 0)) begin
      int qi;
      qi = force_qi.pop_front();
      enqueue(0, qi, pick_len(qi));
    end else if (&init_done) begin
      for (int lane = 0; lane < NumPipes; lane++) begin
        if (enq_lanes[lane] && (rnd(100) < enq_pct)) begin
          int qi;
          qi = (focus_qi >= 0) ? focus_qi : rnd(TestQueues);
          if (queue_mask[qi] && !dead[qi] && !quar[qi] && (expect_q[qi].size() < backlog_limit)) begin
            enqueue(lane, qi, pick_len(qi));
          end
        end
      end
    end

    enq_inflight = '0;
    for (int s = 0; s < EnqStages; s++) begin
      for (int lane = 0; lane < NumPipes; lane++) begin
        if (stage_valid[s][lane]) begin
          enq_inflight[s * NumPipes + lane].valid = 1'b1;
          enq_inflight[s * NumPipes + lane].queue = queue_id[stage_pkt[s][lane].qi];
        end
      end
    end

    // Commits in link order, up to two per clock, two clocks after room was
    // seen, as the reorder buffer retires them
    commit_valid = '0;
    commit       = '0;
    for (int lane = 0; lane < NumPipes; lane++) begin
      if (burst && room_seen[1]) begin
        queue_t queue;
        queue = {port_t'(burst_next % 2), class_t'(6 + (burst_next / 2) % 2),
                 QueueIndexWidth'(burst_next / 4)};
        burst_next = (burst_next + 1) % (4 << QueueIndexWidth);
        if (!burst_seq.exists(queue)) begin
          burst_seq[queue] = 0;
        end
        burst_seq[queue]++;
        if (!burst_pending.exists(queue)) begin
          burst_pending[queue] = cycle;
        end
        burst_commits++;
        commit_valid[lane] = 1'b1;
        commit[lane].queue = queue;
        commit[lane].seq   = pkt_count_t'(burst_seq[queue]);
      end
      if (room_seen[1] && commit_lanes[lane] && (rob.size() > 0) && (rob_time[0] <= cycle)) begin
        packet_c pkt;
        pkt = rob.pop_front();
        void'(rob_time.pop_front());
        pkt.committed      = 1'b1;
        committed[pkt.qi]  = pkt.seq;
        commit_valid[lane] = 1'b1;
        commit[lane].queue = queue_id[pkt.qi];
        commit[lane].seq   = pkt_count_t'(pkt.seq);
      end
    end

    room_seen = {room_seen[0], &commit_ready};

    // Link read responses in request order, request ready, sink ready
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      lnk_rsp_valid[pipe] = 1'b0;
      lnk_rsp[pipe]       = '0;
      if (!rsp_hold && (lrsp_due[pipe].size() > 0) && (lrsp_due[pipe][0] <= cycle)) begin
        void'(lrsp_due[pipe].pop_front());
        lnk_rsp_valid[pipe] = 1'b1;
        lnk_rsp[pipe].entry = lrsp_entry[pipe].pop_front();
        lnk_rsp[pipe].err_double = lrsp_fault[pipe].pop_front();
        lnk_rsp[pipe].err_single = lrsp_single[pipe].pop_front();
      end
      lnk_rd_ready[pipe] = (rnd(100) < lnk_ready_pct);
      seg_ready[pipe]    = (rnd(100) < seg_ready_pct[pipe]);
    end

    // Scheduler: one op per clock per pipe, never two of one queue
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (!op_hold[pipe]) begin
        op_valid[pipe] = 1'b0;
        if ((&init_done) && (rnd(100) < op_pct)) begin
          int start;
          start = rnd(QueuesPerPipe);
          for (int k = 0; k < QueuesPerPipe; k++) begin
            int qi;
            qi = pipe * QueuesPerPipe + (start + k) % QueuesPerPipe;
            if (!op_valid[pipe] && active[qi] && !outstanding[qi] && !sched_block[qi]) begin
              if (new_round[qi]) begin
                deficit[qi]   += quantum[qi];
                new_round[qi] = 1'b0;
              end
              op_valid[pipe]   = 1'b1;
              op[pipe].queue   = queue_id[qi];
              op[pipe].deficit = deficit_t'(deficit[qi]);
              outstanding[qi]  = 1'b1;
              op_hold[pipe]    = 1'b1;
            end
          end
        end
      end
    end

    // Released nodes return to the pool after their data has left
    while ((limbo_time.size() > 0) && (limbo_time[0] <= cycle)) begin
      void'(limbo_time.pop_front());
      pool.push_back(limbo_node.pop_front());
    end
  endtask

  // A head word decodes without error
  localparam int HeadCodeBits = ctm_qm_deq_pkg::HeadStateWidth + 1 +
                                ctm_secded_pkg::parity_width(ctm_qm_deq_pkg::HeadStateWidth);

  logic [HeadCodeBits-1:0] check_word;
  logic                    check_single;
  logic                    check_double;

  ctm_secded_dec #(
    .DataWidth (ctm_qm_deq_pkg::HeadStateWidth)
  ) u_check_dec (
    .code_i       (check_word),
    .data_o       (),
    .err_single_o (check_single),
    .err_double_o (check_double)
  );

  task automatic head_word_clean(int pipe, int index, output bit clean);
    if (pipe == 0) begin
      check_word = (index % 2 == 0) ? g_dut[0].u_deq.u_lookup.u_head_ram.g_bank[0].u_ram.mem_q[index / 2] :
                                      g_dut[0].u_deq.u_lookup.u_head_ram.g_bank[1].u_ram.mem_q[index / 2];
    end else begin
      check_word = (index % 2 == 0) ? g_dut[1].u_deq.u_lookup.u_head_ram.g_bank[0].u_ram.mem_q[index / 2] :
                                      g_dut[1].u_deq.u_lookup.u_head_ram.g_bank[1].u_ram.mem_q[index / 2];
    end
    #1;
    clean = !check_single && !check_double;
  endtask

  // ---------------------------------------------------------------------------
  // Containment model
  // ---------------------------------------------------------------------------
  // A flush is finished when both its result and its marker have been seen:
  // every node of the queue up to the break is then free, the rest is lost.
  function automatic void finish_flush(int qi);
    int left;
    if (!flush_done[qi] || !flush_marker[qi]) begin
      return;
    end
    left = 0;
    for (int node = 0; node < NumNodes; node++) begin
      if (node_owner[node] == qi) begin
        left++;
        node_owner[node] = -2;
        lost_nodes++;
      end
    end
    if (flush_checked[qi] && (flush_released[qi] != flush_break[qi])) begin
      fail($sformatf("q%0d flush released %0d nodes, expected %0d", qi, flush_released[qi],
                     flush_break[qi]));
    end
    if (flush_checked[qi] && (left != flush_chain[qi].size() - flush_break[qi])) begin
      fail($sformatf("q%0d flush left %0d nodes, expected %0d past the break", qi, left,
                     flush_chain[qi].size() - flush_break[qi]));
    end
    if (!flush_brk[qi] && (left != 0)) begin
      fail($sformatf("q%0d flush without a break left %0d nodes", qi, left));
    end
    $display("[%0d] q%0d flushed: %0d nodes released, %0d left past the break, break %0d", cycle,
             qi, flush_released[qi], left, flush_brk[qi]);
    expect_q[qi].delete();
    dequeued[qi]      = linked[qi];
    taken_by_rsp[qi]  = linked[qi];
    rsp_packets[qi].delete();
    rsp_charge[qi].delete();
    rec_charge[qi].delete();
    dead[qi]          = 1'b0;
    flushing[qi]      = 1'b0;
    flush_done[qi]    = 1'b0;
    flush_marker[qi]  = 1'b0;
    flushes_complete++;
  endfunction

  // Every node of a committed packet is marked, and the head node of a queue
  // that still holds one; a walk with a break marks exactly the chain before it
  function automatic void check_walk(int qi, qm_ctl_done_t done);
    int missing;
    walking[qi] = 1'b0;
    if (walk_expect_brk[qi] >= 0) begin
      if (!done.brk || done.complete || (walk_marked[qi].size() != walk_expect_brk[qi])) begin
        fail($sformatf("q%0d walk with a break: brk %0d complete %0d, %0d marks, expected %0d",
                       qi, done.brk, done.complete, walk_marked[qi].size(), walk_expect_brk[qi]));
      end
      for (int k = 0; k < walk_expect_brk[qi]; k++) begin
        if (!walk_marked[qi].exists(flush_chain[qi][k])) begin
          fail($sformatf("q%0d walk missed node %0d before the break", qi, flush_chain[qi][k]));
        end
      end
      walks_complete++;
      return;
    end
    if (!done.complete || done.brk) begin
      fail($sformatf("q%0d walk incomplete (brk %0d)", qi, done.brk));
      return;
    end
    missing = 0;
    foreach (expect_q[qi][k]) begin
      if (expect_q[qi][k].committed && (expect_q[qi][k].seq <= walk_committed[qi])) begin
        foreach (expect_q[qi][k].recs[r]) begin
          missing += int'(!walk_marked[qi].exists(expect_q[qi][k].recs[r].node));
        end
      end
    end
    if (missing != 0) begin
      fail($sformatf("q%0d walk left %0d node records of committed packets unmarked (%0d marks)",
                     qi, missing, walk_marked[qi].size()));
    end
    walks_complete++;
  endfunction

  function automatic void check_ctl_done(int pipe, qm_ctl_done_t done);
    int qi;
    int kind;
    qi = queue_index(done.queue);
    if (ctl_wait_kind[pipe].size() == 0) begin
      fail($sformatf("pipe %0d containment result with no op", pipe));
      return;
    end
    kind = ctl_wait_kind[pipe].pop_front();
    if ((kind != int'(done.kind)) || (qi != ctl_wait_qi[pipe].pop_front())) begin
      fail($sformatf("pipe %0d containment result kind %0d q%0d out of order", pipe, done.kind,
                     qi));
      return;
    end
    if (done.kind == CtlWalk) begin
      check_walk(qi, done);
      return;
    end
    if (done.kind != CtlFlush) begin
      return;
    end
    if (!done.complete) begin
      // Commits still outstanding: the flush is issued again later
      flush_retries[qi]++;
      return;
    end
    if (done.brk != (flush_checked[qi] ? (flush_break[qi] < flush_chain[qi].size()) :
                     flush_brk[qi])) begin
      fail($sformatf("q%0d flush break flag %0d unexpected", qi, done.brk));
    end
    flush_brk[qi]  = done.brk;
    flush_done[qi] = 1'b1;
    finish_flush(qi);
  endfunction

  // ---------------------------------------------------------------------------
  // Sample phase, at the rising edge
  // ---------------------------------------------------------------------------
  function automatic void release_node(int pipe, int node, int qi, string kind);
    if (node_owner[node] != qi) begin
      fail($sformatf("pipe %0d %s frees node %0d owned by %0d, not q%0d", pipe, kind, node,
                     node_owner[node], qi));
      return;
    end
    if ((node_pending[node] != 0) && (kind != "flush")) begin
      fail($sformatf("pipe %0d %s frees node %0d with %0d records still due", pipe, kind, node,
                     node_pending[node]));
    end
    node_owner[node] = -1;
    freed_total++;
    limbo_node.push_back(node);
    limbo_time.push_back(cycle + 5 + rnd(40));
  endfunction

  // Cells times bytes over cells of any version of the first node's entry
  // from the packet's own link write on
  function automatic bit charge_ok(packet_c pkt, int charge);
    int first;
    first = pkt.first_node;
    for (int v = pkt.first_version; v < node_cum_bytes[first].size(); v++) begin
      real exact;
      real tolerance;
      exact     = real'(pkt.cells) * real'(node_cum_bytes[first][v]) /
                  real'(node_cum_cells[first][v]);
      tolerance = 1.0 + real'(pkt.cells) / 8.0;
      if ((real'(charge) >= exact - tolerance) && (real'(charge) <= exact + tolerance)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_sums(int qi);
    while ((rsp_packets[qi].size() > 0) && (rec_charge[qi].size() >= rsp_packets[qi][0])) begin
      int packets;
      int sum;
      int expected;
      packets  = rsp_packets[qi].pop_front();
      expected = rsp_charge[qi].pop_front();
      sum = 0;
      for (int k = 0; k < packets; k++) begin
        sum += rec_charge[qi].pop_front();
      end
      if (sum != expected) begin
        fail($sformatf("q%0d response charge %0d, records carry %0d", qi, expected, sum));
      end
    end
  endfunction

  function automatic void check_record(int pipe, seg_t rec);
    int       qi;
    packet_c  pkt;
    rec_exp_t exp;

    qi = queue_index(rec.queue);
    records_seen++;
    if ((qi < 0) || (queue_pipe(rec.queue) != pipe_t'(pipe))) begin
      fail($sformatf("pipe %0d record for foreign queue %0h", pipe, rec.queue));
      return;
    end
    if ((rec.kind == SegRelease) && flushing[qi]) begin
      int position;
      position = flush_released[qi];
      if (open_qi[pipe] >= 0) begin
        fail($sformatf("pipe %0d flush release inside a packet", pipe));
      end
      if (flush_checked[qi] && ((position >= flush_break[qi]) ||
                                (int'(rec.node) != flush_chain[qi][position]))) begin
        fail($sformatf("q%0d flush release %0d is node %0d, expected %0s", qi, position,
                       rec.node, (position >= flush_break[qi]) ? "none past the break" :
                       $sformatf("%0d", flush_chain[qi][position])));
      end
      flush_released[qi]++;
      release_node(pipe, int'(rec.node), qi, "flush");
      return;
    end
    if (rec.kind == SegMarker) begin
      if (!flushing[qi] || flush_marker[qi] || rec.pkt_first || (open_qi[pipe] >= 0)) begin
        fail($sformatf("pipe %0d marker for q%0d not after a flush", pipe, qi));
      end
      flush_marker[qi] = 1'b1;
      finish_flush(qi);
      return;
    end
    if (rec.kind == SegRelease) begin
      releases_seen++;
      if (open_qi[pipe] >= 0) begin
        fail($sformatf("pipe %0d release inside a packet", pipe));
      end
      if (!rec.free_node) begin
        fail("release without free_node");
      end
      if (int'(rec.node) != drain_node[qi]) begin
        parked_releases++;
      end else begin
        drain_releases++;
      end
      release_node(pipe, int'(rec.node), qi, "release");
      return;
    end
    if (rec.kind == SegAbort) begin
      aborts_seen++;
      if (!dead[qi] || (open_qi[pipe] != qi) || rec.free_node) begin
        fail($sformatf("pipe %0d abort for q%0d without a broken chain in an open packet", pipe,
                       qi));
      end
      open_qi[pipe] = -1;
      return;
    end
    if (rec.kind != SegData) begin
      fail($sformatf("pipe %0d unexpected record kind %0d", pipe, rec.kind));
      return;
    end
    if ((open_qi[pipe] >= 0) && ((open_qi[pipe] != qi) || rec.pkt_first)) begin
      fail($sformatf("pipe %0d packets interleaved", pipe));
    end
    if (expect_q[qi].size() == 0) begin
      fail($sformatf("q%0d record with no packet expected", qi));
      return;
    end

    pkt = expect_q[qi][0];
    exp = pkt.recs[pkt.rec_idx];
    if (!pkt.committed) begin
      fail($sformatf("q%0d packet %0d dequeued before its commit", qi, pkt.seq));
    end
    if ((int'(rec.node) != exp.node) || (int'(rec.first_slot) != exp.first_slot) ||
        (int'(rec.slots) != exp.slots) || (int'(rec.last_beats) != exp.last_beats) ||
        (rec.pkt_first != exp.first) || (rec.pkt_last != exp.last) ||
        (int'(rec.cells) != pkt.cells) || (int'(rec.in_port) != pkt.port)) begin
      fail($sformatf({"q%0d packet %0d record %0d: got node %0d slot %0d slots %0d beats %0d ",
                      "first %0d last %0d cells %0d port %0d, expected node %0d slot %0d ",
                      "slots %0d beats %0d first %0d last %0d cells %0d port %0d"},
                     qi, pkt.seq, pkt.rec_idx, rec.node, rec.first_slot, rec.slots,
                     rec.last_beats, rec.pkt_first, rec.pkt_last, rec.cells, rec.in_port,
                     exp.node, exp.first_slot, exp.slots, exp.last_beats, exp.first, exp.last,
                     pkt.cells, pkt.port));
    end
    if (node_owner[exp.node] != qi) begin
      fail($sformatf("q%0d record on node %0d after its release", qi, exp.node));
    end
    if (rec.pkt_first) begin
      if (!charge_ok(pkt, int'(rec.charge))) begin
        fail($sformatf("q%0d packet %0d charge %0d off (cells %0d len %0d)", qi, pkt.seq,
                       rec.charge, pkt.cells, pkt.len));
      end
      pkt.charge = int'(rec.charge);
      rec_charge[qi].push_back(int'(rec.charge));
      check_sums(qi);
    end else if (int'(rec.charge) != pkt.charge) begin
      fail($sformatf("q%0d packet %0d charge changed between records", qi, pkt.seq));
    end
    node_pending[exp.node]--;
    pkt.rec_idx++;
    open_qi[pipe] = rec.pkt_last ? -1 : qi;
    if (measuring && (pipe == 0)) begin
      measure_records++;
      measure_packets += int'(rec.pkt_first);
    end
    if (rec.pkt_last) begin
      void'(expect_q[qi].pop_front());
      dequeued[qi]++;
    end
    if (rec.free_node) begin
      release_node(pipe, exp.node, qi, "record");
    end
  endfunction

  function automatic void check_response(int pipe, deq_rsp_t response);
    int qi;
    int expected_qi;
    int op_deficit;
    int op_committed;

    qi = queue_index(response.queue);
    if (op_fifo_qi[pipe].size() == 0) begin
      fail($sformatf("pipe %0d response with no op", pipe));
      return;
    end
    expected_qi  = op_fifo_qi[pipe].pop_front();
    op_deficit   = op_fifo_deficit[pipe].pop_front();
    op_committed = op_fifo_committed[pipe].pop_front();
    if (op_fifo_quar[pipe].pop_front() != 0) begin
      // A quarantined queue answers nothing and leaves the round
      quar_empty_rsps++;
      if ((response.packets != '0) || !response.empty || (response.charge != '0)) begin
        fail($sformatf("q%0d quarantined but took %0d packets", qi, response.packets));
      end
      outstanding[qi] = 1'b0;
      active[qi]      = 1'b0;
      deficit[qi]     = 0;
      new_round[qi]   = 1'b1;
      return;
    end
    if (expected_qi != qi) begin
      fail($sformatf("pipe %0d response for q%0d, oldest op is q%0d", pipe, qi, expected_qi));
      return;
    end
    if ((response.packets > MaxPktsPerOp) || (int'(response.charge) > op_deficit)) begin
      fail($sformatf("q%0d took %0d packets charging %0d of deficit %0d", qi, response.packets,
                     response.charge, op_deficit));
    end
    if (!response.empty && !response.fit_stop && (response.packets != MaxPktsPerOp) &&
        !dead[qi]) begin
      fail($sformatf("q%0d stopped early after %0d packets", qi, response.packets));
    end
    if (response.fit_stop) begin
      fit_stops_seen++;
      if ((response.head_charge == '0) ||
          (int'(response.head_charge) <= op_deficit - int'(response.charge))) begin
        fail($sformatf("q%0d fit stop with head charge %0d, deficit left %0d", qi,
                       response.head_charge, op_deficit - int'(response.charge)));
      end
    end
    taken_by_rsp[qi] += int'(response.packets);
    if (taken_by_rsp[qi] > committed[qi]) begin
      fail($sformatf("q%0d dequeued past its committed count", qi));
    end
    if (response.empty && (taken_by_rsp[qi] < op_committed) && !dead[qi]) begin
      fail($sformatf("q%0d reported empty with %0d of %0d committed taken", qi, taken_by_rsp[qi],
                     op_committed));
    end
    // Head charge: zero on empty, else the charge of the next committed packet
    if (!dead[qi] && response.empty && (response.head_charge != '0)) begin
      fail($sformatf("q%0d empty response with head charge %0d", qi, response.head_charge));
    end else if (!dead[qi] && (response.head_charge != '0)) begin
      int next_index;
      next_index = taken_by_rsp[qi] - dequeued[qi];
      if ((next_index < 0) || (next_index >= expect_q[qi].size())) begin
        fail($sformatf("q%0d head charge %0d with no packet after the %0d taken", qi,
                       response.head_charge, taken_by_rsp[qi]));
      end else if (!expect_q[qi][next_index].committed) begin
        fail($sformatf("q%0d head charge %0d for packet %0d, not committed", qi,
                       response.head_charge, expect_q[qi][next_index].seq));
      end else if (!charge_ok(expect_q[qi][next_index], int'(response.head_charge))) begin
        fail($sformatf("q%0d head charge %0d off for packet %0d (cells %0d len %0d)", qi,
                       response.head_charge, expect_q[qi][next_index].seq,
                       expect_q[qi][next_index].cells, expect_q[qi][next_index].len));
      end else begin
        head_charges_seen++;
      end
    end
    if (response.empty) begin
      empties_seen++;
    end

    rsp_packets[qi].push_back(int'(response.packets));
    rsp_charge[qi].push_back(int'(response.charge));
    check_sums(qi);

    // Scheduler bookkeeping: a response that says empty ends the activation
    outstanding[qi] = 1'b0;
    deficit[qi] -= int'(response.charge);
    if (response.empty) begin
      active[qi]    = 1'b0;
      deficit[qi]   = 0;
      new_round[qi] = 1'b1;
    end else if (response.fit_stop) begin
      new_round[qi] = 1'b1;
    end
  endfunction

  task automatic sample_outputs();
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (lnk_rd_valid[pipe] && lnk_rd_ready[pipe]) begin
        int due;
        reads_seen++;
        due = cycle + 1 + rnd(lnk_latency_max);
        if (due < lrsp_last_due[pipe]) begin
          due = lrsp_last_due[pipe];
        end
        lrsp_last_due[pipe] = due;
        lrsp_due[pipe].push_back(due);
        lrsp_entry[pipe].push_back(lmem[lnk_rd_node[pipe]]);
        lrsp_fault[pipe].push_back(1'b0);
        lrsp_single[pipe].push_back(1'b0);
        if (rnd(1000) < single_per_mille) begin
          int node;
          node = int'(lnk_rd_node[pipe]);
          lrsp_single[pipe][$] = 1'b1;
          single_expect[pipe][node] = single_expect[pipe].exists(node) ?
                                      single_expect[pipe][node] + 1 : 1;
          singles_sent++;
        end
        // A node where no packet starts is only read in the middle of a packet
        // The corrupted word stays bad: every later read of it fails too
        if ((faults_armed > 0) && (pipe == fault_pipe) && (node_owner[lnk_rd_node[pipe]] >= 0) &&
            (lmem[lnk_rd_node[pipe]].cum_cells == '0) && (lmem[lnk_rd_node[pipe]].fill != '0)) begin
          fault_node[pipe] = int'(lnk_rd_node[pipe]);
          dead[node_owner[lnk_rd_node[pipe]]] = 1'b1;
          faults_armed--;
          faults_done++;
        end
        if (int'(lnk_rd_node[pipe]) == fault_node[pipe]) begin
          link_entry_t bad;
          bad = lmem[lnk_rd_node[pipe]];
          if (pipe == 0) begin
            lrsp_fault[pipe][$] = 1'b1;
          end else begin
            bad.owner = bad.owner ^ queue_t'(1);
            lrsp_entry[pipe][$] = bad;
          end
        end
      end

      if (scrub_burst && scrub_valid[pipe]) begin
        burst_idle += int'(!g_dut_op_valid[pipe]);
        burst_reads += int'(scrub_ready[pipe]);
      end
      if (scrub_valid[pipe] && scrub_ready[pipe] && idle_scrub) begin
        void'(idle_rows[pipe].pop_front());
        idle_reads++;
      end else if (scrub_valid[pipe] && scrub_ready[pipe]) begin
        scrub_pend[pipe] = 1'b0;
        scrub_row[pipe]  = (scrub_row[pipe] + 1) % (NumQueues / NumPipes);
        scrub_reads++;
      end
      if (walk_mark_valid[pipe]) begin
        int node;
        int owner;
        node  = int'(walk_mark_node[pipe]);
        owner = node_owner[node];
        walk_marks++;
        if ((owner < 0) || !walking[owner] || (owner / QueuesPerPipe != pipe)) begin
          fail($sformatf("pipe %0d walk marks node %0d of q%0d, not walked", pipe, node, owner));
        end else if (walk_marked[owner].exists(node)) begin
          fail($sformatf("q%0d walk marks node %0d twice", owner, node));
        end else begin
          walk_marked[owner][node] = 1'b1;
        end
      end
      if (rel_mark_valid[pipe]) begin
        rel_marks++;
      end
      if (ctl_done_valid[pipe]) begin
        check_ctl_done(pipe, ctl_done[pipe]);
      end
      // A new op can be taken in the clock the previous op of its queue answers
      if (ctl_valid[pipe] && ctl_ready[pipe]) begin
        int qi;
        int kind;
        kind = ctl_kind[pipe].pop_front();
        qi   = ctl_qi[pipe].pop_front();
        ctl_wait_kind[pipe].push_back(kind);
        ctl_wait_qi[pipe].push_back(qi);
        if (kind == int'(CtlQuar)) begin
          quar[qi] = 1'b1;
        end else if (kind == int'(CtlRelease)) begin
          quar[qi] = 1'b0;
        end else if (kind == int'(CtlFlush)) begin
          flushing[qi] = 1'b1;
        end else if (kind == int'(CtlWalk)) begin
          walking[qi] = 1'b1;
          walk_committed[qi] = committed[qi];
          walk_marked[qi].delete();
        end
      end
      if (|cause_valid[pipe]) begin
        for (int source = 0; source < DeqCauses; source++) begin
          if (cause_valid[pipe][source]) begin
            int qi;
            qi = queue_index(cause[pipe][source].queue);
            if (scrub_double_armed && (source == 3) &&
                (cause[pipe][source].queue == scrub_double_queue)) begin
              scrub_double_causes++;
            end else if ((qi < 0) || !dead[qi] || (cause[pipe][source].code == ErrEccSingle)) begin
              fail($sformatf("pipe %0d cause code %0d for q%0d without a fault", pipe,
                             cause[pipe][source].code, qi));
            end else begin
              causes_seen++;
            end
          end
        end
      end

      if (op_valid[pipe] && op_ready[pipe]) begin
        int qi;
        qi = queue_index(op[pipe].queue);
        op_fifo_qi[pipe].push_back(qi);
        op_fifo_deficit[pipe].push_back(int'(op[pipe].deficit));
        op_fifo_committed[pipe].push_back(committed[qi]);
        op_fifo_quar[pipe].push_back(int'(quar[qi]));
        op_hold[pipe] = 1'b0;
        ops_seen++;
      end

      // A backlog event in the clock of the response wins over its empty flag
      if (rsp_valid[pipe]) begin
        check_response(pipe, rsp[pipe]);
      end
      if (bl_valid[pipe] && (queue_class(bl_queue[pipe]) >= class_t'(6))) begin
        queue_t queue;
        queue = bl_queue[pipe];
        burst_events++;
        if ((pipe != 0) || !burst_seq.exists(queue)) begin
          fail($sformatf("pipe %0d backlog event for %0h, which had no commit", pipe, queue));
        end else if (burst_pending.exists(queue) && (cycle >= burst_pending[queue] + 2)) begin
          burst_pending.delete(queue);
        end
      end else if (bl_valid[pipe]) begin
        int qi;
        qi = queue_index(bl_queue[pipe]);
        if ((qi < 0) || (queue_pipe(bl_queue[pipe]) != pipe_t'(pipe))) begin
          fail($sformatf("pipe %0d backlog event for foreign queue", pipe));
        end else begin
          active[qi] = 1'b1;
        end
      end

      if (seg_valid[pipe] && seg_ready[pipe]) begin
        check_record(pipe, seg[pipe]);
      end

      if (drain_valid[pipe]) begin
        int qi;
        qi = queue_index(drain[pipe].queue);
        drains_seen++;
        if (qi < 0) begin
          fail("drain of a foreign queue");
        end else begin
          for (int s = 0; s < EnqStages; s++) begin
            for (int lane = 0; lane < NumPipes; lane++) begin
              if (stage_valid[s][lane] && (stage_pkt[s][lane].qi == qi)) begin
                fail($sformatf("q%0d drained with an enqueue in flight", qi));
              end
            end
          end
          if (linked[qi] > committed[qi]) begin
            fail($sformatf("q%0d drained with linked packets not committed", qi));
          end
          if (int'(drain[pipe].epoch) != ((epoch[qi] + 1) % 4)) begin
            fail($sformatf("q%0d drain epoch %0d after %0d", qi, drain[pipe].epoch, epoch[qi]));
          end
          epoch[qi]       = int'(drain[pipe].epoch);
          drain_cycle[qi] = cycle;
          drain_node[qi]  = tail_node[qi];
          if (tail_slot[qi] == SlotsPerNode) begin
            boundary_drains++;
          end
        end
      end

      if (err_valid[pipe] && idle_flipped.exists(err[pipe].queue)) begin
        idle_events++;
        if (err[pipe].code != ErrEccSingle) begin
          fail($sformatf("pipe %0d error code %0d for idle head row %0h", pipe, err[pipe].code,
                         err[pipe].queue));
        end
      end else if (err_valid[pipe] && (err[pipe].unit == UnitQm) &&
                   (err[pipe].code == ErrEccSingle)) begin
        int node;
        node = int'(err[pipe].node);
        if (single_expect[pipe].exists(node) && (single_expect[pipe][node] > 0)) begin
          single_expect[pipe][node]--;
          singles_seen++;
        end else if (head_flipped.exists(err[pipe].queue)) begin
          head_singles_seen++;
        end else begin
          fail($sformatf("pipe %0d single-bit error event for node %0d, none injected", pipe,
                         node));
        end
      end else if (err_valid[pipe] && scrub_double_armed && (err[pipe].code == ErrEccDouble) &&
                   (err[pipe].queue == scrub_double_queue)) begin
        scrub_double_events++;
      end else if (err_valid[pipe]) begin
        int qi;
        qi = queue_index(err[pipe].queue);
        if ((qi >= 0) && dead[qi] && (err[pipe].unit == UnitQm) &&
            (((pipe == 0) && (err[pipe].code == ErrEccDouble)) ||
             ((pipe == 1) && (err[pipe].code == ErrOwner)))) begin
          fault_errs_seen++;
        end else begin
          fail($sformatf("pipe %0d error event code %0d queue %0h node %0d", pipe,
                         err[pipe].code, err[pipe].queue, err[pipe].node));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model reset, with the design's
  // ---------------------------------------------------------------------------
  task automatic reset_model();
    pool.delete();
    for (int node = 0; node < NumNodes; node++) begin
      node_owner[node]   = -1;
      node_pending[node] = 0;
      lmem[node]         = '0;
      ment[node]         = '0;
    end
    for (int k = 0; k < NumNodes; k++) begin
      pool.push_back((k * 37 + 11) % NumNodes);
    end
    limbo_node.delete();
    limbo_time.delete();
    rob.delete();
    rob_time.delete();
    for (int qi = 0; qi < TestQueues; qi++) begin
      tail_valid[qi]   = 1'b0;
      tail_pol[qi]     = 1'b0;
      epoch[qi]        = 0;
      tail_epoch[qi]   = 0;
      linked[qi]       = 0;
      committed[qi]    = 0;
      dequeued[qi]     = 0;
      expect_q[qi].delete();
      active[qi]       = 1'b0;
      outstanding[qi]  = 1'b0;
      deficit[qi]      = 0;
      new_round[qi]    = 1'b1;
      taken_by_rsp[qi] = 0;
      dead[qi]         = 1'b0;
      drain_cycle[qi]  = -100;
      drain_node[qi]   = -1;
      rsp_packets[qi].delete();
      rsp_charge[qi].delete();
      rec_charge[qi].delete();
    end
    for (int s = 0; s < EnqStages; s++) begin
      for (int lane = 0; lane < NumPipes; lane++) begin
        stage_valid[s][lane] = 1'b0;
      end
    end
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      lrsp_entry[pipe].delete();
      lrsp_fault[pipe].delete();
      lrsp_single[pipe].delete();
      single_expect[pipe].delete();
      fault_node[pipe] = -1;
      lrsp_due[pipe].delete();
      lrsp_last_due[pipe] = 0;
      op_fifo_qi[pipe].delete();
      op_fifo_deficit[pipe].delete();
      op_fifo_committed[pipe].delete();
      op_hold[pipe]       = 1'b0;
      open_qi[pipe]       = -1;
    end
    alloc_total   = 0;
    freed_total   = 0;
    faults_armed  = 0;
    measuring     = 1'b0;
    commit_valid  = '0;
    commit        = '0;
    room_seen     = '0;
    burst         = 1'b0;
    lnk_cnt_valid = '0;
    lnk_cnt       = '0;
    enq_inflight  = '0;
    op_valid      = '0;
    op            = '0;
    lnk_rsp_valid = '0;
    lnk_rsp       = '0;
    lnk_rd_ready  = '0;
    seg_ready     = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Clocked model
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      sample_outputs();
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      drive_inputs();
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // Nodes of a queue with a broken chain stay out until an audit sweep
  function automatic int leaked_nodes();
    int count;
    count = 0;
    for (int node = 0; node < NumNodes; node++) begin
      if (((node_owner[node] >= 0) && dead[node_owner[node]]) || (node_owner[node] == -2)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit quiet();
    if (rob.size() != 0) return 1'b0;
    for (int s = 0; s < EnqStages; s++) begin
      for (int lane = 0; lane < NumPipes; lane++) begin
        if (stage_valid[s][lane]) return 1'b0;
      end
    end
    for (int qi = 0; qi < TestQueues; qi++) begin
      if ((expect_q[qi].size() != 0) && !dead[qi]) return 1'b0;
      if (outstanding[qi]) return 1'b0;
    end
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (seg_valid[pipe]) return 1'b0;
    end
    return (limbo_node.size() == 0) && (pool.size() + leaked_nodes() == NumNodes);
  endfunction

  // Single-bit flips in the head words of busy queues. The queue is held with
  // no op in flight, so no write-back hides the flip. With distinct set, each
  // queue is flipped once, because a second flip before the scrubber rewrites
  // the word would make a double-bit error.
  task automatic flip_heads(int flips, int spacing, bit distinct = 1'b0);
    int order [$];
    if (distinct) begin
      for (int qi = 0; qi < TestQueues; qi++) begin
        order.push_back(qi);
      end
      order.shuffle();
    end
    for (int flip = 0; flip < flips; flip++) begin
      int qi;
      repeat (spacing) @(posedge clk);
      qi = distinct ? order[flip % TestQueues] : rnd(TestQueues);
      sched_block[qi] = 1'b1;
      for (int wait_clk = 0; (wait_clk < 2000) && outstanding[qi]; wait_clk++) begin
        @(posedge clk);
      end
      @(negedge clk);
      head_flipped[queue_id[qi]] = 1'b1;
      flip_pipe      = qi / QueuesPerPipe;
      flip_index     = int'(queue_id[qi][PipeQueueWidth-1:0]);
      flip_mask_bit0 = rnd(64);
      flip_mask_bit1 = -1;
      flip_go        = 1'b1;
      @(negedge clk);
      flip_go = 1'b0;
      repeat (3) @(posedge clk);
      sched_block[qi] = 1'b0;
    end
  endtask

  task automatic run_phase(string name, int clocks);
    int start;
    start = cycle;
    $display("[%0d] phase %s", cycle, name);
    repeat (clocks) @(posedge clk);

    // Traffic stops, the sinks open, and everything must come out
    enq_pct = 0;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (seg_ready_pct[pipe] < 50) begin
        seg_ready_pct[pipe] = 50;
      end
    end
    while (!quiet() && (cycle - start < PhaseLimit)) begin
      @(posedge clk);
    end
    if (!quiet()) begin
      int pending;
      pending = 0;
      for (int qi = 0; qi < TestQueues; qi++) begin
        pending += dead[qi] ? 0 : expect_q[qi].size();
      end
      fail($sformatf("phase %s did not settle: %0d packets left, %0d nodes out of the pool",
                     name, pending, NumNodes - pool.size() - limbo_node.size()));
      for (int qi = 0; qi < TestQueues; qi++) begin
        $display("[%0d] q%0d linked %0d committed %0d taken %0d dequeued %0d active %0d op %0d",
                 cycle, qi, linked[qi], committed[qi], taken_by_rsp[qi], dequeued[qi],
                 active[qi], outstanding[qi]);
      end
    end
    for (int qi = 0; qi < TestQueues; qi++) begin
      if (((rsp_packets[qi].size() != 0) || (rec_charge[qi].size() != 0)) && !dead[qi]) begin
        fail($sformatf("q%0d responses and records disagree on packet count", qi));
      end
    end
    if (alloc_total != freed_total + leaked_nodes()) begin
      fail($sformatf("phase %s allocated %0d nodes, freed %0d", name, alloc_total, freed_total));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Containment sequences
  // ---------------------------------------------------------------------------
  task automatic issue_ctl(int qi, qm_ctl_kind_e kind);
    ctl_kind[qi / QueuesPerPipe].push_back(int'(kind));
    ctl_qi[qi / QueuesPerPipe].push_back(qi);
  endtask

  function automatic bit ctl_idle();
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if ((ctl_kind[pipe].size() != 0) || (ctl_wait_kind[pipe].size() != 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Nodes of a queue in chain order, from the records its packets still need
  function automatic void chain_of(int qi);
    flush_chain[qi].delete();
    foreach (expect_q[qi][k]) begin
      foreach (expect_q[qi][k].recs[r]) begin
        int node;
        node = expect_q[qi][k].recs[r].node;
        if ((flush_chain[qi].size() == 0) || (flush_chain[qi][$] != node)) begin
          flush_chain[qi].push_back(node);
        end
      end
    end
  endfunction

  // Flush, issued again every 50 clocks while commits are outstanding
  task automatic flush_queue(int qi);
    int limit;
    flushing[qi] = 1'b1;
    issue_ctl(qi, CtlFlush);
    limit = cycle + 20000;
    while (flushing[qi] && (cycle < limit)) begin
      @(posedge clk);
      if (ctl_idle() && flushing[qi] && !flush_done[qi]) begin
        repeat (50) @(posedge clk);
        issue_ctl(qi, CtlFlush);
      end
    end
    if (flushing[qi]) begin
      fail($sformatf("q%0d flush did not finish", qi));
    end
  endtask

  task automatic wait_committed(int qi);
    int limit;
    limit = cycle + 20000;
    while (((linked[qi] != committed[qi]) || (force_qi.size() != 0)) && (cycle < limit)) begin
      @(posedge clk);
    end
  endtask

  task automatic backlog(int qi, int packets);
    sched_block[qi] = 1'b1;
    repeat (packets) force_qi.push_back(qi);
    while (force_qi.size() != 0) @(posedge clk);
    repeat (EnqStages + 2) @(posedge clk);
  endtask

  function automatic int live_queue(int pipe, int skip);
    for (int local_index = 0; local_index < QueuesPerPipe; local_index++) begin
      int qi;
      qi = pipe * QueuesPerPipe + local_index;
      if (!dead[qi] && (qi != skip)) return qi;
    end
    return -1;
  endfunction

  task automatic containment_phase();
    int qa;
    int qb;
    int qc;
    int qd;
    int broken_q [$];

    $display("[%0d] phase quarantine and flush", cycle);
    len_mode = 2;

    // Queues broken at the head by the earlier faults release nothing
    for (int qi = 0; qi < TestQueues; qi++) begin
      if (dead[qi]) begin
        broken_q.push_back(qi);
        flush_checked[qi] = 1'b1;
        flush_brk[qi]     = 1'b1;
        flush_chain[qi].delete();
        for (int node = 0; node < NumNodes; node++) begin
          if (node_owner[node] == qi) flush_chain[qi].push_back(node);
        end
        flush_break[qi]    = 0;
        flush_released[qi] = 0;
        issue_ctl(qi, CtlQuar);
      end
    end
    foreach (broken_q[k]) begin
      flush_queue(broken_q[k]);
    end

    // Whole backlog on each pipe, sink ready one clock in three
    qa = live_queue(0, -1);
    qb = live_queue(1, -1);
    seg_ready_pct[0] = 30;
    seg_ready_pct[1] = 30;
    backlog(qa, 24);
    backlog(qb, 24);
    wait_committed(qa);
    wait_committed(qb);
    chain_of(qa);
    chain_of(qb);
    flush_checked[qa] = 1'b1;
    flush_checked[qb] = 1'b1;
    flush_break[qa]   = flush_chain[qa].size();
    flush_break[qb]   = flush_chain[qb].size();
    flush_released[qa] = 0;
    flush_released[qb] = 0;
    issue_ctl(qa, CtlQuar);
    issue_ctl(qb, CtlQuar);
    fork
      flush_queue(qa);
      flush_queue(qb);
    join
    if ((flush_retries[qa] != 0) || (flush_retries[qb] != 0)) begin
      fail("flush retried with every commit in");
    end

    // Quarantine with commits outstanding: the flush waits for them
    qc = live_queue(0, qa);
    commit_latency_max = 600;
    backlog(qc, 12);
    chain_of(qc);
    flush_checked[qc]  = 1'b1;
    flush_break[qc]    = flush_chain[qc].size();
    flush_released[qc] = 0;
    issue_ctl(qc, CtlQuar);
    flush_queue(qc);
    if (flush_retries[qc] == 0) begin
      fail("flush with commits outstanding was never retried");
    end
    commit_latency_max = 20;

    // A link entry broken in the middle of the chain: the flush stops there
    qd = live_queue(1, qb);
    backlog(qd, 30);
    wait_committed(qd);
    chain_of(qd);
    if (flush_chain[qd].size() < 4) begin
      fail($sformatf("q%0d backlog holds only %0d nodes", qd, flush_chain[qd].size()));
    end
    flush_checked[qd]  = 1'b1;
    flush_break[qd]    = 2;
    flush_released[qd] = 0;
    fault_node[1]      = flush_chain[qd][2];
    dead[qd]           = 1'b1;
    issue_ctl(qd, CtlQuar);
    flush_queue(qd);

    // Audit walks under traffic, every queue several times, then a walk
    // over a chain broken at its fourth node, which the flush then follows
    for (int qi = 0; qi < TestQueues; qi++) begin
      walk_expect_brk[qi] = -1;
      sched_block[qi] = 1'b0;
    end
    foreach (broken_q[k]) issue_ctl(broken_q[k], CtlRelease);
    issue_ctl(qa, CtlRelease);
    issue_ctl(qb, CtlRelease);
    issue_ctl(qc, CtlRelease);
    issue_ctl(qd, CtlRelease);
    set_traffic(20, 1, 12'hfff, 80, 80);
    rel_marks_base = rel_marks;
    freed_base     = freed_total;
    for (int round = 0; round < 6; round++) begin
      repeat (300) @(posedge clk);
      for (int qi = 0; qi < TestQueues; qi++) begin
        if (!walking[qi]) issue_ctl(qi, CtlWalk);
      end
    end
    while (!ctl_idle()) @(posedge clk);
    enq_pct = 0;
    while (!quiet()) @(posedge clk);
    if ((walks_complete < 3 * TestQueues) || (walk_marks == 0) ||
        (rel_marks - rel_marks_base != freed_total - freed_base)) begin
      fail($sformatf("walks %0d, walk marks %0d, release marks %0d for %0d frees",
                     walks_complete, walk_marks, rel_marks - rel_marks_base,
                     freed_total - freed_base));
    end

    qd = live_queue(1, -1);
    backlog(qd, 30);
    wait_committed(qd);
    chain_of(qd);
    fault_node[1]        = flush_chain[qd][3];
    dead[qd]             = 1'b1;
    walk_expect_brk[qd]  = 3;
    issue_ctl(qd, CtlWalk);
    while (!ctl_idle()) @(posedge clk);
    walk_expect_brk[qd]  = -1;
    flush_checked[qd]  = 1'b1;
    flush_break[qd]    = 3;
    flush_released[qd] = 0;
    issue_ctl(qd, CtlQuar);
    flush_queue(qd);
    issue_ctl(qd, CtlRelease);
    sched_block[qd] = 1'b0;

    // A scheduled queue quarantined under traffic answers nothing, is
    // flushed, released and then carries traffic again
    seg_ready_pct[0] = 80;
    seg_ready_pct[1] = 80;
    set_traffic(40, 4, 12'hfff, 80, 80);
    repeat (2000) @(posedge clk);
    flush_checked[qa] = 1'b0;
    flush_brk[qa]     = 1'b0;
    flush_released[qa] = 0;
    issue_ctl(qa, CtlQuar);
    repeat (1500) @(posedge clk);
    flush_queue(qa);
    issue_ctl(qa, CtlRelease);
    while (!ctl_idle()) @(posedge clk);
    run_phase("after flush", 3000);
    if ((flushes_complete != broken_q.size() + 6) || (quar_empty_rsps == 0) ||
        (causes_seen == 0)) begin
      fail($sformatf("flushes %0d, quarantined responses %0d, causes %0d", flushes_complete,
                     quar_empty_rsps, causes_seen));
    end
    $display("flushes %0d (retries on q%0d: %0d), quarantined responses %0d, lost nodes %0d",
             flushes_complete, qc, flush_retries[qc], quar_empty_rsps, lost_nodes);
    $display("walks %0d, walk marks %0d, release marks %0d", walks_complete, walk_marks,
             rel_marks);
  endtask

  // ---------------------------------------------------------------------------
  // Error event overflow
  // ---------------------------------------------------------------------------
  // A head row that no test queue, scrub case or burst queue uses
  function automatic bit head_row_used(int pipe, int row);
    for (int qi = pipe * QueuesPerPipe; qi < (pipe + 1) * QueuesPerPipe; qi++) begin
      if (int'(queue_id[qi][PipeQueueWidth-1:0]) == row) return 1'b1;
    end
    if ((pipe == 0) && (row == 777)) return 1'b1;
    return (pipe == 1) && (row == int'(scrub_double_queue[PipeQueueWidth-1:0]));
  endfunction

  task automatic flip_idle_rows(int rows);
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      int row;
      row = 1000;
      idle_rows[pipe].delete();
      while (idle_rows[pipe].size() < rows) begin
        if (!head_row_used(pipe, row)) begin
          idle_rows[pipe].push_back(row);
          idle_flipped[{pipe_t'(pipe), PipeQueueWidth'(row)}] = 1'b1;
          @(negedge clk);
          flip_pipe      = pipe;
          flip_index     = row;
          flip_mask_bit0 = rnd(64);
          flip_mask_bit1 = -1;
          flip_go        = 1'b1;
          @(negedge clk);
          flip_go = 1'b0;
        end
        row += 5;
      end
    end
  endtask

  // Link responses of both pipes are held while operations queue up behind
  // them, then return in consecutive clocks, each with a single-bit error. The
  // scrubber reads a flipped idle row in every clock without an operation, so
  // each pipe raises two events in most clocks against one drained. Every
  // event must be reported or counted lost.
  task automatic error_overflow_phase();
    localparam int IdleRows = 300;
    localparam int Bursts   = 10;
    int lost;

    flip_idle_rows(IdleRows);
    lnk_ready_pct    = 100;
    lnk_latency_max  = 2;
    singles_sent     = 0;
    singles_seen     = 0;
    idle_reads       = 0;
    idle_events      = 0;
    err_lost_count   = 0;
    single_per_mille = 1000;
    set_traffic(35, 2, 12'hfff, 100, 100);
    fork
      run_phase("error event overflow", 1500);
      begin
        repeat (200) @(negedge clk);
        for (int burst = 0; burst < Bursts; burst++) begin
          rsp_hold = 1'b1;
          op_pct   = 100;
          repeat (40) @(negedge clk);
          rsp_hold   = 1'b0;
          op_pct     = 0;
          idle_scrub = 1'b1;
          repeat (30) @(negedge clk);
          idle_scrub = 1'b0;
        end
        op_pct = 90;
      end
    join
    single_per_mille = 0;

    // Rows left over are read one a clock, which loses nothing
    idle_scrub = 1'b1;
    while ((idle_rows[0].size() != 0) || (idle_rows[1].size() != 0)) begin
      @(negedge clk);
    end
    idle_scrub = 1'b0;
    repeat (20) @(posedge clk);
    idle_flipped.delete();

    lost = err_lost_count;
    $display("error event overflow: %0d link singles and %0d idle row reads raised, %0d and %0d reported, %0d counted lost",
             singles_sent, idle_reads, singles_seen, idle_events, lost);
    if ((singles_seen + idle_events + lost != singles_sent + idle_reads) ||
        (singles_seen > singles_sent) || (idle_events > idle_reads) || (lost == 0)) begin
      fail($sformatf("error event overflow: %0d events raised, %0d reported, %0d counted lost",
                     singles_sent + idle_reads, singles_seen + idle_events, lost));
    end
  endtask

  task automatic set_traffic(int enq, int mode, int mask, int seg0, int seg1);
    enq_pct          = enq;
    len_mode         = mode;
    queue_mask       = mask;
    seg_ready_pct[0] = seg0;
    seg_ready_pct[1] = seg1;
  endtask

  initial begin
    err_lost_count     = 0;
    ctl_valid          = '0;
    ctl                = '0;
    scrub_valid        = '0;
    scrub_index        = '0;
    flip_go            = 1'b0;
    idle_scrub         = 1'b0;
    rsp_hold           = 1'b0;
    cycle              = 0;
    failures           = 0;
    records_seen       = 0;
    releases_seen      = 0;
    drains_seen        = 0;
    reads_seen         = 0;
    ops_seen           = 0;
    fit_stops_seen     = 0;
    head_charges_seen  = 0;
    empties_seen       = 0;
    spans_seen         = 0;
    boundary_seen      = 0;
    boundary_drains    = 0;
    fresh_after_drain  = 0;
    parked_releases    = 0;
    drain_releases     = 0;
    faults_done        = 0;
    aborts_seen        = 0;
    fault_errs_seen    = 0;
    fault_pipe         = 0;
    lnk_ready_pct      = 80;
    lnk_latency_max    = 6;
    commit_latency_max = 30;
    op_pct             = 90;
    single_per_mille   = 0;
    enq_lanes          = 3;
    commit_lanes       = 3;
    backlog_limit      = 1 << 30;
    focus_qi           = -1;
    for (int qi = 0; qi < TestQueues; qi++) begin
      int pipe;
      int local_index;
      pipe         = qi / QueuesPerPipe;
      local_index  = qi % QueuesPerPipe;
      queue_id[qi] = {port_t'(2 * pipe + local_index % 2), class_t'(local_index),
                      QueueIndexWidth'(17 * local_index + 3)};
      quantum[qi]  = (local_index == 0) ? 1024 : (local_index == 1) ? 700 :
                     (local_index == 2) ? 2048 : (local_index == 3) ? 9300 : 1500;
    end
    reset_model();
    set_traffic(0, 0, 0, 100, 100);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (&init_done);
    @(posedge clk);

    // Head re-read: one queue trickled while its previous packet sits at the head
    set_traffic(3, 1, 12'h001, 100, 100);
    commit_latency_max = 4;
    run_phase("trickle", 6000);

    // Multi-node packets mixed with small ones over several queues
    commit_latency_max = 30;
    set_traffic(25, 2, 12'hfff, 90, 90);
    run_phase("jumbo", 6000);

    // Packets ending on node boundaries, slow enough to race the drain
    set_traffic(6, 3, 12'h041, 100, 100);
    commit_latency_max = 3;
    run_phase("boundary slow", 8000);
    set_traffic(40, 3, 12'h0c3, 70, 70);
    commit_latency_max = 20;
    run_phase("boundary busy", 6000);

    // Short queues that drain while enqueues arrive
    set_traffic(30, 0, 12'hfff, 100, 100);
    commit_latency_max = 8;
    run_phase("drain race", 8000);

    // Pipe 0 sink stalled while pipe 1 runs, then released
    set_traffic(30, 4, 12'hfff, 0, 100);
    run_phase("pipe 0 stalled", 4000);

    // Random everything
    lnk_ready_pct   = 50;
    lnk_latency_max = 12;
    set_traffic(35, 4, 12'hfff, 60, 60);
    single_per_mille = 20;
    singles_sent     = 0;
    singles_seen     = 0;
    // Single-bit flips in the head state of busy queues while the scrubber
    // runs: traffic does not change, every flipped word is rewritten
    scrub_on = 1'b1;
    fork
      run_phase("random", 7000);
      flip_heads(24, 250);
    join
    // A double-bit flip in an idle queue's head: the scrubber reports it for
    // quarantine and leaves the word alone
    scrub_double_queue = {port_t'(2), class_t'(5), QueueIndexWidth'(301)};
    scrub_double_armed = 1'b1;
    @(negedge clk);
    flip_pipe      = 1;
    flip_index     = int'(scrub_double_queue[PipeQueueWidth-1:0]);
    flip_mask_bit0 = 3;
    flip_mask_bit1 = 40;
    flip_go        = 1'b1;
    @(negedge clk);
    flip_go = 1'b0;
    // A single-bit flip in another idle queue's head: only the scrubber reads it
    @(negedge clk);
    flip_pipe      = 0;
    flip_index     = 777;
    flip_mask_bit0 = 9;
    flip_mask_bit1 = -1;
    head_flipped[queue_t'(777)] = 1'b1;
    flip_go        = 1'b1;
    @(negedge clk);
    flip_go = 1'b0;
    repeat (4 * (NumQueues / NumPipes) + 100) @(posedge clk);

    // Requests in every clock: a read in every clock without an op
    scrub_burst = 1'b1;
    repeat (3000) @(posedge clk);
    scrub_burst = 1'b0;
    scrub_on = 1'b0;
    $display("head scrub back to back: %0d reads in %0d clocks without an op", burst_reads,
             burst_idle);
    if (burst_reads + 8 < burst_idle) begin
      fail($sformatf("head scrub took %0d of %0d idle slots", burst_reads, burst_idle));
    end
    begin
      bit clean;
      head_word_clean(0, 777, clean);
      if (!clean) fail("idle head word with a single-bit flip not rewritten by the scrubber");
    end
    $display("head scrub: %0d reads, %0d write-backs, %0d single events on flipped heads, %0d double causes",
             scrub_reads, scrub_fixes, head_singles_seen, scrub_double_causes);
    if ((scrub_fixes == 0) || (head_singles_seen == 0) || (scrub_double_causes == 0) ||
        (scrub_double_events == 0)) begin
      fail("head state scrub did not correct or report the flips");
    end
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      for (int qi = pipe * QueuesPerPipe; qi < (pipe + 1) * QueuesPerPipe; qi++) begin
        bit clean;
        head_word_clean(pipe, int'(queue_id[qi][PipeQueueWidth-1:0]), clean);
        if (!clean) fail($sformatf("q%0d head word still bad", qi));
      end
    end
    scrub_double_armed = 1'b0;
    head_flipped.delete();
    single_per_mille = 0;
    repeat (20) @(posedge clk);
    begin
      int lost;
      lost = err_lost_count;
      $display("single-bit errors: %0d injected, %0d reported, %0d lost", singles_sent,
               singles_seen, lost);
      if ((singles_seen == 0) || (singles_seen + lost != singles_sent)) begin
        fail($sformatf("single-bit errors: %0d injected, %0d reported, %0d counted lost",
                       singles_sent, singles_seen, lost));
      end
    end

    // Error event flood: every link response carries a single-bit error while
    // the scrubber and the ops report flipped head words. An event dropped at
    // the full event queue is counted, at most one link response event per
    // lost clock of a pipe. The idle queue's double-bit word is still bad, so
    // the scrubber reports it again.
    scrub_double_armed = 1'b1;
    lnk_ready_pct    = 100;
    lnk_latency_max  = 2;
    set_traffic(35, 4, 12'hfff, 60, 60);
    singles_sent     = 0;
    singles_seen     = 0;
    err_lost_count   = 0;
    single_per_mille = 1000;
    scrub_on         = 1'b1;
    fork
      run_phase("error event flood", 3000);
      flip_heads(TestQueues, 40, 1'b1);
    join
    single_per_mille = 0;
    repeat (4 * (NumQueues / NumPipes) + 100) @(posedge clk);
    scrub_on = 1'b0;
    for (int qi = 0; qi < TestQueues; qi++) begin
      bit clean;
      head_word_clean(qi / QueuesPerPipe, int'(queue_id[qi][PipeQueueWidth-1:0]), clean);
      if (!clean) fail($sformatf("q%0d head word still bad after the error flood", qi));
    end
    head_flipped.delete();
    scrub_double_armed = 1'b0;
    repeat (20) @(posedge clk);
    $display("error event flood: %0d link singles sent, %0d reported, %0d clocks with a lost event",
             singles_sent, singles_seen, err_lost_count);
    if ((singles_seen > singles_sent) || (singles_seen + err_lost_count < singles_sent)) begin
      fail($sformatf("error event flood: %0d link singles sent, %0d reported, %0d lost clocks",
                     singles_sent, singles_seen, err_lost_count));
    end

    error_overflow_phase();

    // Output rate of pipe 0 with every lane feeding its queues single-buffer packets
    lnk_ready_pct      = 100;
    lnk_latency_max    = 3;
    commit_latency_max = 4;
    op_pct             = 100;
    set_traffic(100, 0, 12'h03f, 100, 100);
    $display("[%0d] phase pipe 0 rate", cycle);
    repeat (500) @(posedge clk);
    measuring       = 1'b1;
    measure_start   = cycle;
    measure_records = 0;
    measure_packets = 0;
    repeat (3000) @(posedge clk);
    measuring = 1'b0;
    $display("pipe 0 rate: %0d packets and %0d records in %0d clocks", measure_packets,
             measure_records, cycle - measure_start);
    run_phase("pipe 0 rate drain", 0);
    op_pct = 90;

    // Every enqueue and commit on lane 0, past half the count range of one
    // queue, so the lane 1 copies of its counts stay at zero throughout
    commit_latency_max = 4;
    enq_lanes          = 1;
    commit_lanes       = 1;
    backlog_limit      = 64;
    focus_qi           = 3;
    op_pct             = 100;
    set_traffic(100, 0, 12'h008, 100, 100);
    $display("[%0d] phase lane 0 only", cycle);
    while ((linked[3] < CountHalf + 4096) && (cycle < CycleLimit - 100000)) begin
      @(posedge clk);
    end
    run_phase("lane 0 only drain", 0);
    if (linked[3] < CountHalf + 4096) begin
      fail($sformatf("lane 0 phase linked only %0d packets", linked[3]));
    end
    enq_lanes     = 3;
    commit_lanes  = 3;
    backlog_limit = 1 << 30;
    focus_qi      = -1;
    op_pct        = 90;

    // Broken chains: a double-bit error and an owner mismatch in the middle of a packet
    lnk_latency_max    = 6;
    commit_latency_max = 10;
    fault_pipe   = 0;
    faults_armed = 1;
    set_traffic(30, 2, 12'h03f, 90, 90);
    run_phase("double-bit error", 6000);
    fault_pipe   = 1;
    faults_armed = 1;
    set_traffic(30, 2, 12'hfc0, 90, 90);
    run_phase("owner mismatch", 6000);
    if ((faults_done != 2) || (aborts_seen != 2) || (fault_errs_seen != 2)) begin
      fail($sformatf("chain faults %0d, aborts %0d, error events %0d", faults_done, aborts_seen,
                     fault_errs_seen));
    end

    containment_phase();

    // Reset under traffic, then traffic again from the cleared state
    set_traffic(35, 4, 12'hfff, 60, 60);
    repeat (3000) @(posedge clk);
    $display("[%0d] reset under traffic", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (&init_done);
    @(posedge clk);
    lnk_ready_pct   = 60;
    set_traffic(35, 4, 12'hfff, 80, 80);
    run_phase("after reset", 6000);

    // Two commits a clock to distinct queues of pipe 0: a backlog event for
    // every one, though at one event a clock the room check has to hold them
    set_traffic(0, 0, 0, 100, 100);
    burst_next    = 0;
    burst_commits = 0;
    burst_events  = 0;
    burst_seq.delete();
    burst_pending.delete();
    $display("[%0d] phase commit burst", cycle);
    start_cycle   = cycle;
    burst         = 1'b1;
    repeat (6000) @(posedge clk);
    @(negedge clk);
    burst = 1'b0;
    $display("commit burst: %0d commits in %0d clocks, %0d backlog events", burst_commits,
             cycle - start_cycle, burst_events);
    repeat (200) @(posedge clk);
    if (burst_pending.size() != 0) begin
      fail($sformatf("%0d queues of the commit burst got no backlog event", burst_pending.size()));
    end
    if (burst_commits < 6000) begin
      fail($sformatf("commit burst: %0d commits in 6000 clocks", burst_commits));
    end

    $display("records %0d releases %0d drains %0d link reads %0d ops %0d fit stops %0d",
             records_seen, releases_seen, drains_seen, reads_seen, ops_seen, fit_stops_seen);
    $display("head charges checked %0d, empty responses %0d", head_charges_seen, empties_seen);
    $display("packets spanning nodes %0d, ending on a node boundary %0d", spans_seen,
             boundary_seen);
    $display("drains after a boundary %0d, fresh chains within 4 clocks of a drain %0d",
             boundary_drains, fresh_after_drain);
    $display("parked heads released on the next commit %0d, drains by a release record %0d",
             parked_releases, drain_releases);
    if ((boundary_drains == 0) || (fresh_after_drain == 0) || (parked_releases == 0) ||
        (spans_seen == 0) || (fit_stops_seen == 0) || (head_charges_seen == 0) ||
        (empties_seen == 0)) begin
      fail("a required case was not reached");
    end
    if (failures == 0) begin
      $display("TEST PASSED qm_deq");
    end else begin
      $display("TEST FAILED qm_deq: %s", first_failure);
    end
    $finish;
  end

  // Watchdog
  initial begin
    wait (cycle >= CycleLimit);
    $display("TEST FAILED qm_deq: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule



