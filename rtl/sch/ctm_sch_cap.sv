// =============================================================================
// ctm_sch_cap.sv : pause cap on bytes dequeued and not yet sent
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_cap
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Issue: the deficit handed to the operation
  input  logic       take_valid_i,
  input  sch_class_t take_class_i,
  input  deficit_t   take_deficit_i,
  output sch_room_t  take_handed_o,
  output logic       take_capped_o,

  // Response of an operation
  input logic       answer_valid_i,
  input sch_class_t answer_class_i,
  input sch_room_t  answer_handed_i,
  input op_charge_t answer_charge_i,
  input logic [3:0] answer_packets_i,

  // One correction per packet sent, in dequeue order
  input logic cor_valid_i,

  output logic [PipeClasses-1:0] room_ok_o,
  output logic [ReleaseCountWidth-1:0] release_count_o
);

  // ---------------------------------------------------------------------------
  // Deficit handed at issue
  // ---------------------------------------------------------------------------
  // The room is what the class may still take, so a negative deficit hands
  // nothing and a larger one hands the room.
  sch_room_t [PipeClasses-1:0] room_q;
  sch_room_t [PipeClasses-1:0] back_q;
  sch_room_t                   take_room;
  logic                        take_negative;
  logic                        take_above;

  assign take_room     = room_q[take_class_i];
  assign take_negative = take_deficit_i[DeficitWidth-1];
  assign take_above    = (take_deficit_i > deficit_t'(take_room));
  assign take_capped_o = !take_negative && take_above;
  assign take_handed_o = take_negative ? '0 : (take_above ? take_room : sch_room_t'(take_deficit_i));

  // ---------------------------------------------------------------------------
  // Answered operations and releases
  // ---------------------------------------------------------------------------
  // Each correction counts one packet sent. The oldest answered operation is
  // released once all its packets are counted; a correction may arrive before
  // the response of its operation, so the count can run ahead of the head.
  logic                   release_pop;
  logic                   release_valid;
  sch_release_t           release_head;
  sch_release_t           release_push;
  logic [DoneWidth-1:0]   done_q;
  logic                   answer_push;

  assign answer_push          = answer_valid_i && (answer_packets_i != '0);
  assign release_push.cls     = answer_class_i;
  assign release_push.packets = answer_packets_i;
  assign release_push.charge  = sch_room_t'(answer_charge_i);

  ctm_sch_release u_release (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (answer_push),
    .push_entry_i(release_push),
    .pop_i       (release_pop),
    .head_valid_o(release_valid),
    .head_o      (release_head),
    .count_o     (release_count_o)
  );

  assign release_pop = release_valid && (done_q >= DoneWidth'(release_head.packets));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= done_q + DoneWidth'(cor_valid_i) -
                (release_pop ? DoneWidth'(release_head.packets) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Room per class
  // ---------------------------------------------------------------------------
  // Returns are summed a clock ahead so the room update is one add and one
  // subtract after the take.
  sch_room_t [PipeClasses-1:0] back_d;
  sch_room_t [PipeClasses-1:0] room_d;

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      back_d[cls] = '0;
      if (answer_valid_i && (answer_class_i == sch_class_t'(cls))) begin
        back_d[cls] = answer_handed_i - sch_room_t'(answer_charge_i);
      end
      if (release_pop && (release_head.cls == sch_class_t'(cls))) begin
        back_d[cls] = back_d[cls] + release_head.charge;
      end
      room_d[cls] = room_q[cls] + back_q[cls];
      if (take_valid_i && (take_class_i == sch_class_t'(cls))) begin
        room_d[cls] = room_d[cls] - take_handed_o;
      end
    end
  end

  logic [PipeClasses-1:0] room_ok_q;
  logic [PipeClasses-1:0] room_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q    <= '0;
      room_q    <= {PipeClasses{sch_room_t'(PauseCap)}};
      room_ok_q <= '1;
    end else begin
      back_q <= back_d;
      room_q <= room_d;
      for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
        room_ok_q[cls] <= (room_q[cls] >= sch_room_t'(MaxCharge));
      end
    end
  end

  assign room_ok_o = room_ok_q;

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      room_over[cls] = (32'(room_q[cls]) + 32'(back_q[cls])) > PauseCap;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(cap_charge_within_handed,
              answer_valid_i |-> (answer_charge_i <= op_charge_t'(answer_handed_i)))
  `CTM_ASSERT(cap_room_bounded, room_over == '0)
  `CTM_ASSERT(cap_done_bounded, done_q < DoneWidth'(1 << (DoneWidth - 1)))

endmodule
