// =============================================================================
// ctm_bufm_marks.sv : audit mark queue of one channel
// =============================================================================

`include "ctm_assert.svh"

module ctm_bufm_marks
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Marks and the frees that meet them
  input logic        [MarkSources-1:0] mark_valid_i,
  input node_index_t [MarkSources-1:0] mark_index_i,
  input logic                          mark_clear_i,
  input logic        [   NumPipes-1:0] free_valid_i,
  input node_index_t [   NumPipes-1:0] free_index_i,
  input chan_count_t                   fresh_i,

  // Queue contents and the marks given to the lanes
  output logic        [MarkDepth-1:0] shown_o,
  output mark_entry_t [MarkDepth-1:0] entry_o,
  output logic        [MarkDepth-1:0] freed_o,
  input  logic        [ NumPipes-1:0] lane_take_i,
  output node_index_t [ NumPipes-1:0] lane_index_o,
  output logic        [ NumPipes-1:0] lane_quiet_o,
  output logic                        lost_o
);

  // Marks wait here for a lane that no free or check uses. A mark that finds
  // the queue full is lost, and the sweep then releases no used node of this
  // channel, because it can no longer tell which are reachable. Every queued
  // mark is shown, so that the sweep can hold the nodes of its word.
  mark_entry_t [   MarkSources-1:0] mark_push;
  logic        [     MarkDepth-1:0] mark_shown;
  mark_entry_t [     MarkDepth-1:0] mark_entry;
  logic        [     MarkDepth-1:0] mark_ready;
  logic        [     MarkDepth-1:0] mark_freed;
  logic        [     MarkDepth-1:0] mark_freed_q;
  logic        [      NumPipes-1:0] mark_quiet;
  node_index_t [      NumPipes-1:0] mark_lane_index;
  logic        [      NumPipes-1:0] mark_lane_quiet;
  logic                             mark_lost_q;
  logic        [MarkCountWidth-1:0] mark_count;
  logic        [MarkCountWidth-1:0] mark_pops;
  logic        [MarkCountWidth-1:0] mark_space;
  logic                             mark_overflow;
  logic        [ MarkLostWidth-1:0] mark_refused;
  logic                             mark_refused_any;
  logic        [      NumPipes-1:0] mark_lane;

  assign mark_lane = lane_take_i;
  assign mark_pops = MarkCountWidth'(mark_lane[0]) + MarkCountWidth'(mark_lane[1]);

  // A mark of a node freed by its holder after the walk read it is stray. A
  // free that arrives with it or later must not turn it into a conflict, so
  // such a mark is made quiet on entry or while it waits. The marks of this
  // channel's own takes are always quiet. A free past the fresh watermark is
  // refused and leaves the mark loud, because the node was never handed out.
  function automatic logic freed_now(node_index_t index);
    logic hit;
    hit = 1'b0;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      hit |= free_valid_i[lane] && ({1'b0, free_index_i[lane]} < fresh_i) &&
             (free_index_i[lane] == index);
    end
    return hit;
  endfunction

  always_comb begin
    for (int unsigned source = 0; source < MarkSources; source++) begin
      mark_push[source].index = mark_index_i[source];
      mark_push[source].quiet = (source == AuditMarks) || freed_now(mark_index_i[source]);
    end
    for (int unsigned entry = 0; entry < MarkDepth; entry++) begin
      mark_freed[entry] = mark_shown[entry] && freed_now(mark_entry[entry].index);
    end
    for (int unsigned entry = 0; entry < NumPipes; entry++) begin
      mark_quiet[entry] = mark_entry[entry].quiet || mark_freed_q[entry] || mark_freed[entry];
    end

    // Lane 1 takes the second entry when lane 0 takes the first
    mark_lane_index[0] = mark_entry[0].index;
    mark_lane_quiet[0] = mark_quiet[0];
    mark_lane_index[1] = mark_lane[0] ? mark_entry[1].index : mark_entry[0].index;
    mark_lane_quiet[1] = mark_lane[0] ? mark_quiet[1] : mark_quiet[0];
  end

  // The audit start empties the queue by popping every entry
  always_comb begin
    mark_ready    = {MarkDepth{mark_clear_i}};
    mark_ready[0] = mark_clear_i || mark_lane[0] || mark_lane[1];
    mark_ready[1] = mark_clear_i || (mark_lane[0] && mark_lane[1]);
  end

  assign mark_count    = MarkCountWidth'($countones(mark_shown));
  assign mark_space    = MarkCountWidth'(MarkDepth) - mark_count + mark_pops;
  assign mark_overflow = $countones(mark_valid_i) > int'(mark_space);

  ctm_evt_queue #(
    .Pushes(MarkSources),
    .Pops  (MarkDepth),
    .Depth (MarkDepth),
    .evt_t (mark_entry_t)
  ) u_mark_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(mark_valid_i),
    .push_evt_i  (mark_push),
    .pop_valid_o (mark_shown),
    .pop_evt_o   (mark_entry),
    .pop_ready_i (mark_ready),
    .lost_o      (mark_refused)
  );

  assign mark_refused_any = (mark_refused != '0);

  // Freed flags follow their entries as the queue moves up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_freed_q <= '0;
      mark_lost_q  <= 1'b0;
    end else if (mark_clear_i) begin
      mark_freed_q <= '0;
      mark_lost_q  <= 1'b0;
    end else begin
      mark_freed_q <= (mark_freed_q | mark_freed) >> mark_pops;
      if (mark_overflow) begin
        mark_lost_q <= 1'b1;
      end
    end
  end


  assign shown_o      = mark_shown;
  assign entry_o      = mark_entry;
  assign freed_o      = mark_freed_q;
  assign lane_index_o = mark_lane_index;
  assign lane_quiet_o = mark_lane_quiet;
  assign lost_o       = mark_lost_q;

  `CTM_ASSERT(chan_mark_freed_shown, (mark_freed_q & ~mark_shown) == '0)
`ifndef SYNTHESIS
  // The queue takes no mark in reset, so the clock after it expects no loss
  logic mark_counted;

  assign mark_counted = rst_ni && !mark_clear_i;

  `CTM_ASSERT(chan_mark_lost, $past(mark_counted) |-> (mark_refused_any == $past(mark_overflow)))
`endif
  `CTM_COVER(chan_mark_overflow, mark_overflow)

endmodule
