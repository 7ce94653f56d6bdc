// =============================================================================
// ctm_bufm.sv : free-node manager, channel choice and free bitmap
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

module ctm_bufm
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
#(
  parameter int unsigned LocalDepth = LocalStackDepth
) (
  input logic clk_i,
  input logic rst_ni,

  // Allocation
  output logic  [NumPipes-1:0] alloc_valid_o,
  output node_t [NumPipes-1:0] alloc_node_o,
  input  logic  [NumPipes-1:0] alloc_take_i,

  // Release
  input  logic  [NumPipes-1:0] free_valid_i,
  input  node_t [NumPipes-1:0] free_node_i,
  output logic  [NumPipes-1:0] free_ready_o,

  // Channel state
  input  logic        [NumChannels-1:0] chan_busy_i,
  output node_count_t                   free_nodes_o,

  // Free stacks in link memory, one port per channel group
  output logic         [StackPorts-1:0] lnk_req_valid_o,
  output lnk_aux_req_t [StackPorts-1:0] lnk_req_o,
  input  logic         [StackPorts-1:0] lnk_req_ready_i,
  input  logic         [StackPorts-1:0] lnk_rsp_valid_i,
  input  lnk_aux_rsp_t [StackPorts-1:0] lnk_rsp_i,

  // Audit
  input  logic                         audit_start_i,
  input  logic        [AuditMarks-1:0] audit_mark_valid_i,
  input  node_t       [AuditMarks-1:0] audit_mark_node_i,
  input  logic                         audit_sweep_i,
  output logic                         audit_busy_o,
  output logic                         audit_sweep_done_o,
  output node_count_t                  audit_returned_o,
  output logic                         audit_conflict_valid_o,
  output node_t                        audit_conflict_node_o,

  // Stack status
  output logic [ NumChannels-1:0] stack_lost_o,
  output logic [RebuildWidth-1:0] stack_rebuilds_o,

  // Scrub reads of the free bitmap, one word of 64 nodes
  input  logic  peek_valid_i,
  input  node_t peek_node_i,
  output logic  peek_ready_o,
  output logic  peek_rsp_valid_o,
  output word_t peek_used_o,
  output logic  peek_error_o,

  output logic      init_done_o,
  output logic      err_valid_o,
  output err_evt_t  err_o,
  output evt_lost_t err_lost_o
);


  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  logic  [   NumPipes-1:0] free_valid_q;
  node_t [   NumPipes-1:0] free_node_q;
  logic  [NumChannels-1:0] busy_q;
  logic                    init_done_q;
  logic                    free_open_q;
  logic  [NumChannels-1:0] chan_free_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= '0;
      busy_q       <= '0;
    end else begin
      free_valid_q <= free_valid_i & free_ready_o;
      busy_q       <= chan_busy_i;
    end
  end

  always_ff @(posedge clk_i) begin
    free_node_q <= free_node_i;
  end

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  logic  [      NumPipes-1:0]               slot_valid_q;
  node_t [      NumPipes-1:0]               slot_node_q;
  logic  [FreeCheckDelay-1:0][NumPipes-1:0] taken_valid_q;
  node_t [FreeCheckDelay-1:0][NumPipes-1:0] taken_node_q;
  chan_t [      NumPipes-1:0]               free_node_chan;
  chan_t [      NumPipes-1:0]               slot_node_chan;
  chan_t [FreeCheckDelay-1:0][NumPipes-1:0] taken_node_chan;

  logic        [NumChannels-1:0]               chan_init_done;
  bitmap_res_t [NumChannels-1:0][NumPipes-1:0] chan_free_res;
  logic        [NumChannels-1:0][NumPipes-1:0] chan_free_keep;
  logic        [NumChannels-1:0]               chan_ready_valid;
  node_index_t [NumChannels-1:0]               chan_ready_index;
  logic        [NumChannels-1:0]               chan_ready_pop;
  logic        [NumChannels-1:0]               chan_check_fail;
  err_code_e   [NumChannels-1:0]               chan_check_fail_code;
  node_index_t [NumChannels-1:0]               chan_check_fail_index;
  logic        [NumChannels-1:0]               chan_spill_req;
  logic        [NumChannels-1:0]               chan_refill_req;
  node_index_t [NumChannels-1:0]               chan_top;
  node_index_t [NumChannels-1:0]               chan_spill_index;
  logic        [NumChannels-1:0]               chan_grant;
  logic        [NumChannels-1:0]               chan_rsp_valid;
  logic        [NumChannels-1:0]               chan_lost;
  logic        [NumChannels-1:0]               chan_loss;
  node_index_t [NumChannels-1:0]               chan_loss_index;
  chan_count_t [NumChannels-1:0]               chan_loss_count;
  chan_count_t [NumChannels-1:0]               chan_free_count;
  logic        [NumChannels-1:0]               chan_sweep_busy;
  logic        [NumChannels-1:0]               chan_sweep_push;
  node_index_t [NumChannels-1:0]               chan_sweep_push_index;
  logic        [NumChannels-1:0]               chan_rebuilt;
  logic        [NumChannels-1:0]               chan_conflict;
  node_index_t [NumChannels-1:0]               chan_conflict_index;
  logic        [NumChannels-1:0]               chan_ecc_valid;
  err_code_e   [NumChannels-1:0]               chan_ecc_code;
  node_index_t [NumChannels-1:0]               chan_ecc_index;

  // Audit inputs, registered
  logic                   audit_start_q;
  logic                   audit_sweep_q;
  logic                   audit_active;
  logic  [AuditMarks-1:0] mark_valid_q;
  node_t [AuditMarks-1:0] mark_node_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      audit_start_q <= 1'b0;
      audit_sweep_q <= 1'b0;
      mark_valid_q  <= '0;
    end else begin
      audit_start_q <= audit_start_i;
      audit_sweep_q <= audit_sweep_i;
      mark_valid_q  <= audit_mark_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    mark_node_q <= audit_mark_node_i;
  end

  logic  [NumChannels-1:0] chan_peek_ready;
  logic  [NumChannels-1:0] chan_peek_rsp_valid;
  word_t [NumChannels-1:0] chan_peek_used;
  logic  [NumChannels-1:0] chan_peek_error;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      free_node_chan[lane] = node_chan(free_node_q[lane]);
      slot_node_chan[lane] = node_chan(slot_node_q[lane]);
      for (int unsigned age = 0; age < FreeCheckDelay; age++) begin
        taken_node_chan[age][lane] = node_chan(taken_node_q[age][lane]);
      end
    end
  end

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    logic        [   NumPipes-1:0] free_valid;
    node_index_t [   NumPipes-1:0] free_index;
    logic        [   NumPipes-1:0] slot_valid;
    node_index_t [   NumPipes-1:0] slot_index;
    logic        [ TakenCount-1:0] taken_valid;
    node_index_t [ TakenCount-1:0] taken_index;
    logic        [MarkSources-1:0] mark_valid;
    node_index_t [MarkSources-1:0] mark_index;

    // Marks of the audit walk, then this channel's take of the last clock
    always_comb begin
      for (int unsigned source = 0; source < AuditMarks; source++) begin
        mark_valid[source] = mark_valid_q[source] &&
            (node_chan(mark_node_q[source]) == chan_t'(chan));
        mark_index[source] = node_index(mark_node_q[source]);
      end
      mark_valid[AuditMarks] = 1'b0;
      mark_index[AuditMarks] = node_index(taken_node_q[0][0]);
      for (int unsigned slot = 0; slot < NumPipes; slot++) begin
        if (audit_active && taken_valid_q[0][slot] &&
            (taken_node_chan[0][slot] == chan_t'(chan))) begin
          mark_valid[AuditMarks] = 1'b1;
          mark_index[AuditMarks] = node_index(taken_node_q[0][slot]);
        end
      end
    end

    for (genvar lane = 0; lane < NumPipes; lane++) begin : g_lane
      assign free_valid[lane] = free_valid_q[lane] && (free_node_chan[lane] == chan_t'(chan));
      assign free_index[lane] = node_index(free_node_q[lane]);
      assign slot_valid[lane] = slot_valid_q[lane] && (slot_node_chan[lane] == chan_t'(chan));
      assign slot_index[lane] = node_index(slot_node_q[lane]);

      for (genvar age = 0; age < FreeCheckDelay; age++) begin : g_age
        assign taken_valid[age*NumPipes+lane] = taken_valid_q[age][lane] &&
            (taken_node_chan[age][lane] == chan_t'(chan));
        assign taken_index[age*NumPipes+lane] = node_index(taken_node_q[age][lane]);
      end
    end

    ctm_bufm_chan #(
      .Chan      (chan),
      .LocalDepth(LocalDepth)
    ) u_chan (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (chan_init_done[chan]),
      .free_valid_i      (free_valid),
      .free_index_i      (free_index),
      .free_res_o        (chan_free_res[chan]),
      .free_keep_o       (chan_free_keep[chan]),
      .free_open_i       (free_open_q),
      .free_room_o       (chan_free_room[chan]),
      .ready_valid_o     (chan_ready_valid[chan]),
      .ready_index_o     (chan_ready_index[chan]),
      .ready_pop_i       (chan_ready_pop[chan]),
      .slot_valid_i      (slot_valid),
      .slot_index_i      (slot_index),
      .taken_valid_i     (taken_valid),
      .taken_index_i     (taken_index),
      .check_fail_o      (chan_check_fail[chan]),
      .check_fail_code_o (chan_check_fail_code[chan]),
      .check_fail_index_o(chan_check_fail_index[chan]),
      .spill_req_o       (chan_spill_req[chan]),
      .refill_req_o      (chan_refill_req[chan]),
      .stack_top_o       (chan_top[chan]),
      .spill_index_o     (chan_spill_index[chan]),
      .stack_grant_i     (chan_grant[chan]),
      .refill_rsp_valid_i(chan_rsp_valid[chan]),
      .refill_rsp_i      (lnk_rsp_i[chan%StackPorts]),
      .lost_o            (chan_lost[chan]),
      .loss_o            (chan_loss[chan]),
      .loss_index_o      (chan_loss_index[chan]),
      .loss_count_o      (chan_loss_count[chan]),
      .mark_valid_i      (mark_valid),
      .mark_index_i      (mark_index),
      .mark_clear_i      (audit_start_q),
      .sweep_start_i     (audit_sweep_q),
      .sweep_busy_o      (chan_sweep_busy[chan]),
      .sweep_push_o      (chan_sweep_push[chan]),
      .sweep_push_index_o(chan_sweep_push_index[chan]),
      .rebuilt_o         (chan_rebuilt[chan]),
      .conflict_o        (chan_conflict[chan]),
      .conflict_index_o  (chan_conflict_index[chan]),
      .ecc_valid_o       (chan_ecc_valid[chan]),
      .ecc_code_o        (chan_ecc_code[chan]),
      .ecc_index_o       (chan_ecc_index[chan]),
      .free_count_o      (chan_free_count[chan]),
      .peek_valid_i      (peek_valid_i && (node_chan(peek_node_i) == chan_t'(chan))),
      .peek_addr_i       (node_index(peek_node_i) [NodeIndexWidth-1-:WordAddrWidth]),
      .peek_ready_o      (chan_peek_ready[chan]),
      .peek_rsp_valid_o  (chan_peek_rsp_valid[chan]),
      .peek_used_o       (chan_peek_used[chan]),
      .peek_error_o      (chan_peek_error[chan])
    );
  end

  // ---------------------------------------------------------------------------
  // Bitmap peeks, one word back per request in request order
  // ---------------------------------------------------------------------------
  logic  peek_rsp_valid_q;
  word_t peek_used_q;
  word_t peek_used;
  logic  peek_error_q;

  always_comb begin
    peek_used = '0;
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      if (chan_peek_rsp_valid[chan]) begin
        peek_used |= chan_peek_used[chan];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_rsp_valid_q <= 1'b0;
    end else begin
      peek_rsp_valid_q <= |chan_peek_rsp_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    peek_used_q  <= peek_used;
    peek_error_q <= |(chan_peek_error & chan_peek_rsp_valid);
  end

  assign peek_ready_o     = chan_peek_ready[node_chan(peek_node_i)];
  assign peek_rsp_valid_o = peek_rsp_valid_q;
  assign peek_used_o      = peek_used_q;
  assign peek_error_o     = peek_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &chan_init_done;
    end
  end

  assign init_done_o = init_done_q;

  // ---------------------------------------------------------------------------
  // Free acceptance
  // ---------------------------------------------------------------------------
  // Both lanes open only while every channel has room for all frees that may
  // still reach it, so an accepted free always finds its cache entry and the
  // ready output never waits on free_node_i.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_open_q <= 1'b0;
    end else begin
      free_open_q <= init_done_q && (&chan_free_room);
    end
  end

  assign free_ready_o = {NumPipes{free_open_q}};

  // ---------------------------------------------------------------------------
  // Channel choice and allocation slots
  // ---------------------------------------------------------------------------
  // A channel already shown in a slot is skipped even when that slot is taken
  // in this clock, so the two slots never show one channel and the choice
  // does not wait on alloc_take_i.
  logic  [NumChannels-1:0] presented;
  logic  [NumChannels-1:0] eligible;
  logic                    first_valid;
  chan_t                   first;
  logic                    second_valid;
  chan_t                   second;
  logic  [   NumPipes-1:0] slot_need;
  logic  [   NumPipes-1:0] slot_load;
  chan_t [   NumPipes-1:0] slot_chan;

  always_comb begin
    presented = '0;
    for (int unsigned slot = 0; slot < NumPipes; slot++) begin
      if (slot_valid_q[slot]) begin
        presented[node_chan(slot_node_q[slot])] = 1'b1;
      end
    end
  end

  assign eligible = {NumChannels{init_done_q}} & chan_ready_valid & ~busy_q & ~presented;

  ctm_bufm_pick u_pick (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .count_i       (chan_free_count),
    .eligible_i    (eligible),
    .first_valid_o (first_valid),
    .first_o       (first),
    .second_valid_o(second_valid),
    .second_o      (second)
  );

  always_comb begin
    slot_need = ~slot_valid_q | alloc_take_i;
    slot_load = '0;
    slot_chan = {first, first};
    if (slot_need[0]) begin
      slot_load[0] = first_valid;
      if (slot_need[1]) begin
        slot_load[1] = second_valid;
        slot_chan[1] = second;
      end
    end else if (slot_need[1]) begin
      slot_load[1] = first_valid;
    end

    chan_ready_pop = '0;
    for (int unsigned slot = 0; slot < NumPipes; slot++) begin
      if (slot_load[slot]) begin
        chan_ready_pop[slot_chan[slot]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumPipes; slot++) begin
        if (slot_need[slot]) begin
          slot_valid_q[slot] <= slot_load[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NumPipes; slot++) begin
      if (slot_load[slot]) begin
        slot_node_q[slot] <= {slot_chan[slot], chan_ready_index[slot_chan[slot]]};
      end
    end
  end

  assign alloc_valid_o = slot_valid_q;
  assign alloc_node_o  = slot_node_q;

  // ---------------------------------------------------------------------------
  // Nodes taken while a free is in the bitmap pipeline
  // ---------------------------------------------------------------------------
  // A free reaches its bitmap check FreeCheckDelay clocks after acceptance. A
  // node taken in between has left the ready list and the slots by then, so
  // the check also compares against the takes of those clocks and refuses a
  // free of a node that was not yet allocated when the free arrived.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_valid_q <= '0;
    end else begin
      taken_valid_q <= {taken_valid_q[FreeCheckDelay-2:0], alloc_take_i};
    end
  end

  always_ff @(posedge clk_i) begin
    taken_node_q <= {taken_node_q[FreeCheckDelay-2:0], slot_node_q};
  end

  // ---------------------------------------------------------------------------
  // Free stacks in link memory
  // ---------------------------------------------------------------------------
  ctm_bufm_stack u_stack (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .spill_req_i    (chan_spill_req),
    .refill_req_i   (chan_refill_req),
    .top_i          (chan_top),
    .spill_index_i  (chan_spill_index),
    .grant_o        (chan_grant),
    .rsp_valid_o    (chan_rsp_valid),
    .lnk_req_valid_o(lnk_req_valid_o),
    .lnk_req_o      (lnk_req_o),
    .lnk_req_ready_i(lnk_req_ready_i),
    .lnk_rsp_valid_i(lnk_rsp_valid_i)
  );


  // ---------------------------------------------------------------------------
  // Free count
  // ---------------------------------------------------------------------------
  // The take arrives late from the enqueue pipeline, so the take count and
  // every channel's list change are registered and summed a clock later.
  // FreeNodes shows a change in the second clock after it.
  logic        [            2:0]      taken;
  logic        [            2:0]      taken_q;
  logic        [NumChannels-1:0][1:0] gain_q;
  logic        [NumChannels-1:0]      fail_q;
  chan_count_t [NumChannels-1:0]      loss_q;
  node_count_t                        free_total_q;
  node_count_t                        free_total_d;

  assign taken = 3'(alloc_take_i[0]) + 3'(alloc_take_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      gain_q  <= '0;
      fail_q  <= '0;
      loss_q  <= '0;
    end else begin
      taken_q <= taken;
      fail_q  <= chan_check_fail;
      for (int unsigned chan = 0; chan < NumChannels; chan++) begin
        gain_q[chan] <= 2'(chan_free_keep[chan][0]) + 2'(chan_free_keep[chan][1]) +
                        2'(chan_sweep_push[chan]);
        loss_q[chan] <= chan_loss[chan] ? chan_loss_count[chan] : '0;
      end
    end
  end

  always_comb begin
    free_total_d = free_total_q - node_count_t'(taken_q);
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      free_total_d = free_total_d + node_count_t'(gain_q[chan]) -
                     node_count_t'(fail_q[chan]) - node_count_t'(loss_q[chan]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_total_q <= node_count_t'(NumNodes);
    end else begin
      free_total_q <= free_total_d;
    end
  end

  assign free_nodes_o = free_total_q;

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  ctm_bufm_events u_events (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .free_res_i        (chan_free_res),
    .check_fail_i      (chan_check_fail),
    .check_fail_code_i (chan_check_fail_code),
    .check_fail_index_i(chan_check_fail_index),
    .loss_i            (chan_loss),
    .loss_index_i      (chan_loss_index),
    .ecc_valid_i       (chan_ecc_valid),
    .ecc_code_i        (chan_ecc_code),
    .ecc_index_i       (chan_ecc_index),
    .err_valid_o       (err_valid_o),
    .err_o             (err_o),
    .err_lost_o        (err_lost_o)
  );

  // ---------------------------------------------------------------------------
  // Audit
  // ---------------------------------------------------------------------------
  ctm_bufm_audit u_audit (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (audit_start_q),
    .sweep_i         (audit_sweep_q),
    .sweep_busy_i    (chan_sweep_busy),
    .sweep_push_i    (chan_sweep_push),
    .rebuilt_i       (chan_rebuilt),
    .conflict_i      (chan_conflict),
    .conflict_index_i(chan_conflict_index),
    .active_o        (audit_active),
    .busy_o          (audit_busy_o),
    .sweep_done_o    (audit_sweep_done_o),
    .returned_o      (audit_returned_o),
    .rebuilds_o      (stack_rebuilds_o),
    .conflict_valid_o(audit_conflict_valid_o),
    .conflict_node_o (audit_conflict_node_o)
  );

  assign stack_lost_o = chan_lost;


  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic  [NumPipes-1:0] alloc_stall;
  logic  [NumPipes-1:0] free_stall;
  chan_t [NumPipes-1:0] alloc_chan;

  assign alloc_stall = alloc_valid_o & ~alloc_take_i;
  assign free_stall  = free_valid_i & ~free_ready_o;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      alloc_chan[lane] = node_chan(alloc_node_o[lane]);
    end
  end

  `CTM_ASSERT(bufm_one_peek_rsp, $onehot0(chan_peek_rsp_valid))
  `CTM_ASSERT(bufm_lost_idle, (chan_lost & chan_ready_pop) == '0)
  `CTM_ASSERT(bufm_take_valid, (alloc_take_i & ~alloc_valid_o) == '0)
  `CTM_ASSERT(bufm_slot_hold, alloc_stall[0] |=> alloc_valid_o[0] && $stable(alloc_node_o[0]))
  `CTM_ASSERT(bufm_slot_hold_1, alloc_stall[1] |=> alloc_valid_o[1] && $stable(alloc_node_o[1]))
  `CTM_ASSERT(bufm_slots_distinct, &alloc_valid_o |-> alloc_chan[0] != alloc_chan[1])
  `CTM_ASSERT(bufm_no_alloc_in_init, !init_done_q |-> alloc_valid_o == '0)
  `CTM_ASSERT(bufm_no_free_in_init, !init_done_q |-> free_valid_i == '0)
  `CTM_ASSERT(bufm_free_closed_in_init, !init_done_q |-> !free_open_q)
  `CTM_ASSERT(bufm_free_hold, free_stall[0] |=> free_valid_i[0] && $stable(free_node_i[0]))
  `CTM_ASSERT(bufm_free_hold_1, free_stall[1] |=> free_valid_i[1] && $stable(free_node_i[1]))
  `CTM_COVER(bufm_free_stalled, free_valid_i[0] && !free_ready_o[0])
  `CTM_ASSERT(bufm_free_bound, free_total_q <= node_count_t'(NumNodes))
  `CTM_ASSERT_KNOWN(bufm_alloc_valid_known, alloc_valid_o)

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Conflicts of nodes marked while free
  // ---------------------------------------------------------------------------
  // A node is held at the ports from its take to the acceptance of its free,
  // or to its release by a sweep when its holder dropped it. A conflict may
  // name only a node that a mark of this audit found not held, or one that a
  // sweep of this audit released, because a mark that reached the bitmap
  // before the release would have kept it. The held bit is read in the mark's
  // port clock, so a free accepted in that same clock still counts the node
  // as held. A mark of the audit before can still report a conflict for a
  // few clocks after the start, so that audit's nodes are accepted as long.
  localparam int unsigned ConflictDelay = FreeCheckDelay + NumChannels + 4;

  logic                          held_q            [NumNodes];
  logic                          marked_free_q     [NumNodes];
  logic                          released_q        [NumNodes];
  logic                          earlier_q         [NumNodes];
  int unsigned                   since_start_q;
  logic        [ AuditMarks-1:0] held_at_mark_q;
  logic        [NumChannels-1:0] chan_released;
  word_t       [NumChannels-1:0] chan_release_word;
  word_addr_t  [NumChannels-1:0] chan_release_addr;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_release
    assign chan_released[chan] = g_chan[chan].u_chan.sweep_done;
    assign chan_release_word[chan] = g_chan[chan].u_chan.sweep_release;
    assign chan_release_addr[chan] =
        g_chan[chan].u_chan.bitmap_res[1].index[NodeIndexWidth-1-:WordAddrWidth];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned node = 0; node < NumNodes; node++) begin
        held_q[node]        <= 1'b0;
        marked_free_q[node] <= 1'b0;
        released_q[node]    <= 1'b0;
        earlier_q[node]     <= 1'b0;
      end
      since_start_q  <= ConflictDelay;
      held_at_mark_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        if (free_valid_i[lane] && free_ready_o[lane]) begin
          held_q[free_node_i[lane]] <= 1'b0;
        end
      end
      if (audit_start_q) begin
        for (int unsigned node = 0; node < NumNodes; node++) begin
          released_q[node] <= 1'b0;
          earlier_q[node]  <= marked_free_q[node] || released_q[node];
        end
        since_start_q <= 0;
      end else if (since_start_q < ConflictDelay) begin
        since_start_q <= since_start_q + 1;
      end
      for (int unsigned chan = 0; chan < NumChannels; chan++) begin
        if (chan_released[chan] && (chan_release_word[chan] != '0)) begin
          for (int unsigned bit_index = 0; bit_index < WordBits; bit_index++) begin
            node_t node;
            node = {chan_t'(chan), chan_release_addr[chan], WordBitWidth'(bit_index)};
            if (chan_release_word[chan][bit_index]) begin
              held_q[node]     <= 1'b0;
              released_q[node] <= 1'b1;
            end
          end
        end
      end
      for (int unsigned slot = 0; slot < NumPipes; slot++) begin
        if (alloc_take_i[slot]) begin
          held_q[alloc_node_o[slot]] <= 1'b1;
        end
      end
      if (audit_start_q) begin
        for (int unsigned node = 0; node < NumNodes; node++) begin
          marked_free_q[node] <= 1'b0;
        end
      end
      for (int unsigned source = 0; source < AuditMarks; source++) begin
        held_at_mark_q[source] <= held_q[audit_mark_node_i[source]];
        if (mark_valid_q[source] && !held_at_mark_q[source]) begin
          marked_free_q[mark_node_q[source]] <= 1'b1;
        end
      end
    end
  end

  logic conflict_allowed;

  assign conflict_allowed = marked_free_q[audit_conflict_node_o] ||
                            released_q[audit_conflict_node_o] ||
                            (earlier_q[audit_conflict_node_o] && (since_start_q < ConflictDelay));

  `CTM_ASSERT(bufm_conflict_marked_free, audit_conflict_valid_o |-> conflict_allowed)
`endif

`ifdef CTM_BUFM_MODEL
  // ---------------------------------------------------------------------------
  // Conservation model
  // ---------------------------------------------------------------------------
  // Every node is free, allocated or lost, and the free count equals the
  // nodes listed in the channels plus those shown in the slots.
  node_count_t                                    alloc_total_q;
  node_count_t                                    lost_total_q;
  node_count_t                                    listed_total;
  logic                                           owned_q          [NumNodes];
  logic        [      NumPipes-1:0]               free_accept;
  node_t       [      NumPipes-1:0]               free_accept_node;
  logic        [      NumPipes-1:0]               arrival_owned;
  logic        [FreeCheckDelay-1:0][NumPipes-1:0] arrival_owned_q;

  always_comb begin
    listed_total = node_count_t'(slot_valid_q[0]) + node_count_t'(slot_valid_q[1]);
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      listed_total = listed_total + node_count_t'(chan_free_count[chan]);
    end
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      arrival_owned[lane] = free_valid_i[lane] && owned_q[free_node_i[lane]];
    end
    free_accept      = '0;
    free_accept_node = '0;
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        if (chan_free_res[chan][lane].valid && chan_free_res[chan][lane].ok) begin
          free_accept[lane]      = 1'b1;
          free_accept_node[lane] = {chan_t'(chan), chan_free_res[chan][lane].index};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_total_q   <= '0;
      lost_total_q    <= '0;
      arrival_owned_q <= '0;
      for (int unsigned node = 0; node < NumNodes; node++) begin
        owned_q[node] <= 1'b0;
      end
    end else begin
      node_count_t lost_add;
      node_count_t lost_return;
      node_count_t alloc_return;
      lost_add     = '0;
      lost_return  = '0;
      alloc_return = '0;
      for (int unsigned chan = 0; chan < NumChannels; chan++) begin
        lost_add = lost_add + node_count_t'(chan_check_fail[chan]) +
                   (chan_loss[chan] ? node_count_t'(chan_loss_count[chan]) : '0);
        for (int unsigned lane = 0; lane < NumPipes; lane++) begin
          lost_add = lost_add + node_count_t'(chan_free_res[chan][lane].valid &&
                                              chan_free_res[chan][lane].ok &&
                                              !chan_free_keep[chan][lane]);
        end
      end
      for (int unsigned chan = 0; chan < NumChannels; chan++) begin
        if (chan_sweep_push[chan]) begin
          if (owned_q[{chan_t'(chan), chan_sweep_push_index[chan]}]) begin
            alloc_return = alloc_return + node_count_t'(1);
          end else begin
            lost_return = lost_return + node_count_t'(1);
          end
        end
      end
      lost_total_q <= lost_total_q + lost_add - lost_return;
      alloc_total_q   <= alloc_total_q + node_count_t'(taken) - alloc_return -
                         node_count_t'(free_accept[0]) - node_count_t'(free_accept[1]);
      arrival_owned_q <= {arrival_owned_q[FreeCheckDelay-2:0], arrival_owned};
      for (int unsigned slot = 0; slot < NumPipes; slot++) begin
        if (alloc_take_i[slot]) begin
          owned_q[alloc_node_o[slot]] <= 1'b1;
        end
        if (free_accept[slot]) begin
          owned_q[free_accept_node[slot]] <= 1'b0;
        end
      end
      for (int unsigned chan = 0; chan < NumChannels; chan++) begin
        if (chan_sweep_push[chan]) begin
          owned_q[{chan_t'(chan), chan_sweep_push_index[chan]}] <= 1'b0;
        end
      end
    end
  end

  // The free count trails the model by one clock
  node_count_t alloc_seen_q;
  node_count_t lost_seen_q;
  node_count_t listed_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_seen_q  <= '0;
      lost_seen_q   <= '0;
      listed_seen_q <= node_count_t'(NumNodes);
    end else begin
      alloc_seen_q  <= alloc_total_q;
      lost_seen_q   <= lost_total_q;
      listed_seen_q <= listed_total;
    end
  end

  bufm_conservation :
  assert property (@(posedge clk_i)
    !rst_ni || (free_total_q + alloc_seen_q + lost_seen_q == node_count_t'(NumNodes)));
  bufm_free_listed :
  assert property (@(posedge clk_i) !rst_ni || (free_total_q == listed_seen_q));
  bufm_alloc_once_0 :
  assert property (@(posedge clk_i) !rst_ni || !(alloc_take_i[0] && owned_q[alloc_node_o[0]]));
  bufm_alloc_once_1 :
  assert property (@(posedge clk_i) !rst_ni || !(alloc_take_i[1] && owned_q[alloc_node_o[1]]));
  bufm_free_owned_0 :
  assert property (@(posedge clk_i) !rst_ni || !free_accept[0] || owned_q[free_accept_node[0]]);
  bufm_free_owned_1 :
  assert property (@(posedge clk_i) !rst_ni || !free_accept[1] || owned_q[free_accept_node[1]]);

  // The node was already allocated when its free was accepted
  bufm_free_owned_arrival_0 :
  assert property (@(posedge clk_i)
    !rst_ni || !free_accept[0] || arrival_owned_q[FreeCheckDelay-1][0]);
  bufm_free_owned_arrival_1 :
  assert property (@(posedge clk_i)
    !rst_ni || !free_accept[1] || arrival_owned_q[FreeCheckDelay-1][1]);
`endif

endmodule
