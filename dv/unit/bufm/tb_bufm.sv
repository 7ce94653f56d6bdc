// =============================================================================
// tb_bufm.sv : free-node manager unit testbench
// =============================================================================

`timescale 1ns / 1ps

`ifdef TB_BUFM_RATE_D
module tb_bufm_rate_d;
`elsif TB_BUFM_RATE
module tb_bufm_rate;
`else
module tb_bufm;
`endif

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

`ifdef TB_BUFM_RATE_D
  localparam string       TestName    = "bufm_rate_d";
  localparam int unsigned Watchdog    = 600_000;
`elsif TB_BUFM_RATE
  localparam string       TestName    = "bufm_rate";
  localparam int unsigned Watchdog    = 400_000;
`else
  localparam string       TestName    = "bufm";
  localparam int unsigned Watchdog    = 400_000;
`endif
  localparam int unsigned ChoiceSlack = 4;
  localparam int unsigned ReserveSpan = 16;
  localparam int unsigned BurstFrees  = 48;
  localparam int unsigned ReadySlack  = 4;
  localparam int unsigned EccChan     = 2;
  localparam int unsigned SweepLimit  = 20_000;
  localparam int unsigned RateClocks  = 20_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [NumPipes-1:0]    alloc_valid;
  node_t [NumPipes-1:0]   alloc_node;
  logic [NumPipes-1:0]    alloc_take;
  logic [NumPipes-1:0]    free_valid;
  node_t [NumPipes-1:0]   free_node;
  logic [NumPipes-1:0]    free_ready;
  logic [NumChannels-1:0] chan_busy;
  node_count_t            free_nodes;
  logic [StackPorts-1:0]         lnk_req_valid;
  lnk_aux_req_t [StackPorts-1:0] lnk_req;
  logic [StackPorts-1:0]         lnk_req_ready;
  logic [StackPorts-1:0]         lnk_rsp_valid;
  lnk_aux_rsp_t [StackPorts-1:0] lnk_rsp;
  logic                   init_done;
  logic                   err_valid;
  err_evt_t               err;
  evt_lost_t              err_lost;
  int                     lost_events = 0;
  logic                   audit_start = 1'b0;
  logic [3:0]             audit_mark_valid = '0;
  node_t [3:0]            audit_mark_node = '0;
  logic                   audit_sweep = 1'b0;
  logic                   audit_busy;
  logic                   audit_sweep_done;
  node_count_t            audit_returned;
  logic                   audit_conflict_valid;
  node_t                  audit_conflict_node;
  logic [NumChannels-1:0] stack_lost;
  logic [15:0]            stack_rebuilds;
  logic                   peek_valid = 1'b0;
  node_t                  peek_node = '0;
  logic                   peek_ready;
  logic                   peek_rsp_valid;
  ctm_bufm_pkg::word_t    peek_used;

  // The main test keeps a short on-chip stack so that the link-memory stack
  // is used; the rate tests keep the build's depth
`ifdef TB_BUFM_RATE
  ctm_bufm dut (
`elsif TB_BUFM_RATE_D
  ctm_bufm dut (
`else
  ctm_bufm #(
    .LocalDepth (64)
  ) dut (
`endif
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .alloc_valid_o   (alloc_valid),
    .alloc_node_o    (alloc_node),
    .alloc_take_i    (alloc_take),
    .free_valid_i    (free_valid),
    .free_node_i     (free_node),
    .free_ready_o    (free_ready),
    .chan_busy_i     (chan_busy),
    .free_nodes_o    (free_nodes),
    .lnk_req_valid_o (lnk_req_valid),
    .lnk_req_o       (lnk_req),
    .lnk_req_ready_i (lnk_req_ready),
    .lnk_rsp_valid_i (lnk_rsp_valid),
    .lnk_rsp_i       (lnk_rsp),
    .audit_start_i          (audit_start),
    .audit_mark_valid_i     (audit_mark_valid),
    .audit_mark_node_i      (audit_mark_node),
    .audit_sweep_i          (audit_sweep),
    .audit_busy_o           (audit_busy),
    .audit_sweep_done_o     (audit_sweep_done),
    .audit_returned_o       (audit_returned),
    .audit_conflict_valid_o (audit_conflict_valid),
    .audit_conflict_node_o  (audit_conflict_node),
    .stack_lost_o           (stack_lost),
    .stack_rebuilds_o       (stack_rebuilds),
    .peek_valid_i           (peek_valid),
    .peek_node_i            (peek_node),
    .peek_ready_o           (peek_ready),
    .peek_rsp_valid_o       (peek_rsp_valid),
    .peek_used_o            (peek_used),
    .init_done_o     (init_done),
    .err_valid_o     (err_valid),
    .err_o           (err),
    .err_lost_o      (err_lost)
  );

  always @(negedge clk) begin
    lost_events <= lost_events + int'(err_lost);
  end

  // An on-chip stack of its own. In a channel a pop never follows a push by
  // one clock, because the cache must fall from the spill mark to the refill
  // mark in between, so only this instance reaches the write-register bypass.
  logic                   stack_push = 1'b0;
  logic                   stack_pop = 1'b0;
  node_index_t            stack_push_index = '0;
  logic                   stack_valid;
  node_index_t            stack_index;
  logic                   stack_single;
  logic                   stack_double;
  logic [3:0]             stack_count;
  logic                   stack_full;

  ctm_bufm_local #(
    .Depth(8)
  ) u_stack (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .clear_i     (1'b0),
    .push_i      (stack_push),
    .push_index_i(stack_push_index),
    .pop_i       (stack_pop),
    .pop_valid_o (stack_valid),
    .pop_index_o (stack_index),
    .pop_single_o(stack_single),
    .pop_double_o(stack_double),
    .count_o     (stack_count),
    .full_o      (stack_full)
  );

  // ---------------------------------------------------------------------------
  // Model state, from the specification
  // ---------------------------------------------------------------------------
  bit          owned [NumNodes];
  bit          freed_once [NumNodes];
  node_t       owned_list [NumNodes];
  int          owned_pos [NumNodes];
  int          owned_count;
  int          owned_in_chan [NumChannels];
  bit          offered [NumNodes];
  int          max_index [NumChannels];
  bit          chan_lost [NumChannels];
  bit          leaked [NumNodes];
  int          leaked_in_chan [NumChannels];
  int          listed_in_chan [NumChannels];
  node_t       mark_script [$];
  bit          conflict_armed;
  node_t       conflict_node;
  int          conflicts_seen;
  bit          burst_expect [node_t];
  int          burst_seen;
  int          ecc_single_word;
  int          ecc_singles_seen;
  node_t       ecc_double_node;
  bit          ecc_double_armed;
  bit          local_single_armed;

  // Word with a double-bit error: its events and its loss are expected
  bit          repair_armed;
  int          repair_chan;
  int          repair_word;
  int          repair_doubles_seen;
  int          repair_losses_seen;
  int          errors;
  int          cycle;
  string       first_error;

  // Test knobs, set by the phases
  int          take_percent;
  int          free_percent;
  int          free_lanes;
  bit          use_busy_pattern;
  logic [NumChannels-1:0] busy_pattern;
  int          link_ready_percent;
  int          link_latency_max;
  bit          link_latency_fixed;
  bit          inject_double;
  int          injected_chan;
  bit          echo_takes;
  int          mark_free_percent;
  bit          mark_refused_free;

  // Statistics
  longint      stat_takes;
  longint      stat_frees;
  int          stat_unexpected_loss;
  longint      stat_free_stalls;
  int          stat_losses;
  int          stat_spills;
  int          stat_refills;
  int          stat_stack_together;
  int          stat_choice_checks;
  int          stat_mark_frees_same;
  int          stat_mark_frees_later;

  // A refused free to drive on lane 0 in the next clock
  bit          bad_pending;
  node_t       bad_node;
  bit          check_choice;

  // Stray free of a shown node, and the take of that node a set number of
  // clocks after the free is accepted
  bit          race_armed;
  node_t       race_node;
  int          race_lane;
  int          race_offset;
  int          race_free_cycle;

  // Frees offered and held until accepted, and an optional fixed free order
  logic [NumPipes-1:0]  offer_valid;
  node_t [NumPipes-1:0] offer_node;
  logic [NumPipes-1:0]  offer_good;
  node_t                free_script [$];

  // Bad frees waiting for their event
  typedef struct {
    node_t node;
    bit    allow_double;
    bit    allow_range;
  } expect_t;
  expect_t     expected [$];

  // Burst of refused frees on both lanes, in acceptance order
  bit          burst_active;
  node_t       burst_script [$];
  err_code_e   burst_script_code [$];
  logic [NumPipes-1:0] offer_burst;
  err_code_e   offer_code [NumPipes];
  node_t       burst_sent_node [$];
  err_code_e   burst_sent_code [$];
  int          burst_sent_cycle [$];
  int          burst_next;
  int          burst_reported;

  function automatic void fail(string message);
    errors++;
    if (errors == 1) begin
      first_error = message;
    end
    if (errors <= 10) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  function automatic void model_reset();
    for (int node = 0; node < NumNodes; node++) begin
      owned[node]      = 1'b0;
      freed_once[node] = 1'b0;
      offered[node]    = 1'b0;
    end
    offer_valid = '0;
    free_script.delete();
    owned_count = 0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      owned_in_chan[chan]  = 0;
      max_index[chan]      = -1;
      chan_lost[chan]      = 1'b0;
      leaked_in_chan[chan] = 0;
      listed_in_chan[chan] = 0;
    end
    for (int node = 0; node < NumNodes; node++) begin
      leaked[node] = 1'b0;
    end
    expected.delete();
    mark_script.delete();
    conflict_armed   = 1'b0;
    burst_expect.delete();
    ecc_single_word  = -1;
    ecc_double_armed = 1'b0;
    local_single_armed = 1'b0;
    repair_armed       = 1'b0;
  endfunction

  function automatic void own(node_t node);
    if (owned[node]) begin
      fail($sformatf("node %0h taken while allocated", node));
    end
    owned_changed[node]      = cycle;
    owned[node]              = 1'b1;
    owned_pos[node]          = owned_count;
    owned_list[owned_count]  = node;
    owned_count++;
    owned_in_chan[node_chan(node)]++;
    if (int'(node_index(node)) > max_index[node_chan(node)]) begin
      max_index[node_chan(node)] = int'(node_index(node));
    end
  endfunction

  function automatic void disown(node_t node);
    int    pos;
    node_t last;
    pos                  = owned_pos[node];
    last                 = owned_list[owned_count - 1];
    owned_list[pos]      = last;
    owned_pos[last]      = pos;
    owned_count--;
    owned[node]          = 1'b0;
    owned_changed[node]  = cycle;
    freed_once[node]     = 1'b1;
    owned_in_chan[node_chan(node)]--;
  endfunction

  // Free nodes the model expects in the channel, slots included
  function automatic int model_free(int chan);
    if (chan_lost[chan]) begin
      return 0;
    end
    return int'(NodesPerChan) - owned_in_chan[chan] - leaked_in_chan[chan];
  endfunction

  // An allocated node that the testbench forgets: never freed and never
  // marked, so only the audit sweep can return it
  function automatic void leak(node_t node);
    disown(node);
    freed_once[node] = 1'b0;
    leaked[node]     = 1'b1;
    leaked_in_chan[node_chan(node)]++;
  endfunction

  function automatic void unleak_all();
    for (int node = 0; node < NumNodes; node++) begin
      if (leaked[node]) begin
        leaked[node]     = 1'b0;
        freed_once[node] = 1'b1;
      end
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      leaked_in_chan[chan] = 0;
      listed_in_chan[chan] = 0;
    end
  endfunction

  function automatic int model_free_total();
    int total;
    total = 0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      total += model_free(chan);
    end
    for (int slot = 0; slot < NumPipes; slot++) begin
      if (alloc_valid[slot] && chan_lost[node_chan(alloc_node[slot])]) begin
        total++;
      end
    end
    return total;
  endfunction

  function automatic int lost_slack();
    int slack;
    slack = 0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      slack += chan_lost[chan] ? ReadySlack : 0;
    end
    return slack;
  endfunction

  // ---------------------------------------------------------------------------
  // Link memory model: next fields, in-order responses with latency on each
  // stack port
  // ---------------------------------------------------------------------------
  node_t next_mem [NumNodes];
  typedef struct {
    int    due;
    node_t next;
    node_t node;
  } pending_t;
  pending_t link_pending [StackPorts][$];
  int       last_due [StackPorts];
  logic [StackPorts-1:0]         lnk_stalled = '0;
  lnk_aux_req_t [StackPorts-1:0] lnk_held;

  // ---------------------------------------------------------------------------
  // Scrub peeks of bitmap words
  // ---------------------------------------------------------------------------
  // A node owned, or free, for the last PeekSettle clocks must read so. Nodes
  // held for allocation are not owned and read free.
  localparam int PeekSettle = 64;

  typedef struct {
    node_t base;
    int    cycle;
  } peek_t;

  bit    peek_on = 1'b0;
  peek_t peek_wait [$];
  int    owned_changed [NumNodes];
  int    peeks_checked = 0;
  int unsigned peek_seed = 7;

  always @(posedge clk) begin
    if (!rst_n) begin
      peek_valid <= 1'b0;
      peek_wait.delete();
    end else begin
      if (peek_valid && peek_ready) begin
        peek_wait.push_back('{base: peek_node, cycle: cycle});
        peek_valid <= 1'b0;
      end else if (peek_on && !peek_valid && (peek_wait.size() == 0) && (cycle % 4 == 0)) begin
        // A generator of its own, so the rest of the bench draws the same numbers
        peek_seed  = peek_seed * 1103515245 + 12345;
        peek_valid <= 1'b1;
        peek_node  <= node_t'(peek_seed >> 8) & ~node_t'(ctm_bufm_pkg::WordBits - 1);
      end
      if (peek_rsp_valid) begin
        if (peek_wait.size() == 0) begin
          fail("bitmap peek answer without a request");
        end else begin
          peek_t request;
          request = peek_wait.pop_front();
          for (int bit_index = 0; bit_index < ctm_bufm_pkg::WordBits; bit_index++) begin
            node_t node;
            node = request.base + node_t'(bit_index);
            if (!leaked[node] && !chan_lost[node_chan(node)] &&
                (cycle - owned_changed[node] > PeekSettle) &&
                (peek_used[bit_index] != owned[node])) begin
              fail($sformatf("bitmap peek of node %0h reads %0d, owned %0d", node,
                             peek_used[bit_index], owned[node]));
            end
          end
          peeks_checked++;
        end
      end
    end
  end

  // Channels with a mark freed while it waited
  logic [NumChannels-1:0] mark_freed_waiting;
  bit                     freed_waiting [NumChannels];

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_watch
    assign mark_freed_waiting[chan] = (dut.g_chan[chan].u_chan.mark_freed_q != '0);
  end

  always @(posedge clk) begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      freed_waiting[chan] |= mark_freed_waiting[chan];
    end
  end

  // ---------------------------------------------------------------------------
  // Audit marks, four per clock
  // ---------------------------------------------------------------------------
  // A free sent with its mark or later never makes the mark a conflict. When
  // a lane is free and ready, the free goes out in the mark's own clock.
  function automatic int open_lane();
    for (int lane = 0; lane < free_lanes; lane++) begin
      if (!offer_valid[lane] && free_ready[lane]) begin
        return lane;
      end
    end
    return -1;
  endfunction

  task automatic send_marks();
    logic [3:0] valid;
    valid = '0;
    for (int port = 0; port < 4; port++) begin
      node_t node;
      int    lane;
      if (mark_script.size() == 0) begin
        break;
      end

      // The conflict mark waits for an open lane for its refused free
      lane = open_lane();
      if (mark_refused_free && conflict_armed && mark_script[0] == conflict_node && lane < 0) begin
        break;
      end
      node                   = mark_script.pop_front();
      valid[port]            = 1'b1;
      audit_mark_node[port] <= node;

      // Range-refused free of the conflict node, which must stay a conflict
      if (mark_refused_free && conflict_armed && node == conflict_node) begin
        expect_t entry;
        entry.node         = node;
        entry.allow_double = 1'b0;
        entry.allow_range  = 1'b1;
        expected.push_back(entry);
        offer_valid[lane] = 1'b1;
        offer_node[lane]  = node;
        offer_good[lane]  = 1'b0;
        offer_burst[lane] = 1'b0;
        mark_refused_free = 1'b0;
        continue;
      end

      // Free of an owned node, in the mark's clock or queued behind it
      if (owned[node] && !offered[node] && ($urandom_range(99) < mark_free_percent)) begin
        offered[node] = 1'b1;
        if (lane >= 0 && $urandom_range(1) == 0) begin
          offer_valid[lane] = 1'b1;
          offer_node[lane]  = node;
          offer_good[lane]  = 1'b1;
          offer_burst[lane] = 1'b0;
          stat_mark_frees_same++;
        end else begin
          free_script.push_back(node);
          stat_mark_frees_later++;
        end
      end
    end
    audit_mark_valid <= valid;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle process: sample at the falling edge, drive for the next rising edge
  // ---------------------------------------------------------------------------
  logic [NumPipes-1:0]    prev_valid;
  node_t [NumPipes-1:0]   prev_node;
  logic [NumPipes-1:0]    prev_take;
  logic [NumChannels-1:0] busy_hist [3];
  logic [NumChannels-1:0] ready_hist [2];
  int                     free_hist [3][NumChannels];
  int                     recent_frees [5][NumChannels];

  always @(negedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("TEST FAILED %s: watchdog at cycle %0d", TestName, cycle);
      $finish;
    end

    if (!rst_n) begin
      alloc_take       <= '0;
      free_valid       <= '0;
      lnk_rsp_valid    <= '0;
      lnk_req_ready    <= '0;
      audit_mark_valid <= '0;
      prev_valid       = '0;
      prev_take        = '0;
      for (int port = 0; port < StackPorts; port++) begin
        link_pending[port].delete();
      end
      lnk_stalled = '0;
    end else begin
      logic [NumPipes-1:0] take;
      logic [NumPipes-1:0] fvalid;
      node_t [NumPipes-1:0] fnode;
      logic [StackPorts-1:0] ready;

      // Slot checks
      if (&alloc_valid && node_chan(alloc_node[0]) == node_chan(alloc_node[1])) begin
        fail("both slots in one channel");
      end
      for (int slot = 0; slot < NumPipes; slot++) begin
        if (prev_valid[slot] && !prev_take[slot]) begin
          if (!alloc_valid[slot] || alloc_node[slot] != prev_node[slot]) begin
            fail($sformatf("slot %0d dropped or changed a node losses_before take", slot));
          end
        end else if (alloc_valid[slot]) begin
          int chan;
          chan = node_chan(alloc_node[slot]);
          // A leaked node comes back once the sweep has returned it
          if (leaked[alloc_node[slot]] && audit_busy) begin
            leaked[alloc_node[slot]]     = 1'b0;
            freed_once[alloc_node[slot]] = 1'b1;
            leaked_in_chan[chan]--;
            if (listed_in_chan[chan] > 0) begin
              listed_in_chan[chan]--;
            end
          end
          if (owned[alloc_node[slot]] || leaked[alloc_node[slot]]) begin
            fail($sformatf("node %0h presented while allocated", alloc_node[slot]));
          end
          if (chan_lost[chan]) begin
            fail($sformatf("lost channel %0d presented a node", chan));
          end
          if (busy_hist[0][chan]) begin
            fail($sformatf("busy channel %0d chosen", chan));
          end
          // The chosen channel has about the most free nodes of the channels
          // that were not busy and not shown in a slot. During a sweep the
          // chosen channel may also count the leaked nodes it has listed and
          // not yet shown.
          for (int other = 0; other < NumChannels; other++) begin
            bit shown;
            int returned;
            shown    = 1'b0;
            returned = listed_in_chan[chan];
            for (int s = 0; s < NumPipes; s++) begin
              shown |= prev_valid[s] && node_chan(prev_node[s]) == other;
              shown |= alloc_valid[s] && node_chan(alloc_node[s]) == other;
            end
            if (check_choice && !shown && !busy_hist[0][other] && !chan_lost[other] &&
                ready_hist[0][other] &&
                free_hist[1][other] > free_hist[1][chan] + int'(ChoiceSlack) + returned) begin
              fail($sformatf("chose channel %0d (%0d free) over %0d (%0d free)", chan,
                             free_hist[1][chan], other, free_hist[1][other]));
            end
          end
          stat_choice_checks++;
        end
      end

      // Stray free of the raced node, offered when its lane is ready
      if (race_armed && race_free_cycle < 0 && !offer_valid[race_lane] &&
          free_ready[race_lane]) begin
        offer_valid[race_lane] = 1'b1;
        offer_node[race_lane]  = race_node;
        offer_good[race_lane]  = 1'b0;
        offer_burst[race_lane] = 1'b0;
        race_free_cycle        = cycle;
      end

      // Takes
      take = '0;
      for (int slot = 0; slot < NumPipes; slot++) begin
        if (alloc_valid[slot] && ($urandom_range(99) < take_percent)) begin
          take[slot] = 1'b1;
          own(alloc_node[slot]);
          stat_takes++;
        end
      end
      if (race_armed && race_free_cycle >= 0 && cycle == race_free_cycle + race_offset) begin
        bit shown;
        shown = 1'b0;
        for (int slot = 0; slot < NumPipes; slot++) begin
          if (alloc_valid[slot] && alloc_node[slot] == race_node && !take[slot]) begin
            take[slot] = 1'b1;
            own(race_node);
            stat_takes++;
            shown = 1'b1;
          end
        end
        if (!shown) begin
          fail($sformatf("race: node %0h left its slot before the take", race_node));
        end
        race_armed = 1'b0;
      end

      // Each node taken now is freed in the next clock, ahead of other frees
      if (echo_takes) begin
        for (int slot = 0; slot < NumPipes; slot++) begin
          if (take[slot]) begin
            offered[alloc_node[slot]] = 1'b1;
            free_script.push_back(alloc_node[slot]);
          end
        end
      end

      send_marks();

      // Frees: an offer is held until the manager's ready accepts it. The
      // ready output is a register, so the value seen now is the one the
      // next rising edge samples.
      if (bad_pending && !offer_valid[0]) begin
        offer_valid[0] = 1'b1;
        offer_node[0]  = bad_node;
        offer_good[0]  = 1'b0;
        bad_pending    = 1'b0;
      end
      for (int lane = 0; lane < free_lanes; lane++) begin
        node_t node;
        bit    pick;
        if (offer_valid[lane]) begin
          continue;
        end
        pick = 1'b0;
        offer_burst[lane] = 1'b0;
        if (burst_script.size() > 0) begin
          offer_valid[lane] = 1'b1;
          offer_node[lane]  = burst_script.pop_front();
          offer_code[lane]  = burst_script_code.pop_front();
          offer_good[lane]  = 1'b0;
          offer_burst[lane] = 1'b1;
          continue;
        end
        if (free_script.size() > 0) begin
          node = free_script[0];
          pick = !(take[0] && alloc_node[0] == node) && !(take[1] && alloc_node[1] == node);
          if (pick) begin
            void'(free_script.pop_front());
          end
        end else if (owned_count > 0 && ($urandom_range(99) < free_percent)) begin
          node = owned_list[$urandom_range(owned_count - 1)];
          // A node taken in this clock is freed later
          pick = !offered[node] && !(take[0] && alloc_node[0] == node) &&
                 !(take[1] && alloc_node[1] == node);
        end
        if (pick) begin
          offer_valid[lane] = 1'b1;
          offer_node[lane]  = node;
          offer_good[lane]  = 1'b1;
          offered[node]     = 1'b1;
        end
      end
      fvalid = offer_valid;
      fnode  = offer_node;
      for (int lane = 0; lane < NumPipes; lane++) begin
        if (offer_valid[lane] && free_ready[lane]) begin
          if (offer_burst[lane]) begin
            burst_sent_node.push_back(offer_node[lane]);
            burst_sent_code.push_back(offer_code[lane]);
            burst_sent_cycle.push_back(cycle);
            offer_burst[lane] = 1'b0;
          end
          if (offer_good[lane]) begin
            offered[offer_node[lane]] = 1'b0;
            disown(offer_node[lane]);
            recent_frees[0][node_chan(offer_node[lane])]++;
            stat_frees++;
          end
          offer_valid[lane] = 1'b0;
        end else if (offer_valid[lane]) begin
          stat_free_stalls++;
        end
      end

      prev_valid = alloc_valid;
      prev_node  = alloc_node;
      prev_take  = take;
      alloc_take <= take;
      free_valid <= fvalid;
      free_node  <= fnode;

      // Link memory. A port carries only the channels of its group, and no
      // two ports address one bank in a clock.
      for (int port = 0; port < StackPorts; port++) begin
        if (lnk_req_valid[port] && (int'(node_chan(lnk_req[port].node)) % StackPorts != port)) begin
          fail($sformatf("stack port %0d carries channel %0d", port, node_chan(lnk_req[port].node)));
        end
        for (int other = port + 1; other < StackPorts; other++) begin
          if (lnk_req_valid[port] && lnk_req_valid[other] &&
              node_chan(lnk_req[port].node) == node_chan(lnk_req[other].node)) begin
            fail($sformatf("stack ports %0d and %0d on one bank", port, other));
          end
        end
      end
      for (int port = 0; port < StackPorts; port++) begin
        if (lnk_stalled[port] && (!lnk_req_valid[port] || lnk_req[port] != lnk_held[port])) begin
          fail($sformatf("stack port %0d dropped or changed a request it was refused", port));
        end
      end
      ready = '0;
      for (int port = 0; port < StackPorts; port++) begin
        ready[port] = ($urandom_range(99) < link_ready_percent);
      end
      lnk_stalled = lnk_req_valid & ~ready;
      lnk_held    = lnk_req;
      if ($countones(lnk_req_valid & ready) > 1) begin
        stat_stack_together++;
      end
      for (int port = 0; port < StackPorts; port++) begin
        if (lnk_req_valid[port] && ready[port]) begin
          if (lnk_req[port].write) begin
            next_mem[lnk_req[port].node] = lnk_req[port].next;
            stat_spills++;
            if (owned[lnk_req[port].node]) begin
              fail($sformatf("spill of allocated node %0h", lnk_req[port].node));
            end
          end else begin
            pending_t entry;
            entry.due  = cycle + (link_latency_fixed ? link_latency_max :
                                  1 + $urandom_range(link_latency_max));
            if (entry.due <= last_due[port]) begin
              entry.due = last_due[port] + 1;
            end
            last_due[port] = entry.due;
            entry.next     = next_mem[lnk_req[port].node];
            entry.node     = lnk_req[port].node;
            link_pending[port].push_back(entry);
            stat_refills++;
          end
        end
      end
      lnk_req_ready <= ready;
      lnk_rsp_valid <= '0;
      for (int port = 0; port < StackPorts; port++) begin
        if (link_pending[port].size() > 0 && link_pending[port][0].due <= cycle) begin
          pending_t entry;
          entry = link_pending[port].pop_front();
          lnk_rsp_valid[port]      <= 1'b1;
          lnk_rsp[port].next       <= entry.next;
          lnk_rsp[port].err_double <= inject_double;
          if (inject_double) begin
            injected_chan = node_chan(entry.node);
            inject_double = 1'b0;
          end
        end
      end

      // Busy channels
      if (use_busy_pattern) begin
        chan_busy <= busy_pattern;
      end else if (cycle % 16 == 0) begin
        for (int chan = 0; chan < NumChannels; chan++) begin
          chan_busy[chan] <= ($urandom_range(99) < 15);
        end
      end

      // Events
      if (err_valid) begin
        check_event(err);
      end
    end

    for (int age = 4; age > 0; age--) begin
      recent_frees[age] = recent_frees[age - 1];
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      recent_frees[0][chan] = 0;
    end
    ready_hist[1] = ready_hist[0];
    ready_hist[0] = dut.chan_ready_valid;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (dut.chan_sweep_push[chan] && leaked[{chan_t'(chan), dut.chan_sweep_push_index[chan]}]) begin
        listed_in_chan[chan]++;
      end
    end
    busy_hist[2] = busy_hist[1];
    busy_hist[1] = busy_hist[0];
    busy_hist[0] = chan_busy;
    free_hist[2] = free_hist[1];
    free_hist[1] = free_hist[0];
    for (int chan = 0; chan < NumChannels; chan++) begin
      free_hist[0][chan] = model_free(chan);
      for (int age = 0; age < 5; age++) begin
        free_hist[0][chan] -= recent_frees[age][chan];
      end
      for (int s = 0; s < NumPipes; s++) begin
        if (alloc_valid[s] && node_chan(alloc_node[s]) == chan) begin
          free_hist[0][chan]--;
        end
      end
    end
  end

  // Conflict reports
  always @(negedge clk) begin
    if (rst_n && audit_conflict_valid) begin
      if (conflict_armed && audit_conflict_node == conflict_node) begin
        conflict_armed = 1'b0;
        conflicts_seen++;
      end else if (burst_expect.exists(audit_conflict_node)) begin
        burst_expect.delete(audit_conflict_node);
        burst_seen++;
      end else begin
        fail($sformatf("conflict reported for node %0h", audit_conflict_node));
      end
    end
  end

  function automatic void check_event(err_evt_t event_in);
    int chan;
    chan = node_chan(event_in.node);
    if (event_in.code == ErrEccSingle && event_in.unit == UnitBufm &&
        chan == int'(EccChan) &&
        int'(node_index(event_in.node) >> ctm_bufm_pkg::WordBitWidth) == ecc_single_word) begin
      ecc_singles_seen++;
      return;
    end
    if (event_in.code == ErrEccSingle && local_single_armed && chan == 2) begin
      local_single_armed = 1'b0;
      return;
    end
    if (event_in.code == ErrEccDouble && ecc_double_armed &&
        event_in.node == ecc_double_node) begin
      ecc_double_armed = 1'b0;
      return;
    end
    if (event_in.unit != UnitBufm) begin
      fail("event with a wrong unit");
    end
    if (repair_armed && chan == repair_chan &&
        int'(node_index(event_in.node) >> ctm_bufm_pkg::WordBitWidth) == repair_word) begin
      if (event_in.code == ErrEccDouble) begin
        repair_doubles_seen++;
        return;
      end
      if (event_in.code == ErrStackLost &&
          int'(node_index(event_in.node) % ctm_bufm_pkg::WordBits) == 0) begin
        chan_lost[chan] = 1'b1;
        repair_losses_seen++;
        return;
      end
    end
    if (burst_active && event_in.code != ErrStackLost) begin
      burst_event(event_in);
      return;
    end
    if (event_in.code == ErrStackLost) begin
      if (owned[event_in.node]) begin
        fail("stack event names an allocated node");
      end
      if (chan == injected_chan && !chan_lost[chan] && injected_chan >= 0) begin
        chan_lost[chan] = 1'b1;
        injected_chan   = -1;
        stat_losses++;
      end else begin
        stat_unexpected_loss++;
        fail($sformatf("node %0h reported lost without a stack error", event_in.node));
      end
      return;
    end
    foreach (expected[entry]) begin
      if (expected[entry].node == event_in.node) begin
        if ((event_in.code == ErrDoubleFree && expected[entry].allow_double) ||
            (event_in.code == ErrNodeRange && expected[entry].allow_range)) begin
          expected.delete(entry);
          return;
        end
      end
    end
    fail($sformatf("unexpected event code %0d node %0h", event_in.code, event_in.node));
  endfunction

  // A burst event names the oldest accepted bad free not yet reported or one
  // after it. The ones passed over were dropped, and an event that matches none
  // is a repeat, out of order or invented.
  function automatic void burst_event(err_evt_t event_in);
    int pos;
    pos = burst_next;
    while (pos < burst_sent_node.size() && burst_sent_node[pos] != event_in.node) begin
      pos++;
    end
    if (pos == burst_sent_node.size()) begin
      fail($sformatf("burst event code %0d node %0h matches no later bad free", event_in.code,
                     event_in.node));
      return;
    end
    if (event_in.code != burst_sent_code[pos]) begin
      fail($sformatf("burst event for node %0h has code %0d, expected %0d", event_in.node,
                     event_in.code, burst_sent_code[pos]));
    end
    burst_next = pos + 1;
    burst_reported++;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic idle(int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic quiet_check(string where);
    int saved_take;
    int saved_free;
    $display("[%0d] check: %s", cycle, where);
    saved_take   = take_percent;
    saved_free   = free_percent;
    take_percent = 0;
    free_percent = 0;
    idle(40);
    // A lost channel keeps up to ReadyDepth nodes it had checked for allocation
    if (int'(free_nodes) < model_free_total() ||
        int'(free_nodes) > model_free_total() + lost_slack()) begin
      fail($sformatf("%s: free_nodes_o %0d, model %0d", where, free_nodes, model_free_total()));
      $display("dropped events %0d lost %0d", lost_events, dut.lost_total_q);
    end
    if (expected.size() != 0) begin
      fail($sformatf("%s: %0d bad frees without an event", where, expected.size()));
      expected.delete();
    end
    take_percent = saved_take;
    free_percent = saved_free;
  endtask

  // One refused free on lane 0 in the next clock, of a node not owned
  task automatic bad_free(node_t node);
    int chan;
    expect_t entry;
    chan = node_chan(node);
    while (bad_pending) begin
      @(negedge clk);
    end
    entry.node         = node;
    entry.allow_double = (int'(node_index(node)) <= max_index[chan] + int'(ReserveSpan));
    entry.allow_range  = (int'(node_index(node)) > max_index[chan]) && !freed_once[node];
    expected.push_back(entry);
    bad_node    = node;
    bad_pending = 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done) begin
      @(negedge clk);
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    model_reset();
    idle(3);
    #0.2;
    rst_n = 1'b1;
    wait_init();
  endtask

  // Take every node of the build, then show nothing more
  task automatic phase_exhaust();
    int idle_clocks;
    take_percent = 100;
    free_percent = 0;
    idle_clocks  = 0;
    while (idle_clocks < 64) begin
      @(negedge clk);
      idle_clocks = (alloc_valid == '0) ? idle_clocks + 1 : 0;
    end
    if (model_free_total() != 0) begin
      fail($sformatf("exhaust: %0d nodes allocated, %0d expected free", owned_count,
                     model_free_total()));
    end
    if (free_nodes != '0) begin
      fail($sformatf("exhaust: free_nodes_o %0d", free_nodes));
    end
  endtask

  // Free everything at one per clock (spills), then take everything again
  // (refills from the stacks)
  task automatic phase_spill_refill();
    take_percent = 0;
    free_percent = 100;
    free_lanes   = 1;
    while (owned_count > 0) begin
      @(negedge clk);
    end
    free_lanes = 2;
    quiet_check("after spill");
    phase_exhaust();
    take_percent = 0;
    free_percent = 100;
    free_lanes   = 1;
    while (owned_count > 0) begin
      @(negedge clk);
    end
    free_lanes = 2;
    quiet_check("after second spill");
  endtask

  task automatic phase_random(int clocks, int take_pct, int free_pct);
    take_percent = take_pct;
    free_percent = free_pct;
    for (int step = 0; step < clocks; step++) begin
      @(negedge clk);
      if (step % 97 == 50) begin
        node_t node;
        node = {4'($urandom_range(NumChannels - 1)), node_index_t'($urandom())};
        if (!owned[node]) begin
          bad_free(node);
        end
      end
    end
  endtask

  task automatic phase_busy();
    logic [NumChannels-1:0] pattern;
    use_busy_pattern = 1'b1;
    pattern          = '1;
    pattern[5]       = 1'b0;
    busy_pattern     = pattern;
    phase_random(400, 80, 40);
    busy_pattern = '1;
    take_percent = 100;
    idle(8);
    for (int step = 0; step < 100; step++) begin
      @(negedge clk);
      if (alloc_valid != '0) begin
        fail("allocation while every channel is busy");
      end
    end
    use_busy_pattern = 1'b0;
    busy_pattern     = '0;
    quiet_check("after busy");
  endtask

  task automatic phase_throughput();
    longint takes_before;
    longint frees_before;
    int     clocks;
    // Fill half the nodes, then hold the count at 2 takes and 2 frees per clock
    take_percent = 100;
    free_percent = 0;
    while (owned_count < int'(NumNodes) / 2) begin
      @(negedge clk);
    end
    free_percent = 100;
    idle(100);
    takes_before = stat_takes;
    frees_before = stat_frees;
    clocks       = RateClocks;
    idle(clocks);
    $display("throughput: %0.3f allocations and %0.3f frees per clock over %0d clocks",
             real'(stat_takes - takes_before) / clocks,
             real'(stat_frees - frees_before) / clocks, clocks);
    if (stat_takes - takes_before < longint'(clocks) * 195 / 100) begin
      fail("allocation rate below 1.95 per clock");
    end
    if (stat_frees - frees_before < longint'(clocks) * 195 / 100) begin
      fail("free rate below 1.95 per clock");
    end
    quiet_check("after throughput");
  endtask

  // Free every allocated node with no allocation. The caches take two frees
  // per clock until the stack ports limit the rate, and then ready holds the
  // frees back. No node may be lost and the count must be exact.
  task automatic drain(string name, int early_clocks);
    longint frees_before;
    longint stalls_before;
    longint early_frees;
    int     lost_before;
    int     clocks;
    int     start_owned;
    take_percent  = 0;
    free_percent  = 100;
    frees_before  = stat_frees;
    stalls_before = stat_free_stalls;
    lost_before   = int'(dut.lost_total_q);
    start_owned   = owned_count;
    early_frees   = -1;
    clocks        = 0;
    while (owned_count > 0 || offer_valid != '0) begin
      @(negedge clk);
      clocks++;
      if (clocks == early_clocks) begin
        early_frees = stat_frees - frees_before;
      end
    end
    quiet_check(name);
    if (int'(dut.lost_total_q) != lost_before) begin
      fail($sformatf("%s: %0d nodes lost", name, int'(dut.lost_total_q) - lost_before));
    end
    if (lost_slack() == 0 && int'(free_nodes) != int'(NumNodes)) begin
      fail($sformatf("%s: free_nodes_o %0d after freeing every node", name, free_nodes));
    end
    $display("%s: %0d frees in %0d clocks, %0.3f per clock, %0.3f in the first %0d clocks, %0d offer clocks held",
             name, start_owned, clocks, real'(stat_frees - frees_before) / clocks,
             real'(early_frees) / early_clocks, early_clocks, stat_free_stalls - stalls_before);
    if (early_frees >= 0 && early_frees < longint'(early_clocks) * 195 / 100) begin
      fail($sformatf("%s: %0d frees in the first %0d clocks", name, early_frees, early_clocks));
    end
    free_percent = 0;
  endtask

  task automatic phase_drain_burst();
    longint frees_before;
    int     clocks;
    // Half the nodes allocated, spread over the channels
    drain("drain burst", 100);
    // Every node allocated, then one channel freed at two per clock
    phase_exhaust();
    link_ready_percent = 100;
    for (int pos = 0; pos < owned_count; pos++) begin
      if (node_chan(owned_list[pos]) == 9) begin
        free_script.push_back(owned_list[pos]);
      end
    end
    take_percent = 0;
    free_percent = 0;
    frees_before = stat_frees;
    clocks       = 0;
    while (free_script.size() > 0 || offer_valid != '0) begin
      @(negedge clk);
      clocks++;
    end
    $display("one channel drained: %0d frees in %0d clocks, %0.3f per clock",
             stat_frees - frees_before, clocks, real'(stat_frees - frees_before) / clocks);
    quiet_check("one channel drained");
    if (int'(free_nodes) != int'(NodesPerChan)) begin
      fail($sformatf("one channel drained: free_nodes_o %0d, expected %0d", free_nodes,
                     NodesPerChan));
    end
    drain("full drain", 8);
    link_ready_percent = 70;
  endtask

  // Drain past the on-chip stacks and allocation back from the link-memory
  // stacks, with link memory ready in every clock. The link-memory stacks of
  // different channels share the stack ports, so a single port would hold
  // both directions to one node per clock.
  localparam int unsigned PortSettle = 500;
  localparam int unsigned PortWindow = 1_000;
  localparam real         PortRate   = 1.55;

  task automatic phase_stack_ports();
    int     local_nodes;
    int     spills_before;
    int     refills_before;
    int     together_before;
    longint frees_before;
    longint takes_before;
    real    rate;
    link_ready_percent = 100;
    local_nodes        = int'(NumChannels * (64 + ctm_bufm_pkg::CacheDepth));
    phase_exhaust();

    // Drain: the caches and on-chip stacks fill first
    take_percent = 0;
    free_percent = 100;
    frees_before = stat_frees;
    while (stat_frees - frees_before < local_nodes) begin
      @(negedge clk);
    end
    idle(PortSettle);
    frees_before    = stat_frees;
    spills_before   = stat_spills;
    together_before = stat_stack_together;
    idle(PortWindow);
    rate = real'(stat_frees - frees_before) / PortWindow;
    $display("stack ports, drain: %0.3f frees and %0.3f spills per clock over %0d clocks, both ports in %0d clocks",
             rate, real'(stat_spills - spills_before) / PortWindow, PortWindow,
             stat_stack_together - together_before);
    if (rate < PortRate) begin
      fail($sformatf("drain past the on-chip stacks at %0.3f frees per clock, below %0.2f", rate,
                     PortRate));
    end
    while (owned_count > 0 || offer_valid != '0) begin
      @(negedge clk);
    end
    free_percent = 0;
    quiet_check("stack ports, after the drain");

    // Allocation: the on-chip stacks empty first
    take_percent = 100;
    takes_before = stat_takes;
    while (stat_takes - takes_before < local_nodes) begin
      @(negedge clk);
    end
    idle(PortSettle);
    takes_before    = stat_takes;
    refills_before  = stat_refills;
    together_before = stat_stack_together;
    idle(PortWindow);
    rate = real'(stat_takes - takes_before) / PortWindow;
    $display("stack ports, allocation: %0.3f takes and %0.3f pops per clock over %0d clocks, both ports in %0d clocks",
             rate, real'(stat_refills - refills_before) / PortWindow, PortWindow,
             stat_stack_together - together_before);
    if (rate < PortRate) begin
      fail($sformatf("allocation from the link-memory stacks at %0.3f per clock, below %0.2f",
                     rate, PortRate));
    end
    phase_exhaust();
    drain("stack ports, drain at the end", 8);
    link_ready_percent = 70;
  endtask

  // Refused frees on both lanes in consecutive clocks, more than the event
  // queue holds, while events leave at one per clock. Every bad free is either
  // reported once, in order, or counted as a dropped event.
  task automatic phase_event_burst();
    node_t doubles [$];
    node_t ranges [$];
    int    drops_before;
    int    drops;
    int    span;
    take_percent = 0;
    free_percent = 0;
    idle(40);

    // Double frees of nodes handed out and freed since the reset; range
    // errors above every index handed out, past the fresh nodes the channel
    // may have read ahead
    for (int node = 0; node < NumNodes; node++) begin
      int  chan;
      int  index;
      bit  shown;
      chan  = node_chan(node_t'(node));
      index = int'(node_index(node_t'(node)));
      shown = 1'b0;
      for (int slot = 0; slot < NumPipes; slot++) begin
        shown |= alloc_valid[slot] && alloc_node[slot] == node_t'(node);
      end
      if (owned[node] || offered[node] || shown || chan_lost[chan]) begin
        continue;
      end
      if (freed_once[node] && index <= max_index[chan]) begin
        doubles.push_back(node_t'(node));
      end else if (!freed_once[node] && index > max_index[chan] + int'(ReserveSpan)) begin
        ranges.push_back(node_t'(node));
      end
    end
    if (doubles.size() < BurstFrees / 2 || ranges.size() < BurstFrees / 2) begin
      fail($sformatf("event burst: %0d double-free and %0d range candidates", doubles.size(),
                     ranges.size()));
      return;
    end
    doubles.shuffle();
    ranges.shuffle();

    burst_sent_node.delete();
    burst_sent_code.delete();
    burst_sent_cycle.delete();
    burst_next     = 0;
    burst_reported = 0;
    for (int k = 0; k < BurstFrees; k++) begin
      if (k % 4 == 0 || k % 4 == 3) begin
        burst_script.push_back(doubles.pop_front());
        burst_script_code.push_back(ErrDoubleFree);
      end else begin
        burst_script.push_back(ranges.pop_front());
        burst_script_code.push_back(ErrNodeRange);
      end
    end

    drops_before = lost_events;
    burst_active = 1'b1;
    while (burst_script.size() > 0 || offer_valid != '0) begin
      @(negedge clk);
    end
    idle(40);
    burst_active = 1'b0;

    drops = lost_events - drops_before;
    span  = burst_sent_cycle[$] - burst_sent_cycle[0] + 1;
    $display("event burst: %0d bad frees in %0d clocks, %0d reported, %0d counted dropped",
             burst_sent_node.size(), span, burst_reported, drops);
    if (burst_sent_node.size() != BurstFrees) begin
      fail($sformatf("event burst: %0d of %0d bad frees accepted", burst_sent_node.size(),
                     BurstFrees));
    end
    if (span != BurstFrees / NumPipes) begin
      fail($sformatf("event burst: bad frees spread over %0d clocks", span));
    end
    if (burst_reported + drops != burst_sent_node.size()) begin
      fail($sformatf("event burst: %0d reported and %0d dropped for %0d bad frees",
                     burst_reported, drops, burst_sent_node.size()));
    end
    if (drops == 0) begin
      fail("event burst: the event queue never overflowed");
    end
    quiet_check("after event burst");
  endtask

  // A stray free of a shown node that is taken in the clock the free is
  // accepted or one, two or three clocks later. The node was free when the
  // free arrived, so the free is refused with ErrDoubleFree and the taker keeps
  // the node. Takes at full rate afterwards would show the node again if the
  // free had put it back in its channel's cache.
  task automatic phase_take_race();
    take_percent = 0;
    free_percent = 0;
    for (int offset = 0; offset <= 3; offset++) begin
      int      slot;
      expect_t entry;
      idle(8);
      slot = offset % NumPipes;
      if (!alloc_valid[slot]) begin
        slot = 1 - slot;
      end
      if (!alloc_valid[slot]) begin
        fail("race: no node shown");
        return;
      end
      entry.node         = alloc_node[slot];
      entry.allow_double = 1'b1;
      entry.allow_range  = 1'b0;
      expected.push_back(entry);
      race_node       = alloc_node[slot];
      race_lane       = (offset / NumPipes) % NumPipes;
      race_offset     = offset;
      race_free_cycle = -1;
      race_armed      = 1'b1;
      while (race_armed) begin
        @(negedge clk);
      end
      quiet_check($sformatf("stray free raced by a take %0d clocks later", offset));
    end
    take_percent = 100;
    idle(256);
    take_percent = 0;
    quiet_check("takes after the raced frees");
  endtask

  task automatic phase_stack_loss();
    int losses_before;
    // Put nodes in the stacks, then fail the next pop
    phase_exhaust();
    take_percent = 0;
    free_percent = 100;
    free_lanes   = 1;
    while (owned_count > 0) begin
      @(negedge clk);
    end
    free_lanes    = 2;
    idle(20);
    inject_double = 1'b1;
    losses_before        = stat_losses;
    take_percent  = 100;
    free_percent  = 0;
    for (int step = 0; step < 4000 && stat_losses == losses_before; step++) begin
      @(negedge clk);
    end
    if (stat_losses == losses_before) begin
      fail("no stack loss reported after a double error");
    end
    phase_random(1500, 70, 60);
    quiet_check("after stack loss");
  endtask


  // ---------------------------------------------------------------------------
  // Audit: leaked nodes returned, conflicts, lost stacks rebuilt
  // ---------------------------------------------------------------------------
  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // Free nodes of a channel whose free bit must be clear: never handed out
  // and beyond what the channel may have checked ahead
  function automatic node_t clear_node(int chan, int offset = 0);
    int index;
    index = max_index[chan] + int'(ReserveSpan) + 1 + offset;
    if (index >= int'(NodesPerChan)) begin
      return '1;
    end
    return {chan_t'(chan), node_index_t'(index)};
  endfunction

  // Marks of eight owned nodes of one channel, sent while frees of the same
  // nodes hold both of its lanes. The first two frees meet their marks on
  // entry, and the other six overtake marks that wait in the queue.
  task automatic marks_behind_frees(string name, ref node_t snapshot [$]);
    node_t nodes [$];
    int    counts [NumChannels];
    int    chan;
    chan = 0;
    foreach (counts[c]) begin
      counts[c] = 0;
    end
    foreach (snapshot[pos]) begin
      if (!offered[snapshot[pos]]) begin
        counts[node_chan(snapshot[pos])]++;
      end
    end
    foreach (counts[c]) begin
      if (counts[c] > counts[chan]) begin
        chan = c;
      end
    end
    if (counts[chan] < int'(ctm_bufm_pkg::MarkDepth)) begin
      fail($sformatf("%s: %0d owned nodes in channel %0d for the waiting marks", name,
                     counts[chan], chan));
      return;
    end

    for (int pos = snapshot.size() - 1; pos >= 0 && nodes.size() < int'(ctm_bufm_pkg::MarkDepth); pos--) begin
      if (node_chan(snapshot[pos]) == chan && !offered[snapshot[pos]]) begin
        nodes.push_back(snapshot[pos]);
        snapshot.delete(pos);
      end
    end

    foreach (nodes[pos]) begin
      mark_script.push_back(nodes[pos]);
      offered[nodes[pos]] = 1'b1;
      free_script.push_back(nodes[pos]);
    end
    freed_waiting[chan] = 1'b0;
    while (mark_script.size() > 0 || free_script.size() > 0 || offer_valid != '0) begin
      @(negedge clk);
    end
    idle(8);
    if (!freed_waiting[chan]) begin
      fail($sformatf("%s: no mark of channel %0d was freed while it waited", name, chan));
    end
  endtask

  task automatic phase_audit(string name, int leaks, bit traffic, int conflict_chan,
                             bit race = 1'b0);
    node_t       snapshot [$];
    int          lost_chans;
    int          rebuild_expect;
    int          rebuilds_before;
    int          clocks;
    bit          saved_choice;
    int          same_before;
    node_count_t free_before;
    take_percent = 0;
    free_percent = 0;
    idle(40);

    // Leak some allocated nodes, then start the audit with nothing moving
    for (int k = 0; k < leaks && owned_count > 0; k++) begin
      node_t node;
      node = owned_list[$urandom_range(owned_count - 1)];
      if (!offered[node]) begin
        leak(node);
      end
    end
    // Nodes leaked before this audit are returned as well
    leaks          = 0;
    lost_chans     = 0;
    rebuild_expect = 0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      leaks += leaked_in_chan[chan];
      if (chan_lost[chan]) begin
        lost_chans++;
        rebuild_expect += int'(NodesPerChan) - owned_in_chan[chan] - leaked_in_chan[chan];
      end
    end
    rebuilds_before = int'(stack_rebuilds);
    free_before     = free_nodes;
    pulse(audit_start);
    idle(3);
    if (!audit_busy) begin
      fail($sformatf("%s: audit not busy after start", name));
    end

    // Mark every allocated node known at the start, and one free node
    for (int pos = 0; pos < owned_count; pos++) begin
      snapshot.push_back(owned_list[pos]);
    end
    snapshot.shuffle();
    if (race) begin
      marks_behind_frees(name, snapshot);
    end
    foreach (snapshot[pos]) begin
      mark_script.push_back(snapshot[pos]);
    end
    if (conflict_chan >= 0) begin
      conflict_node  = clear_node(conflict_chan);
      conflict_armed = 1'b1;
      mark_script.insert($urandom_range(mark_script.size()), conflict_node);
    end
    // Takes while marking are marked by the manager itself. A free would
    // race the mark of its node, which the audit walk never sends.
    if (traffic) begin
      take_percent = 60;
    end
    if (race) begin
      echo_takes        = 1'b1;
      mark_free_percent = 30;
      mark_refused_free = (conflict_chan >= 0);
      same_before       = stat_mark_frees_same;
    end
    while (mark_script.size() > 0) begin
      @(negedge clk);
    end
    idle(8);
    if (traffic) begin
      free_percent = 50;
    end

    // Sweep under traffic. A rebuilt channel's count jumps at the end, which
    // the model's free history of the choice check does not follow.
    saved_choice = check_choice;
    if (lost_chans > 0) begin
      check_choice = 1'b0;
    end
    pulse(audit_sweep);
    clocks = 0;
    while (!audit_sweep_done && clocks < SweepLimit) begin
      @(negedge clk);
      clocks++;
    end
    echo_takes        = 1'b0;
    mark_free_percent = 0;
    if (race && mark_refused_free) begin
      fail($sformatf("%s: no refused free sent with the conflict mark", name));
    end
    if (race && stat_mark_frees_same == same_before) begin
      fail($sformatf("%s: no free sent in its mark's clock", name));
    end
    mark_refused_free = 1'b0;
    if (!audit_sweep_done) begin
      fail($sformatf("%s: sweep not done after %0d clocks", name, clocks));
      return;
    end
    $display("%s: sweep of %0d clocks returned %0d nodes, %0d leaked, %0d lost channels",
             name, clocks, audit_returned, leaks, lost_chans);
    if (lost_chans == 0 && int'(audit_returned) != leaks) begin
      fail($sformatf("%s: sweep returned %0d nodes, %0d leaked", name, audit_returned, leaks));
    end
    // Frees during a sweep under traffic may be listed by the rebuild
    if (lost_chans > 0 && !traffic && (int'(audit_returned) > leaks + rebuild_expect ||
                           int'(audit_returned) + lost_chans * int'(ReadySlack) <
                           leaks + rebuild_expect)) begin
      fail($sformatf("%s: sweep returned %0d nodes, %0d leaked and %0d to rebuild", name,
                     audit_returned, leaks, rebuild_expect));
    end
    if (!traffic && lost_chans == 0 &&
        int'(free_nodes) != int'(free_before) + int'(audit_returned)) begin
      fail($sformatf("%s: free_nodes_o %0d after the sweep, %0d before and %0d returned",
                     name, free_nodes, free_before, audit_returned));
    end
    unleak_all();
    for (int chan = 0; chan < NumChannels; chan++) begin
      chan_lost[chan] = 1'b0;
    end
    @(negedge clk);
    if (audit_busy) begin
      fail($sformatf("%s: audit busy after the sweep", name));
    end
    if (stack_lost != '0) begin
      fail($sformatf("%s: stacks %h still lost after the sweep", name, stack_lost));
    end
    if (int'(stack_rebuilds) != rebuilds_before + lost_chans) begin
      fail($sformatf("%s: %0d rebuilds counted, %0d expected", name,
                     int'(stack_rebuilds) - rebuilds_before, lost_chans));
    end
    if (conflict_armed) begin
      fail($sformatf("%s: no conflict reported for node %0h", name, conflict_node));
      conflict_armed = 1'b0;
    end
    quiet_check(name);
    check_choice = saved_choice;
  endtask

  // Conflicts in four channels in each of three clocks. Only the lowest channel
  // is reported per clock, so the others wait and their later conflicts are
  // dropped. The first conflict of every channel must still be reported.
  task automatic phase_conflict_burst();
    localparam int unsigned Rounds = 3;
    int    chans [$];
    node_t first [$];
    int    armed;
    take_percent = 0;
    free_percent = 0;
    idle(40);
    for (int chan = 0; chan < NumChannels && chans.size() < 4; chan++) begin
      if (chan != int'(EccChan) && clear_node(chan, Rounds - 1) != '1) begin
        chans.push_back(chan);
      end
    end
    if (chans.size() < 4) begin
      fail("conflict burst: fewer than four channels with clear nodes");
      return;
    end

    pulse(audit_start);
    idle(3);
    for (int pos = 0; pos < owned_count; pos++) begin
      mark_script.push_back(owned_list[pos]);
    end
    while (mark_script.size() > 0) begin
      @(negedge clk);
    end
    burst_seen = 0;
    for (int round = 0; round < int'(Rounds); round++) begin
      foreach (chans[pos]) begin
        node_t node;
        node = clear_node(chans[pos], round);
        burst_expect[node] = 1'b1;
        mark_script.push_back(node);
        if (round == 0) begin
          first.push_back(node);
        end
      end
    end
    armed = burst_expect.size();
    while (mark_script.size() > 0) begin
      @(negedge clk);
    end
    idle(40);

    pulse(audit_sweep);
    while (!audit_sweep_done) begin
      @(negedge clk);
    end
    $display("conflict burst: %0d conflicts in channels %p, %0d reported", armed, chans,
             burst_seen);
    foreach (first[pos]) begin
      if (burst_expect.exists(first[pos])) begin
        fail($sformatf("conflict burst: first conflict %0h not reported", first[pos]));
      end
    end
    if (audit_returned != 0) begin
      fail($sformatf("conflict burst: sweep returned %0d nodes, none leaked", audit_returned));
    end
    burst_expect.delete();
    @(negedge clk);
    quiet_check("after the conflict burst");
  endtask

  // Marks of one channel faster than its queue drains: the mark that finds the
  // queue full is lost, and that channel's sweep then keeps its used nodes.
  // A second audit returns them.
  task automatic phase_mark_flood();
    localparam int unsigned FloodChan = 3;
    node_t flood [$];
    node_t others [$];
    int    kept;
    int    chan_leaks;
    take_percent = 100;
    free_percent = 0;
    while (owned_in_chan[FloodChan] < 40) begin
      @(negedge clk);
    end
    take_percent = 0;
    idle(40);

    // Two leaks in the flooded channel and two elsewhere
    chan_leaks = 0;
    for (int pos = owned_count - 1; pos >= 0 && chan_leaks < 2; pos--) begin
      if (node_chan(owned_list[pos]) == FloodChan) begin
        leak(owned_list[pos]);
        chan_leaks++;
      end
    end
    for (int pos = owned_count - 1; pos >= 0 && leaked_in_chan[6] < 2; pos--) begin
      if (node_chan(owned_list[pos]) == 6) begin
        leak(owned_list[pos]);
      end
    end

    pulse(audit_start);
    idle(3);
    for (int pos = 0; pos < owned_count; pos++) begin
      if (node_chan(owned_list[pos]) == FloodChan) begin
        flood.push_back(owned_list[pos]);
      end else begin
        others.push_back(owned_list[pos]);
      end
    end
    foreach (flood[pos]) mark_script.push_back(flood[pos]);
    foreach (others[pos]) mark_script.push_back(others[pos]);
    while (mark_script.size() > 0) begin
      @(negedge clk);
    end
    idle(8);
    pulse(audit_sweep);
    while (!audit_sweep_done) begin
      @(negedge clk);
    end
    $display("mark flood: %0d marks to channel %0d, sweep returned %0d of 4 leaked nodes",
             flood.size(), FloodChan, audit_returned);
    if (int'(audit_returned) != 2) begin
      fail($sformatf("mark flood: sweep returned %0d nodes, expected the 2 outside channel %0d",
                     audit_returned, FloodChan));
    end
    for (int node = 0; node < NumNodes; node++) begin
      if (leaked[node] && node_chan(node_t'(node)) != FloodChan) begin
        leaked[node]     = 1'b0;
        freed_once[node] = 1'b1;
        leaked_in_chan[node_chan(node_t'(node))]--;
      end
    end
    quiet_check("after the mark flood");

    // The next audit, with marks at an ordinary pace, returns the other two
    kept = leaked_in_chan[FloodChan];
    phase_audit("audit after the mark flood", 0, 1'b0, -1);
    if (kept != 2) begin
      fail($sformatf("mark flood: %0d leaked nodes kept in channel %0d", kept, FloodChan));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Bitmap SECDED: one flipped bit is corrected, two refuse the operation
  // ---------------------------------------------------------------------------
  task automatic flip(int word, int bit_index);
    dut.g_chan[EccChan].u_chan.u_bitmap.g_owner[0].g_reader[0].u_ram.mem_q[word][bit_index] ^= 1'b1;
    dut.g_chan[EccChan].u_chan.u_bitmap.g_owner[0].g_reader[1].u_ram.mem_q[word][bit_index] ^= 1'b1;
  endtask

  function automatic node_t owned_in(int chan, int avoid_word);
    for (int pos = 0; pos < owned_count; pos++) begin
      node_t node;
      node = owned_list[pos];
      if (node_chan(node) == chan && !offered[node] &&
          int'(node_index(node) >> ctm_bufm_pkg::WordBitWidth) != avoid_word) begin
        return node;
      end
    end
    return '1;
  endfunction

  task automatic phase_ecc();
    node_t       node;
    node_count_t free_before;
    take_percent = 60;
    free_percent = 0;
    while (owned_in_chan[EccChan] < 4) begin
      @(negedge clk);
    end
    take_percent = 0;
    idle(40);

    // Single: the used bit of an allocated node, then its free
    node = owned_in(EccChan, -1);
    ecc_single_word  = int'(node_index(node) >> ctm_bufm_pkg::WordBitWidth);
    ecc_singles_seen = 0;
    flip(ecc_single_word, int'(node_index(node) % ctm_bufm_pkg::WordBits));
    free_script.push_back(node);
    while (free_script.size() > 0 || offer_valid != '0) begin
      @(negedge clk);
    end
    phase_random(600, 70, 60);
    quiet_check("after a corrected bitmap error");
    $display("bitmap single error: %0d corrected reads logged", ecc_singles_seen);
    if (ecc_singles_seen == 0) begin
      fail("bitmap single error: no event");
    end

    // Double: two bits of another word, then a free in it is refused
    take_percent = 60;
    free_percent = 0;
    while (owned_in(EccChan, ecc_single_word) == '1) begin
      @(negedge clk);
    end
    take_percent = 0;
    idle(40);
    node             = owned_in(EccChan, ecc_single_word);
    ecc_double_node  = node;
    ecc_double_armed = 1'b1;
    free_before      = free_nodes;
    repair_armed        = 1'b1;
    repair_chan         = EccChan;
    repair_word         = int'(node_index(node) >> ctm_bufm_pkg::WordBitWidth);
    repair_losses_seen  = 0;
    flip(int'(node_index(node) >> ctm_bufm_pkg::WordBitWidth), int'(node_index(node) % ctm_bufm_pkg::WordBits));
    flip(int'(node_index(node) >> ctm_bufm_pkg::WordBitWidth), ctm_bufm_pkg::WordBits + int'(node_index(node) % ctm_bufm_pkg::WordBits));
    offer_valid[0] = 1'b1;
    offer_node[0]  = node;
    offer_good[0]  = 1'b0;
    offer_burst[0] = 1'b0;
    while (offer_valid[0]) begin
      @(negedge clk);
    end
    idle(40);
    if (ecc_double_armed) begin
      fail("bitmap double error: no event for the refused free");
      ecc_double_armed = 1'b0;
    end
    // The channel is lost, so its free nodes leave the count
    if (repair_losses_seen != 1 || !stack_lost[EccChan]) begin
      fail($sformatf("bitmap double error: %0d losses, stacks %h lost", repair_losses_seen,
                     stack_lost));
    end
    if (free_nodes >= free_before) begin
      fail($sformatf("bitmap double error: free_nodes_o %0d, %0d before", free_nodes,
                     free_before));
    end
    quiet_check("bitmap double error");
    ecc_single_word = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Repair of a bitmap word with a double-bit error by the audit sweep
  // ---------------------------------------------------------------------------
  // Word 0 of the channel is taken whole, then some of its nodes are freed
  // before the error, some are freed after it, some are leaked, some are
  // marked and freed before the sweep, and the rest stay allocated.
  task automatic drive_frees(ref node_t nodes [$]);
    foreach (nodes[pos]) begin
      offered[nodes[pos]] = 1'b1;
      free_script.push_back(nodes[pos]);
    end
    while (free_script.size() > 0 || offer_valid != '0) begin
      @(negedge clk);
    end
    idle(12);
  endtask

  task automatic phase_bitmap_repair();
    localparam int unsigned Chan = EccChan;
    node_t       word_nodes     [$];
    node_t       early          [$];
    node_t       late           [$];
    node_t       flight         [$];
    node_t       snapshot       [$];
    int          leaks;
    int          rebuilds_before;
    int          doubles_before;
    int          clocks;
    int          returned_min;
    int          errors_before;
    node_count_t free_before;
    bit          saved_choice;

    do_reset();
    saved_choice = check_choice;
    check_choice = 1'b0;
    take_percent = 70;
    free_percent = 0;
    while (max_index[Chan] < 2 * int'(ctm_bufm_pkg::WordBits)) begin
      @(negedge clk);
    end
    take_percent = 0;
    idle(40);
    for (int bit_index = 0; bit_index < int'(ctm_bufm_pkg::WordBits); bit_index++) begin
      node_t node;
      node = {chan_t'(Chan), node_index_t'(bit_index)};
      if (owned[node]) begin
        word_nodes.push_back(node);
      end
    end
    if (word_nodes.size() < 40) begin
      fail($sformatf("repair: %0d nodes of word 0 allocated", word_nodes.size()));
      return;
    end
    word_nodes.shuffle();

    // Eight nodes freed while the word is good go back to the free lists
    for (int k = 0; k < 8; k++) early.push_back(word_nodes.pop_front());
    drive_frees(early);
    quiet_check("repair: before the error");

    // Two flipped bits in copy 0, then frees that meet the error
    errors_before       = errors;
    repair_armed        = 1'b1;
    repair_chan         = Chan;
    repair_word         = 0;
    repair_doubles_seen = 0;
    repair_losses_seen  = 0;
    flip(0, int'(node_index(word_nodes[0])));
    flip(0, int'(ctm_bufm_pkg::WordBits) + int'(node_index(word_nodes[0])));
    for (int k = 0; k < 5; k++) late.push_back(word_nodes.pop_front());
    drive_frees(late);
    if (repair_losses_seen != 1 || !stack_lost[Chan]) begin
      fail($sformatf("repair: %0d losses after the error, stacks %h lost", repair_losses_seen,
                     stack_lost));
    end
    if (repair_doubles_seen < late.size()) begin
      fail($sformatf("repair: %0d double-bit events for %0d refused frees",
                     repair_doubles_seen, late.size()));
    end
    quiet_check("repair: channel lost");

    // Leaked nodes are neither freed nor marked
    for (int k = 0; k < 6; k++) leak(word_nodes.pop_front());

    // Audit: every allocated node is marked, then some of the word's are
    // freed as if their release had passed after the mark
    rebuilds_before = int'(stack_rebuilds);
    doubles_before  = repair_doubles_seen;
    pulse(audit_start);
    idle(3);
    for (int pos = 0; pos < owned_count; pos++) begin
      snapshot.push_back(owned_list[pos]);
    end
    snapshot.shuffle();
    foreach (snapshot[pos]) begin
      mark_script.push_back(snapshot[pos]);
    end
    while (mark_script.size() > 0) begin
      @(negedge clk);
    end
    idle(8);
    if (repair_doubles_seen == doubles_before) begin
      fail("repair: no mark met the error");
    end
    for (int k = 0; k < 4; k++) flight.push_back(word_nodes.pop_front());
    drive_frees(flight);

    // Sweep with nothing moving. Everything the model does not own is free
    // afterwards, and the returned count is the whole rise of the count.
    leaks        = leaked_in_chan[Chan];
    returned_min = int'(NodesPerChan) - owned_in_chan[Chan] - int'(ReadySlack) - int'(NumPipes);
    free_before  = free_nodes;
    pulse(audit_sweep);
    clocks = 0;
    while (!audit_sweep_done && clocks < SweepLimit) begin
      @(negedge clk);
      clocks++;
    end
    if (!audit_sweep_done) begin
      fail($sformatf("repair: sweep not done after %0d clocks", clocks));
      return;
    end
    idle(4);
    $display("repair: sweep of %0d clocks returned %0d nodes, %0d leaked in the word",
             clocks, audit_returned, leaks);
    unleak_all();
    chan_lost[Chan] = 1'b0;
    if (int'(audit_returned) < returned_min ||
        int'(audit_returned) > returned_min + int'(ReadySlack + NumPipes)) begin
      fail($sformatf("repair: sweep returned %0d nodes, %0d to %0d expected", audit_returned,
                     returned_min, returned_min + int'(ReadySlack + NumPipes)));
    end
    if (int'(free_nodes) != int'(free_before) + int'(audit_returned)) begin
      fail($sformatf("repair: free_nodes_o %0d after the sweep, %0d before and %0d returned",
                     free_nodes, free_before, audit_returned));
    end
    if (int'(free_nodes) != model_free_total()) begin
      fail($sformatf("repair: free_nodes_o %0d after the sweep, model %0d", free_nodes,
                     model_free_total()));
    end
    if (stack_lost != '0 || int'(stack_rebuilds) != rebuilds_before + 1) begin
      fail($sformatf("repair: stacks %h lost, %0d rebuilds", stack_lost,
                     int'(stack_rebuilds) - rebuilds_before));
    end

    // The rewritten word reads back as the model owns it, and its nodes are
    // freed and taken again without an event
    repair_armed = 1'b0;
    idle(PeekSettle + 4);
    peeks_checked = 0;
    @(negedge clk);
    peek_node  = {chan_t'(Chan), node_index_t'(0)};
    peek_valid = 1'b1;
    while (peeks_checked == 0) begin
      @(negedge clk);
    end
    check_choice = saved_choice;
    phase_random(3000, 70, 60);
    quiet_check("repair: traffic after the repair");
    $display("repair: %0d double-bit events, word kept %0d nodes, %0d errors", repair_doubles_seen,
             word_nodes.size(), errors - errors_before);
  endtask

  // ---------------------------------------------------------------------------
  // Rates with the free lists holding their nodes in the stacks
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // On-chip stack: pops in the clock after a push
  // ---------------------------------------------------------------------------
  task automatic phase_stack_bypass();
    node_index_t pushed[$];
    node_index_t expected;
    logic        popped;
    int          bypassed;

    popped   = 1'b0;
    bypassed = 0;
    for (int step = 0; step < 40; step++) begin
      @(negedge clk);
      if (popped) begin
        if (!stack_valid || stack_single || stack_double || stack_index != expected) begin
          fail($sformatf("stack bypass: pop %0d gave %0h (valid %0b), %0h expected", step,
                         stack_index, stack_valid, expected));
        end
      end else if (stack_valid) begin
        fail($sformatf("stack bypass: pop result %0d without a pop", step));
      end

      // Two pushes, then a pop right after each push that follows
      stack_push = 1'b0;
      stack_pop  = 1'b0;
      popped     = 1'b0;
      if (pushed.size() < 2 || (step % 2 == 0 && !stack_full)) begin
        stack_push       = 1'b1;
        stack_push_index = node_index_t'($urandom());
        pushed.push_back(stack_push_index);
      end else begin
        bypassed += int'(u_stack.push_q);
        stack_pop = 1'b1;
        popped    = 1'b1;
        expected  = pushed.pop_back();
      end
    end
    @(negedge clk);
    stack_push = 1'b0;
    stack_pop  = 1'b0;
    if (popped && (!stack_valid || stack_index != expected)) begin
      fail("stack bypass: last pop");
    end
    if (bypassed < 10) begin
      fail($sformatf("stack bypass: %0d pops after a push", bypassed));
    end
    $display("stack bypass: %0d pops in the clock after a push", bypassed);
  endtask

  task automatic phase_rate();
    longint takes_before;
    longint frees_before;
    int     clocks;
    real    take_rate;
    real    free_rate;
    free_lanes = 2;
    // Every node into the stacks: take all, free all
    phase_exhaust();
    frees_before = stat_frees;
    clocks       = cycle;
    drain("drain into the stacks", 100);
    free_rate = real'(stat_frees - frees_before) / (cycle - clocks);
    if (free_rate < 1.55) begin
      fail($sformatf("drain at %0.3f frees per clock, below 1.55", free_rate));
    end

    // One flipped bit in channel 2's top on-chip stack entry is corrected, two
    // in channel 3's lose that channel's lists until the sweep
`ifdef TB_BUFM_RATE
    begin
      int top2;
      int top3;
      top2 = int'(dut.g_chan[2].u_chan.g_local.u_local.count_q) - 1;
      top3 = int'(dut.g_chan[3].u_chan.g_local.u_local.count_q) - 1;
      dut.g_chan[2].u_chan.g_local.u_local.u_ram.mem_q[top2][3] ^= 1'b1;
      dut.g_chan[3].u_chan.g_local.u_local.u_ram.mem_q[top3][1] ^= 1'b1;
      dut.g_chan[3].u_chan.g_local.u_local.u_ram.mem_q[top3][6] ^= 1'b1;
      local_single_armed = 1'b1;
      injected_chan      = 3;
    end
`endif

    // Allocation alone from the stacks
    take_percent = 100;
    takes_before = stat_takes;
    idle(2000);
    take_rate = real'(stat_takes - takes_before) / 2000;
    $display("allocation from the stacks: %0.3f per clock over 2000 clocks", take_rate);
    if (take_rate < 1.55) begin
      fail($sformatf("allocation from the stacks at %0.3f per clock, below 1.55", take_rate));
    end

    // Both at once, about 400 allocated
    take_percent = 100;
    free_percent = 0;
    while (owned_count < 400) begin
      @(negedge clk);
    end
    free_percent = 100;
    idle(200);
    takes_before = stat_takes;
    frees_before = stat_frees;
    idle(RateClocks);
    take_rate = real'(stat_takes - takes_before) / RateClocks;
    free_rate = real'(stat_frees - frees_before) / RateClocks;
    $display("sustained: %0.3f allocations and %0.3f frees per clock over %0d clocks",
             take_rate, free_rate, RateClocks);
    if (take_rate < 1.55 || free_rate < 1.55) begin
      fail("sustained rate below 1.55 allocations and 1.55 frees per clock");
    end
    quiet_check("after the sustained rate");

    // A drain alone, then the sweep rebuilds channel 3
    drain("drain at the end", 100);
    if (local_single_armed) begin
      fail("no event for the corrected on-chip stack entry");
    end
    if (!chan_lost[3]) begin
      fail("channel 3 not lost after a double error in its on-chip stack");
    end
    phase_audit("rebuild of channel 3", 0, 1'b0, -1);
  endtask

  // Build D: the drain past the on-chip stacks and the allocation back from
  // the link-memory stacks, with link memory ready in every clock and
  // answering a read three clocks after it is taken, as ctm_qm_link does.
  // Twelve channels take part and the others are held busy. Each of them has
  // every node taken first, so that no fresh node is left to allocate, and
  // the link-memory stacks are filled only as far as the windows need.
  localparam int unsigned RateChans    = 12;
  localparam int unsigned RateSettle   = 2_000;
  localparam int unsigned RateWindow   = 8_000;
  localparam int unsigned LinkFill     = 30_000;
  localparam int unsigned LinkLatency  = 3;

  task automatic phase_rate_link();
    int     local_nodes;
    int     start;
    longint frees_before;
    longint takes_before;
    longint link_start;
    real    rate;
    link_ready_percent = 100;
    link_latency_fixed = 1'b1;
    link_latency_max   = LinkLatency;
    local_nodes        = int'(RateChans * (ctm_bufm_pkg::LocalStackDepth +
                                            ctm_bufm_pkg::CacheDepth));
    busy_pattern       = '1;
    busy_pattern[RateChans-1:0] = '0;
    use_busy_pattern   = 1'b1;
    idle(4);

    // Every node of the twelve channels
    take_percent = 100;
    free_percent = 0;
    while (owned_count < int'(RateChans * NodesPerChan) || alloc_valid != '0) begin
      @(negedge clk);
    end
    idle(4);
    for (int chan = 0; chan < int'(RateChans); chan++) begin
      if (model_free(chan) != 0) begin
        fail($sformatf("exhaust: %0d nodes of channel %0d free", model_free(chan), chan));
      end
    end
    if (int'(free_nodes) != int'(NumNodes) - owned_count) begin
      fail($sformatf("exhaust: free_nodes_o %0d, %0d allocated", free_nodes, owned_count));
    end

    // Drain: the caches and on-chip stacks first, then the link-memory stacks
    take_percent = 0;
    free_percent = 100;
    frees_before = stat_frees;
    start        = cycle;
    while (stat_frees - frees_before < local_nodes) begin
      @(negedge clk);
    end
    rate = real'(stat_frees - frees_before) / (cycle - start);
    $display("drain into the on-chip stacks: %0d frees in %0d clocks, %0.3f per clock",
             stat_frees - frees_before, cycle - start, rate);
    link_start = stat_frees;
    idle(RateSettle);
    frees_before = stat_frees;
    idle(RateWindow);
    rate = real'(stat_frees - frees_before) / RateWindow;
    $display("drain past the on-chip stacks: %0.3f frees per clock over %0d clocks", rate,
             RateWindow);
    if (rate < 1.55) begin
      fail($sformatf("drain past the on-chip stacks at %0.3f frees per clock, below 1.55",
                     rate));
    end
    while (stat_frees - link_start < LinkFill) begin
      @(negedge clk);
    end
    free_percent = 0;
    while (offer_valid != '0) begin
      @(negedge clk);
    end
    quiet_check("after the drain into the link-memory stacks");

    // Allocation: the on-chip stacks first, then the link-memory stacks
    take_percent = 100;
    takes_before = stat_takes;
    start        = cycle;
    while (stat_takes - takes_before < local_nodes) begin
      @(negedge clk);
    end
    rate = real'(stat_takes - takes_before) / (cycle - start);
    $display("allocation from the on-chip stacks: %0d takes in %0d clocks, %0.3f per clock",
             stat_takes - takes_before, cycle - start, rate);
    idle(RateSettle);
    takes_before = stat_takes;
    idle(RateWindow);
    rate = real'(stat_takes - takes_before) / RateWindow;
    $display("allocation from the link-memory stacks: %0.3f per clock over %0d clocks", rate,
             RateWindow);
    if (rate < 1.55) begin
      fail($sformatf("allocation from the link-memory stacks at %0.3f per clock, below 1.55",
                     rate));
    end
    take_percent = 0;
    quiet_check("after the allocation from the link-memory stacks");
    link_ready_percent = 70;
    link_latency_fixed = 1'b0;
    link_latency_max   = 6;
  endtask

  // Allocation from the link-memory stacks of two channels only, with every
  // other channel busy and a fixed link latency of six clocks. The on-chip
  // stacks of both are empty after the allocation above.
  task automatic phase_rate_two();
    localparam int unsigned Window    = 4_000;
    localparam int unsigned FirstChan = 3;
    localparam int unsigned OtherChan = 7;
    int     first_before;
    int     other_before;
    longint takes_before;
    real    rate;
    link_ready_percent = 100;
    link_latency_fixed = 1'b1;
    link_latency_max   = 6;
    busy_pattern       = '1;
    busy_pattern[FirstChan] = 1'b0;
    busy_pattern[OtherChan] = 1'b0;
    use_busy_pattern   = 1'b1;
    idle(64);

    take_percent = 100;
    idle(500);
    takes_before = stat_takes;
    first_before = owned_in_chan[FirstChan];
    other_before = owned_in_chan[OtherChan];
    idle(Window);
    rate = real'(stat_takes - takes_before) / Window;
    $display("allocation from the link-memory stacks of two channels: %0.3f per clock over %0d clocks (%0d and %0d takes)",
             rate, Window, owned_in_chan[FirstChan] - first_before,
             owned_in_chan[OtherChan] - other_before);
    if (owned_in_chan[FirstChan] == first_before || owned_in_chan[OtherChan] == other_before) begin
      fail("allocation from two channels: a channel made no allocation");
    end
    take_percent = 0;
    quiet_check("after the allocation from two channels");
    use_busy_pattern   = 1'b0;
    link_latency_fixed = 1'b0;
    link_ready_percent = 70;
  endtask

  initial begin
    cycle              = 0;
    errors             = 0;
    take_percent       = 0;
    free_percent       = 0;
    free_lanes         = 2;
    use_busy_pattern   = 1'b0;
    busy_pattern       = '0;
    link_ready_percent = 70;
    link_latency_max   = 6;
    link_latency_fixed = 1'b0;
    inject_double      = 1'b0;
    injected_chan      = -1;
    echo_takes         = 1'b0;
    mark_free_percent  = 0;
    mark_refused_free  = 1'b0;
    bad_pending        = 1'b0;
    check_choice       = 1'b1;
    race_armed         = 1'b0;
    race_free_cycle    = -1;
    last_due           = '{default: 0};
    stat_stack_together = 0;
    chan_busy          = '0;
    alloc_take         = '0;
    free_valid         = '0;
    free_node          = '0;
    offer_valid        = '0;
    offer_node         = '0;
    offer_good         = '0;
    offer_burst        = '0;
    burst_active       = 1'b0;
    stat_free_stalls   = 0;
    stat_unexpected_loss = 0;
    lnk_req_ready      = '0;
    lnk_rsp_valid      = '0;
    lnk_rsp            = '0;
    model_reset();
    idle(2);
    rst_n = 1'b1;
    wait_init();
    $display("init: %0d clocks", cycle);

`ifdef TB_BUFM_RATE
    check_choice = 1'b0;
    phase_rate();
`elsif TB_BUFM_RATE_D
    check_choice = 1'b0;
    phase_rate_link();
    phase_rate_two();
`else

    // Out-of-range and double frees on an empty manager
    bad_free({4'd3, node_index_t'(NodesPerChan - 1)});
    bad_free({4'd7, node_index_t'(0)});
    idle(2);
    bad_free({4'd7, node_index_t'(0)});
    quiet_check("directed bad frees");

    // A free of a node shown for allocation but not taken is a double free
    take_percent = 0;
    idle(20);
    for (int slot = 0; slot < NumPipes; slot++) begin
      if (alloc_valid[slot]) begin
        bad_free(alloc_node[slot]);
      end
    end
    quiet_check("free of a shown node");

    phase_take_race();
    phase_stack_bypass();

    peek_on = 1'b1;
    phase_random(3000, 70, 60);
    peek_on = 1'b0;
    quiet_check("random");
    if (peeks_checked < 50) fail($sformatf("%0d bitmap peeks answered", peeks_checked));
    phase_exhaust();
    phase_spill_refill();
    phase_busy();
    phase_throughput();
    phase_drain_burst();
    phase_stack_ports();

    // Reset in the middle of traffic
    phase_random(500, 70, 50);
    do_reset();
    check_choice = 1'b1;
    phase_random(2000, 70, 60);
    quiet_check("after reset");

    phase_event_burst();
    phase_stack_loss();
    phase_audit("rebuild after the stack loss", 0, 1'b0, -1);
    phase_random(2000, 70, 60);
    quiet_check("after the rebuild");
    peek_on = 1'b1;
    phase_audit("audit under traffic", 24, 1'b1, -1);
    peek_on = 1'b0;
    phase_stack_loss();
    phase_audit("rebuild under traffic", 12, 1'b1, -1);
    phase_ecc();
    do_reset();
    phase_random(1000, 70, 60);
    quiet_check("after the bitmap errors and a reset");
    phase_audit("audit with a conflict", 9, 1'b0, 11);
    phase_audit("audit under traffic with a conflict", 17, 1'b1, 5);
    phase_audit("audit with frees racing the marks", 11, 1'b1, 9, 1'b1);
    phase_conflict_burst();
    phase_mark_flood();
    phase_bitmap_repair();
`endif

    $display("takes %0d frees %0d spills %0d pops %0d held free offers %0d choices checked %0d",
             stat_takes, stat_frees, stat_spills, stat_refills, stat_free_stalls,
             stat_choice_checks);
    $display("clocks with a stack operation on more than one port %0d", stat_stack_together);
    $display("bitmap peeks checked %0d", peeks_checked);
    $display("frees sent with their marks %0d, later %0d", stat_mark_frees_same,
             stat_mark_frees_later);
    if (errors == 0) begin
      $display("TEST PASSED %s", TestName);
    end else begin
      $display("TEST FAILED %s: %s", TestName, first_error);
    end
    $finish;
  end

endmodule
