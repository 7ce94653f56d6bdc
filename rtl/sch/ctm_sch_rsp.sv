// =============================================================================
// ctm_sch_rsp.sv : scheduler response stages of one pipe
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_rsp
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic     rsp_valid_i,
  input deq_rsp_t rsp_i,

  input logic          head_valid_i,
  input sch_inflight_t head_i,
  input logic          head_recheck_i,

  input sch_round_t [PipeClasses-1:0] round_i,
  input sch_round_t [PipeClasses-1:0] round_next_i,
  input logic                         activate_i,

  output logic                           valid_o,
  output logic         [PipeClasses-1:0] front_o,
  output sch_outcome_e                   outcome_o,
  output sch_answer_t                    answer_o,

  output logic       rejoin_a_o,
  output logic       push_o,
  output logic       push_front_o,
  output sch_class_t push_class_o,
  output sch_elem_t  push_elem_o
);

  logic                                 r1_valid_q;
  sch_outcome_e                         r1_outcome_q;
  sch_pipe_queue_t                      r1_queue_q;
  deficit_t                             r1_dq_q;
  logic                                 r1_epoch_q;
  sch_round_t                           r1_tag_q;
  op_charge_t                           r1_charge_q;
  op_pkts_t                             r1_packets_q;
  sch_room_t                            r1_handed_q;
  sch_reserve_t                         r1_reserve_q;
  sch_reserve_t                         r1_consumed_q;
  sch_shape_reserve_t                   r1_shape_q;
  logic                                 r1_shape_class_q;
  logic                                 r1_shape_port_q;
  logic                                 r1_round_hit_q;
  logic               [PipeClasses-1:0] r1_front_q;

  // The pipe checks the queue against the in-flight head
  logic unused_rsp_queue;

  assign unused_rsp_queue = ^rsp_i.queue;

  // ---------------------------------------------------------------------------
  // Response stage 0: outcome
  // ---------------------------------------------------------------------------
  deficit_t                         r0_deficit;
  deficit_t                         r0_dq;
  deficit_t                         r0_dq_store;
  logic                             r0_head_stop;
  sch_outcome_e                     r0_outcome;
  logic         [OpChargeWidth+1:0] r0_wire;
  sch_reserve_t                     r0_consumed;

  always_comb begin
    r0_deficit = head_i.deficit - deficit_t'(rsp_i.charge);
    r0_dq = head_i.base - deficit_t'(rsp_i.charge);
    r0_head_stop = (rsp_i.head_charge != '0) && ($signed({1'b0, deficit_t'(rsp_i.head_charge)}) >
                                                 $signed({r0_deficit[DeficitWidth-1], r0_deficit}));
    // An operation stopped by the pause cap keeps the queue's turn while the
    // next packet fits the queue's own deficit
    if (rsp_i.empty) begin
      r0_outcome = head_recheck_i ? OutRejoin : OutLeave;
    end else if (head_i.capped) begin
      r0_outcome = r0_head_stop ? OutBack : OutStay;
    end else if (rsp_i.fit_stop || (rsp_i.packets == '0) || r0_head_stop) begin
      r0_outcome = OutBack;
    end else begin
      r0_outcome = OutStay;
    end
    // A queue found empty gives up a positive balance and keeps a negative one
    r0_dq_store = r0_dq;
    if (rsp_i.empty && !r0_deficit[DeficitWidth-1]) begin
      r0_dq_store = head_i.base - head_i.deficit;
    end
    r0_wire     = (OpChargeWidth + 2)'(rsp_i.charge) +
                  (OpChargeWidth + 2)'({rsp_i.packets, 4'b0000}) +
                  (OpChargeWidth + 2)'({rsp_i.packets, 2'b00});
    r0_consumed = sch_reserve_t'(r0_wire);
  end

  // The front push of the next clock is decided here and registered per
  // class, because selection must not pop a class whose head is being
  // replaced. The round of the next clock is this clock's round_next.
  sch_class_t                   r0_class;
  logic                         r0_round_hit;
  logic                         r0_front;
  logic       [PipeClasses-1:0] r0_front_mask;

  always_comb begin
    r0_class = {head_i.queue.port, head_i.queue.cls};
    r0_round_hit = (head_i.tag + sch_round_t'(1)) == round_next_i[r0_class];
    r0_front      = rsp_valid_i && head_valid_i &&
                    ((r0_outcome == OutStay) || ((r0_outcome == OutBack) && r0_round_hit));
    r0_front_mask = '0;
    r0_front_mask[r0_class] = r0_front;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_front_q <= '0;
    end else begin
      r1_valid_q <= rsp_valid_i && head_valid_i;
      r1_front_q <= r0_front_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      r1_outcome_q     <= r0_outcome;
      r1_queue_q       <= head_i.queue;
      r1_dq_q          <= r0_dq_store;
      r1_epoch_q       <= head_i.epoch;
      r1_tag_q         <= head_i.tag;
      r1_charge_q      <= rsp_i.charge;
      r1_packets_q     <= rsp_i.packets;
      r1_handed_q      <= head_i.handed;
      r1_reserve_q     <= head_i.reserve;
      r1_consumed_q    <= r0_consumed;
      r1_round_hit_q   <= r0_round_hit;
      r1_shape_q       <= head_i.shape;
      r1_shape_class_q <= head_i.shape_class;
      r1_shape_port_q  <= head_i.shape_port;
    end
  end

  assign valid_o              = r1_valid_q;
  assign front_o              = r1_front_q;
  assign outcome_o            = r1_outcome_q;
  assign answer_o.queue       = r1_queue_q;
  assign answer_o.dq          = r1_dq_q;
  assign answer_o.epoch       = r1_epoch_q;
  assign answer_o.tag         = r1_tag_q;
  assign answer_o.charge      = r1_charge_q;
  assign answer_o.packets     = r1_packets_q;
  assign answer_o.handed      = r1_handed_q;
  assign answer_o.reserve     = r1_reserve_q;
  assign answer_o.consumed    = r1_consumed_q;
  assign answer_o.shape       = r1_shape_q;
  assign answer_o.shape_class = r1_shape_class_q;
  assign answer_o.shape_port  = r1_shape_port_q;

  // ---------------------------------------------------------------------------
  // Response stage 1: list and state update
  // ---------------------------------------------------------------------------
  // A queue that stays keeps its round and goes to the front. A queue whose
  // next packet does not fit moves one round on: to the front when that is the
  // current round (it was finishing the previous one), else to the back.
  // A queue that rejoins goes to the end of the round in progress like a new
  // one, through list A, unless an activation takes list A in the same clock.
  logic       r1_rejoin;
  logic       r1_rejoin_a;
  sch_round_t r1_next_tag;
  sch_class_t r1_class;
  logic       r1_push;
  logic       r1_push_front;
  sch_elem_t  r1_push_elem;
  logic       r1_next_front;

  assign r1_next_front = (r1_outcome_q == OutBack) && r1_round_hit_q;
  assign r1_rejoin     = r1_valid_q && (r1_outcome_q == OutRejoin);
  assign r1_rejoin_a   = r1_rejoin && !activate_i;
  assign r1_next_tag   = r1_tag_q + sch_round_t'(1);
  assign r1_class      = {r1_queue_q.port, r1_queue_q.cls};
  assign r1_push       = r1_valid_q && (r1_outcome_q != OutLeave) && !r1_rejoin_a;
  assign r1_push_front = (r1_outcome_q == OutStay) || r1_next_front;

  always_comb begin
    r1_push_elem.index      = r1_queue_q.index;
    r1_push_elem.meta.epoch = r1_epoch_q;
    r1_push_elem.meta.tag   = r1_next_tag;
    r1_push_elem.meta.mode  = ModeNewRound;
    case (r1_outcome_q)
      OutStay: begin
        r1_push_elem.meta.tag  = r1_tag_q;
        r1_push_elem.meta.mode = ModeContinue;
      end
      OutRejoin: begin
        r1_push_elem.meta.tag = round_i[r1_class] + sch_round_t'(1);
      end
      default: begin
      end
    endcase
  end

  assign rejoin_a_o   = r1_rejoin_a;
  assign push_o       = r1_push;
  assign push_front_o = r1_push_front;
  assign push_class_o = r1_class;
  assign push_elem_o  = r1_push_elem;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(sch_reserve_covers_wire,
              (rsp_valid_i && head_valid_i) |-> (r0_wire <= (OpChargeWidth + 2)'(head_i.reserve)))
  `CTM_ASSERT(sch_round_hit_registered,
              r1_valid_q |-> (r1_round_hit_q == (r1_next_tag == round_i[r1_class])))
  `CTM_ASSERT(sch_front_mask_matches,
              r1_front_q == ((r1_push && r1_push_front) ? (PipeClasses'(1) << r1_class) : '0))

endmodule
