// =============================================================================
// ctm_bufm_stack.sv : free-stack requests to link memory
// =============================================================================

`include "ctm_assert.svh"

module ctm_bufm_stack
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Channel requests
  input  logic        [NumChannels-1:0] spill_req_i,
  input  logic        [NumChannels-1:0] refill_req_i,
  input  node_index_t [NumChannels-1:0] top_i,
  input  node_index_t [NumChannels-1:0] spill_index_i,
  output logic        [NumChannels-1:0] grant_o,
  output logic        [NumChannels-1:0] rsp_valid_o,

  // Link memory, one port per channel group
  output logic         [StackPorts-1:0] lnk_req_valid_o,
  output lnk_aux_req_t [StackPorts-1:0] lnk_req_o,
  input  logic         [StackPorts-1:0] lnk_req_ready_i,
  input  logic         [StackPorts-1:0] lnk_rsp_valid_i
);

  localparam int unsigned PortChans = NumChannels / StackPorts;

  if (PortChans * StackPorts != NumChannels) begin : g_group_check
    $error("ctm_bufm_stack: the stack ports must share the channels evenly");
  end

  logic [NumChannels-1:0] stack_req;

  assign stack_req = spill_req_i | refill_req_i;

  logic [StackPorts-1:0][NumChannels-1:0] port_grant;
  logic [StackPorts-1:0][NumChannels-1:0] port_rsp;

  // ---------------------------------------------------------------------------
  // Free stack requests, one per clock on each port
  // ---------------------------------------------------------------------------
  // Each port serves a fixed group of channels, so the operations of one
  // channel stay in order and two ports never reach the same bank. The
  // round-robin grant of a port is registered and used in the next clock, so
  // the requests of its channels never reach a cache count in the clock they
  // are raised. The granted channel checks its own request again when the
  // grant is used, and a grant whose request has gone lapses.
  for (genvar port = 0; port < StackPorts; port++) begin : g_port
    logic         [        NumChannels-1:0] member;
    logic         [        NumChannels-1:0] port_req;
    logic         [        NumChannels-1:0] stack_pick;
    logic                                   stack_pick_valid;
    chan_t                                  stack_pick_chan;
    logic         [        NumChannels-1:0] stack_grant_q;
    chan_t                                  stack_chan_q;
    logic                                   stack_grant_valid_q;
    logic                                   stack_load;
    logic                                   stack_spill;
    logic                                   stack_refill;
    logic                                   stack_go;
    logic                                   lnk_load;
    logic                                   lnk_req_valid_q;
    lnk_aux_req_t                           lnk_req_q;
    logic                                   pend_full;
    logic         [$clog2(PortChans+1)-1:0] pend_count;
    logic                                   pend_empty;
    chan_t                                  pend_chan;
    chan_t                                  stack_last_q;

    always_comb begin
      for (int unsigned chan = 0; chan < NumChannels; chan++) begin
        member[chan] = ((chan % StackPorts) == port);
      end
    end

    assign port_req         = stack_req & member;
    assign lnk_load         = !lnk_req_valid_q || lnk_req_ready_i[port];
    assign stack_spill      = spill_req_i[stack_chan_q];
    assign stack_refill     = refill_req_i[stack_chan_q];
    assign stack_go         = stack_grant_valid_q && lnk_load && (stack_spill || stack_refill);
    assign stack_load       = !stack_grant_valid_q || lnk_load;
    assign port_grant[port] = (stack_grant_valid_q && lnk_load) ? stack_grant_q : '0;

    // Round robin from the channel after the last grant
    always_comb begin
      stack_pick       = '0;
      stack_pick_chan  = '0;
      stack_pick_valid = 1'b0;
      for (int unsigned offset = 1; offset <= NumChannels; offset++) begin
        chan_t candidate;
        candidate = stack_last_q + chan_t'(offset);
        if (!stack_pick_valid && port_req[candidate]) begin
          stack_pick_valid      = 1'b1;
          stack_pick_chan       = candidate;
          stack_pick[candidate] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stack_grant_valid_q <= 1'b0;
        stack_grant_q       <= '0;
        stack_chan_q        <= chan_t'(port);
        stack_last_q        <= chan_t'(NumChannels - StackPorts + port);
      end else if (stack_load) begin
        stack_grant_valid_q <= stack_pick_valid;
        stack_grant_q       <= stack_pick;
        if (stack_pick_valid) begin
          stack_chan_q <= stack_pick_chan;
          stack_last_q <= stack_pick_chan;
        end
      end
    end

    // Link request of the grant in use
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lnk_req_valid_q <= 1'b0;
      end else if (lnk_load) begin
        lnk_req_valid_q <= stack_go;
      end
    end

    always_ff @(posedge clk_i) begin
      if (stack_go) begin
        lnk_req_q.write <= stack_spill;
        if (stack_spill) begin
          lnk_req_q.node <= {stack_chan_q, spill_index_i[stack_chan_q]};
          lnk_req_q.next <= {stack_chan_q, top_i[stack_chan_q]};
        end else begin
          lnk_req_q.node <= {stack_chan_q, top_i[stack_chan_q]};
          lnk_req_q.next <= '0;
        end
      end
    end

    assign lnk_req_valid_o[port] = lnk_req_valid_q;
    assign lnk_req_o[port]       = lnk_req_q;

    // Pop reads in flight, in request order. A channel has at most one, so the
    // queue never fills.
    ctm_fifo #(
      .Depth(PortChans),
      .Width(ChanWidth)
    ) u_pend (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (stack_go && stack_refill),
      .push_data_i(stack_chan_q),
      .full_o     (pend_full),
      .pop_i      (lnk_rsp_valid_i[port]),
      .pop_data_o (pend_chan),
      .empty_o    (pend_empty),
      .count_o    (pend_count)
    );

    always_comb begin
      port_rsp[port]            = '0;
      port_rsp[port][pend_chan] = lnk_rsp_valid_i[port];
    end

    // Assertions
    logic lnk_req_stall;

    assign lnk_req_stall = lnk_req_valid_q && !lnk_req_ready_i[port];

`ifndef SYNTHESIS
    // A refused request is held. The check keeps its own copy in flops,
    // because Verilator samples $stable wrongly inside a generate loop.
    logic         held_q;
    lnk_aux_req_t held_req_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= 1'b0;
      end else begin
        held_q <= lnk_req_stall;
      end
    end

    always_ff @(posedge clk_i) begin
      held_req_q <= lnk_req_q;
    end

    `CTM_ASSERT(bufm_lnk_hold, held_q |-> lnk_req_valid_q && (lnk_req_q == held_req_q))
`endif
    `CTM_ASSERT(bufm_rsp_expected, lnk_rsp_valid_i[port] |-> !pend_empty)
    `CTM_ASSERT(bufm_pend_room, !pend_full || !stack_go || !stack_refill)
    `CTM_ASSERT(bufm_stack_grant_onehot, $onehot0(stack_grant_q))
    `CTM_ASSERT(bufm_stack_grant_chan, !stack_grant_valid_q || stack_grant_q[stack_chan_q])
    `CTM_ASSERT(bufm_stack_pick_requested, (stack_pick & ~port_req) == '0)
    `CTM_ASSERT(bufm_stack_grant_member, (stack_grant_q & ~member) == '0)
    `CTM_ASSERT(bufm_stack_go_requested,
                stack_go |-> stack_req[stack_chan_q] && member[stack_chan_q])
    `CTM_ASSERT(bufm_lnk_req_member,
                lnk_req_valid_o[port] |-> member[node_chan(lnk_req_o[port].node)])
    `CTM_COVER(bufm_stack_grant_lapsed, stack_grant_valid_q && lnk_load && !stack_go)
    `CTM_COVER(bufm_pend_many, pend_count > 1)
  end

  // ---------------------------------------------------------------------------
  // Grants and responses of all ports
  // ---------------------------------------------------------------------------
  always_comb begin
    grant_o     = '0;
    rsp_valid_o = '0;
    for (int unsigned port = 0; port < StackPorts; port++) begin
      grant_o |= port_grant[port];
      rsp_valid_o |= port_rsp[port];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The grants of two ports never meet, and no two ports address one
  // link-memory bank in a clock
  chan_t [StackPorts-1:0] req_chan;
  logic                   grant_overlap;
  logic                   bank_overlap;

  always_comb begin
    grant_overlap = 1'b0;
    bank_overlap  = 1'b0;
    for (int unsigned port = 0; port < StackPorts; port++) begin
      req_chan[port] = node_chan(lnk_req_o[port].node);
    end
    for (int unsigned port = 0; port < StackPorts; port++) begin
      for (int unsigned other = port + 1; other < StackPorts; other++) begin
        grant_overlap |= (port_grant[port] & port_grant[other]) != '0;
        bank_overlap |= lnk_req_valid_o[port] && lnk_req_valid_o[other] &&
                        (req_chan[port] == req_chan[other]);
      end
    end
  end

  `CTM_ASSERT(bufm_stack_grants_apart, !grant_overlap)
  `CTM_ASSERT(bufm_stack_one_per_bank, !bank_overlap)
  `CTM_COVER(bufm_stack_ports_busy, &lnk_req_valid_o)

endmodule
