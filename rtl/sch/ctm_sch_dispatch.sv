// =============================================================================
// ctm_sch_dispatch.sv : operation FIFO and in-flight entries of one pipe
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_dispatch
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
#(
  parameter int unsigned Pipe = 0
) (
  input logic clk_i,
  input logic rst_ni,

  input logic             [             7:0] overhead_i,
  input sch_shape_limit_t [ PipeClasses-1:0] class_limit_i,
  input sch_shape_limit_t [PortsPerPipe-1:0] port_limit_i,

  input logic            issue_i,
  input sch_pipe_queue_t queue_i,
  input deficit_t        deficit_i,
  input deficit_t        base_i,
  input sch_room_t       handed_i,
  input logic            capped_i,
  input logic            epoch_i,
  input sch_round_t      tag_i,

  output sch_reserve_t       reserve_o,
  output sch_shape_reserve_t shape_o,
  output logic               shape_class_o,
  output logic               shape_port_o,

  output logic                                op_valid_o,
  output deq_op_t                             op_o,
  input  logic                                op_ready_i,
  output logic    [$clog2(OpFifoDepth+1)-1:0] op_count_o,

  input  logic                rsp_valid_i,
  output logic                head_valid_o,
  output sch_inflight_t       head_o,
  output logic                head_recheck_o,
  output sch_inflight_count_t count_o,

  input  logic            lookup_i,
  input  sch_pipe_queue_t lookup_queue_i,
  output logic            lookup_hit_o
);

  // ---------------------------------------------------------------------------
  // Reservations
  // ---------------------------------------------------------------------------
  // Port credits and shapers both reserve on the deficit handed after the
  // cap. The charge never exceeds it and an operation takes at most
  // MaxPktsPerOp packets, so the reservation covers what the response consumes.
  assign reserve_o = sch_reserve_t'(handed_i) + sch_reserve_t'(OpWireBytes);

  // Shapers reserve only where they are on
  assign shape_o = sch_shape_reserve_t'(handed_i) + sch_shape_reserve_t'({overhead_i, 5'b00000});
  assign shape_class_o = class_limit_i[{queue_i.port, queue_i.cls}] != '0;
  assign shape_port_o = port_limit_i[queue_i.port] != '0;

  // ---------------------------------------------------------------------------
  // Operation FIFO
  // ---------------------------------------------------------------------------
  deq_op_t op_push_data;
  deq_op_t op_pop_data;
  logic    op_empty;
  logic    op_full;

  assign op_push_data.queue   = {pipe_t'(Pipe), queue_i};
  assign op_push_data.deficit = deficit_t'(handed_i);

  ctm_fifo #(
    .Depth(OpFifoDepth),
    .Width($bits(deq_op_t))
  ) u_op_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (issue_i),
    .push_data_i(op_push_data),
    .full_o     (op_full),
    .pop_i      (op_valid_o && op_ready_i),
    .pop_data_o (op_pop_data),
    .empty_o    (op_empty),
    .count_o    (op_count_o)
  );

  assign op_valid_o = !op_empty;
  assign op_o       = op_pop_data;

  // ---------------------------------------------------------------------------
  // In-flight operations
  // ---------------------------------------------------------------------------
  sch_inflight_t inflight_push;

  assign inflight_push.queue       = queue_i;
  assign inflight_push.deficit     = deficit_i;
  assign inflight_push.base        = base_i;
  assign inflight_push.reserve     = reserve_o;
  assign inflight_push.handed      = handed_i;
  assign inflight_push.shape       = shape_o;
  assign inflight_push.shape_class = shape_class_o;
  assign inflight_push.shape_port  = shape_port_o;
  assign inflight_push.capped      = capped_i;
  assign inflight_push.epoch       = epoch_i;
  assign inflight_push.tag         = tag_i;

  ctm_sch_inflight u_inflight (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (issue_i),
    .push_entry_i  (inflight_push),
    .pop_i         (rsp_valid_i && head_valid_o),
    .head_valid_o  (head_valid_o),
    .head_o        (head_o),
    .head_recheck_o(head_recheck_o),
    .count_o       (count_o),
    .lookup_i      (lookup_i),
    .lookup_queue_i(lookup_queue_i),
    .lookup_hit_o  (lookup_hit_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(sch_op_valid_stable, (op_valid_o && !op_ready_i) |=> op_valid_o)
  `CTM_ASSERT(sch_op_data_stable, (op_valid_o && !op_ready_i) |=> $stable(op_o))
  `CTM_ASSERT(sch_op_fifo_room, issue_i |-> !op_full)
  `CTM_ASSERT(sch_reserve_within_cap, issue_i |-> (handed_i <= sch_room_t'(PauseCap)))
  `CTM_ASSERT_KNOWN(sch_op_valid_known, op_valid_o)

endmodule
