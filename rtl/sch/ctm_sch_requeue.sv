// =============================================================================
// ctm_sch_requeue.sv : held-back services and the list B push port
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_requeue
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic            cancel_i,
  input sch_pipe_queue_t cancel_queue_i,
  input sch_round_t      cancel_tag_i,
  input sch_mode_e       cancel_mode_i,
  input logic            cancel_epoch_i,

  input logic       rsp_push_i,
  input logic       rsp_push_front_i,
  input sch_class_t rsp_push_class_i,
  input sch_elem_t  rsp_push_elem_i,

  output logic                          cancel_pop_o,
  output sch_cancel_t                   cancel_head_o,
  output logic                          cancel_empty_o,
  output logic                          defer_push_o,
  output logic                          defer_empty_o,
  output logic        [PipeClasses-1:0] deferred_o,

  output logic       push_o,
  output logic       push_front_o,
  output sch_class_t push_class_o,
  output sch_elem_t  push_elem_o
);

  // ---------------------------------------------------------------------------
  // Services held back at issue
  // ---------------------------------------------------------------------------
  // A service whose class is short of room at issue was selected before an
  // older service of its class took the room. It is not issued, and its list
  // element goes back to the front of list B ahead of every later response
  // push, so the older service's response still lands in front of it.
  // Selection stops until both FIFOs below are empty.
  sch_cancel_t                             cancel_push;
  sch_cancel_t                             cancel_head;
  logic                                    cancel_pop;
  logic                                    cancel_full;
  logic                                    cancel_empty;
  logic        [$clog2(CancelDepth+1)-1:0] cancel_count;
  logic                                    unused_cancel_count;
  logic        [          PipeClasses-1:0] cancel_waiting_q;

  assign cancel_push.cls             = {cancel_queue_i.port, cancel_queue_i.cls};
  assign cancel_push.elem.index      = cancel_queue_i.index;
  assign cancel_push.elem.meta.tag   = cancel_tag_i;
  assign cancel_push.elem.meta.mode  = cancel_mode_i;
  assign cancel_push.elem.meta.epoch = cancel_epoch_i;
  assign cancel_pop                  = !cancel_empty;

  ctm_fifo #(
    .Depth(CancelDepth),
    .Width($bits(sch_cancel_t))
  ) u_cancel_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (cancel_i),
    .push_data_i(cancel_push),
    .full_o     (cancel_full),
    .pop_i      (cancel_pop),
    .pop_data_o (cancel_head),
    .empty_o    (cancel_empty),
    .count_o    (cancel_count)
  );

  assign unused_cancel_count = ^cancel_count;

  // Classes with an element in the cancel FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_waiting_q <= '0;
    end else begin
      if (cancel_pop) begin
        cancel_waiting_q[cancel_head.cls] <= 1'b0;
      end
      if (cancel_i) begin
        cancel_waiting_q[cancel_push.cls] <= 1'b1;
      end
    end
  end

  assign cancel_pop_o   = cancel_pop;
  assign cancel_head_o  = cancel_head;
  assign cancel_empty_o = cancel_empty;

  // ---------------------------------------------------------------------------
  // List B push port
  // ---------------------------------------------------------------------------
  // Held-back services go first, then deferred response pushes in order, then
  // the response in the list stage. A response push waits in the defer FIFO
  // while either FIFO holds an entry. A response that arrives while a service
  // is held back belongs to an older operation, so its front push must land
  // after the held-back one.
  localparam int unsigned DeferCountWidth = $clog2(CancelDepth + 1);

  sch_defer_t                                            defer_push_data;
  sch_defer_t                                            defer_head;
  logic                                                  defer_push;
  logic                                                  defer_pop;
  logic                                                  defer_full;
  logic                                                  defer_empty;
  logic       [DeferCountWidth-1:0]                      defer_count;
  logic                                                  unused_defer_count;
  logic                                                  rsp_push_direct;
  logic       [    PipeClasses-1:0][DeferCountWidth-1:0] deferred_count_q;

  assign defer_push_data.cls   = rsp_push_class_i;
  assign defer_push_data.elem  = rsp_push_elem_i;
  assign defer_push_data.front = rsp_push_front_i;

  assign defer_push      = rsp_push_i && (!cancel_empty || !defer_empty);
  assign defer_pop       = cancel_empty && !defer_empty;
  assign rsp_push_direct = rsp_push_i && cancel_empty && defer_empty;

  ctm_fifo #(
    .Depth(CancelDepth),
    .Width($bits(sch_defer_t))
  ) u_defer_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (defer_push),
    .push_data_i(defer_push_data),
    .full_o     (defer_full),
    .pop_i      (defer_pop),
    .pop_data_o (defer_head),
    .empty_o    (defer_empty),
    .count_o    (defer_count)
  );

  assign unused_defer_count = ^defer_count;

  // Deferred pushes per class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_count_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
        deferred_count_q[cls] <= deferred_count_q[cls] +
            DeferCountWidth'(defer_push && (rsp_push_class_i == sch_class_t'(cls))) -
            DeferCountWidth'(defer_pop && (defer_head.cls == sch_class_t'(cls)));
      end
    end
  end

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      deferred_o[cls] = deferred_count_q[cls] != '0;
    end
  end

  always_comb begin
    push_o       = cancel_pop || defer_pop || rsp_push_direct;
    push_front_o = rsp_push_front_i;
    push_class_o = rsp_push_class_i;
    push_elem_o  = rsp_push_elem_i;
    if (cancel_pop) begin
      push_front_o = 1'b1;
      push_class_o = cancel_head.cls;
      push_elem_o  = cancel_head.elem;
    end else if (defer_pop) begin
      push_front_o = defer_head.front;
      push_class_o = defer_head.cls;
      push_elem_o  = defer_head.elem;
    end
  end

  assign defer_push_o  = defer_push;
  assign defer_empty_o = defer_empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(sch_cancel_room, cancel_i |-> !cancel_full)
  `CTM_ASSERT(sch_defer_room, defer_push |-> (!defer_full || defer_pop))
  `CTM_ASSERT(
      sch_cancel_one_per_class,
      cancel_i |-> !(cancel_waiting_q[cancel_push.cls] && !(cancel_pop && (cancel_head.cls == cancel_push.cls))))
  `CTM_ASSERT(sch_no_front_push_over_cancel,
              (push_o && push_front_o && !cancel_pop) |-> !cancel_waiting_q[push_class_o])

endmodule
