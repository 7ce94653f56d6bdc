// =============================================================================
// ctm_sch_backlog.sv : queue activation from backlog events
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_backlog
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic            bl_valid_i,
  input sch_pipe_queue_t bl_queue_i,
  input logic            hit_i,

  input logic     [PortsPerPipe-1:0] set_i,
  input sch_ecc_t [PortsPerPipe-1:0] set_ecc_i,
  input logic     [PortsPerPipe-1:0] clr_i,
  input sch_ecc_t [PortsPerPipe-1:0] clr_ecc_i,

  input logic                              leave_i,
  input logic                              rejoin_i,
  input sch_pipe_queue_t                   rsp_queue_i,
  input logic                              rsp_epoch_i,
  input sch_round_t      [PipeClasses-1:0] round_i,

  output logic            b1_valid_o,
  output sch_pipe_queue_t b1_queue_o,
  output logic            b1_set_o,
  output logic            activate_o,
  output logic            ecc_valid_o,
  output sch_ecc_t        ecc_o,

  output logic       a_push_o,
  output sch_class_t a_push_class_o,
  output sch_elem_t  a_push_elem_o
);

  // ---------------------------------------------------------------------------
  // Leaves of the last two clocks
  // ---------------------------------------------------------------------------
  logic            r2_leave_q;
  sch_pipe_queue_t r2_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_leave_q <= 1'b0;
    end else begin
      r2_leave_q <= leave_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (leave_i) begin
      r2_queue_q <= rsp_queue_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Backlog stage 0 and 1: activation
  // ---------------------------------------------------------------------------
  // The active flag is act_set xor act_clr, with act_set written by activation
  // and act_clr by a response that leaves, so each RAM has one writer. Writes
  // of the last two clocks are forwarded because the read was issued earlier.
  logic            b1_valid_q;
  sch_pipe_queue_t b1_queue_q;
  logic            b1_set;
  logic            b1_active;
  logic            b1_activate;
  logic            b1_fwd_leave;
  logic            b2_valid_q;
  sch_pipe_queue_t b2_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= bl_valid_i;
      b2_valid_q <= b1_activate;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bl_valid_i) begin
      b1_queue_q <= bl_queue_i;
    end
    if (b1_activate) begin
      b2_queue_q <= b1_queue_q;
    end
  end

  // A flag with a double error is taken as active, so no second list entry
  // is made for the queue
  sch_ecc_t b1_ecc;

  assign b1_ecc      = set_ecc_i[b1_queue_q.port] | clr_ecc_i[b1_queue_q.port];
  assign ecc_valid_o = b1_valid_q && (b1_ecc.single || b1_ecc.double);
  assign ecc_o       = b1_ecc;

  always_comb begin
    b1_set = set_i[b1_queue_q.port];
    b1_fwd_leave = (leave_i && (rsp_queue_i == b1_queue_q)) ||
                   (r2_leave_q && (r2_queue_q == b1_queue_q));
    if (b2_valid_q && (b2_queue_q == b1_queue_q)) begin
      b1_active = 1'b1;
    end else if (b1_fwd_leave) begin
      b1_active = 1'b0;
    end else begin
      b1_active = (b1_set ^ clr_i[b1_queue_q.port]) || b1_ecc.double;
    end
    b1_activate = b1_valid_q && !hit_i && !b1_active;
  end

  assign b1_valid_o = b1_valid_q;
  assign b1_queue_o = b1_queue_q;
  assign b1_set_o   = b1_set;
  assign activate_o = b1_activate;

  // ---------------------------------------------------------------------------
  // List A push
  // ---------------------------------------------------------------------------
  assign a_push_o = b1_activate || rejoin_i;
  assign a_push_class_o         = b1_activate ? {b1_queue_q.port, b1_queue_q.cls} :
                                                {rsp_queue_i.port, rsp_queue_i.cls};
  assign a_push_elem_o.index = b1_activate ? b1_queue_q.index : rsp_queue_i.index;
  assign a_push_elem_o.meta.tag = round_i[a_push_class_o];
  assign a_push_elem_o.meta.mode = ModeNewRound;
  assign a_push_elem_o.meta.epoch = b1_activate ? !b1_set : rsp_epoch_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(sch_one_list_a_push, !(b1_activate && rejoin_i))

endmodule
