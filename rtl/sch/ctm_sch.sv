// =============================================================================
// ctm_sch.sv : dequeue scheduler, DWRR per port and class
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  // Only the class, port credit, shaper and overhead fields are used here
  // verilator lint_off UNUSEDSIGNAL
  input cfg_t cfg_i,
  // verilator lint_on UNUSEDSIGNAL

  input  logic         [NumPipes-1:0] bl_valid_i,
  input  queue_t       [NumPipes-1:0] bl_queue_i,
  output logic         [NumPipes-1:0] op_valid_o,
  output deq_op_t      [NumPipes-1:0] op_o,
  input  logic         [NumPipes-1:0] op_ready_i,
  input  logic         [NumPipes-1:0] rsp_valid_i,
  input  deq_rsp_t     [NumPipes-1:0] rsp_i,
  input  logic         [NumPipes-1:0] cor_valid_i,
  input  deficit_cor_t [NumPipes-1:0] cor_i,

  input logic [NumGroups-1:0] pfc_pause_i,
  input logic [ NumPorts-1:0] port_credit_i,

  input  logic            tab_req_valid_i,
  input  tab_req_t        tab_req_i,
  output logic            tab_req_ready_o,
  output logic            tab_rsp_valid_o,
  output logic     [31:0] tab_rsp_o,

  output logic      init_done_o,
  output logic      err_valid_o,
  output err_evt_t  err_o,
  output evt_lost_t err_lost_o
);

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // Registered once, so that every decision of a clock sees one set
  sch_class_cfg_t [NumGroups-1:0] cls_cfg_q;
  sch_port_cfg_t  [ NumPorts-1:0] port_cfg_q;
  logic           [          7:0] overhead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_cfg_q  <= '0;
      port_cfg_q <= '0;
      overhead_q <= 8'(WireOverhead);
    end else begin
      for (int unsigned group = 0; group < NumGroups; group++) begin
        cls_cfg_q[group].weight <= cfg_i.cls[group].weight;
        cls_cfg_q[group].strict <= cfg_i.cls[group].strict;
        cls_cfg_q[group].rate   <= cfg_i.shape_rate[group];
        cls_cfg_q[group].burst  <= cfg_i.shape_burst[group];
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        port_cfg_q[port].credit <= cfg_i.port_credit[port];
        port_cfg_q[port].rate   <= cfg_i.port_rate[port];
        port_cfg_q[port].burst  <= cfg_i.port_burst[port];
      end
      overhead_q <= cfg_i.wire_overhead;
    end
  end

  // ---------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------
  // One request at a time: the RAM access runs the clock after acceptance, the
  // read word is captured the clock after that, and the response follows.
  typedef enum logic [1:0] {
    TabIdle    = 2'd0,
    TabAccess  = 2'd1,
    TabCapture = 2'd2,
    TabRespond = 2'd3
  } tab_state_e;

  tab_state_e             tab_state_q;
  logic                   tab_write_q;
  logic                   tab_hit_q;
  pipe_t                  tab_pipe_q;
  logic                   tab_port_q;
  sch_port_queue_t        tab_addr_q;
  quantum_t               tab_wdata_q;
  logic            [31:0] tab_rsp_q;
  logic                   tab_accept;
  logic                   tab_hit;
  queue_t                 tab_queue;

  logic     [NumPipes-1:0] pipe_init_done;
  quantum_t [NumPipes-1:0] pipe_tab_rdata;

  assign tab_req_ready_o = (&pipe_init_done) && (tab_state_q == TabIdle);
  assign tab_accept      = tab_req_valid_i && tab_req_ready_o;
  assign tab_queue       = queue_t'(tab_req_i.index);
  assign tab_hit         = (tab_req_i.table_id == TabQuantum) && (32'(tab_req_i.index) < NumQueues);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_state_q <= TabIdle;
      tab_rsp_q   <= '0;
    end else begin
      case (tab_state_q)
        TabIdle:   if (tab_accept) tab_state_q <= TabAccess;
        TabAccess: tab_state_q <= TabCapture;
        TabCapture: begin
          tab_state_q <= TabRespond;
          tab_rsp_q   <= (tab_hit_q && !tab_write_q) ? 32'(pipe_tab_rdata[tab_pipe_q]) : '0;
        end
        default:   tab_state_q <= TabIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (tab_accept) begin
      tab_write_q <= tab_req_i.write;
      tab_hit_q   <= tab_hit;
      tab_pipe_q  <= queue_pipe(tab_queue);
      tab_port_q  <= tab_queue[QueueWidth-2];
      tab_addr_q  <= tab_queue[PortQueueWidth-1:0];
      tab_wdata_q <= quantum_t'(tab_req_i.wdata);
    end
  end

  assign tab_rsp_valid_o = (tab_state_q == TabRespond);
  assign tab_rsp_o       = tab_rsp_q;

  // ---------------------------------------------------------------------------
  // Pipes
  // ---------------------------------------------------------------------------
  logic      [NumPipes-1:0] pipe_err_valid;
  err_evt_t  [NumPipes-1:0] pipe_err;
  evt_lost_t [NumPipes-1:0] pipe_err_lost;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    logic tab_mine;

    assign tab_mine = (tab_state_q == TabAccess) && tab_hit_q && (tab_pipe_q == pipe_t'(pipe));

    ctm_sch_pipe #(
      .Pipe(pipe)
    ) u_pipe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cls_cfg_i     (cls_cfg_q[pipe*PipeClasses+:PipeClasses]),
      .port_cfg_i    (port_cfg_q[pipe*PortsPerPipe+:PortsPerPipe]),
      .overhead_i    (overhead_q),
      .pause_i       (pfc_pause_i[pipe*PipeClasses+:PipeClasses]),
      .credit_pulse_i(port_credit_i[pipe*PortsPerPipe+:PortsPerPipe]),
      .bl_valid_i    (bl_valid_i[pipe]),
      .bl_queue_i    (bl_queue_i[pipe]),
      .op_valid_o    (op_valid_o[pipe]),
      .op_o          (op_o[pipe]),
      .op_ready_i    (op_ready_i[pipe]),
      .rsp_valid_i   (rsp_valid_i[pipe]),
      .rsp_i         (rsp_i[pipe]),
      .cor_valid_i   (cor_valid_i[pipe]),
      .cor_i         (cor_i[pipe]),
      .tab_write_i   (tab_mine && tab_write_q),
      .tab_read_i    (tab_mine && !tab_write_q),
      .tab_port_i    (tab_port_q),
      .tab_addr_i    (tab_addr_q),
      .tab_wdata_i   (tab_wdata_q),
      .tab_rdata_o   (pipe_tab_rdata[pipe]),
      .init_done_o   (pipe_init_done[pipe]),
      .err_valid_o   (pipe_err_valid[pipe]),
      .err_o         (pipe_err[pipe]),
      .err_lost_o    (pipe_err_lost[pipe])
    );
  end

  assign init_done_o = &pipe_init_done;

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  logic [$clog2(NumPipes + 1)-1:0] merge_lost;

  ctm_evt_queue #(
    .Pushes(NumPipes),
    .Depth (2)
  ) u_evt_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(pipe_err_valid),
    .push_evt_i  (pipe_err),
    .pop_valid_o (err_valid_o),
    .pop_evt_o   (err_o),
    .pop_ready_i (1'b1),
    .lost_o      (merge_lost)
  );

  assign err_lost_o = pipe_err_lost[0] + pipe_err_lost[1] + evt_lost_t'(merge_lost);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(sch_tab_rsp_one_clock, tab_rsp_valid_o |=> !tab_rsp_valid_o)
  `CTM_ASSERT(sch_no_tab_before_init, !init_done_o |-> !tab_req_ready_o)
  `CTM_COVER(sch_err_lost, err_lost_o != '0)
  `CTM_ASSERT_KNOWN(sch_op_valid_known, op_valid_o)
  `CTM_ASSERT_KNOWN(sch_init_known, init_done_o)

endmodule
