// =============================================================================
// ctm_evt_queue.sv : event queue, several pushes and pops per clock
// =============================================================================

`include "ctm_assert.svh"

module ctm_evt_queue #(
  parameter  int unsigned Pushes    = 2,
  parameter  int unsigned Pops      = 1,
  parameter  int unsigned Depth     = 4,
  parameter  type         evt_t     = ctm_pkg::err_evt_t,
  localparam int unsigned LostWidth = $clog2(Pushes + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [Pushes-1:0] push_valid_i,
  input evt_t [Pushes-1:0] push_evt_i,

  output logic [Pops-1:0] pop_valid_o,
  output evt_t [Pops-1:0] pop_evt_o,
  input  logic [Pops-1:0] pop_ready_i,

  output logic [LostWidth-1:0] lost_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned RankWidth = ((CountWidth > LostWidth) ? CountWidth : LostWidth) + 1;

  if ((Depth < 2) || ((1 << PtrWidth) != Depth)) begin : g_depth_check
    $error("ctm_evt_queue: Depth must be a power of two, at least 2");
  end

  if ((Pops < 1) || (Pops > Depth)) begin : g_pops_check
    $error("ctm_evt_queue: Pops must be between 1 and Depth");
  end

  // ---------------------------------------------------------------------------
  // Pops from the head
  // ---------------------------------------------------------------------------
  // Output k shows the k-th oldest entry. The ready bits must form a prefix,
  // so an entry leaves only together with every entry ahead of it.
  evt_t [     Depth-1:0] slot_q;
  logic [  PtrWidth-1:0] head_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] popped;

  always_comb begin
    for (int unsigned entry = 0; entry < Pops; entry++) begin
      pop_valid_o[entry] = (CountWidth'(entry) < count_q);
      pop_evt_o[entry]   = slot_q[head_q+PtrWidth'(entry)];
    end
    popped = CountWidth'($countones(pop_ready_i & pop_valid_o));
  end

  // ---------------------------------------------------------------------------
  // Space and rank of each push
  // ---------------------------------------------------------------------------
  logic [CountWidth-1:0]                space;
  logic [    Pushes-1:0][RankWidth-1:0] rank;
  logic [    Pushes-1:0]                take;
  logic [CountWidth-1:0]                taken;
  logic [ LostWidth-1:0]                lost;

  assign space = CountWidth'(Depth) - count_q + popped;

  // A push is taken when fewer than space pushes of lower index are valid,
  // so the pushes kept in a full clock are always the lowest sources. Each
  // rank is its own population count to keep the chain short.
  always_comb begin
    for (int unsigned source = 0; source < Pushes; source++) begin
      logic [Pushes-1:0] below;
      below        = (Pushes'(1) << source) - Pushes'(1);
      rank[source] = RankWidth'($countones(push_valid_i & below));
      take[source] = push_valid_i[source] && (rank[source] < RankWidth'(space));
    end
    taken = CountWidth'($countones(take));
    lost  = LostWidth'($countones(push_valid_i & ~take));
  end

  // ---------------------------------------------------------------------------
  // Pointers and storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
      lost_o  <= '0;
    end else begin
      head_q  <= PtrWidth'(head_q + popped);
      count_q <= count_q + taken - popped;
      lost_o  <= lost;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < Pushes; source++) begin
      if (take[source]) begin
        slot_q[head_q+PtrWidth'(count_q)+PtrWidth'(rank[source])] <= push_evt_i[source];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic order_kept;
  logic ready_prefix;
  logic head_stall;

  assign head_stall = pop_valid_o[0] && !pop_ready_i[0];

  always_comb begin
    logic refused_below;
    refused_below = 1'b0;
    order_kept    = 1'b1;
    for (int unsigned source = 0; source < Pushes; source++) begin
      if (take[source] && refused_below) begin
        order_kept = 1'b0;
      end
      if (push_valid_i[source] && !take[source]) begin
        refused_below = 1'b1;
      end
    end
    ready_prefix = 1'b1;
    for (int unsigned entry = 1; entry < Pops; entry++) begin
      if (pop_ready_i[entry] && pop_valid_o[entry] && !pop_ready_i[entry-1]) begin
        ready_prefix = 1'b0;
      end
    end
  end

  `CTM_ASSERT(evtq_no_overflow, count_q <= CountWidth'(Depth))
  `CTM_ASSERT(evtq_fit, taken <= space)
  `CTM_ASSERT(evtq_lost_counted, $countones(push_valid_i) == int'(taken) + int'(lost))
  `CTM_ASSERT(evtq_lost_when_full, (lost != '0) |-> (taken == space))
  `CTM_ASSERT(evtq_order, order_kept)
  `CTM_ASSERT(evtq_ready_prefix, ready_prefix)
  `CTM_ASSERT(evtq_pop_hold, head_stall |=> pop_valid_o[0] && $stable(pop_evt_o[0]))
  `CTM_ASSERT_KNOWN(evtq_valid_known, pop_valid_o)
  `CTM_COVER(evtq_full, count_q == CountWidth'(Depth))
  `CTM_COVER(evtq_lost, lost != '0)

endmodule
