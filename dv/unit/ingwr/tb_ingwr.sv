// =============================================================================
// tb_ingwr.sv : ingress staging and write path unit testbench
// =============================================================================

module tb_ingwr;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import tb_ingwr_pkg::*;

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam longint ClockLimit      = 4_000_000;
  localparam longint StallLimit      = 40_000;
  localparam int     AdmLatency      = 4;
  localparam int     SmallPackets    = 2000;
  localparam int     LargePackets    = 300;
  localparam int     LargeLength     = 1500;
  localparam real    SmallRateTarget = 0.8;
  localparam real    LargeRateTarget = 2.1;
  localparam int     OrderPackets    = 600;
  localparam int     RequestDelay    = 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT nets
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  logic init_done;

  always #1 clk = ~clk;

  logic      [NumPipes-1:0]                   s_tvalid;
  logic      [NumPipes-1:0]                   s_tready;
  logic      [NumPipes-1:0][LineBits-1:0]     s_tdata;
  logic      [NumPipes-1:0][TkeepWidth-1:0]   s_tkeep;
  logic      [NumPipes-1:0]                   s_tlast;
  logic      [NumPipes-1:0][TuserInWidth-1:0] s_tuser;
  logic      [NumPipes-1:0]                   adm_req_valid;
  adm_req_t  [NumPipes-1:0]                   adm_req;
  logic                                       adm_ready;
  logic      [NumPipes-1:0]                   eop_pending;
  logic      [NumPipes-1:0]                   adm_res_valid;
  adm_res_t  [NumPipes-1:0]                   adm_res;
  logic      [NumPipes-1:0]                   stg_rd_en;
  stg_line_t [NumPipes-1:0]                   stg_rd_line;
  line_t     [NumPipes-1:0]                   stg_rd_data;
  logic      [NumPipes-1:0]                   stg_done;
  logic      [NumPipes-1:0]                   ing_err_valid;
  logic      [NumPipes-1:0]                   stg_rd_err;
  err_evt_t  [NumPipes-1:0]                   ing_err;

  logic      [NumPipes-1:0]                   plan_valid;
  wr_plan_t  [NumPipes-1:0]                   plan;
  logic      [NumPipes-1:0]                   plan_ready;
  logic      [NumPipes-1:0]                   commit_valid;
  commit_t   [NumPipes-1:0]                   commit;
  logic                                       commit_ready;
  logic      [1:0]                            commit_ready_seen;
  logic      [NumPipes-1:0]                   clear_valid;
  node_t     [NumPipes-1:0]                   clear_node;
  poison_wr_t [PoisonWrLanes-1:0]             poison_wr;
  evt_lost_t                                  wr_err_lost;
  logic      [NumChannels-1:0]                chan_busy;
  logic      [NumChannels-1:0]                aw_valid;
  axi_a_t    [NumChannels-1:0]                aw;
  logic      [NumChannels-1:0]                aw_ready;
  logic      [NumChannels-1:0]                w_valid;
  axi_w_t    [NumChannels-1:0]                w;
  logic      [NumChannels-1:0]                w_ready;
  logic      [NumChannels-1:0]                b_valid;
  axi_b_t    [NumChannels-1:0]                b;
  logic      [NumChannels-1:0]                b_ready;
  logic                                       wr_err_valid;
  err_evt_t                                   wr_err;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_ing
    ctm_ing #(
      .Pipe (pipe)
    ) u_ing (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .s_tvalid_i      (s_tvalid[pipe]),
      .s_tready_o      (s_tready[pipe]),
      .s_tdata_i       (s_tdata[pipe]),
      .s_tkeep_i       (s_tkeep[pipe]),
      .s_tlast_i       (s_tlast[pipe]),
      .s_tuser_i       (s_tuser[pipe]),
      .adm_req_valid_o (adm_req_valid[pipe]),
      .adm_req_o       (adm_req[pipe]),
      .adm_ready_i     (adm_ready),
      .eop_pending_o   (eop_pending[pipe]),
      .peer_pending_i  (eop_pending[NumPipes-1-pipe]),
      .adm_res_valid_i (adm_res_valid[pipe]),
      .adm_res_i       (adm_res[pipe]),
      .stg_rd_en_i     (stg_rd_en[pipe]),
      .stg_rd_line_i   (stg_rd_line[pipe]),
      .stg_rd_data_o   (stg_rd_data[pipe]),
      .stg_rd_err_o    (stg_rd_err[pipe]),
      .stg_done_i      (stg_done[pipe]),
      .err_valid_o     (ing_err_valid[pipe]),
      .err_o           (ing_err[pipe])
    );
  end

  ctm_wr u_wr (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .plan_valid_i   (plan_valid),
    .plan_i         (plan),
    .plan_ready_o   (plan_ready),
    .stg_rd_en_o    (stg_rd_en),
    .stg_rd_line_o  (stg_rd_line),
    .stg_rd_data_i  (stg_rd_data),
    .stg_rd_err_i   (stg_rd_err),
    .stg_done_o     (stg_done),
    .commit_valid_o (commit_valid),
    .commit_o       (commit),
    .commit_ready_i (commit_ready),
    .clear_valid_i  (clear_valid),
    .clear_node_i   (clear_node),
    .poison_wr_o    (poison_wr),
    .chan_busy_o    (chan_busy),
    .aw_valid_o     (aw_valid),
    .aw_o           (aw),
    .aw_ready_i     (aw_ready),
    .w_valid_o      (w_valid),
    .w_o            (w),
    .w_ready_i      (w_ready),
    .b_valid_i      (b_valid),
    .b_i            (b),
    .b_ready_o      (b_ready),
    .err_valid_o    (wr_err_valid),
    .err_o          (wr_err),
    .err_lost_o     (wr_err_lost)
  );

  tb_ingwr_mem u_mem (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .aw_valid_i (aw_valid),
    .aw_i       (aw),
    .aw_ready_o (aw_ready),
    .w_valid_i  (w_valid),
    .w_i        (w),
    .w_ready_o  (w_ready),
    .b_valid_o  (b_valid),
    .b_o        (b),
    .b_ready_i  (b_ready)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  int unsigned errors      = 0;
  string       first_error = "";
  longint      cycle       = 0;
  longint      last_progress = 0;
  string       phase_name  = "reset";

  // Knobs
  int unsigned src_pct       = 100;
  int unsigned accept_pct    = 100;
  int unsigned adm_ready_pct = 100;
  int unsigned plan_pct      = 100;
  int unsigned drain_pct     = 20;
  int unsigned room_pct      = 80;
  bit          spread_queues = 1'b0;

  // Traffic
  tb_packet send_q [NumPipes][$];
  tb_packet good_q [NumPipes][$];
  tb_packet bad_q [NumPipes][$];
  tb_packet adm_pkt [$];
  longint   adm_due [$];
  tb_packet commit_q [$];
  wr_plan_t plan_q [NumPipes][$];
  int       plan_order [NumPipes][$];
  string    poison_expect [$];
  int       sets_seen = 0;
  int       clears_due [$];
  int       max_pending = 0;
  logic [SlotsPerNode-1:0] slot_bits [int];

  int       next_id = 0;
  int       next_order = 0;
  int       committed = 0;
  int       sent_pkts [NumPipes];
  int       accepted_pkts [NumPipes];
  int       accepted_total [NumPipes];
  int       dropped_pkts [NumPipes];
  int       planned_last [NumPipes];
  int       done_pulses [NumPipes];
  int       fmt_errors [NumPipes];
  int       wr_errors = 0;
  int       wr_err_expect = 0;
  longint   first_beat [NumPipes];
  longint   last_beat [NumPipes];
  longint   last_commit = 0;
  longint   ready_low_clocks [NumPipes];

  // Queue manager model state
  int       linked [int];
  int       tail_node [int];
  int       tail_slot [int];
  bit       tail_valid [int];
  int       node_refs [int];
  bit       node_open [int];
  int       free_nodes [NumChannels][$];
  int       alloc_ptr = 0;

  function automatic void fail(string msg);
    if (errors == 0) begin
      first_error = $sformatf("[%s, clock %0d] %s", phase_name, cycle, msg);
      $display("ERROR %s", first_error);
    end
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Packet generation
  // ---------------------------------------------------------------------------
  function automatic tb_packet make_packet(int pipe, pkt_kind_e kind, int length, int queue,
                                           int in_port);
    tb_packet pkt;
    pkt         = new();
    pkt.id      = next_id++;
    pkt.pipe    = pipe;
    pkt.kind    = kind;
    pkt.length  = length;
    pkt.queue   = queue;
    pkt.in_port = in_port;
    pkt.ecn     = 1'($urandom_range(1));
    pkt.ect     = 1'($urandom_range(1));
    pkt.data    = new[(length > 0) ? length : 1];
    foreach (pkt.data[idx]) begin
      pkt.data[idx] = byte'($urandom_range(255));
    end
    pkt.beats = (length == 0) ? 1 : (length + LineBytes - 1) / LineBytes;
    return pkt;
  endfunction

  function automatic int random_length();
    int pick;
    int edges [20] = '{1, 64, 65, 111, 112, 113, 127, 128, 129, 239, 240, 241, 255, 256, 257,
                       496, 497, 1500, 9215, 9216};
    pick = $urandom_range(99);
    if (pick < 30) return $urandom_range(128, 1);
    if (pick < 60) return $urandom_range(600, 129);
    if (pick < 85) return $urandom_range(2000, 601);
    if (pick < 92) return $urandom_range(9216, 2001);
    return edges[$urandom_range(19)];
  endfunction

  function automatic void queue_packet(tb_packet pkt);
    send_q[pkt.pipe].push_back(pkt);
    if (pkt.kind == PktGood) begin
      good_q[pkt.pipe].push_back(pkt);
    end else begin
      bad_q[pkt.pipe].push_back(pkt);
    end
  endfunction

  function automatic void gen_mixed(int count, int error_pct);
    for (int idx = 0; idx < count; idx++) begin
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        pkt_kind_e kind;
        int        length;
        int        queue;
        kind   = PktGood;
        length = random_length();
        if ($urandom_range(99) < error_pct) begin
          case ($urandom_range(4))
            0: kind = PktUserErr;
            1: begin
              kind   = PktPartialKeep;
              length = $urandom_range(3000, 129);
            end
            2: begin
              kind   = PktZeroLen;
              length = 0;
            end
            3: begin
              kind   = PktHoleKeep;
              length = 128 * $urandom_range(20) + $urandom_range(128, 3);
            end
            default: begin
              kind   = PktOversize;
              length = $urandom_range(9600, 9217);
            end
          endcase
        end
        queue = (pipe << (QueueWidth - 1)) | $urandom_range(11);
        queue_packet(make_packet(pipe, kind, length, queue, $urandom_range(3)));
      end
    end
  endfunction

  // Back-to-back 64-byte packets with some that need a tail line
  function automatic void gen_tail(int count);
    int tails [6] = '{113, 120, 128, 241, 256, 384};
    for (int idx = 0; idx < count; idx++) begin
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        int length;
        length = ($urandom_range(99) < 8) ? tails[$urandom_range(5)] : 64;
        queue_packet(make_packet(pipe, PktGood, length, (pipe << (QueueWidth - 1)) | (idx % 16),
                                 pipe * 2 + 1));
      end
    end
  endfunction

  function automatic void gen_fixed(int count, int length);
    for (int idx = 0; idx < count; idx++) begin
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        queue_packet(make_packet(pipe, PktGood, length, (pipe << (QueueWidth - 1)) | (idx % 16),
                                 pipe * 2));
      end
    end
  endfunction

  // Both pipes to one queue, one to five beats, most last beats over 112 bytes
  function automatic void gen_order(int count, int queue);
    for (int idx = 0; idx < count; idx++) begin
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        int beats;
        int tail;
        beats = (idx < count / 4) ? 4 : $urandom_range(5, 1);
        tail  = ($urandom_range(99) < 80) ? $urandom_range(LineBytes, 113) :
                $urandom_range(112, 1);
        queue_packet(make_packet(pipe, PktGood, LineBytes * (beats - 1) + tail, queue,
                                 pipe * 2));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stream sources
  // ---------------------------------------------------------------------------
  tb_packet src_pkt [NumPipes];
  int       src_beat [NumPipes];

  task automatic drive_beat(int pipe);
    tb_packet              pkt;
    logic [LineBits-1:0]   data;
    logic [TkeepWidth-1:0] keep;
    logic                  last;
    int                    beat;
    int                    tail;
    pkt  = src_pkt[pipe];
    beat = src_beat[pipe];
    last = (beat == pkt.beats - 1);
    for (int byte_idx = 0; byte_idx < LineBytes; byte_idx++) begin
      int offset;
      offset = LineBytes * beat + byte_idx;
      data[8*byte_idx+:8] = (offset < pkt.length) ? pkt.data[offset] : 8'($urandom_range(255));
    end
    keep = '1;
    if (last) begin
      tail = pkt.length - LineBytes * beat;
      keep = (tail >= LineBytes) ? '1 : ((TkeepWidth'(1) << tail) - TkeepWidth'(1));
      if (pkt.kind == PktHoleKeep) begin
        keep[$urandom_range(tail - 2)] = 1'b0;
      end
    end else if ((pkt.kind == PktPartialKeep) && (beat == 0)) begin
      keep[$urandom_range(TkeepWidth - 1)] = 1'b0;
    end
    s_tdata[pipe] <= data;
    s_tkeep[pipe] <= keep;
    s_tlast[pipe] <= last;
    if (beat == 0) begin
      s_tuser[pipe] <= {pkt.ect, last ? (pkt.kind == PktUserErr) : 1'($urandom_range(1)),
                        2'(pkt.in_port), QueueWidth'(pkt.queue)};
    end else begin
      s_tuser[pipe] <= {1'($urandom_range(1)), last ? (pkt.kind == PktUserErr) :
                        1'($urandom_range(1)), 2'($urandom_range(3)), QueueWidth'($urandom)};
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_tvalid <= '0;
      s_tdata  <= '0;
      s_tkeep  <= '0;
      s_tlast  <= '0;
      s_tuser  <= '0;
    end else begin
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        bit fired;
        fired = s_tvalid[pipe] && s_tready[pipe];
        if (s_tvalid[pipe] && !s_tready[pipe]) begin
          ready_low_clocks[pipe]++;
        end
        if (fired) begin
          last_progress = cycle;
          if (first_beat[pipe] < 0) begin
            first_beat[pipe] = cycle;
          end
          last_beat[pipe] = cycle;
          if (s_tlast[pipe]) begin
            src_pkt[pipe] = null;
            sent_pkts[pipe]++;
          end else begin
            src_beat[pipe]++;
          end
        end
        if (!s_tvalid[pipe] || fired) begin
          if ((src_pkt[pipe] == null) && (send_q[pipe].size() != 0)) begin
            src_pkt[pipe]  = send_q[pipe].pop_front();
            src_beat[pipe] = 0;
          end
          if ((src_pkt[pipe] != null) && ($urandom_range(99) < src_pct)) begin
            s_tvalid[pipe] <= 1'b1;
            drive_beat(pipe);
          end else begin
            s_tvalid[pipe] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admission and queue manager model
  // ---------------------------------------------------------------------------
  function automatic int alloc_node();
    int chan;
    int index;
    chan = -1;
    for (int step = 0; step < NumChannels; step++) begin
      int cand;
      cand = (alloc_ptr + step) % NumChannels;
      if ((chan < 0) && !chan_busy[cand] && (free_nodes[cand].size() != 0)) begin
        chan = cand;
      end
    end
    if (chan < 0) begin
      for (int step = 0; step < NumChannels; step++) begin
        if ((chan < 0) && (free_nodes[step].size() != 0)) begin
          chan = step;
        end
      end
    end
    if (chan < 0) begin
      fail("testbench ran out of nodes");
      return 0;
    end
    alloc_ptr = (chan + 1) % NumChannels;
    if (!spread_queues) begin
      alloc_ptr = $urandom_range(NumChannels - 1);
    end
    index = free_nodes[chan].pop_front();
    clears_due.push_back((chan << NodeIndexWidth) | index);
    return (chan << NodeIndexWidth) | index;
  endfunction

  function automatic void release_node(int node);
    if (!node_open[node] && (node_refs[node] == 0)) begin
      free_nodes[node >> NodeIndexWidth].push_back(node & (NodesPerChan - 1));
      node_refs.delete(node);
      node_open.delete(node);
    end
  endfunction

  function automatic void close_tail(int queue);
    if (tail_valid.exists(queue) && tail_valid[queue]) begin
      node_open[tail_node[queue]] = 1'b0;
      release_node(tail_node[queue]);
      tail_valid[queue] = 1'b0;
    end
  endfunction

  function automatic void plan_packet(tb_packet pkt);
    int remaining;
    int buffers;
    int queue;
    queue     = pkt.queue;
    remaining = cells_of(pkt.length);
    buffers   = 0;
    pkt.order = next_order++;
    pkt.tag   = pkt.order % CommitTags;
    if ($urandom_range(999) < double_per_mille) begin
      pkt.stg_bad = 1'b1;
      double_pipe.push_back(pkt.pipe);
      double_line.push_back(pkt.stg_line);
      double_targets[pkt.pipe]++;
    end
    if (!linked.exists(queue)) begin
      linked[queue] = 0;
    end
    linked[queue]++;
    pkt.seq = linked[queue];
    while (remaining > 0) begin
      wr_plan_t rec;
      int       slots;
      if (!tail_valid.exists(queue) || !tail_valid[queue] ||
          (tail_slot[queue] == SlotsPerNode)) begin
        close_tail(queue);
        tail_node[queue]            = alloc_node();
        tail_slot[queue]            = 0;
        tail_valid[queue]           = 1'b1;
        node_open[tail_node[queue]] = 1'b1;
        node_refs[tail_node[queue]] = 0;
      end
      slots           = (remaining < SlotsPerNode - tail_slot[queue]) ? remaining :
                        SlotsPerNode - tail_slot[queue];
      rec             = '0;
      rec.node        = node_t'(tail_node[queue]);
      rec.first_slot  = slot_t'(tail_slot[queue]);
      rec.slots       = slot_count_t'(slots);
      rec.pkt_first   = (buffers == 0);
      rec.pkt_last    = (remaining == slots);
      rec.last_beats  = rec.pkt_last ? beats_t'(last_beats_of(pkt.length)) : beats_t'(8);
      rec.stg_line    = stg_line_t'(pkt.stg_line + 2 * buffers);
      rec.tag         = commit_tag_t'(pkt.tag);
      rec.queue       = queue_t'(queue);
      rec.in_port     = port_t'(pkt.in_port);
      rec.length      = len_t'(pkt.length);
      rec.ecn         = pkt.ecn;
      rec.seq         = pkt_count_t'(pkt.seq);
      if (buffers == 0) begin
        pkt.first_node = tail_node[queue];
        pkt.first_slot = tail_slot[queue];
      end
      for (int slot = 0; slot < slots; slot++) begin
        pkt.buf_chan.push_back(tail_node[queue] >> NodeIndexWidth);
        pkt.buf_addr.push_back(longint'(tail_node[queue] & (NodesPerChan - 1)) * 2048 +
                               longint'(tail_slot[queue] + slot) * BufferBytes);
      end
      pkt.nodes.push_back(tail_node[queue]);
      node_refs[tail_node[queue]]++;
      plan_q[pkt.pipe].push_back(rec);
      plan_order[pkt.pipe].push_back(pkt.order);
      tail_slot[queue] += slots;
      buffers          += slots;
      remaining        -= slots;
    end
    if ($urandom_range(99) < drain_pct) begin
      close_tail(queue);
    end
    commit_q.push_back(pkt);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_ready     <= 1'b0;
      adm_res_valid <= '0;
      adm_res       <= '0;
    end else begin
      // Requests, pipe 0 first
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (adm_req_valid[pipe]) begin
          tb_packet pkt;
          last_progress = cycle;
          if (!adm_ready) begin
            fail($sformatf("pipe %0d: admission request while adm_ready is low", pipe));
          end
          if (good_q[pipe].size() == 0) begin
            fail($sformatf("pipe %0d: admission request with no good packet sent", pipe));
          end else begin
            pkt = good_q[pipe].pop_front();
            if ((int'(adm_req[pipe].length) != pkt.length) ||
                (int'(adm_req[pipe].queue) != pkt.queue) ||
                (int'(adm_req[pipe].in_port) != pkt.in_port) ||
                (adm_req[pipe].ect != pkt.ect) ||
                (int'(adm_req[pipe].cells) != cells_of(pkt.length))) begin
              fail({$sformatf("pipe %0d: request len %0d queue %0h port %0d cells %0d, ", pipe,
                              adm_req[pipe].length, adm_req[pipe].queue, adm_req[pipe].in_port,
                              adm_req[pipe].cells),
                    $sformatf("expected packet %0d len %0d queue %0h port %0d cells %0d", pkt.id,
                              pkt.length, pkt.queue, pkt.in_port, cells_of(pkt.length))});
            end
            if (adm_req[pipe].stg_line[0] != 1'b0) begin
              fail($sformatf("pipe %0d: packet starts at odd staging line", pipe));
            end
            pkt.stg_line = int'(adm_req[pipe].stg_line);
            pkt.accepted = ($urandom_range(99) < accept_pct);
            adm_pkt.push_back(pkt);
            adm_due.push_back(cycle + AdmLatency);
          end
        end
      end

      // Results after a fixed latency, in request order
      adm_res_valid <= '0;
      while ((adm_due.size() != 0) && (adm_due[0] <= cycle)) begin
        tb_packet pkt;
        adm_res_t res;
        void'(adm_due.pop_front());
        pkt          = adm_pkt.pop_front();
        res          = '0;
        res.accept   = pkt.accepted;
        res.reason   = pkt.accepted ? DropNone : DropShared;
        res.pipe     = pipe_t'(pkt.pipe);
        res.queue    = queue_t'(pkt.queue);
        res.in_port  = port_t'(pkt.in_port);
        res.length   = len_t'(pkt.length);
        res.cells    = cells_t'(cells_of(pkt.length));
        res.nodes    = pkt_node_reserve(res.cells);
        res.stg_line = stg_line_t'(pkt.stg_line);
        adm_res_valid[pkt.pipe] <= 1'b1;
        adm_res[pkt.pipe]       <= res;
        if (pkt.accepted) begin
          accepted_pkts[pkt.pipe]++;
          accepted_total[pkt.pipe]++;
          plan_packet(pkt);
        end else begin
          dropped_pkts[pkt.pipe]++;
        end
      end

      adm_ready <= ($urandom_range(99) < adm_ready_pct);
    end
  end

  // Plans, at most 512 packets between plan and commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid <= '0;
      plan       <= '0;
    end else begin
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        bit fired;
        fired = plan_valid[pipe] && plan_ready[pipe];
        if (fired) begin
          if (plan[pipe].pkt_last) begin
            planned_last[pipe]++;
          end
          void'(plan_q[pipe].pop_front());
          void'(plan_order[pipe].pop_front());
        end
        if (!plan_valid[pipe] || fired) begin
          if ((plan_q[pipe].size() != 0) && (plan_order[pipe][0] < committed + CommitTags) &&
              ($urandom_range(99) < plan_pct)) begin
            plan_valid[pipe] <= 1'b1;
            plan[pipe]       <= plan_q[pipe][0];
          end else begin
            plan_valid[pipe] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checkers
  // ---------------------------------------------------------------------------
  function automatic void check_storage(tb_packet pkt);
    int cells;
    bit poisoned;
    bit burst_err;
    cells     = cells_of(pkt.length);
    burst_err = 1'b0;
    poisoned = pkt.stg_bad;
    if (pkt.buf_chan.size() != cells) begin
      fail($sformatf("packet %0d: model holds %0d buffers for %0d cells", pkt.id,
                     pkt.buf_chan.size(), cells));
      return;
    end
    for (int buffer = 0; buffer < cells; buffer++) begin
      int beats;
      int len;
      beats = (buffer == cells - 1) ? last_beats_of(pkt.length) : BeatsPerBuffer;
      len   = u_mem.take_burst_len(pkt.buf_chan[buffer], pkt.buf_addr[buffer]);
      if (len != beats - 1) begin
        fail($sformatf("packet %0d buffer %0d: burst len %0d, expected %0d", pkt.id, buffer,
                       len, beats - 1));
      end
      burst_err |= u_mem.take_burst_err(pkt.buf_chan[buffer], pkt.buf_addr[buffer]);
      // The bytes of a packet with a bad staging line are not defined
      for (int beat = 0; beat < (pkt.stg_bad ? 0 : beats); beat++) begin
        logic [AxiDataWidth-1:0] data;
        data = u_mem.read_beat(pkt.buf_chan[buffer], pkt.buf_addr[buffer] + BeatBytes * beat);
        for (int byte_idx = 0; byte_idx < BeatBytes; byte_idx++) begin
          int offset;
          offset = BufferBytes * buffer + BeatBytes * beat + byte_idx;
          if ((offset < pkt.length + HeaderBytes) &&
              (data[8*byte_idx+:8] !== stored_byte(pkt, offset))) begin
            fail($sformatf("packet %0d (pipe %0d len %0d): stored byte %0d is %02h, expected %02h",
                           pkt.id, pkt.pipe, pkt.length, offset, data[8*byte_idx+:8],
                           stored_byte(pkt, offset)));
            return;
          end
        end
      end
    end
    wr_err_expect += int'(burst_err);
    if (!slot_bits.exists(pkt.first_node) ||
        (slot_bits[pkt.first_node][pkt.first_slot] != (poisoned || burst_err))) begin
      fail($sformatf("packet %0d committed with poison bit %0b at node %0h slot %0d, expected %0b",
                     pkt.id, slot_bits.exists(pkt.first_node) ?
                     slot_bits[pkt.first_node][pkt.first_slot] : 1'bx, pkt.first_node,
                     pkt.first_slot, poisoned || burst_err));
    end
    if (poisoned || burst_err) begin
      poison_expect.push_back($sformatf("%0h/%0h/%0d", pkt.queue, pkt.first_node,
                                        pkt.first_slot));
    end
  endfunction

  // Commit room from the queue manager, off about one clock in five; a
  // commit may follow only a clock with room two clocks before it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_ready      <= 1'b0;
      commit_ready_seen <= '0;
    end else begin
      if (commit_valid[0] && !commit_ready_seen[1]) begin
        fail("commit without room two clocks before");
      end
      commit_ready      <= ($urandom_range(99) < room_pct);
      commit_ready_seen <= {commit_ready_seen[0], commit_ready};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Commits in EOP order, lane 0 first
      if (commit_valid[1] && !commit_valid[0]) begin
        fail("commit lane 1 without lane 0");
      end
      for (int lane = 0; lane < NumPipes; lane++) begin
        if (commit_valid[lane]) begin
          tb_packet pkt;
          last_progress = cycle;
          last_commit   = cycle;
          if (commit_q.size() == 0) begin
            fail("commit with no accepted packet outstanding");
          end else begin
            pkt = commit_q.pop_front();
            if ((int'(commit[lane].queue) != pkt.queue) ||
                (int'(commit[lane].seq) != pkt.seq)) begin
              fail({$sformatf("commit lane %0d: queue %0h seq %0d, ", lane,
                              commit[lane].queue, commit[lane].seq),
                    $sformatf("expected packet %0d queue %0h seq %0d", pkt.id, pkt.queue,
                              pkt.seq)});
            end
            check_storage(pkt);
            committed++;
            foreach (pkt.nodes[idx]) begin
              node_refs[pkt.nodes[idx]]--;
              release_node(pkt.nodes[idx]);
            end
          end
        end
      end

      // Slot bits as every copy holds them
      for (int lane = 0; lane < PoisonWrLanes; lane++) begin
        if (poison_wr[lane].valid) begin
          logic [SlotsPerNode-1:0] bits;
          bits = poison_wr[lane].code[SlotsPerNode-1:0];
          if (lane < NumPipes && bits != '0) begin
            fail($sformatf("clear of node %0h writes %02h", poison_wr[lane].node, bits));
          end
          if (lane == NumPipes) begin
            sets_seen++;
            if (slot_bits.exists(int'(poison_wr[lane].node)) &&
                ((slot_bits[int'(poison_wr[lane].node)] & ~bits) != '0)) begin
              fail($sformatf("set of node %0h drops a bit", poison_wr[lane].node));
            end
          end
          slot_bits[int'(poison_wr[lane].node)] = bits;
        end
      end
      if (wr_err_lost != '0) begin
        fail("write path error event lost");
      end
      if (commit_q.size() > max_pending) max_pending = commit_q.size();

      // Error events
      if (wr_err_valid) begin
        if (wr_err.code != ErrWriteResp || wr_err.unit != UnitWr) begin
          fail($sformatf("write path error event code %0d unit %0d", wr_err.code, wr_err.unit));
        end
        wr_errors++;
      end
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (stg_rd_err[pipe]) begin
          double_reads[pipe]++;
        end
        if (ing_err_valid[pipe] && ing_err[pipe].code == ErrEccSingle &&
            ing_err[pipe].unit == err_unit_e'(int'(UnitIng0) + pipe)) begin
          ecc_events[pipe]++;
        end else if (ing_err_valid[pipe] && ing_err[pipe].code == ErrEccDouble &&
                     ing_err[pipe].unit == err_unit_e'(int'(UnitIng0) + pipe)) begin
          double_logs[pipe]++;
        end else if (ing_err_valid[pipe]) begin
          tb_packet pkt;
          fmt_errors[pipe]++;
          if (bad_q[pipe].size() == 0) begin
            fail($sformatf("pipe %0d: format error with no errored packet sent", pipe));
          end else begin
            pkt = bad_q[pipe].pop_front();
            if ((ing_err[pipe].code != ErrPktFormat) ||
                (ing_err[pipe].unit != err_unit_e'(int'(UnitIng0) + pipe)) ||
                (int'(ing_err[pipe].queue) != pkt.queue)) begin
              fail($sformatf("pipe %0d: format error code %0d queue %0h, expected queue %0h",
                             pipe, ing_err[pipe].code, ing_err[pipe].queue, pkt.queue));
            end
          end
        end
        if (stg_done[pipe]) begin
          done_pulses[pipe]++;
          if (done_pulses[pipe] > planned_last[pipe]) begin
            fail($sformatf("pipe %0d: stg_done before the packet's last plan record", pipe));
          end
        end
        if (!init_done && s_tready[pipe]) begin
          fail($sformatf("pipe %0d: tready before init_done", pipe));
        end
      end

      if (u_mem.errors != 0) begin
        fail({"memory model: ", u_mem.first_error});
        u_mem.errors = 0;
      end

      if (cycle > ClockLimit) begin
        fail("clock limit reached");
        finish_test();
      end
      if (cycle - last_progress > StallLimit) begin
        fail("no progress");
        finish_test();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admission request order across the pipes
  // ---------------------------------------------------------------------------
  // Requests must follow the clock of their last beat, pipe 0 first within a
  // clock, and leave RequestDelay clocks after it plus every clock spent
  // waiting for adm_ready. Only good packets may run while this is enabled.
  localparam int ReadyHistory = 1024;

  bit     order_check = 1'b0;
  longint order_clock = 0;
  longint order_key = -1;
  longint eop_clock [NumPipes][$];
  bit     ready_hist [ReadyHistory];
  int     order_requests = 0;
  int     order_waits = 0;
  int     order_cross = 0;

  always @(posedge clk) begin
    if (!rst_n || !order_check) begin
      order_key = -1;
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        eop_clock[pipe].delete();
      end
    end else begin
      order_clock++;
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (s_tvalid[pipe] && s_tready[pipe] && s_tlast[pipe]) begin
          eop_clock[pipe].push_back(order_clock);
        end
      end
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (adm_req_valid[pipe] && (eop_clock[pipe].size() == 0)) begin
          fail($sformatf("pipe %0d: request with no last beat taken", pipe));
        end else if (adm_req_valid[pipe]) begin
          longint ended;
          longint key;
          int     waits;
          ended = eop_clock[pipe].pop_front();
          key   = 2 * ended + pipe;
          waits = 0;
          for (longint clock = ended + 1; clock < order_clock; clock++) begin
            if (ready_hist[clock % ReadyHistory]) begin
              fail($sformatf("pipe %0d: request of the last beat at %0d passed adm_ready at %0d",
                             pipe, ended, clock));
            end
            waits++;
          end
          if (order_clock - ended - waits != RequestDelay) begin
            fail($sformatf("pipe %0d: request %0d clocks after its last beat with %0d waiting",
                           pipe, order_clock - ended, waits));
          end
          if (key <= order_key) begin
            fail($sformatf("pipe %0d: request of the last beat at %0d after one of %0d on pipe %0d",
                           pipe, ended, order_key / 2, order_key % 2));
          end
          if ((order_key >= 0) && (order_key % 2 != pipe)) begin
            order_cross++;
          end
          order_key = key;
          order_requests++;
          order_waits += waits;
        end
      end
      ready_hist[order_clock % ReadyHistory] = adm_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Clears of taken nodes, as the buffer manager's allocator would order them
  // ---------------------------------------------------------------------------
  // One clear per clock, and a channel never in two clocks running. With
  // spare_clears set, clocks without a take clear a free node of a random
  // channel, so that sets meet clears on their bank.
  bit spare_clears = 1'b0;

  always @(negedge clk) begin
    int chan;
    clear_valid <= '0;
    chan = $urandom_range(NumChannels - 1);
    if (!rst_n) begin
      clear_node <= '0;
      clears_due.delete();
    end else if (clears_due.size() != 0 &&
                 !(clear_valid[0] && (clear_node[0] >> NodeIndexWidth) ==
                   (clears_due[0] >> NodeIndexWidth))) begin
      clear_valid[0] <= 1'b1;
      clear_node[0]  <= node_t'(clears_due.pop_front());
    end else if (spare_clears && clears_due.size() == 0 && free_nodes[chan].size() != 0 &&
                 !(clear_valid[0] && (clear_node[0] >> NodeIndexWidth) == chan)) begin
      clear_valid[0] <= 1'b1;
      clear_node[0]  <= node_t'((chan << NodeIndexWidth) | free_nodes[chan][0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Idle outputs in reset
  // ---------------------------------------------------------------------------
  // Outputs are sampled at the falling edge. The first reset is checked only
  // after a rising edge in it, because rst_n starts low at time zero and the
  // asynchronous reset need not see a falling edge then.
  int reset_edges = 0;
  int reset_checks = 0;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
  end

  always @(negedge clk) begin
    if (!rst_n && ((cycle > 0) || (reset_edges > 0))) begin
      reset_checks++;
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (s_tready[pipe] || adm_req_valid[pipe] || ing_err_valid[pipe]) begin
          fail($sformatf("pipe %0d in reset: tready %0d, adm_req_valid %0d, err_valid %0d", pipe,
                         s_tready[pipe], adm_req_valid[pipe], ing_err_valid[pipe]));
        end
        if (stg_rd_en[pipe] || stg_done[pipe] || plan_ready[pipe] || commit_valid[pipe]) begin
          fail($sformatf({"pipe %0d in reset: stg_rd_en %0d, stg_done %0d, plan_ready %0d, ",
                          "commit_valid %0d"}, pipe, stg_rd_en[pipe], stg_done[pipe],
                         plan_ready[pipe], commit_valid[pipe]));
        end
      end
      if ((aw_valid != '0) || (w_valid != '0) || (b_ready != '0)) begin
        fail($sformatf("in reset: aw_valid %04h, w_valid %04h, b_ready %04h", aw_valid, w_valid,
                       b_ready));
      end
      if (poison_wr[NumPipes].valid || wr_err_valid) begin
        fail($sformatf("in reset: poison set %0d, err_valid %0d", poison_wr[NumPipes].valid,
                       wr_err_valid));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coverage of internal corner states
  // ---------------------------------------------------------------------------
  typedef enum int {
    CovTailBypass,
    CovTailFull,
    CovReleaseWait,
    CovStageFull,
    CovCreditStall,
    CovIdsExhausted,
    CovChanLock,
    CovChanBusy,
    CovTwoCommits,
    CovPoison,
    CovCount
  } cov_e;

  longint cov [CovCount];
  longint cov_chan [NumChannels][CovCount];
  string  cov_name [CovCount] = '{"tail-line read bypass", "tail-line queue full",
                                  "release waits for tail line", "staging full",
                                  "burst waits for W FIFO space", "write IDs exhausted",
                                  "channel locked for second line", "channel busy",
                                  "two commits in a clock", "poisoned commit"};

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_cov_ing
    always @(posedge clk) begin
      if (rst_n) begin
        cov[CovTailBypass]  += longint'(g_ing[pipe].u_ing.rd_valid_q && g_ing[pipe].u_ing.rd_hit_q);
        cov[CovTailFull]    += longint'(g_ing[pipe].u_ing.tail_count_q == 4);
        cov[CovReleaseWait] += longint'(g_ing[pipe].u_ing.release_wait);
        cov[CovStageFull]   += longint'(!g_ing[pipe].u_ing.room);
      end
    end
  end

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_cov_chan
    always @(posedge clk) begin
      if (rst_n) begin
        cov_chan[chan][CovCreditStall] += longint'((|u_wr.g_chan[chan].u_chan.req_valid_i) &&
                                                   !u_wr.g_chan[chan].u_chan.lock_q &&
                                                   (u_wr.g_chan[chan].u_chan.credit_q <
                                                    u_wr.g_chan[chan].u_chan.need));
        cov_chan[chan][CovIdsExhausted] += longint'(!u_wr.g_chan[chan].u_chan.free_any);
        cov_chan[chan][CovChanLock] += longint'(u_wr.g_chan[chan].u_chan.lock_q);
        cov_chan[chan][CovChanBusy] += longint'(chan_busy[chan]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cov[CovTwoCommits] += longint'(commit_valid[1]);
      cov[CovPoison]     += longint'(poison_wr[NumPipes].valid);
    end
  end

  task automatic report_coverage();
    for (int chan = 0; chan < NumChannels; chan++) begin
      for (int item = CovCreditStall; item <= CovChanBusy; item++) begin
        cov[item] += cov_chan[chan][item];
      end
    end
    for (int item = 0; item < CovCount; item++) begin
      $display("coverage: %-32s %0d clocks", cov_name[item], cov[item]);
      if (cov[item] == 0) begin
        fail($sformatf("corner state never reached: %s", cov_name[item]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  function automatic bit traffic_idle();
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if ((send_q[pipe].size() != 0) || (src_pkt[pipe] != null) || s_tvalid[pipe] ||
          (plan_q[pipe].size() != 0) || plan_valid[pipe] ||
          (done_pulses[pipe] != accepted_pkts[pipe]) ||
          (good_q[pipe].size() != 0) || (bad_q[pipe].size() != 0)) begin
        return 1'b0;
      end
    end
    return (adm_pkt.size() == 0) && (commit_q.size() == 0) && u_mem.idle();
  endfunction

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 50) begin
      @(posedge clk);
      quiet = traffic_idle() ? quiet + 1 : 0;
    end
  endtask

  // Single-bit flips in staging lines, at most one per line, so every flip
  // is either corrected on read or overwritten
  int flip_per_mille;
  int flips_done [NumPipes];
  int ecc_events [NumPipes];
  bit flipped [NumPipes][StageLines];

  always @(negedge clk) begin
    if (rst_n && init_done && $urandom_range(999) < flip_per_mille) begin
      int pipe;
      int line;
      int bit_index;
      pipe      = $urandom_range(NumPipes - 1);
      line      = $urandom_range(StageLines - 1);
      bit_index = $urandom_range(1023);
      if (!flipped[pipe][line]) begin
        flipped[pipe][line] = 1'b1;
        flips_done[pipe]++;
        if (pipe == 0) g_ing[0].u_ing.u_stage.mem_q[line][bit_index] ^= 1'b1;
        else g_ing[1].u_ing.u_stage.mem_q[line][bit_index] ^= 1'b1;
      end
    end
  end

  // Double-bit flips in the first line of chosen packets, applied once the
  // line has been written and before the write path reads it
  int double_per_mille = 0;
  int double_pipe [$];
  int double_line [$];
  int double_targets [NumPipes];
  int double_reads [NumPipes];
  int double_logs [NumPipes];

  localparam int StageWordBits = LineBits / 4;
  localparam int StageCodeBits = StageWordBits + ctm_secded_pkg::parity_width(StageWordBits) + 1;

  always @(negedge clk) begin
    while (double_pipe.size() != 0) begin
      int pipe;
      int line;
      int base;
      pipe = double_pipe.pop_front();
      line = double_line.pop_front();
      base = 2 * StageCodeBits;
      if (pipe == 0) begin
        g_ing[0].u_ing.u_stage.mem_q[line][base + 10]  ^= 1'b1;
        g_ing[0].u_ing.u_stage.mem_q[line][base + 100] ^= 1'b1;
      end else begin
        g_ing[1].u_ing.u_stage.mem_q[line][base + 10]  ^= 1'b1;
        g_ing[1].u_ing.u_stage.mem_q[line][base + 100] ^= 1'b1;
      end
    end
  end

  task automatic start_phase(string name);
    phase_name = name;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      first_beat[pipe] = -1;
      last_beat[pipe]  = -1;
    end
  endtask

  task automatic check_staging_empty();
    if (g_ing[0].u_ing.used_lines != 0 || g_ing[1].u_ing.used_lines != 0) begin
      fail($sformatf("staging not released: %0d and %0d lines in use",
                     g_ing[0].u_ing.used_lines, g_ing[1].u_ing.used_lines));
    end
  endtask

  // Models restart with the DUT, as the rest of the block would
  task automatic reset_models();
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      send_q[pipe].delete();
      good_q[pipe].delete();
      bad_q[pipe].delete();
      plan_q[pipe].delete();
      plan_order[pipe].delete();
      src_pkt[pipe]       = null;
      planned_last[pipe]  = 0;
      done_pulses[pipe]   = 0;
      accepted_pkts[pipe] = 0;
    end
    adm_pkt.delete();
    adm_due.delete();
    commit_q.delete();
    poison_expect.delete();
    sets_seen = 0;
    linked.delete();
    tail_node.delete();
    tail_slot.delete();
    tail_valid.delete();
    node_refs.delete();
    node_open.delete();
    for (int chan = 0; chan < NumChannels; chan++) begin
      free_nodes[chan].delete();
      for (int index = 0; index < NodesPerChan; index++) begin
        free_nodes[chan].push_back(index);
      end
    end
    wr_errors     = 0;
    wr_err_expect = 0;
    next_order    = 0;
    committed  = 0;
    u_mem.reset_state();
  endtask

  task automatic finish_test();
    if (poison_expect.size() != sets_seen) begin
      fail($sformatf("%0d poisoned packets expected, %0d poison bits set", poison_expect.size(),
                     sets_seen));
    end
    if (wr_errors != wr_err_expect) begin
      fail($sformatf("%0d write response errors logged, %0d expected", wr_errors,
                     wr_err_expect));
    end
    if (errors == 0) begin
      $display("TEST PASSED ingwr");
    end else begin
      $display("TEST FAILED ingwr: %s (%0d errors)", first_error, errors);
    end
    $finish;
  endtask

  initial begin
    real small_rate [NumPipes];
    real large_rate [NumPipes];
    real commit_rate;
    longint start;

    for (int chan = 0; chan < NumChannels; chan++) begin
      for (int index = 0; index < NodesPerChan; index++) begin
        free_nodes[chan].push_back(index);
      end
    end
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      src_pkt[pipe] = null;
    end

    rst_n     = 1'b0;
    init_done = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    init_done <= 1'b1;

    // Mixed traffic with back-pressure everywhere and errors
    start_phase("mixed");
    src_pct             = 70;
    accept_pct          = 80;
    adm_ready_pct       = 85;
    plan_pct            = 70;
    drain_pct           = 25;
    u_mem.ready_pct     = 80;
    u_mem.lat_min       = 2;
    u_mem.lat_max       = 40;
    u_mem.err_per_mille = 10;
    gen_mixed(700, 8);
    wait_idle();
    check_staging_empty();

    // Slow memory, so W FIFOs, IDs and staging fill
    start_phase("slow-memory");
    src_pct             = 100;
    accept_pct          = 95;
    adm_ready_pct       = 100;
    plan_pct            = 100;
    u_mem.ready_pct     = 25;
    u_mem.lat_min       = 20;
    u_mem.lat_max       = 120;
    u_mem.err_per_mille = 5;
    gen_mixed(300, 4);
    wait_idle();
    check_staging_empty();
    $display("slow-memory: tready low for %0d and %0d clocks", ready_low_clocks[0],
             ready_low_clocks[1]);

    // Write latency long enough to use every write ID of a channel
    start_phase("long-latency");
    src_pct             = 100;
    accept_pct          = 100;
    u_mem.ready_pct     = 100;
    u_mem.lat_min       = 200;
    u_mem.lat_max       = 400;
    u_mem.err_per_mille = 5;
    gen_mixed(150, 0);
    wait_idle();
    check_staging_empty();

    // Reset in mid-traffic, then traffic from the first clock after it
    start_phase("reset");
    src_pct             = 90;
    accept_pct          = 90;
    u_mem.ready_pct     = 70;
    u_mem.lat_min       = 5;
    u_mem.lat_max       = 60;
    u_mem.err_per_mille = 5;
    gen_mixed(200, 5);
    repeat (1500) @(posedge clk);
    $display("reset: asserted with %0d packets unsent and %0d awaiting commit",
             send_q[0].size() + send_q[1].size(), commit_q.size());
    start = reset_checks;
    rst_n     <= 1'b0;
    init_done <= 1'b0;
    @(posedge clk);
    reset_models();
    repeat (4) @(posedge clk);
    gen_mixed(150, 5);
    rst_n <= 1'b1;
    $display("reset: outputs idle in %0d clocks of reset in mid-traffic", reset_checks - start);
    if (reset_checks - start < 5) begin
      fail($sformatf("outputs checked in %0d clocks of the mid-traffic reset", reset_checks - start));
    end
    repeat (12) @(posedge clk);
    init_done <= 1'b1;
    wait_idle();
    check_staging_empty();

    // Admission back-pressure and heavy drops
    start_phase("admission-stall");
    src_pct             = 100;
    accept_pct          = 40;
    adm_ready_pct       = 30;
    u_mem.ready_pct     = 90;
    u_mem.lat_min       = 2;
    u_mem.lat_max       = 10;
    u_mem.err_per_mille = 0;
    gen_mixed(300, 6);
    wait_idle();
    check_staging_empty();

    // Unbroken beat stream with tail lines, so they wait for a free write clock
    start_phase("tail-lines");
    src_pct             = 100;
    accept_pct          = 90;
    adm_ready_pct       = 100;
    plan_pct            = 100;
    u_mem.ready_pct     = 100;
    u_mem.lat_min       = 3;
    u_mem.lat_max       = 6;
    u_mem.err_per_mille = 2;
    gen_tail(1500);
    wait_idle();
    check_staging_empty();

    // Both pipes into one queue with admission back-pressure, so requests
    // wait while the other pipe ends packets
    start_phase("pipe-order");
    src_pct             = 90;
    accept_pct          = 100;
    adm_ready_pct       = 60;
    plan_pct            = 100;
    u_mem.ready_pct     = 100;
    u_mem.lat_min       = 3;
    u_mem.lat_max       = 6;
    u_mem.err_per_mille = 0;
    order_check         = 1'b1;
    gen_order(OrderPackets, 9);
    wait_idle();
    order_check         = 1'b0;
    check_staging_empty();
    $display("pipe-order: %0d requests, %0d clocks waiting, %0d pipe changes", order_requests,
             order_waits, order_cross);
    if ((order_requests != 2 * OrderPackets) || (order_waits == 0)) begin
      fail($sformatf("pipe-order: %0d requests and %0d waiting clocks", order_requests,
                     order_waits));
    end

    // 64-byte packets back to back
    start_phase("small-rate");
    room_pct            = 100;
    u_mem.err_per_mille = 0;
    src_pct             = 100;
    accept_pct          = 100;
    adm_ready_pct       = 100;
    plan_pct            = 100;
    drain_pct           = 0;
    spread_queues       = 1'b1;
    u_mem.ready_pct     = 100;
    u_mem.lat_min       = 3;
    u_mem.lat_max       = 6;
    start               = cycle;
    gen_fixed(SmallPackets, 64);
    wait_idle();
    check_staging_empty();
    commit_rate = real'(2 * SmallPackets) / real'(last_commit - start);
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      small_rate[pipe] = real'(SmallPackets) / real'(last_beat[pipe] - first_beat[pipe] + 1);
      $display("small-rate: pipe %0d accepted %0d packets of 64 bytes in %0d clocks, %s", pipe,
               SmallPackets, last_beat[pipe] - first_beat[pipe] + 1,
               $sformatf("%0.3f per clock", small_rate[pipe]));
      if (small_rate[pipe] < SmallRateTarget) begin
        fail($sformatf("pipe %0d: %0.3f packets per clock, target %0.2f", pipe,
                       small_rate[pipe], SmallRateTarget));
      end
    end
    $display("small-rate: %0.3f commits per clock over both pipes", commit_rate);
    if (commit_rate < 2 * SmallRateTarget) begin
      fail($sformatf("%0.3f commits per clock, target %0.2f", commit_rate, 2 * SmallRateTarget));
    end

    // Large packets, write beats per clock
    start_phase("large-rate");
    start = cycle;
    gen_fixed(LargePackets, LargeLength);
    wait_idle();
    check_staging_empty();
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      int beats;
      beats = LargePackets * ((cells_of(LargeLength) - 1) * BeatsPerBuffer +
                              last_beats_of(LargeLength));
      large_rate[pipe] = real'(beats) / real'(last_commit - first_beat[pipe]);
      $display("large-rate: pipe %0d wrote %0d beats of %0d-byte packets in %0d clocks, %s",
               pipe, beats, LargeLength, last_commit - first_beat[pipe],
               $sformatf("%0.3f per clock", large_rate[pipe]));
      if (large_rate[pipe] < LargeRateTarget) begin
        fail($sformatf("pipe %0d: %0.3f write beats per clock, target %0.2f", pipe,
                       large_rate[pipe], LargeRateTarget));
      end
    end

    // Single-bit flips in staging under traffic change no byte
    start_phase("staging-flips");
    flip_per_mille = 100;
    gen_mixed(400, 8);
    wait_idle();
    flip_per_mille = 0;
    check_staging_empty();
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      $display("staging-flips: pipe %0d, %0d bits flipped, %0d corrected on read", pipe,
               flips_done[pipe], ecc_events[pipe]);
      if (ecc_events[pipe] == 0) begin
        fail($sformatf("pipe %0d: no corrected staging error", pipe));
      end
    end

    // Double-bit flips in staging under traffic poison exactly their packets
    start_phase("staging-double");
    double_per_mille    = 40;
    u_mem.err_per_mille = 3;
    gen_mixed(300, 4);
    wait_idle();
    double_per_mille    = 0;
    u_mem.err_per_mille = 0;
    gen_fixed(50, 300);
    wait_idle();
    check_staging_empty();
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      $display("staging-double: pipe %0d, %0d packets with a double error, %0d bad reads, %0d logged",
               pipe, double_targets[pipe], double_reads[pipe], double_logs[pipe]);
      if (double_targets[pipe] == 0) begin
        fail($sformatf("pipe %0d: no staging line with a double error", pipe));
      end
      if ((double_reads[pipe] != double_targets[pipe]) ||
          (double_logs[pipe] != double_targets[pipe])) begin
        fail($sformatf("pipe %0d: %0d double errors flipped, %0d read and %0d logged", pipe,
                       double_targets[pipe], double_reads[pipe], double_logs[pipe]));
      end
    end

    // Every write response fails while commit room is scarce, so far more
    // than eight poisoned packets wait in the ROB; each must commit with its
    // bit set and be logged once
    start_phase("all-responses-fail");
    room_pct            = 5;
    u_mem.err_per_mille = 1000;
    max_pending         = 0;
    spare_clears        = 1'b1;
    gen_mixed(300, 0);
    wait_idle();
    spare_clears        = 1'b0;
    room_pct            = 80;
    u_mem.err_per_mille = 0;
    check_staging_empty();
    $display("all-responses-fail: up to %0d packets waited for commit", max_pending);
    if (max_pending <= 8) begin
      fail($sformatf("only %0d packets waited for commit at once", max_pending));
    end

    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      $display("packets: pipe %0d sent %0d, accepted %0d, dropped %0d, errored %0d", pipe,
               sent_pkts[pipe], accepted_total[pipe], dropped_pkts[pipe], fmt_errors[pipe]);
    end
    $display("packets: %0d poisoned, %0d by write responses, since the last reset",
             sets_seen, wr_errors);
    $display("clocks: %0d", cycle);
    report_coverage();
    finish_test();
  end

endmodule
