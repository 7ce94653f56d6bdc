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

  // Issue: the deficit handed to the operation, and whether the class is
  // short of room for it
  input  logic       take_valid_i,
  input  sch_class_t take_class_i,
  input  deficit_t   take_deficit_i,
  output sch_room_t  take_handed_o,
  output logic       take_capped_o,
  output logic       take_short_o,

  // Response of an operation
  input logic       answer_valid_i,
  input sch_class_t answer_class_i,
  input sch_room_t  answer_handed_i,
  input op_charge_t answer_charge_i,
  input op_pkts_t   answer_packets_i,

  // One correction per packet sent, in dequeue order
  input logic cor_valid_i,

  // An operation issued and not yet answered
  input logic open_ops_i,

  output logic [      PipeClasses-1:0] room_ok_o,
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

  assign take_room = room_q[take_class_i];
  assign take_negative = take_deficit_i[DeficitWidth-1];
  assign take_above = (take_deficit_i > deficit_t'(take_room));
  assign take_capped_o = !take_negative && take_above;
  assign take_handed_o = take_negative ? '0 :
                         (take_above ? take_room : sch_room_t'(take_deficit_i));

  // ---------------------------------------------------------------------------
  // Answered operations and releases
  // ---------------------------------------------------------------------------
  // Each correction counts one packet sent, and packets are matched to the
  // oldest answered operation one per clock. The first packets of a long
  // service can leave egress before its response returns, so corrections
  // are counted in done_q and wait there until the entry of their own
  // operation reaches the head. An entry is never matched by a correction of
  // a younger operation because both arrive in issue order.
  // After k of n packets the operation has released its charge less
  // (n - k) * MaxCharge, which never exceeds the charge of the packets sent,
  // and the rest at its last packet.
  typedef logic [RoomWidth:0] release_sum_t;

  logic                         release_pop;
  logic                         release_valid;
  sch_release_t                 release_head;
  sch_release_t                 release_push;
  logic         [DoneWidth-1:0] done_q;
  logic                         answer_push;
  logic                         consume;
  op_pkts_t                     sent_q;
  op_pkts_t                     sent_next;
  op_pkts_t                     left;
  logic                         last;
  release_sum_t                 held_back;
  release_sum_t                 total;
  sch_room_t                    released_q;
  logic                         free_valid_q;
  sch_class_t                   free_class_q;
  sch_room_t                    free_amount_q;

  // Multiples of the largest charge, so the release needs no multiplier.
  // Past HoldFull packets the multiple exceeds the cap and so every charge,
  // and the table saturates there to stay within the sum's width.
  localparam int unsigned HoldFull = (PauseCap + MaxCharge - 1) / MaxCharge;

  function automatic release_sum_t hold_table(op_pkts_t packets);
    release_sum_t value;
    value = release_sum_t'(HoldFull * MaxCharge);
    for (int unsigned count = 0; count < HoldFull; count++) begin
      if (packets == op_pkts_t'(count)) begin
        value = release_sum_t'(count * MaxCharge);
      end
    end
    return value;
  endfunction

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

  always_comb begin
    consume   = release_valid && (done_q != '0);
    sent_next = sent_q + op_pkts_t'(1);
    left      = release_head.packets - sent_next;
    last      = (left == '0);
    held_back = hold_table(left);
    if (last) begin
      total = release_sum_t'(release_head.charge);
    end else if (held_back >= release_sum_t'(release_head.charge)) begin
      total = '0;
    end else begin
      total = release_sum_t'(release_head.charge) - held_back;
    end
  end

  assign release_pop = consume && last;

  // The total never exceeds the charge, so its top bit stays clear
  logic unused_total_top;
  assign unused_total_top = total[RoomWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q       <= '0;
      sent_q       <= '0;
      released_q   <= '0;
      free_valid_q <= 1'b0;
    end else begin
      done_q       <= done_q + DoneWidth'(cor_valid_i) - DoneWidth'(consume);
      free_valid_q <= consume;
      if (release_pop) begin
        sent_q     <= '0;
        released_q <= '0;
      end else if (consume) begin
        sent_q     <= sent_next;
        released_q <= sch_room_t'(total);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (consume) begin
      free_class_q  <= release_head.cls;
      free_amount_q <= sch_room_t'(total) - released_q;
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
      if (free_valid_q && (free_class_q == sch_class_t'(cls))) begin
        back_d[cls] = back_d[cls] + free_amount_q;
      end
      room_d[cls] = room_q[cls] + back_q[cls];
      if (take_valid_i && (take_class_i == sch_class_t'(cls))) begin
        room_d[cls] = room_d[cls] - take_handed_o;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Room short of one packet
  // ---------------------------------------------------------------------------
  // The flag is registered from the room after this clock's take, so a
  // selection sees every take up to the clock before it. The three cases of
  // the take are compared in parallel instead of after the subtract.
  typedef logic [RoomWidth+1:0] room_sum_t;

  logic [PipeClasses-1:0] room_short_d;
  logic [PipeClasses-1:0] room_short_q;
  logic [PipeClasses-1:0] room_over;

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      room_sum_t kept;
      room_sum_t after_deficit;
      kept              = room_sum_t'(room_q[cls]) + room_sum_t'(back_q[cls]);
      after_deficit     = kept - room_sum_t'(take_deficit_i[RoomWidth-1:0]);
      room_short_d[cls] = kept < room_sum_t'(MaxCharge);
      if (take_valid_i && (take_class_i == sch_class_t'(cls)) && !take_negative) begin
        if (take_above) begin
          room_short_d[cls] = back_q[cls] < sch_room_t'(MaxCharge);
        end else begin
          room_short_d[cls] = after_deficit < room_sum_t'(MaxCharge);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q       <= '0;
      room_q       <= {PipeClasses{sch_room_t'(PauseCap)}};
      room_short_q <= '0;
    end else begin
      back_q       <= back_d;
      room_q       <= room_d;
      room_short_q <= room_short_d;
    end
  end

  assign room_ok_o    = ~room_short_q;
  assign take_short_o = room_short_q[take_class_i];

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      room_over[cls] = (32'(room_q[cls]) + 32'(back_q[cls])) > PauseCap;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [PipeClasses-1:0] room_short_now;

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      room_short_now[cls] = room_q[cls] < sch_room_t'(MaxCharge);
    end
  end

  `CTM_ASSERT(cap_short_matches_room, room_short_q == room_short_now)
  `CTM_ASSERT(cap_issue_has_room, take_valid_i |-> !room_short_now[take_class_i])
  `CTM_ASSERT(cap_charge_within_handed,
              answer_valid_i |-> (answer_charge_i <= op_charge_t'(answer_handed_i)))
  `CTM_ASSERT(cap_room_bounded, room_over == '0)
  `CTM_ASSERT(cap_done_bounded, done_q < DoneWidth'(1 << (DoneWidth - 1)))
  `CTM_ASSERT(cap_release_in_order, consume |-> (sent_q < release_head.packets))
  `CTM_ASSERT(cap_release_monotonic, consume |-> (sch_room_t'(total) >= released_q))
  `CTM_ASSERT(cap_correction_owned, cor_valid_i |-> (open_ops_i || (release_count_o != '0)))
  `CTM_ASSERT(cap_no_stray_corrections, (!open_ops_i && (release_count_o == '0)) |-> (done_q == '0))
  `CTM_COVER(cap_correction_early, cor_valid_i && (release_count_o == '0))

endmodule
