// =============================================================================
// ctm_adm.sv : shared-buffer admission, two decisions per clock
// =============================================================================

`include "ctm_assert.svh"

module ctm_adm
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_adm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,

  // Requests at EOP, pipe 0 first
  input  logic     [NumPipes-1:0] req_valid_i,
  input  adm_req_t [NumPipes-1:0] req_i,
  output logic     [NumPipes-1:0] res_valid_o,
  output adm_res_t [NumPipes-1:0] res_o,

  // Releases from egress, one per pipe
  input logic     [NumPipes-1:0] rel_valid_i,
  input adm_rel_t [NumPipes-1:0] rel_i,

  // Node reservations returned by the queue manager
  input logic        [NumPipes-1:0] node_ret_valid_i,
  input node_res_t   [NumPipes-1:0] node_ret_i,
  input node_count_t                free_nodes_i,

  // Quarantine and flush from recovery
  input  quar_t      quar_i,
  input  flush_ret_t flush_ret_i,
  output logic       flush_ret_ready_o,

  output logic      [NumGroups-1:0] pfc_xoff_o,
  output cnt_evt_t  [ NumPipes-1:0] cnt_evt_o,
  output adm_stat_t                 stat_o,
  output logic                      init_done_o,
  output logic                      err_valid_o,
  output err_evt_t                  err_o,
  output evt_lost_t                 err_lost_o
);

  localparam int unsigned ErrSlots = 4;

  typedef logic [PipeQueueWidth-1:0] pipe_queue_t;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  adm_stage_t  [NumPipes-1:0] s0_q;
  rel_op_t     [NumPipes-1:0] rel_q;
  logic        [NumPipes-1:0] ret_valid_q;
  node_res_t   [NumPipes-1:0] ret_q;
  node_count_t                free_nodes_q;
  quar_t                      quar_q;
  quar_t                      quar_last_q;
  logic                       flush_take;
  pipe_t                      flush_pipe;
  logic                       init_done_q;

  // A flush uses its pipe's release slot, so it waits for a clock without a
  // release on that pipe
  assign flush_pipe        = queue_pipe(flush_ret_i.queue);
  assign flush_ret_ready_o = init_done_q && !rel_valid_i[flush_pipe];
  assign flush_take        = flush_ret_i.valid && flush_ret_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_q         <= '0;
      rel_q        <= '0;
      ret_valid_q  <= '0;
      ret_q        <= '0;
      free_nodes_q <= '0;
      quar_q       <= '0;
      quar_last_q  <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        s0_q[lane]          <= '0;
        s0_q[lane].valid    <= req_valid_i[lane];
        s0_q[lane].req      <= req_i[lane];
        rel_q[lane].valid   <= rel_valid_i[lane] || (flush_take && flush_pipe == pipe_t'(lane));
        rel_q[lane].flush   <= !rel_valid_i[lane];
        rel_q[lane].queue   <= rel_valid_i[lane] ? rel_i[lane].queue : flush_ret_i.queue;
        rel_q[lane].in_port <= rel_i[lane].in_port;
        rel_q[lane].cells   <= rel_valid_i[lane] ? rel_i[lane].cells : '0;
      end
      ret_valid_q  <= node_ret_valid_i;
      ret_q        <= node_ret_i;
      free_nodes_q <= free_nodes_i;
      quar_q       <= quar_i;
      quar_last_q  <= quar_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Charge and release sums: one charge lane per ingress pipe, one release
  // lane per egress pipe over that pipe's queues
  // ---------------------------------------------------------------------------
  depth_op_t   [NumPipes-1:0]               charge_q;
  depth_t      [NumPipes-1:0][NumPipes-1:0] charge_total;
  depth_t      [NumPipes-1:0][NumPipes-1:0] release_total;
  lane_word_t  [NumPipes-1:0][NumPipes-1:0] charge_word;
  lane_word_t  [NumPipes-1:0][NumPipes-1:0] release_view;
  logic        [NumPipes-1:0]               word_rd_en;
  pipe_queue_t [NumPipes-1:0]               word_rd_index;
  rel_ret_t    [NumPipes-1:0]               rel_ret;
  logic        [NumPipes-1:0]               rel_count_err;
  ecc_evt_t    [NumPipes-1:0]               charge_ecc;
  ecc_evt_t    [NumPipes-1:0]               release_ecc;
  logic        [NumPipes-1:0]               charge_init_done;
  logic        [NumPipes-1:0]               release_init_done;
  logic        [NumPipes-1:0][NumPipes-1:0] release_rd_en;
  pipe_queue_t [NumPipes-1:0]               s0_pipe_queue;
  queue_t      [NumPipes-1:0]               s0_queue;
  pipe_t       [NumPipes-1:0]               s0_pipe;
  logic        [NumPipes-1:0]               s0_valid;

  for (genvar lane = 0; lane < NumPipes; lane++) begin : g_read
    assign s0_queue[lane]      = s0_q[lane].req.queue;
    assign s0_pipe_queue[lane] = s0_q[lane].req.queue[PipeQueueWidth-1:0];
    assign s0_pipe[lane]       = queue_pipe(s0_q[lane].req.queue);
    assign s0_valid[lane]      = s0_q[lane].valid;
  end

  for (genvar lane = 0; lane < NumPipes; lane++) begin : g_lane
    ctm_adm_lane #(
      .Entries(NumQueues)
    ) u_charge (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op_i           (charge_q[lane]),
      .rd_en_i        (s0_valid),
      .rd_index_i     (s0_queue),
      .rd_total_o     (charge_total[lane]),
      .word_rd_en_i   (word_rd_en),
      .word_rd_index_i(word_rd_index),
      .word_rd_o      (charge_word[lane]),
      .ecc_o          (charge_ecc[lane]),
      .init_done_o    (charge_init_done[lane])
    );

    for (genvar reader = 0; reader < NumPipes; reader++) begin : g_release_rd
      assign release_rd_en[lane][reader] = s0_valid[reader] && (s0_pipe[reader] == pipe_t'(lane));
      assign release_view[lane][reader]  = charge_word[reader][lane];
    end

    ctm_adm_release #(
      .Pipe(lane)
    ) u_release (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op_i           (rel_q[lane]),
      .word_rd_en_o   (word_rd_en[lane]),
      .word_rd_index_o(word_rd_index[lane]),
      .charge_word_i  (release_view[lane]),
      .rd_en_i        (release_rd_en[lane]),
      .rd_index_i     (s0_pipe_queue),
      .rd_total_o     (release_total[lane]),
      .ret_o          (rel_ret[lane]),
      .count_err_o    (rel_count_err[lane]),
      .ecc_o          (release_ecc[lane]),
      .init_done_o    (release_init_done[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Quarantine bits, one copy per decision lane
  // ---------------------------------------------------------------------------
  logic   [NumPipes-1:0] quar_bit;
  logic   [NumPipes-1:0] quar_init_done;
  logic   [NumPipes-1:0] quar_single;
  logic   [NumPipes-1:0] quar_double;
  queue_t [NumPipes-1:0] quar_err_queue;

  for (genvar lane = 0; lane < NumPipes; lane++) begin : g_quar
    ctm_adm_ram #(
      .Entries(NumQueues),
      .Width  (1)
    ) u_quar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (quar_q.valid),
      .wr_index_i  (quar_q.queue),
      .wr_data_i   (quar_q.set),
      .rd_en_i     (s0_valid[lane]),
      .rd_index_i  (s0_queue[lane]),
      .rd_data_o   (quar_bit[lane]),
      .err_single_o(quar_single[lane]),
      .err_double_o(quar_double[lane]),
      .err_index_o (quar_err_queue[lane]),
      .init_done_o (quar_init_done[lane])
    );
  end

  function automatic logic quar_update(logic value, queue_t queue, quar_t op);
    return (op.valid && op.queue == queue) ? op.set : value;
  endfunction

  // ---------------------------------------------------------------------------
  // Stages 1 to 5: configuration, depth and the charges of earlier clocks
  // ---------------------------------------------------------------------------
  adm_stage_t [   NumPipes-1:0]               s1_q;
  adm_stage_t [   NumPipes-1:0]               s2_q;
  adm_stage_t [   NumPipes-1:0]               s3_q;
  adm_stage_t [   NumPipes-1:0]               s4_q;
  adm_stage_t [   NumPipes-1:0]               s5_q;
  adm_hist_t  [ForwardAges-1:0][NumPipes-1:0] hist_q;
  small_t     [   NumPipes-1:0]               s1_forward;
  small_t     [   NumPipes-1:0]               s2_forward_q;
  depth_t     [   NumPipes-1:0]               s2_charge0_q;
  depth_t     [   NumPipes-1:0]               s2_charge1_q;
  depth_t     [   NumPipes-1:0]               s2_release_q;
  pipe_t      [   NumPipes-1:0]               s1_pipe;

  function automatic small_t matched_cells(queue_t queue, logic accept, queue_t other_queue,
                                           cells_t other_cells);
    return (accept && other_queue == queue) ? small_t'(other_cells) : '0;
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      s1_pipe[lane]    = queue_pipe(s1_q[lane].req.queue);
      s1_forward[lane] = '0;
      for (int unsigned age = 0; age < ForwardAges; age++) begin
        for (int unsigned other = 0; other < NumPipes; other++) begin
          s1_forward[lane] = s1_forward[lane] + matched_cells(
            s1_q[lane].req.queue,
            hist_q[age][other].accept,
            hist_q[age][other].queue,
            hist_q[age][other].cells
          );
        end
      end
    end
  end

  // Every setting a decision uses is taken here, in one clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
      s5_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        queue_t queue;
        group_t egress;
        group_t ingress;
        logic   quar_last;
        queue   = s0_q[lane].req.queue;
        egress  = group_index(queue_port(queue), queue_class(queue));
        ingress = ingress_group(queue, s0_q[lane].req.in_port);
        s1_q[lane]          <= s0_q[lane];
        s1_q[lane].cls      <= cfg_i.cls[egress];
        s1_q[lane].ecn      <= cfg_i.ecn[egress];
        s1_q[lane].headroom <= cfg_i.headroom[ingress];
        s1_q[lane].lossless <= cfg_i.lossless[queue_class(queue)];
        s1_q[lane].reserve  <= cfg_i.node_reserve;

        quar_last = quar_update(quar_bit[lane], s1_q[lane].req.queue, quar_last_q);
        s2_q[lane] <= s1_q[lane];
        s2_q[lane].quarantined <= quar_update(quar_last, s1_q[lane].req.queue, quar_q);
        s3_q[lane] <= s2_q[lane];
        s3_q[lane].quarantined <= quar_update(s2_q[lane].quarantined, s2_q[lane].req.queue, quar_q);
        s4_q[lane] <= s3_q[lane];
        s4_q[lane].quarantined <= quar_update(s3_q[lane].quarantined, s3_q[lane].req.queue, quar_q);
        s5_q[lane] <= s4_q[lane];
        s5_q[lane].quarantined <= quar_update(s4_q[lane].quarantined, s4_q[lane].req.queue, quar_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      s2_forward_q[lane] <= s1_forward[lane];
      s2_charge0_q[lane] <= charge_total[0][lane];
      s2_charge1_q[lane] <= charge_total[1][lane];
      s2_release_q[lane] <= release_total[s1_pipe[lane]][lane];
    end
  end

  // Depth from the sums, kept apart from the packet's own cells and the
  // charges forwarded so far, which are narrow
  depth_t [NumPipes-1:0] s2_depth;
  small_t [NumPipes-1:0] s2_forward;
  depth_t [NumPipes-1:0] s3_depth_q;
  small_t [NumPipes-1:0] s3_forward_q;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      s2_depth[lane]   = (s2_charge0_q[lane] + s2_charge1_q[lane]) - s2_release_q[lane];
      s2_forward[lane] = s2_forward_q[lane] + small_t'(s2_q[lane].req.cells);
      for (int unsigned other = 0; other < NumPipes; other++) begin
        s2_forward[lane] = s2_forward[lane] + matched_cells(
          s2_q[lane].req.queue,
          hist_q[0][other].accept,
          hist_q[0][other].queue,
          hist_q[0][other].cells
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s3_depth_q   <= s2_depth;
    s3_forward_q <= s2_forward;
  end

  // ---------------------------------------------------------------------------
  // Decision and group usage
  // ---------------------------------------------------------------------------
  adm_verdict_t [ NumPipes-1:0]                verdict;
  logic                                        count_err;
  avail_t                                      avail;
  depth_t       [ NumPipes-1:0]                buf_ret;
  depth_t       [NumGroups-1:0]                head_used;
  depth_t       [NumGroups-1:0]                shared_used;
  logic         [ NumPipes-1:0][LfsrWidth-1:0] lfsr_q;
  prob_t        [ NumPipes-1:0]                random;
  logic         [ NumPipes-1:0]                charge_valid;
  group_t       [ NumPipes-1:0]                charge_group;
  charge_kind_e [ NumPipes-1:0]                charge_kind;
  cells_t       [ NumPipes-1:0]                charge_cells;

  for (genvar lane = 0; lane < NumPipes; lane++) begin : g_pool
    assign buf_ret[lane] = ((rel_q[lane].valid && !rel_q[lane].flush) ?
                            depth_t'(rel_q[lane].cells) : '0) +
                           ((rel_ret[lane].valid && rel_ret[lane].flush) ?
                            rel_ret[lane].total : '0);
    assign random[lane] = lfsr_q[lane][ProbWidth-1:0];
    assign charge_valid[lane] = charge_q[lane].valid;
    assign charge_group[lane] = ingress_group(charge_q[lane].queue, charge_q[lane].in_port);
    assign charge_kind[lane] = charge_q[lane].kind;
    assign charge_cells[lane] = charge_q[lane].cells;
  end

  // Sixteen shifts per clock, so the 16 bits used by one decision share no
  // bit with those of the next
  function automatic logic [LfsrWidth-1:0] lfsr_next(logic [LfsrWidth-1:0] state);
    logic [LfsrWidth-1:0] value;
    value = state;
    for (int unsigned step = 0; step < ProbWidth; step++) begin
      value = (value >> 1) ^ (value[0] ? LfsrTaps : '0);
    end
    return value;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= LfsrSeeds;
    end else begin
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        lfsr_q[lane] <= lfsr_next(lfsr_q[lane]);
      end
    end
  end

  ctm_adm_decide u_decide (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .s3_i        (s3_q),
    .s3_depth_i  (s3_depth_q),
    .s3_forward_i(s3_forward_q),
    .last_i      (hist_q[0]),
    .s4_i        (s4_q),
    .s5_i        (s5_q),
    .quar_i      (quar_q),
    .random_i    (random),
    .head_used_i (head_used),
    .buf_ret_i   (buf_ret),
    .ret_valid_i (ret_valid_q),
    .ret_i       (ret_q),
    .free_nodes_i(free_nodes_q),
    .verdict_o   (verdict),
    .avail_o     (avail),
    .count_err_o (count_err)
  );

  ctm_adm_group u_group (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .lossless_i      (cfg_i.lossless),
    .xoff_thresh_i   (cfg_i.xoff_thresh),
    .xon_thresh_i    (cfg_i.xon_thresh),
    .node_watermark_i(cfg_i.node_watermark),
    .charge_valid_i  (charge_valid),
    .charge_group_i  (charge_group),
    .charge_kind_i   (charge_kind),
    .charge_cells_i  (charge_cells),
    .ret_i           (rel_ret),
    .avail_i         (avail),
    .head_used_o     (head_used),
    .shared_used_o   (shared_used),
    .xoff_o          (pfc_xoff_o)
  );

  // ---------------------------------------------------------------------------
  // Results, charges and history
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o <= '0;
      hist_q      <= '0;
      charge_q    <= '0;
      cnt_evt_o   <= '0;
    end else begin
      res_valid_o <= {s5_q[1].valid, s5_q[0].valid};
      for (int age = ForwardAges - 1; age > 0; age--) begin
        hist_q[age] <= hist_q[age-1];
      end
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        hist_q[0][lane].accept   <= verdict[lane].accept;
        hist_q[0][lane].headroom <= verdict[lane].accept && verdict[lane].kind == ChargeHeadroom;
        hist_q[0][lane].queue    <= s5_q[lane].req.queue;
        hist_q[0][lane].cells    <= s5_q[lane].req.cells;
        charge_q[lane].valid     <= verdict[lane].accept;
        charge_q[lane].queue     <= s5_q[lane].req.queue;
        charge_q[lane].in_port   <= s5_q[lane].req.in_port;
        charge_q[lane].cells     <= s5_q[lane].req.cells;
        charge_q[lane].kind      <= verdict[lane].kind;
        cnt_evt_o[lane].valid    <= s5_q[lane].valid;
        cnt_evt_o[lane].queue    <= s5_q[lane].req.queue;
        cnt_evt_o[lane].length   <= s5_q[lane].req.length;
        cnt_evt_o[lane].admitted <= verdict[lane].accept;
        cnt_evt_o[lane].dropped  <= s5_q[lane].valid && !verdict[lane].accept;
        cnt_evt_o[lane].marked   <= verdict[lane].mark;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      res_o[lane].accept   <= verdict[lane].accept;
      res_o[lane].ecn      <= verdict[lane].mark;
      res_o[lane].reason   <= verdict[lane].reason;
      res_o[lane].pipe     <= pipe_t'(lane);
      res_o[lane].queue    <= s5_q[lane].req.queue;
      res_o[lane].in_port  <= s5_q[lane].req.in_port;
      res_o[lane].length   <= s5_q[lane].req.length;
      res_o[lane].cells    <= s5_q[lane].req.cells;
      res_o[lane].nodes    <= verdict[lane].accept ? pkt_node_reserve(s5_q[lane].req.cells) : '0;
      res_o[lane].stg_line <= s5_q[lane].req.stg_line;
    end
  end

  // ---------------------------------------------------------------------------
  // Status counters
  // ---------------------------------------------------------------------------
  logic [1:0] loss_inc;
  logic [1:0] quar_inc;
  logic [1:0] mark_inc;

  always_comb begin
    loss_inc = '0;
    quar_inc = '0;
    mark_inc = '0;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      loss_inc = loss_inc + 2'(verdict[lane].lossless_drop);
      quar_inc = quar_inc + 2'(s5_q[lane].valid && verdict[lane].reason == DropQuarantine);
      mark_inc = mark_inc + 2'(verdict[lane].mark);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o <= '0;
    end else begin
      stat_o.loss_drops <= stat_o.loss_drops + 32'(loss_inc);
      stat_o.quar_drops <= stat_o.quar_drops + 32'(quar_inc);
      stat_o.ecn_marks  <= stat_o.ecn_marks + 32'(mark_inc);
      stat_o.xoff       <= pfc_xoff_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Error events: lossless drops of both lanes, counter range faults and
  // check-bit errors, queued and sent one per clock
  // ---------------------------------------------------------------------------
  localparam int unsigned ErrSources = 2 * NumPipes + 2;

  // Check-bit errors of every RAM, one event per clock
  ecc_evt_t ecc;

  always_comb begin
    ecc = '0;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      ecc_evt_t quar_ecc;
      quar_ecc.single = quar_single[lane];
      quar_ecc.double = quar_double[lane];
      quar_ecc.queue  = quar_err_queue[lane];
      ecc             = ecc_merge(ecc, charge_ecc[lane]);
      ecc             = ecc_merge(ecc, release_ecc[lane]);
      ecc             = ecc_merge(ecc, quar_ecc);
    end
  end

  logic     [            ErrSources-1:0] err_push;
  err_evt_t [            ErrSources-1:0] err_new;
  logic     [$clog2(ErrSources + 1)-1:0] err_lost;

  always_comb begin
    err_push = '0;
    err_new  = '0;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      err_push[lane]               = verdict[lane].lossless_drop;
      err_new[lane].code           = ErrLossless;
      err_new[lane].unit           = UnitAdm;
      err_new[lane].queue          = s5_q[lane].req.queue;
      err_push[NumPipes+lane]      = rel_count_err[lane];
      err_new[NumPipes+lane].code  = ErrCountRange;
      err_new[NumPipes+lane].unit  = UnitAdm;
      err_new[NumPipes+lane].queue = rel_ret[lane].queue;
    end
    err_push[2*NumPipes]        = count_err;
    err_new[2*NumPipes].code    = ErrCountRange;
    err_new[2*NumPipes].unit    = UnitAdm;
    err_push[2*NumPipes+1]      = ecc.single || ecc.double;
    err_new[2*NumPipes+1].code  = ecc.double ? ErrEccDouble : ErrEccSingle;
    err_new[2*NumPipes+1].unit  = UnitAdm;
    err_new[2*NumPipes+1].queue = ecc.queue;
  end

  // An event that finds the queue full is lost from the log only, and the
  // drop counters still count it
  ctm_evt_queue #(
    .Pushes(ErrSources),
    .Depth (ErrSlots)
  ) u_evt_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(err_push),
    .push_evt_i  (err_new),
    .pop_valid_o (err_valid_o),
    .pop_evt_o   (err_o),
    .pop_ready_i (1'b1),
    .lost_o      (err_lost)
  );

  assign err_lost_o = evt_lost_t'(err_lost);

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= (&charge_init_done) && (&release_init_done) && (&quar_init_done);
    end
  end

  assign init_done_o = init_done_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.port_credit, cfg_i.scrub_enable, cfg_i.scrub_interval, shared_used,
                        cfg_i.wire_overhead, cfg_i.shape_rate, cfg_i.shape_burst,
                        cfg_i.port_rate, cfg_i.port_burst};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic flush_stall;

  assign flush_stall = flush_ret_i.valid && !flush_ret_ready_o;

  `CTM_ASSERT(adm_no_req_in_init, !init_done_q |-> (req_valid_i == '0))
  `CTM_ASSERT(adm_rel_own_pipe_0, rel_valid_i[0] |-> queue_pipe(rel_i[0].queue) == 1'b0)
  `CTM_ASSERT(adm_rel_own_pipe_1, rel_valid_i[1] |-> queue_pipe(rel_i[1].queue) == 1'b1)
  `CTM_ASSERT(adm_fixed_latency, req_valid_i[0] |-> ##AdmLatency res_valid_o[0])
  `CTM_ASSERT(adm_fixed_latency_1, req_valid_i[1] |-> ##AdmLatency res_valid_o[1])
  `CTM_ASSERT(adm_nodes_on_accept, res_valid_o[0] && !res_o[0].accept |-> res_o[0].nodes == '0)
  `CTM_ASSERT(adm_flush_hold, flush_stall |=> flush_ret_i.valid && $stable(flush_ret_i.queue))
  `CTM_ASSERT(adm_quar_in_init, !init_done_q |-> !quar_i.valid)
  `CTM_COVER(adm_cover_flush, flush_take)
  `CTM_COVER(adm_cover_quarantine_drop, quar_inc != '0)
  `CTM_COVER(adm_cover_ecc_double, ecc.double)
  `CTM_ASSERT_KNOWN(adm_res_valid_known, res_valid_o)
  `CTM_ASSERT_KNOWN(adm_xoff_known, pfc_xoff_o)

endmodule
