// =============================================================================
// ctm_tb_nodes.sv : every-clock node ownership checker
// =============================================================================

`define NODES_CORE tb_top.dut.u_core

module ctm_tb_nodes
  import ctm_pkg::*;
  import ctm_cfg_pkg::*;
  import ctm_bufm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  typedef enum logic [2:0] {
    NodeFree,
    NodeChecking,
    NodeStranded,
    NodeAllocated,
    NodeLinked,
    NodeInFlight,
    NodeLeaked
  } node_state_e;

  localparam int unsigned NumStates       = 7;
  localparam int unsigned BitmapWordNodes = 64;

  node_state_e state_q [NumNodes];
  queue_t      owner_q [NumNodes];
  int unsigned marked_q [NumNodes];
  logic        quarantined_q [NumQueues];
  int unsigned state_count [NumStates];

  bit          enabled;
  bit          failed;
  string       test_name;

  longint unsigned clocks;
  int              free_before;
  longint unsigned takes;
  longint unsigned frees;
  longint unsigned releases;
  longint unsigned returns;
  longint unsigned relisted;
  longint unsigned losses;
  longint unsigned leaks;
  int unsigned     audits;
  bit              audit_running;

  // Clocks from a take to the first write of the node's own link entry
  localparam int unsigned LinkWriteBound = 7;
  longint unsigned take_at_q [NumNodes];
  bit              unwritten_q [NumNodes];
  longint unsigned late_links;
  longint unsigned link_delay_max;
  longint unsigned exposures;
  node_t           peeks_q[$];

  initial begin
    enabled = !$test$plusargs("no_node_check");
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
  end

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------
  logic        [NumPipes-1:0]                alloc_take;
  node_t       [NumPipes-1:0]                alloc_node;
  logic        [NumPipes-1:0]                free_valid;
  logic        [NumPipes-1:0]                free_ready;
  node_t       [NumPipes-1:0]                free_node;
  node_count_t                               free_nodes;
  logic        [NumPipes-1:0]                slot_valid;
  node_t       [NumPipes-1:0]                slot_node;
  bitmap_res_t [NumChannels-1:0][NumPipes-1:0] free_res;
  logic        [NumChannels-1:0][NumPipes-1:0] free_keep;
  logic        [NumChannels-1:0]             sweep_push;
  node_index_t [NumChannels-1:0]             sweep_index;
  logic        [NumChannels-1:0]             check_fail;
  node_index_t [NumChannels-1:0]             check_fail_index;
  err_code_e   [NumChannels-1:0]             check_fail_code;
  logic        [NumChannels-1:0]             loss;
  logic        [NumChannels-1:0]             lost;
  logic        [EnqLanes-1:0]                link_valid;
  qm_link_wr_t [EnqLanes-1:0]                link_wr;
  logic                                      link_ready;
  logic        [NumPipes-1:0]                seg_valid;
  logic        [NumPipes-1:0]                seg_ready;
  seg_t        [NumPipes-1:0]                seg;
  logic        [NumPipes-1:0]                ctl_done_valid;
  qm_ctl_done_t [NumPipes-1:0]               ctl_done;
  quar_t                                     quar;
  logic                                      audit_start;
  logic        [AuditMarkPorts-1:0]          mark_valid;
  node_t       [AuditMarkPorts-1:0]          mark_node;
  logic                                      sweep_done;

  assign alloc_take       = `NODES_CORE.alloc_take;
  assign alloc_node       = `NODES_CORE.alloc_node;
  assign free_valid       = `NODES_CORE.free_valid;
  assign free_ready       = `NODES_CORE.free_ready;
  assign free_node        = `NODES_CORE.free_node;
  assign free_nodes       = `NODES_CORE.free_nodes;
  assign slot_valid       = `NODES_CORE.u_bufm.slot_valid_q;
  assign slot_node        = `NODES_CORE.u_bufm.slot_node_q;
  assign free_res         = `NODES_CORE.u_bufm.chan_free_res;
  assign free_keep        = `NODES_CORE.u_bufm.chan_free_keep;
  assign sweep_push       = `NODES_CORE.u_bufm.chan_sweep_push;
  assign sweep_index      = `NODES_CORE.u_bufm.chan_sweep_push_index;
  assign check_fail       = `NODES_CORE.u_bufm.chan_check_fail;
  assign check_fail_index = `NODES_CORE.u_bufm.chan_check_fail_index;
  assign check_fail_code  = `NODES_CORE.u_bufm.chan_check_fail_code;
  assign loss             = `NODES_CORE.u_bufm.chan_loss;
  assign lost             = `NODES_CORE.u_bufm.chan_lost;
  assign link_valid       = `NODES_CORE.u_qm.link_wr_valid;
  assign link_wr          = `NODES_CORE.u_qm.link_wr;
  assign link_ready       = `NODES_CORE.u_qm.link_wr_ready;
  assign seg_valid        = `NODES_CORE.seg_valid;
  assign seg_ready        = `NODES_CORE.seg_ready;
  assign seg              = `NODES_CORE.seg;
  assign ctl_done_valid   = `NODES_CORE.ctl_done_valid;
  assign ctl_done         = `NODES_CORE.ctl_done;
  assign quar             = `NODES_CORE.quar;
  assign audit_start      = `NODES_CORE.audit_start;
  assign mark_valid       = `NODES_CORE.audit_mark_valid;
  assign mark_node        = `NODES_CORE.audit_mark_node;
  assign sweep_done       = `NODES_CORE.audit_sweep_done;

  // Scrub peeks of bitmap words, answered in request order
  logic        peek_valid;
  logic        peek_ready;
  node_t       peek_node;
  logic        peek_answer;
  logic [63:0] peek_used;

  assign peek_valid  = `NODES_CORE.u_bufm.peek_valid_i;
  assign peek_ready  = `NODES_CORE.u_bufm.peek_ready_o;
  assign peek_node   = `NODES_CORE.u_bufm.peek_node_i;
  assign peek_answer = `NODES_CORE.u_bufm.peek_rsp_valid_o;
  assign peek_used   = `NODES_CORE.u_bufm.peek_used_o;

  // Ready lists, read when a channel loses its stacks
  node_index_t [NumChannels-1:0][ReadyDepth-1:0] ready_list;
  logic [NumChannels-1:0][ReadyPtrWidth-1:0]     ready_head;
  logic [NumChannels-1:0][ReadyCountWidth-1:0]   ready_count;
  logic        [NumChannels-1:0]                 check_done;
  logic        [NumChannels-1:0]                 check_ok;
  node_index_t [NumChannels-1:0]                 check_index;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    assign ready_list[chan]  = `NODES_CORE.u_bufm.g_chan[chan].u_chan.ready_q;
    assign ready_head[chan]  = `NODES_CORE.u_bufm.g_chan[chan].u_chan.ready_head_q;
    assign ready_count[chan] = `NODES_CORE.u_bufm.g_chan[chan].u_chan.ready_count_q;
    assign check_done[chan]  = `NODES_CORE.u_bufm.g_chan[chan].u_chan.check_done;
    assign check_ok[chan]    = `NODES_CORE.u_bufm.g_chan[chan].u_chan.check_ok;
    assign check_index[chan] = `NODES_CORE.u_bufm.g_chan[chan].u_chan.check_done_index;
  end

  // ---------------------------------------------------------------------------
  // State changes
  // ---------------------------------------------------------------------------
  function automatic string node_text(node_t node);
    return $sformatf("node 0x%0h (channel %0d index %0d, %s)", node, node_chan(node),
                     node_index(node), state_q[node].name());
  endfunction

  function automatic void fail(string reason);
    if (failed) return;
    failed = 1'b1;
    $display("TEST FAILED %s: node checker at cycle %0d: %s", test_name, clocks, reason);
    $finish;
  endfunction

  function automatic void move(node_t node, node_state_e next);
    state_count[state_q[node]]--;
    state_count[next]++;
    state_q[node] = next;
  endfunction

  function automatic void restart();
    foreach (state_q[node]) state_q[node] = NodeFree;
    foreach (marked_q[node]) marked_q[node] = 0;
    audits        = 0;
    audit_running = 1'b0;
    foreach (owner_q[node]) owner_q[node] = '0;
    foreach (quarantined_q[queue]) quarantined_q[queue] = 1'b0;
    foreach (state_count[index]) state_count[index] = 0;
    foreach (unwritten_q[node]) unwritten_q[node] = 1'b0;
    late_links     = 0;
    link_delay_max = 0;
    exposures      = 0;
    peeks_q.delete();
    state_count[NodeFree] = NumNodes;
    free_before           = NumNodes;
  endfunction

  function automatic bit is_free(node_t node);
    return state_q[node] inside {NodeFree, NodeChecking, NodeStranded};
  endfunction

  // Allocation by the queue manager
  function automatic void take(node_t node);
    if (state_q[node] != NodeFree) fail({"allocated twice, ", node_text(node)});
    move(node, NodeAllocated);
    takes++;
    take_at_q[node]   = clocks;
    unwritten_q[node] = 1'b1;
  endfunction

  function automatic void entry_written(node_t node);
    longint unsigned delay;
    if (!unwritten_q[node]) return;
    unwritten_q[node] = 1'b0;
    delay = clocks - take_at_q[node];
    if (delay > link_delay_max) link_delay_max = delay;
    if (delay > LinkWriteBound) late_links++;
  endfunction

  // Link write of a node, and the node its next pointer names
  function automatic void link(node_t node, node_t next, queue_t owner);
    if (is_free(node)) fail({"linked while free, ", node_text(node)});
    if (state_q[node] == NodeAllocated) move(node, NodeLinked);
    owner_q[node] = owner;
    if (state_q[next] == NodeAllocated) begin
      move(next, NodeLinked);
      owner_q[next] = owner;
    end
  endfunction

  // Dequeue or flush record that frees its node once it leaves egress
  function automatic void release_node(node_t node);
    if (!(state_q[node] inside {NodeAllocated, NodeLinked, NodeLeaked}))
      fail({"released to egress while not held by a queue, ", node_text(node)});
    move(node, NodeInFlight);
    releases++;
  endfunction

  // Free offered by egress and accepted by the free-node manager
  function automatic void free_accept(node_t node);
    if (is_free(node)) fail({"freed twice, ", node_text(node)});
    else if (state_q[node] != NodeInFlight) fail({"freed while linked, ", node_text(node)});
    move(node, NodeChecking);
    frees++;
  endfunction

  // Bitmap result of an accepted free. A working channel must list the node.
  // A lost channel lists it only in a word its rebuild has passed. A
  // double-bit error leaves the node set in the bitmap, so it stays out of
  // the lists until an audit sweep.
  function automatic void free_result(node_t node, bitmap_res_t res, logic keep);
    if (state_q[node] != NodeChecking) return;
    if (res.ok) move(node, (keep || !lost[node_chan(node)]) ? NodeFree : NodeStranded);
    else if (res.code == ErrEccDouble) move(node, NodeLeaked);
    else fail({$sformatf("free refused with code %0d, ", res.code), node_text(node)});
  endfunction

  // Sweep return: unreachable, or free in the bitmap of a lost channel. A held
  // node marked by this audit's walk or release, or taken while it runs, is
  // reachable whatever its queue.
  function automatic void sweep_return(node_t node);
    if ((state_q[node] inside {NodeLinked, NodeLeaked}) && (audits != 0) &&
        (marked_q[node] == audits))
      fail({"returned by the audit although marked in it, ", node_text(node)});
    case (state_q[node])
      NodeStranded: relisted++;
      NodeLeaked: returns++;
      NodeLinked: begin
        if (!quarantined_q[owner_q[node]])
          fail({$sformatf("returned by the audit while linked to queue 0x%0h, ", owner_q[node]),
                node_text(node)});
        returns++;
      end
      NodeInFlight: fail({"returned by the audit while in flight, ", node_text(node)});
      NodeAllocated: fail({"returned by the audit before it was linked, ", node_text(node)});
      default: fail({"returned by the audit while free, ", node_text(node)});
    endcase
    move(node, NodeFree);
  endfunction

  // A flush leaves the queue empty, so whatever is still linked to it lies
  // behind the break and waits for the audit sweep
  function automatic void flush_done(queue_t queue);
    foreach (state_q[node]) begin
      if ((state_q[node] inside {NodeAllocated, NodeLinked}) && (owner_q[node] == queue)) begin
        move(node_t'(node), NodeLeaked);
        leaks++;
      end
    end
  endfunction

  // A lost channel keeps its ready list (with a check completing now) and the
  // nodes shown in the allocation slots. Its other free nodes leave the count.
  function automatic void lose(int unsigned chan);
    bit keep [NodesPerChan];
    foreach (keep[index]) keep[index] = 1'b0;
    for (int unsigned entry = 0; entry < ready_count[chan]; entry++)
      keep[ready_list[chan][ready_head[chan] + ReadyPtrWidth'(entry)]] = 1'b1;
    if (check_done[chan] && check_ok[chan]) keep[check_index[chan]] = 1'b1;
    for (int unsigned slot = 0; slot < NumPipes; slot++)
      if (slot_valid[slot] && (node_chan(slot_node[slot]) == chan_t'(chan)))
        keep[node_index(slot_node[slot])] = 1'b1;
    for (int unsigned index = 0; index < NodesPerChan; index++) begin
      node_t node;
      node = {chan_t'(chan), node_index_t'(index)};
      if ((state_q[node] == NodeFree) && !keep[index]) move(node, NodeStranded);
    end
    losses++;
  endfunction

  // ---------------------------------------------------------------------------
  // Every clock
  // ---------------------------------------------------------------------------
  initial restart();

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (enabled && !failed) restart();
    end else if (enabled && !failed) begin
      clocks++;

      // FreeNodes is added a clock after the channel counts, so it shows the
      // free count of the clock before last
      if (free_before != int'(free_nodes))
        fail($sformatf("FreeNodes %0d, but %0d nodes free (%0d checking, %0d stranded)",
                       free_nodes, free_before, state_count[NodeChecking],
                       state_count[NodeStranded]));
      free_before = state_count[NodeFree];

      // Containment state
      if (quar.valid) quarantined_q[quar.queue] = quar.set;
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++)
        if (ctl_done_valid[pipe] && (ctl_done[pipe].kind == CtlFlush))
          flush_done(ctl_done[pipe].queue);

      // Audit marks, counted from the clock after the start as the unit does
      if (audit_running) begin
        for (int unsigned port = 0; port < AuditMarkPorts; port++)
          if (mark_valid[port]) marked_q[mark_node[port]] = audits;
        for (int unsigned slot = 0; slot < NumPipes; slot++)
          if (alloc_take[slot]) marked_q[alloc_node[slot]] = audits;
      end

      // Peek answers that show a taken node used before its entry is written
      if (peek_answer && peeks_q.size() != 0) begin
        node_t first;
        first = peeks_q.pop_front();
        for (int unsigned bit_index = 0; bit_index < 64; bit_index++)
          if (peek_used[bit_index] && unwritten_q[first + node_t'(bit_index)]) exposures++;
      end
      if (peek_valid && peek_ready) peeks_q.push_back(peek_node);

      // Allocation and links
      for (int unsigned slot = 0; slot < NumPipes; slot++)
        if (alloc_take[slot]) take(alloc_node[slot]);
      if (link_ready)
        for (int unsigned lane = 0; lane < EnqLanes; lane++)
          if (link_valid[lane]) begin
            entry_written(link_wr[lane].node);
            link(link_wr[lane].node, link_wr[lane].entry.next, link_wr[lane].entry.owner);
          end

      // Dequeue and flush records
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++)
        if (seg_valid[pipe] && seg_ready[pipe] && (seg[pipe].kind != SegMarker) &&
            ((seg[pipe].kind == SegRelease) || seg[pipe].free_node))
          release_node(seg[pipe].node);

      // Free-node manager: results, sweep, failed checks, then losses
      for (int unsigned chan = 0; chan < NumChannels; chan++) begin
        for (int unsigned lane = 0; lane < NumPipes; lane++)
          if (free_res[chan][lane].valid)
            free_result({chan_t'(chan), free_res[chan][lane].index}, free_res[chan][lane],
                        free_keep[chan][lane]);
        if (sweep_push[chan]) sweep_return({chan_t'(chan), sweep_index[chan]});
        if (check_fail[chan]) begin
          node_t node;
          node = {chan_t'(chan), check_fail_index[chan]};
          if (check_fail_code[chan] != ErrEccDouble)
            fail({"free list held an allocated node, ", node_text(node)});
          move(node, NodeStranded);
        end
      end
      for (int unsigned chan = 0; chan < NumChannels; chan++)
        if (loss[chan]) lose(chan);

      // Frees accepted now
      for (int unsigned lane = 0; lane < NumPipes; lane++)
        if (free_valid[lane] && free_ready[lane]) free_accept(free_node[lane]);

      if (sweep_done) audit_running = 1'b0;
      if (audit_start) begin
        audits++;
        audit_running = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  // Called after the drain and the free-count check, when every dequeued node
  // has left egress. A node still in flight lost its free.
  function automatic void finish_check();
    if (!enabled || failed) return;
    if (state_count[NodeInFlight] != 0 || state_count[NodeChecking] != 0)
      fail($sformatf("%0d nodes still in flight and %0d in the free check after the drain",
                     state_count[NodeInFlight], state_count[NodeChecking]));
  endfunction

  // ---------------------------------------------------------------------------
  // Queries for the scenarios
  // ---------------------------------------------------------------------------
  function automatic int unsigned free_count();
    return state_count[NodeFree];
  endfunction

  function automatic int unsigned lost_count();
    return state_count[NodeLeaked] + state_count[NodeStranded];
  endfunction

  // Takes whose link entry was first written more than LinkWriteBound clocks
  // later, and the longest such wait
  function automatic longint unsigned late_link_count();
    return late_links;
  endfunction

  function automatic int unsigned losses_seen();
    return int'(losses);
  endfunction

  function automatic longint unsigned unwritten_peeks();
    return exposures;
  endfunction

  function automatic longint unsigned longest_link_wait();
    return link_delay_max;
  endfunction

  function automatic int unsigned held_count();
    return state_count[NodeAllocated] + state_count[NodeLinked];
  endfunction

  // First node of the bitmap word that holds a node linked to the queue and
  // the most nodes of other states, free nodes included. Returns -1 when no
  // word of the queue also holds a free node.
  function automatic longint mixed_word(queue_t queue, output int unsigned free_nodes,
                                        output int unsigned other_nodes);
    longint best;
    int     best_score;
    best       = -1;
    best_score = -1;
    free_nodes  = 0;
    other_nodes = 0;
    for (int unsigned first = 0; first < NumNodes; first += BitmapWordNodes) begin
      bit          owned;
      int unsigned frees;
      int unsigned others;
      owned  = 1'b0;
      frees  = 0;
      others = 0;
      for (int unsigned node = first; node < first + BitmapWordNodes; node++) begin
        if (state_q[node] == NodeLinked && owner_q[node] == queue) owned = 1'b1;
        else if (state_q[node] == NodeFree) frees++;
        else others++;
      end
      if (owned && frees != 0 && frees < BitmapWordNodes - 1 && int'(others) > best_score) begin
        best        = first;
        best_score  = others;
        free_nodes  = frees;
        other_nodes = others;
      end
    end
    return best;
  endfunction

  // ---------------------------------------------------------------------------
  // Final report
  // ---------------------------------------------------------------------------
  final begin
    if (!enabled) begin
      $display("node checker off");
    end else begin
      $display("node checker: %0d clocks, %0d allocations, %0d frees, %0d releases", clocks,
               takes, frees, releases);
      $display("node checker: %0d audits, %0d returns, %0d relisted after %0d stack losses",
               audits, returns, relisted, losses);
      $display("node checker: %0d left behind a flush break", leaks);
      $display("node checker: %0d link entries first written over %0d clocks after the take, longest %0d, %0d shown used by a scrub peek before it",
               late_links, LinkWriteBound, link_delay_max, exposures);
      $display("node checker: at the end %0d free, %0d checking, %0d stranded, %0d allocated",
               state_count[NodeFree], state_count[NodeChecking], state_count[NodeStranded],
               state_count[NodeAllocated]);
      $display("node checker: at the end %0d linked, %0d in flight, %0d leaked",
               state_count[NodeLinked], state_count[NodeInFlight], state_count[NodeLeaked]);
    end
  end

endmodule

`undef NODES_CORE
