// =============================================================================
// ctm_sch_arb.sv : class and port selection for one pipe
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_arb
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input sch_class_cfg_t   [ PipeClasses-1:0]       cls_cfg_i,
  input logic             [PortsPerPipe-1:0][15:0] port_credit_cfg_i,
  input logic             [ PipeClasses-1:0]       pause_i,
  input logic             [PortsPerPipe-1:0]       credit_pulse_i,
  input logic             [ PipeClasses-1:0]       class_hold_i,
  input logic             [ PipeClasses-1:0]       room_ok_i,
  input logic             [PortsPerPipe-1:0]       port_hold_i,
  input logic             [ PipeClasses-1:0]       class_spent_i,
  input sch_shape_limit_t [ PipeClasses-1:0]       class_limit_i,
  input sch_shape_limit_t [PortsPerPipe-1:0]       port_limit_i,

  input logic       [PipeClasses-1:0] a_nonempty_i,
  input logic       [PipeClasses-1:0] a_pending_i,
  input sch_round_t [PipeClasses-1:0] a_tag_i,
  input logic       [PipeClasses-1:0] b_nonempty_i,
  input logic       [PipeClasses-1:0] b_pending_i,
  input sch_round_t [PipeClasses-1:0] b_tag_i,
  input logic       [PipeClasses-1:0] front_i,

  input  logic                         issue_ok_i,
  output logic                         issue_o,
  output sch_class_t                   issue_class_o,
  output logic                         issue_from_b_o,
  output sch_round_t [PipeClasses-1:0] round_o,
  output sch_round_t [PipeClasses-1:0] round_next_o,
  output logic       [PipeClasses-1:0] window_issue_o,

  input logic         reserve_valid_i,
  input logic         reserve_port_i,
  input sch_reserve_t reserve_i,

  input logic       cancel_valid_i,
  input sch_class_t cancel_class_i,
  input logic       cancel_parity_i,

  input logic         done_valid_i,
  input sch_class_t   done_class_i,
  input sch_round_t   done_tag_i,
  input op_charge_t   done_charge_i,
  input sch_reserve_t done_reserve_i,
  input sch_reserve_t done_consumed_i,

  input logic                        cor_valid_i,
  input sch_class_t                  cor_class_i,
  input logic signed [CorrWidth-1:0] cor_delta_i
);

  typedef logic [ClassWidth-1:0] class_idx_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  sch_round_t          [ PipeClasses-1:0]      round_q;
  sch_inflight_count_t [ PipeClasses-1:0][1:0] inflight_q;
  sch_class_def_t      [ PipeClasses-1:0]      class_def_q;
  sch_balance_t        [PortsPerPipe-1:0]      balance_q;
  class_idx_t          [PortsPerPipe-1:0]      wrr_ptr_q;
  logic                                        last_port_q;
  logic                [ PipeClasses-1:0]      pause_q;
  logic                [PortsPerPipe-1:0]      credit_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_q        <= '0;
      credit_pulse_q <= '0;
    end else begin
      pause_q        <= pause_i;
      credit_pulse_q <= credit_pulse_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Shaper selection window
  // ---------------------------------------------------------------------------
  // A selection reaches the token counts with its reservation in the fifth
  // clock after it. The selections of the four clocks between are kept as
  // one-hot class masks, the first decoded from the registered selection, and
  // a shaper holds its class or port while its limit of them is reached.
  logic                                           issued_q;
  sch_class_t                                     issued_class_q;
  logic       [ ShapeWindow-1:0][PipeClasses-1:0] window_mask;
  logic       [ ShapeWindow-1:1][PipeClasses-1:0] window_mask_q;
  logic       [ PipeClasses-1:0]                  class_window;
  logic       [PortsPerPipe-1:0]                  port_window;

  function automatic logic window_full(logic [ShapeWindow-1:0] seen, sch_shape_limit_t limit);
    int unsigned count;
    count = 0;
    for (int unsigned stage = 0; stage < ShapeWindow; stage++) begin
      count += 32'(seen[stage]);
    end
    return (limit != '0) && (count >= 32'(limit));
  endfunction

  always_comb begin
    window_mask[0]                 = '0;
    window_mask[0][issued_class_q] = issued_q;
    for (int unsigned stage = 1; stage < ShapeWindow; stage++) begin
      window_mask[stage] = window_mask_q[stage];
    end
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      logic [ShapeWindow-1:0] seen;
      for (int unsigned stage = 0; stage < ShapeWindow; stage++) begin
        seen[stage] = window_mask[stage][cls];
      end
      class_window[cls] = window_full(seen, class_limit_i[cls]);
    end
    for (int unsigned port = 0; port < PortsPerPipe; port++) begin
      logic [ShapeWindow-1:0] seen;
      for (int unsigned stage = 0; stage < ShapeWindow; stage++) begin
        seen[stage] = |window_mask[stage][port*NumClasses+:NumClasses];
      end
      port_window[port] = window_full(seen, port_limit_i[port]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_mask_q <= '0;
    end else begin
      for (int unsigned stage = 1; stage < ShapeWindow; stage++) begin
        window_mask_q[stage] <= window_mask[stage-1];
      end
    end
  end

  assign window_issue_o = window_mask[2];

  // ---------------------------------------------------------------------------
  // Selections not yet in the room
  // ---------------------------------------------------------------------------
  // The take of a selection reaches the room flag four clocks after it. A class
  // with two selections in the three clocks before is not selected again, so a
  // service that finds its room short at issue is the youngest of its class.
  logic [PipeClasses-1:0] room_blind;

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      logic [2:0] seen;
      for (int unsigned stage = 0; stage < 3; stage++) begin
        seen[stage] = window_mask[stage][cls];
      end
      room_blind[cls] = $countones(seen) >= 2;
    end
  end

  // ---------------------------------------------------------------------------
  // Class readiness
  // ---------------------------------------------------------------------------
  // Each class counts rounds modulo four. List elements of the current round
  // and of the previous one (queues still finishing their round) can be taken.
  // The class moves to the next round only when no operation of the previous
  // round is in flight, so no queue runs more than one round ahead of another.
  logic [PipeClasses-1:0] avail_a;
  logic [PipeClasses-1:0] avail_b;
  logic [PipeClasses-1:0] settled;
  logic [PipeClasses-1:0] ready;
  logic [PipeClasses-1:0] flip;
  logic [PipeClasses-1:0] backlogged;
  logic [PipeClasses-1:0] positive;
  logic [PipeClasses-1:0] strict;
  logic [PipeClasses-1:0] blocked;
  logic [PipeClasses-1:0] held;

  function automatic logic tag_open(sch_round_t tag, sch_round_t round);
    return (tag == round) || (tag == round - sch_round_t'(1));
  endfunction

  // A class may move to the next round and take an element of it in the same
  // clock, so a round boundary costs no issue slot. Both rounds are looked at
  // in parallel. An operation is counted in flight one clock after its issue,
  // so the issue of the last clock also holds the round.
  sch_round_t [PipeClasses-1:0] round_eff;
  logic                         issued_parity_q;

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      logic       now_a;
      logic       now_b;
      logic       next_a;
      logic       next_b;
      logic       previous_parity;
      logic       issued_here;
      sch_round_t next_round;
      previous_parity = !round_q[cls][0];
      next_round = round_q[cls] + sch_round_t'(1);
      issued_here = issued_q && (issued_class_q == sch_class_t'(cls));
      now_a = a_nonempty_i[cls] && tag_open(a_tag_i[cls], round_q[cls]);
      now_b = b_nonempty_i[cls] && tag_open(b_tag_i[cls], round_q[cls]);
      next_a = a_nonempty_i[cls] && tag_open(a_tag_i[cls], next_round);
      next_b = b_nonempty_i[cls] && tag_open(b_tag_i[cls], next_round);
      settled[cls] = !a_pending_i[cls] && !b_pending_i[cls];
      flip[cls]       = settled[cls] && !now_a && !now_b &&
                        (a_nonempty_i[cls] || b_nonempty_i[cls]) &&
                        (inflight_q[cls][previous_parity] == '0) &&
                        !(issued_here && (issued_parity_q == previous_parity));
      round_eff[cls] = flip[cls] ? next_round : round_q[cls];
      avail_a[cls] = flip[cls] ? next_a : now_a;
      avail_b[cls] = flip[cls] ? next_b : now_b;
      blocked[cls] = class_hold_i[cls] || class_window[cls] || !room_ok_i[cls] || room_blind[cls];
      ready[cls]      = settled[cls] && (avail_a[cls] || avail_b[cls]) && !pause_q[cls] &&
                        !blocked[cls] && !front_i[cls];
      backlogged[cls] = a_nonempty_i[cls] || b_nonempty_i[cls] || issued_here ||
                        (inflight_q[cls][0] != '0) || (inflight_q[cls][1] != '0);
      held[cls] = backlogged[cls] && !pause_q[cls] && class_spent_i[cls];
      positive[cls] = !class_def_q[cls][ClassDefWidth-1] && (class_def_q[cls] != '0);
      strict[cls] = cls_cfg_i[cls].strict;
    end
  end

  // ---------------------------------------------------------------------------
  // Port credits
  // ---------------------------------------------------------------------------
  // The balance is in wire bytes and a port is served while it is below its
  // PortCredit of 64-byte credits
  logic [PortsPerPipe-1:0] credit_ok;

  always_comb begin
    for (int unsigned port = 0; port < PortsPerPipe; port++) begin
      sch_balance_t limit;
      limit = sch_balance_t'({port_credit_cfg_i[port], 6'b000000});
      credit_ok[port] = !port_hold_i[port] && !port_window[port] &&
                        ((port_credit_cfg_i[port] == '0) || (balance_q[port] < limit));
    end
  end

  // ---------------------------------------------------------------------------
  // Class choice per port
  // ---------------------------------------------------------------------------
  // Strict classes go first, highest number first. A strict class that only
  // waits for its head to reload or for pause room holds off every lower class.
  // Weighted classes with a positive deficit are taken round robin; when none
  // is positive but one is ready, every backlogged weighted class is refilled.
  logic       [PortsPerPipe-1:0] port_has;
  logic       [PortsPerPipe-1:0] port_weighted;
  class_idx_t [PortsPerPipe-1:0] port_class;
  logic       [PortsPerPipe-1:0] refill;

  always_comb begin
    for (int unsigned port = 0; port < PortsPerPipe; port++) begin
      logic found_strict;
      logic found_wrr;
      logic any_wrr_ready;
      logic any_blocking;
      logic wait_strict;
      wait_strict         = 1'b0;
      found_strict        = 1'b0;
      found_wrr           = 1'b0;
      any_wrr_ready       = 1'b0;
      any_blocking        = 1'b0;
      port_class[port]    = '0;
      port_weighted[port] = 1'b0;

      for (int cls = NumClasses - 1; cls >= 0; cls--) begin
        sch_class_t idx;
        idx = sch_class_t'(port * NumClasses + unsigned'(cls));
        if (!found_strict && !wait_strict && ready[idx] && strict[idx]) begin
          found_strict     = 1'b1;
          port_class[port] = class_idx_t'(cls);
        end
        if (!found_strict && strict[idx] && !ready[idx] && !pause_q[idx] && !class_hold_i[idx] &&
            !class_window[idx] &&
            (!settled[idx] || !room_ok_i[idx] || room_blind[idx] || front_i[idx]) &&
            (a_nonempty_i[idx] || b_nonempty_i[idx])) begin
          wait_strict = 1'b1;
        end
        if (ready[idx] && !strict[idx]) begin
          any_wrr_ready = 1'b1;
        end
        if (!strict[idx] && backlogged[idx] && !pause_q[idx] && !class_hold_i[idx] &&
            !class_window[idx] && positive[idx]) begin
          any_blocking = 1'b1;
        end
      end

      for (int unsigned offset = 1; offset <= NumClasses; offset++) begin
        class_idx_t cls;
        sch_class_t idx;
        cls = wrr_ptr_q[port] + class_idx_t'(offset);
        idx = {port[0], cls};
        if (!found_strict && !wait_strict && !found_wrr && ready[idx] && !strict[idx] &&
            positive[idx]) begin
          found_wrr           = 1'b1;
          port_class[port]    = cls;
          port_weighted[port] = 1'b1;
        end
      end

      port_has[port] = issue_ok_i && credit_ok[port] && (found_strict || found_wrr);
      refill[port]   = any_wrr_ready && !any_blocking;
    end
  end

  // ---------------------------------------------------------------------------
  // Port choice
  // ---------------------------------------------------------------------------
  logic issue_port;
  logic issue_parity;

  always_comb begin
    if (port_has[0] && port_has[1]) begin
      issue_port = !last_port_q;
    end else begin
      issue_port = port_has[1];
    end
  end

  assign issue_o        = |port_has;
  assign issue_class_o  = {issue_port, port_class[issue_port]};
  assign issue_from_b_o = avail_b[issue_class_o];
  assign issue_parity   = issue_from_b_o ? b_tag_i[issue_class_o][0] : a_tag_i[issue_class_o][0];
  assign round_o        = round_q;

  // ---------------------------------------------------------------------------
  // Class state update
  // ---------------------------------------------------------------------------
  sch_round_t          [PipeClasses-1:0]      round_d;
  sch_inflight_count_t [PipeClasses-1:0][1:0] inflight_d;
  sch_class_def_t      [PipeClasses-1:0]      class_def_d;

  assign round_next_o = round_d;

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      logic           port;
      sch_class_def_t charge;
      sch_class_def_t delta;
      sch_class_def_t grant;
      logic           below_cap;
      port = cls >= NumClasses;
      charge = (done_valid_i && (done_class_i == sch_class_t'(cls))) ?
               sch_class_def_t'(done_charge_i) : '0;
      delta  = (cor_valid_i && (cor_class_i == sch_class_t'(cls))) ?
               sch_class_def_t'(cor_delta_i) : '0;
      grant = sch_class_def_t'({
        (cls_cfg_i[cls].weight == '0) ? 8'd1 : cls_cfg_i[cls].weight, ClassUnitShift'(0)
      });

      round_d[cls] = round_eff[cls];
      for (int unsigned parity = 0; parity < 2; parity++) begin
        inflight_d[cls][parity] = inflight_q[cls][parity] +
            sch_inflight_count_t'(issued_q && (issued_class_q == sch_class_t'(cls)) &&
                                  (issued_parity_q == parity[0])) -
            sch_inflight_count_t'(done_valid_i && (done_class_i == sch_class_t'(cls)) &&
                                  (done_tag_i[0] == parity[0])) -
            sch_inflight_count_t'(cancel_valid_i && (cancel_class_i == sch_class_t'(cls)) &&
                                  (cancel_parity_i == parity[0]));
      end
      // Strict classes keep no deficit, so a class made weighted starts at zero.
      // A class whose shaper is spent even without its reservations keeps its
      // balance at a refill and receives no weight. A class that its shaper
      // holds back can miss many refills while it still has balance, so it
      // only gains weight while its balance is below the largest service.
      class_def_d[cls] = class_def_q[cls] - charge - delta;
      below_cap        = $signed(class_def_q[cls]) < $signed(sch_class_def_t'(ClassBalanceCap));
      if (strict[cls]) begin
        class_def_d[cls] = '0;
      end else if (refill[port] && !held[cls]) begin
        if (backlogged[cls] && !pause_q[cls]) begin
          if (below_cap) begin
            class_def_d[cls] = class_def_d[cls] + grant;
          end
        end else if (!class_def_d[cls][ClassDefWidth-1]) begin
          class_def_d[cls] = '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port state update
  // ---------------------------------------------------------------------------
  // The balance holds the reservations of services in flight, plus the wire
  // bytes consumed by responses and corrections, less 64 bytes per credit
  // returned. It is kept whatever PortCredit holds, which only opens or shuts
  // the gate, so a PortCredit write never leaves an offset behind. Responses,
  // corrections and credit returns are summed into one register per port a
  // clock ahead, so the balance takes a four-input add.
  typedef logic signed [BalanceWidth+1:0] balance_sum_t;

  localparam sch_balance_t BalanceMax = sch_balance_t'({1'b0, {(BalanceWidth - 1) {1'b1}}});
  localparam sch_balance_t BalanceMin = sch_balance_t'({1'b1, {(BalanceWidth - 1) {1'b0}}});

  sch_balance_t [PortsPerPipe-1:0] balance_d;
  balance_sum_t [PortsPerPipe-1:0] balance_sum;
  logic         [PortsPerPipe-1:0] balance_clamp;
  sch_balance_t [PortsPerPipe-1:0] settle_d;
  sch_balance_t [PortsPerPipe-1:0] settle_q;

  always_comb begin
    for (int unsigned port = 0; port < PortsPerPipe; port++) begin
      settle_d[port] = '0;
      if (credit_pulse_q[port]) begin
        settle_d[port] = -sch_balance_t'(CreditBytes);
      end
      if (cor_valid_i && (cor_class_i[PipeClassWidth-1] == port[0])) begin
        settle_d[port] = settle_d[port] + sch_balance_t'(cor_delta_i);
      end
      if (done_valid_i && (done_class_i[PipeClassWidth-1] == port[0])) begin
        settle_d[port] = settle_d[port] - sch_balance_t'({1'b0, done_reserve_i}) +
                         sch_balance_t'({1'b0, done_consumed_i});
      end

      balance_sum[port] = balance_sum_t'(balance_q[port]) + balance_sum_t'(settle_q[port]);
      if (reserve_valid_i && (reserve_port_i == port[0])) begin
        balance_sum[port] = balance_sum[port] + balance_sum_t'({1'b0, reserve_i});
      end

      // Saturate so that a MAC that stops pulsing cannot wrap the balance
      balance_clamp[port] = (balance_sum[port][BalanceWidth+1:BalanceWidth-1] != 3'b000) &&
                            (balance_sum[port][BalanceWidth+1:BalanceWidth-1] != 3'b111);
      if (!balance_clamp[port]) begin
        balance_d[port] = sch_balance_t'(balance_sum[port]);
      end else if (balance_sum[port][BalanceWidth+1]) begin
        balance_d[port] = BalanceMin;
      end else begin
        balance_d[port] = BalanceMax;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= settle_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q         <= '0;
      inflight_q      <= '0;
      class_def_q     <= '0;
      balance_q       <= '0;
      wrr_ptr_q       <= '0;
      last_port_q     <= 1'b0;
      issued_q        <= 1'b0;
      issued_class_q  <= '0;
      issued_parity_q <= 1'b0;
    end else begin
      issued_q    <= issue_o;
      round_q     <= round_d;
      inflight_q  <= inflight_d;
      class_def_q <= class_def_d;
      balance_q   <= balance_d;
      if (issue_o) begin
        issued_class_q  <= issue_class_o;
        issued_parity_q <= issue_parity;
        last_port_q     <= issue_port;
        if (port_weighted[issue_port]) begin
          wrr_ptr_q[issue_port] <= port_class[issue_port];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // No class balance comes near the end of its range
  logic [PipeClasses-1:0] balance_far;

  // A port balance saturates only while its credits are off
  logic [PortsPerPipe-1:0] port_clamp_on;

  always_comb begin
    for (int unsigned port = 0; port < PortsPerPipe; port++) begin
      port_clamp_on[port] = balance_clamp[port] && (port_credit_cfg_i[port] != '0);
    end
  end

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      balance_far[cls] = class_def_q[cls][ClassDefWidth-1] != class_def_q[cls][ClassDefWidth-2];
    end
  end

  logic issue_below_credit;

  assign issue_below_credit = balance_q[issue_port] <
                              sch_balance_t'({port_credit_cfg_i[issue_port], 6'b000000});

  `CTM_ASSERT(arb_issue_ready, issue_o |-> ready[issue_class_o])
  `CTM_ASSERT(arb_done_has_inflight,
              done_valid_i |-> (inflight_q[done_class_i][done_tag_i[0]] != '0))
  `CTM_ASSERT(arb_done_tag_open, done_valid_i |-> tag_open(done_tag_i, round_q[done_class_i]))
  `CTM_ASSERT(arb_cancel_has_inflight,
              cancel_valid_i |-> (inflight_q[cancel_class_i][cancel_parity_i] != '0))
  `CTM_ASSERT(arb_no_issue_at_cancel, cancel_valid_i |-> !issue_o)
  `CTM_ASSERT(arb_no_flip_with_inflight, (flip & ~settled) == '0)
  `CTM_ASSERT(arb_window_one_hot, $onehot0(window_mask[0]))
  `CTM_ASSERT(arb_window_within_limit, issue_o |-> !class_window[issue_class_o])
  `CTM_ASSERT(arb_balance_bounded, balance_far == '0)
  `CTM_ASSERT(arb_port_balance_bounded, port_clamp_on == '0)
  `CTM_ASSERT(arb_credit_issue_below_limit,
              issue_o && (port_credit_cfg_i[issue_port] != '0) |-> issue_below_credit)
  `CTM_ASSERT(arb_window_port_within_limit,
              issue_o |-> !port_window[issue_class_o[PipeClassWidth-1]])
  `CTM_ASSERT_KNOWN(arb_issue_known, issue_o)

endmodule
