// =============================================================================
// ctm_adm.sv : shared-buffer admission, two decisions per clock
// =============================================================================

`include "ctm_assert.svh"

module ctm_adm
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_adm_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  cfg_t                        cfg_i,

  // Requests at EOP, pipe 0 first
  input  logic        [NumPipes-1:0]  req_valid_i,
  input  adm_req_t    [NumPipes-1:0]  req_i,
  output logic        [NumPipes-1:0]  res_valid_o,
  output adm_res_t    [NumPipes-1:0]  res_o,

  // Releases from egress, one per pipe
  input  logic        [NumPipes-1:0]  rel_valid_i,
  input  adm_rel_t    [NumPipes-1:0]  rel_i,

  // Node reservations returned by the queue manager
  input  logic        [NumPipes-1:0]  node_ret_valid_i,
  input  node_res_t   [NumPipes-1:0]  node_ret_i,
  input  node_count_t                 free_nodes_i,

  output logic        [NumGroups-1:0] pfc_xoff_o,
  output logic                        init_done_o,
  output logic                        err_valid_o,
  output err_evt_t                    err_o
);

  localparam int unsigned PipeQueues = NumQueues / NumPipes;

  typedef logic [PipeQueueWidth-1:0] pipe_queue_t;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  adm_stage_t [NumPipes-1:0] s0_q;
  depth_op_t  [NumPipes-1:0] rel_q;
  logic       [NumPipes-1:0] ret_valid_q;
  node_res_t  [NumPipes-1:0] ret_q;
  node_count_t               free_nodes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_q         <= '0;
      rel_q        <= '0;
      ret_valid_q  <= '0;
      ret_q        <= '0;
      free_nodes_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        s0_q[lane].valid    <= req_valid_i[lane];
        s0_q[lane].req      <= req_i[lane];
        s0_q[lane].cls      <= '0;
        s0_q[lane].lossless <= 1'b0;
        s0_q[lane].reserve  <= '0;
        rel_q[lane].valid   <= rel_valid_i[lane];
        rel_q[lane].queue   <= rel_i[lane].queue;
        rel_q[lane].in_port <= rel_i[lane].in_port;
        rel_q[lane].cells   <= rel_i[lane].cells;
      end
      ret_valid_q  <= node_ret_valid_i;
      ret_q        <= node_ret_i;
      free_nodes_q <= free_nodes_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Depth counters: one charge lane per ingress pipe, one release lane per
  // egress pipe over that pipe's queues
  // ---------------------------------------------------------------------------
  depth_op_t [NumPipes-1:0]                 charge_q;
  depth_t    [NumPipes-1:0][NumPipes-1:0]   charge_total;
  depth_t    [NumPipes-1:0][NumPipes-1:0]   release_total;
  logic      [NumPipes-1:0]                 charge_init_done;
  logic      [NumPipes-1:0]                 release_init_done;
  logic      [NumPipes-1:0][NumPipes-1:0]   release_rd_en;
  pipe_queue_t [NumPipes-1:0]               s0_pipe_queue;
  queue_t      [NumPipes-1:0]               s0_queue;
  logic        [NumPipes-1:0]               s0_valid;

  for (genvar lane = 0; lane < NumPipes; lane++) begin : g_read
    assign s0_queue[lane]      = s0_q[lane].req.queue;
    assign s0_pipe_queue[lane] = s0_q[lane].req.queue[PipeQueueWidth-1:0];
    assign s0_valid[lane]      = s0_q[lane].valid;
  end

  for (genvar lane = 0; lane < NumPipes; lane++) begin : g_lane
    ctm_adm_lane #(
      .Entries (NumQueues)
    ) u_charge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .op_valid_i  (charge_q[lane].valid),
      .op_index_i  (charge_q[lane].queue),
      .op_port_i   (charge_q[lane].in_port),
      .op_cells_i  (charge_q[lane].cells),
      .rd_en_i     (s0_valid),
      .rd_index_i  (s0_queue),
      .rd_total_o  (charge_total[lane]),
      .init_done_o (charge_init_done[lane])
    );

    for (genvar reader = 0; reader < NumPipes; reader++) begin : g_release_rd
      assign release_rd_en[lane][reader] = s0_valid[reader] &&
                                           (queue_pipe(s0_queue[reader]) == pipe_t'(lane));
    end

    ctm_adm_lane #(
      .Entries (PipeQueues)
    ) u_release (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .op_valid_i  (rel_q[lane].valid),
      .op_index_i  (rel_q[lane].queue[PipeQueueWidth-1:0]),
      .op_port_i   (rel_q[lane].in_port),
      .op_cells_i  (rel_q[lane].cells),
      .rd_en_i     (release_rd_en[lane]),
      .rd_index_i  (s0_pipe_queue),
      .rd_total_o  (release_total[lane]),
      .init_done_o (release_init_done[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 1: class lookup and charges of four earlier clocks
  // ---------------------------------------------------------------------------
  adm_stage_t [NumPipes-1:0]                     s1_q;
  adm_stage_t [NumPipes-1:0]                     s2_q;
  adm_stage_t [NumPipes-1:0]                     s3_q;
  adm_stage_t [NumPipes-1:0]                     s4_q;
  adm_hist_t  [ForwardAges-1:0][NumPipes-1:0]    hist_q;
  depth_t     [NumPipes-1:0]                     s1_forward;
  depth_t     [NumPipes-1:0]                     s2_forward_q;
  depth_t     [NumPipes-1:0]                     s2_charge0_q;
  depth_t     [NumPipes-1:0]                     s2_charge1_q;
  depth_t     [NumPipes-1:0]                     s2_release_q;
  pipe_t      [NumPipes-1:0]                     s1_pipe;

  function automatic depth_t matched_cells(queue_t queue, adm_hist_t entry);
    return (entry.accept && entry.queue == queue) ? depth_t'(entry.cells) : '0;
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      s1_pipe[lane]    = queue_pipe(s1_q[lane].req.queue);
      s1_forward[lane] = '0;
      for (int unsigned age = 0; age < ForwardAges; age++) begin
        for (int unsigned other = 0; other < NumPipes; other++) begin
          s1_forward[lane] = s1_forward[lane] +
                             matched_cells(s1_q[lane].req.queue, hist_q[age][other]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        logic [4:0] group;
        group               = group_index(queue_port(s0_q[lane].req.queue),
                                          queue_class(s0_q[lane].req.queue));
        s1_q[lane]          <= s0_q[lane];
        s1_q[lane].cls      <= cfg_i.cls[group];
        s1_q[lane].lossless <= cfg_i.lossless[queue_class(s0_q[lane].req.queue)];
        s1_q[lane].reserve  <= cfg_i.node_reserve;
      end
      s2_q <= s1_q;
      s3_q <= s2_q;
      s4_q <= s3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      s2_forward_q[lane]    <= s1_forward[lane];
      s2_charge0_q[lane]    <= charge_total[0][lane];
      s2_charge1_q[lane]    <= charge_total[1][lane];
      s2_release_q[lane]    <= release_total[s1_pipe[lane]][lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: depth with this packet's cells, charges of the last clock
  // ---------------------------------------------------------------------------
  depth_t [NumPipes-1:0] s2_depth;
  depth_t [NumPipes-1:0] s3_depth_q;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      s2_depth[lane] = s2_charge0_q[lane] + s2_charge1_q[lane] - s2_release_q[lane] +
                       s2_forward_q[lane] + depth_t'(s2_q[lane].req.cells);
      for (int unsigned other = 0; other < NumPipes; other++) begin
        s2_depth[lane] = s2_depth[lane] + matched_cells(s2_q[lane].req.queue,
                                                        hist_q[0][other]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s3_depth_q <= s2_depth;
  end

  // ---------------------------------------------------------------------------
  // Stages 3 and 4: threshold tests and the decision
  // ---------------------------------------------------------------------------
  logic        [NumPipes-1:0] accept;
  drop_reason_e [NumPipes-1:0] reason;
  logic                       count_err;

  ctm_adm_decide u_decide (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s3_i           (s3_q),
    .s3_depth_i     (s3_depth_q),
    .last_i         (hist_q[0]),
    .s4_i           (s4_q),
    .rel_i          (rel_q),
    .ret_valid_i    (ret_valid_q),
    .ret_i          (ret_q),
    .free_nodes_i   (free_nodes_q),
    .accept_o       (accept),
    .reason_o       (reason),
    .count_err_o    (count_err)
  );

  // ---------------------------------------------------------------------------
  // Results, charges and history
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o <= '0;
      hist_q      <= '0;
      charge_q    <= '0;
    end else begin
      res_valid_o <= {s4_q[1].valid, s4_q[0].valid};
      for (int age = ForwardAges - 1; age > 0; age--) begin
        hist_q[age] <= hist_q[age - 1];
      end
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        hist_q[0][lane].accept <= accept[lane];
        hist_q[0][lane].queue  <= s4_q[lane].req.queue;
        hist_q[0][lane].cells  <= s4_q[lane].req.cells;
        charge_q[lane].valid   <= accept[lane];
        charge_q[lane].queue   <= s4_q[lane].req.queue;
        charge_q[lane].in_port <= s4_q[lane].req.in_port;
        charge_q[lane].cells   <= s4_q[lane].req.cells;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin

      res_o[lane].accept   <= accept[lane];
      res_o[lane].ecn      <= 1'b0;
      res_o[lane].reason   <= reason[lane];
      res_o[lane].pipe     <= pipe_t'(lane);
      res_o[lane].queue    <= s4_q[lane].req.queue;
      res_o[lane].in_port  <= s4_q[lane].req.in_port;
      res_o[lane].length   <= s4_q[lane].req.length;
      res_o[lane].cells    <= s4_q[lane].req.cells;
      res_o[lane].nodes    <= accept[lane] ? pkt_node_reserve(s4_q[lane].req.cells) : '0;
      res_o[lane].stg_line <= s4_q[lane].req.stg_line;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      err_valid_o <= 1'b0;
    end else begin
      init_done_q <= (&charge_init_done) && (&release_init_done);
      err_valid_o <= count_err;
    end
  end

  always_comb begin
    err_o      = '0;
    err_o.code = ErrCountRange;
    err_o.unit = UnitAdm;
  end

  assign init_done_o = init_done_q;

  // Headroom, XOFF and XON thresholds, the node watermark and ECN are not
  // acted on yet, so PFC stays off
  assign pfc_xoff_o  = '0;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.headroom, cfg_i.xoff_thresh, cfg_i.xon_thresh,
                        cfg_i.node_watermark, cfg_i.port_credit, cfg_i.scrub_enable,
                        cfg_i.scrub_interval, cfg_i.wire_overhead, cfg_i.shape_rate,
                        cfg_i.shape_burst, cfg_i.port_rate, cfg_i.port_burst};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(adm_no_req_in_init, !init_done_q |-> (req_valid_i == '0))
  `CTM_ASSERT(adm_rel_own_pipe_0, rel_valid_i[0] |-> queue_pipe(rel_i[0].queue) == 1'b0)
  `CTM_ASSERT(adm_rel_own_pipe_1, rel_valid_i[1] |-> queue_pipe(rel_i[1].queue) == 1'b1)
  `CTM_ASSERT(adm_fixed_latency, req_valid_i[0] |-> ##6 res_valid_o[0])
  `CTM_ASSERT(adm_fixed_latency_1, req_valid_i[1] |-> ##6 res_valid_o[1])
  `CTM_ASSERT(adm_nodes_on_accept, res_valid_o[0] && !res_o[0].accept |-> res_o[0].nodes == '0)
  `CTM_ASSERT_KNOWN(adm_res_valid_known, res_valid_o)

endmodule
