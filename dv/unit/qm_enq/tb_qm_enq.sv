// =============================================================================
// tb_qm_enq.sv : enqueue pipeline, tail state and link memory testbench
// =============================================================================

module tb_qm_enq;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned AdmLatency     = ctm_adm_pkg::AdmLatency;
  localparam int unsigned WatchdogClocks = 400000;
  localparam int unsigned StallClocks    = 20000;
  localparam int unsigned InitLimit      = 4096 + 8;
  localparam real         LineRate64     = 1.55;

  // ---------------------------------------------------------------------------
  // Clock, reset and the units under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = !clk;

  logic         [NumPipes-1:0]     enq_valid;
  adm_res_t     [NumPipes-1:0]     enq;
  logic                            enq_ready;
  logic [EnqFifoCountWidth-1:0]    enq_waiting;
  logic         [EnqLanes-1:0]     node_ret_valid;
  node_res_t    [EnqLanes-1:0]     node_ret;
  logic         [NumPipes-1:0]     alloc_valid;
  node_t        [NumPipes-1:0]     alloc_node;
  logic         [NumPipes-1:0]     alloc_take;
  logic         [NumPipes-1:0]     plan_valid;
  wr_plan_t     [NumPipes-1:0]     plan;
  logic         [NumPipes-1:0]     plan_ready;
  logic         [NumPipes-1:0]     commit_valid;
  commit_t      [NumPipes-1:0]     commit;

  logic                            tail_init_done;
  logic         [EnqLanes-1:0]     tail_rd_en;
  queue_t       [EnqLanes-1:0]     tail_rd_queue;
  logic         [EnqLanes-1:0]     tail_rd_valid;
  qm_tail_t     [EnqLanes-1:0]     tail_rd_tail;
  epoch_t       [EnqLanes-1:0]     tail_rd_epoch;
  logic         [EnqLanes-1:0]     tail_rd_bad;
  logic         [EnqLanes-1:0]     tail_wr_en;
  queue_t       [EnqLanes-1:0]     tail_wr_queue;
  qm_tail_t     [EnqLanes-1:0]     tail_wr_tail;
  logic         [EnqLanes-1:0]     link_wr_valid;
  qm_link_wr_t  [EnqLanes-1:0]     link_wr;
  logic                            link_wr_ready;
  logic         [EnqLanes-1:0]     lnk_cnt_valid;
  qm_lnk_cnt_t  [EnqLanes-1:0]     lnk_cnt;
  qm_inflight_t [QmInflight-1:0]   inflight;
  logic         [EnqLanes-1:0]     unwritten_valid;
  node_t        [EnqLanes-1:0]     unwritten_node;

  logic         [NumPipes-1:0]     drain_valid;
  qm_drain_t    [NumPipes-1:0]     drain;
  logic         [NumPipes-1:0]     rd_valid;
  node_t        [NumPipes-1:0]     rd_node;
  logic         [NumPipes-1:0]     rd_ready;
  logic         [NumPipes-1:0]     rsp_valid;
  qm_lnk_rsp_t  [NumPipes-1:0]     rsp;
  logic         [StackPorts-1:0]   aux_valid;
  lnk_aux_req_t [StackPorts-1:0]   aux_req;
  logic         [StackPorts-1:0]   aux_ready;
  logic         [StackPorts-1:0]   aux_rsp_valid;
  lnk_aux_rsp_t [StackPorts-1:0]   aux_rsp;
  logic                            scrub_valid;
  node_t                           scrub_node;
  logic                            scrub_ready;
  logic                            tail_scrub_valid;
  queue_t                          tail_scrub_queue;
  logic                            tail_scrub_lane;
  logic                            tail_scrub_ready;
  logic     [LinkErrSources-1:0]   link_err_valid;
  err_evt_t [LinkErrSources-1:0]   link_err;
  logic     [TailErrSources-1:0]   tail_err_valid;
  err_evt_t [TailErrSources-1:0]   tail_err;

  ctm_qm_enq u_enq (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .init_done_i      (tail_init_done),
    .enq_valid_i      (enq_valid),
    .enq_i            (enq),
    .enq_ready_o      (enq_ready),
    .node_ret_valid_o (node_ret_valid),
    .node_ret_o       (node_ret),
    .alloc_valid_i    (alloc_valid),
    .alloc_node_i     (alloc_node),
    .alloc_take_o     (alloc_take),
    .plan_valid_o     (plan_valid),
    .plan_o           (plan),
    .plan_ready_i     (plan_ready),
    .commit_valid_i   (commit_valid),
    .tail_rd_en_o     (tail_rd_en),
    .tail_rd_queue_o  (tail_rd_queue),
    .tail_rd_valid_i  (tail_rd_valid),
    .tail_rd_tail_i   (tail_rd_tail),
    .tail_rd_epoch_i  (tail_rd_epoch),
    .tail_rd_bad_i    (tail_rd_bad),
    .tail_wr_en_o     (tail_wr_en),
    .tail_wr_queue_o  (tail_wr_queue),
    .tail_wr_tail_o   (tail_wr_tail),
    .link_wr_valid_o  (link_wr_valid),
    .link_wr_o        (link_wr),
    .link_wr_ready_i  (link_wr_ready),
    .lnk_cnt_valid_o  (lnk_cnt_valid),
    .lnk_cnt_o        (lnk_cnt),
    .inflight_o       (inflight),
    .waiting_o        (enq_waiting),
    .issued_o         (),
    .unwritten_o      (unwritten_valid),
    .unwritten_node_o (unwritten_node)
  );

  ctm_qm_tail u_tail (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .init_done_o   (tail_init_done),
    .rd_en_i       (tail_rd_en),
    .rd_queue_i    (tail_rd_queue),
    .rd_valid_o    (tail_rd_valid),
    .rd_tail_o     (tail_rd_tail),
    .rd_epoch_o    (tail_rd_epoch),
    .rd_bad_o      (tail_rd_bad),
    .wr_en_i       (tail_wr_en),
    .wr_queue_i    (tail_wr_queue),
    .wr_tail_i     (tail_wr_tail),
    .drain_valid_i (drain_valid),
    .drain_i       (drain),
    .scrub_valid_i (tail_scrub_valid),
    .scrub_queue_i (tail_scrub_queue),
    .scrub_lane_i  (tail_scrub_lane),
    .scrub_ready_o (tail_scrub_ready),
    .err_valid_o   (tail_err_valid),
    .err_o         (tail_err)
  );

  ctm_qm_link u_link (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .wr_valid_i        (link_wr_valid),
    .wr_i              (link_wr),
    .wr_ready_o        (link_wr_ready),
    .rd_valid_i        (rd_valid),
    .rd_node_i         (rd_node),
    .rd_ready_o        (rd_ready),
    .rsp_valid_o       (rsp_valid),
    .rsp_o             (rsp),
    .aux_req_valid_i   (aux_valid),
    .aux_req_i         (aux_req),
    .aux_req_ready_o   (aux_ready),
    .aux_rsp_valid_o   (aux_rsp_valid),
    .aux_rsp_o         (aux_rsp),
    .scrub_req_valid_i (link_scrub_valid),
    .scrub_req_node_i  (link_scrub_node),
    .scrub_req_ready_o (scrub_ready),
    .err_valid_o       (link_err_valid),
    .err_o             (link_err)
  );

  // ---------------------------------------------------------------------------
  // Link walker of the scrubber, for the stall phase
  // ---------------------------------------------------------------------------
  // The walker has a reset of its own, so that its link walk can be started
  // again at once instead of after a round of the tail state walk.
  logic                 walker_on;
  logic                 walker_rst_n;
  logic                 peek_valid;
  node_t                peek_node;
  logic                 peek_ready;
  logic                 peek_rsp_valid;
  ctm_bufm_pkg::word_t  peek_used;
  logic                 walk_link_valid;
  node_t                walk_link_node;
  logic                 link_scrub_valid;
  node_t                link_scrub_node;

  ctm_ras_scrub u_walker (
    .clk_i             (clk),
    .rst_ni            (walker_rst_n),
    .init_done_i       (tail_init_done),
    .enable_i          (walker_on),
    .interval_i        (16'd0),
    .peek_valid_o      (peek_valid),
    .peek_node_o       (peek_node),
    .peek_ready_i      (peek_ready),
    .peek_rsp_valid_i  (peek_rsp_valid),
    .peek_used_i       (peek_used),
    .peek_error_i      (1'b0),
    .unwritten_valid_i (unwritten_valid),
    .unwritten_node_i  (unwritten_node),
    .link_valid_o      (walk_link_valid),
    .link_node_o       (walk_link_node),
    .link_ready_i      (walker_on && scrub_ready),
    .head_valid_o      (),
    .head_index_o      (),
    .head_ready_i      ('1),
    .tail_valid_o      (),
    .tail_queue_o      (),
    .tail_lane_o       (),
    .tail_ready_i      (1'b1),
    .passes_o          ()
  );

  assign link_scrub_valid = walker_on ? walk_link_valid : scrub_valid;
  assign link_scrub_node  = walker_on ? walk_link_node : scrub_node;

  // Two-read two-write RAM checked on its own at small size
  logic lvt_done;
  int   lvt_errors;

  logic lvt_rst_n = 1'b0;

  tb_qm_enq_lvt u_lvt (
    .clk_i    (clk),
    .rst_ni   (lvt_rst_n),
    .done_o   (lvt_done),
    .errors_o (lvt_errors)
  );

  // Queue manager top with the dequeue pipelines, end to end
  logic top_done;
  int   top_errors;

  tb_qm_enq_top u_top (
    .clk_i    (clk),
    .rst_ni   (lvt_rst_n),
    .done_o   (top_done),
    .errors_o (top_errors)
  );

  // ---------------------------------------------------------------------------
  // Bit flips in the link banks
  // ---------------------------------------------------------------------------
  logic        flip_req;
  chan_t       flip_bank;
  node_index_t flip_index;
  int          flip_bit;

  for (genvar bank = 0; bank < NumChannels; bank++) begin : g_flip
    always @(posedge clk) begin
      if (flip_req && (flip_bank == chan_t'(bank))) begin
        u_link.g_bank[bank].u_bank.u_ram.mem_q[flip_index][flip_bit] <=
          !u_link.g_bank[bank].u_bank.u_ram.mem_q[flip_index][flip_bit];
      end
    end
  end

  // Free nodes get random link words, as after power-up, so that a scrub read
  // of an entry not yet written shows as a check-bit event
  logic scramble_req;
  bit   scramble_node[NumNodes];

  for (genvar bank = 0; bank < NumChannels; bank++) begin : g_scramble
    always @(posedge clk) begin
      if (scramble_req) begin
        for (int index = 0; index < NodesPerChan; index++) begin
          if (scramble_node[bank * NodesPerChan + index]) begin
            u_link.g_bank[bank].u_bank.u_ram.mem_q[index] <=
              {$urandom(), $urandom(), $urandom(), $urandom()};
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bit flips in the tail state copies
  // ---------------------------------------------------------------------------
  // Copies 0 to 3 are the data copies of write port copy / 2 read by port
  // copy % 2, copies 4 and 5 the live-value tags of write ports 0 and 1.
  localparam int TailBanks = NumQueues / InitClocksMax;

  logic       tail_flip_req;
  queue_t     tail_flip_queue;
  logic [5:0] tail_flip_copies;
  int         tail_flip_bit;

  for (genvar bank = 0; bank < TailBanks; bank++) begin : g_tail_flip
    for (genvar wport = 0; wport < 2; wport++) begin : g_wport
      for (genvar rport = 0; rport < 2; rport++) begin : g_rport
        always @(posedge clk) begin
          if (tail_flip_req && tail_flip_copies[2 * wport + rport] &&
              (tail_flip_queue % TailBanks == bank)) begin
            u_tail.u_state.g_bank[bank].g_wport[wport].g_rport[rport].u_data.mem_q[tail_flip_queue / TailBanks][tail_flip_bit] <=
              !u_tail.u_state.g_bank[bank].g_wport[wport].g_rport[rport].u_data.mem_q[tail_flip_queue / TailBanks][tail_flip_bit];
          end
        end
      end

      always @(posedge clk) begin
        if (tail_flip_req && tail_flip_copies[4 + wport] && (tail_flip_queue % TailBanks == bank)) begin
          u_tail.u_state.g_bank[bank].g_wport[wport].u_tag.mem_q[tail_flip_queue / TailBanks][tail_flip_bit % 3] <=
            !u_tail.u_state.g_bank[bank].g_wport[wport].u_tag.mem_q[tail_flip_queue / TailBanks][tail_flip_bit % 3];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  typedef struct {
    queue_t queue;
    logic   lane;
  } tail_scrub_t;

  typedef struct {
    int       idx;
    adm_res_t res;
  } pkt_t;

  typedef struct {
    longint   due;
    logic [NumPipes-1:0] valid;
    adm_res_t [NumPipes-1:0] res;
  } adm_slot_t;

  typedef struct {
    int     idx;
    longint due;
  } commit_item_t;

  typedef struct {
    bit    fresh;
    node_t first_node;
  } bcast_t;

  typedef struct {
    logic [NumPipes-1:0] valid;
    queue_t              queue[NumPipes];
    int                  length[NumPipes];
  } pair_t;

  typedef struct {
    bit    write;
    node_t node;
    node_t next;
    bit    double;
  } aux_op_t;

  longint        now;
  int            errors;
  longint        last_progress;

  // Admission model and traffic
  adm_slot_t     adm_line[$];
  pkt_t          pkts[int];
  int            next_idx;
  int            pipe_pend[NumPipes][$];
  wr_plan_t      recs[int][$];
  bit            complete[int];
  int            next_proc;
  stg_line_t     stg_next[NumPipes];
  int            gen_remaining;
  int            gen_rate;
  int            accept_rate;
  queue_t        pool[$];
  int            len_mode;
  pair_t         directed[$];
  int            generated;

  // Commits
  commit_item_t  commit_q[$];
  bit            hold_commits;
  bit            trickle;
  int            commit_delay_max;
  int            planned_total;
  int            committed_total;
  int            max_uncommitted;
  int            plan_ready_rate;

  // Queue model
  bit            mq_valid[int];
  bit            mq_drained[int];
  node_t         mq_nodes[int][$];
  int            mq_fill[int];
  bit            mq_pol[int];
  pkt_count_t    mq_count[int];
  pkt_count_t    committed[int];
  pkt_count_t    bcast_l[int];
  epoch_t        epoch_tb[int];
  link_entry_t   exp_entry[int];
  bcast_t        bcast[longint];
  bit            drains_on;
  int            drains_done;

  // Allocator model
  node_t         free_list[NumChannels][$];
  bit            taken[int];
  bit            offer_valid[NumPipes];
  node_t         offer_node[NumPipes];
  int            offer_passed[NumPipes];
  int            alloc_rate;
  longint        ret_expected;
  longint        ret_got;

  // Link memory access
  node_t         rd_todo[NumPipes][$];
  node_t         rd_expect[NumPipes][$];
  int            reads_checked;
  aux_op_t       aux_todo[StackPorts][$];
  node_t         aux_expect[StackPorts][$];
  node_t         aux_model[int];
  bit            aux_expect_double[StackPorts][$];
  pkt_count_t    commit_seq[int];
  node_t         scrub_todo[$];
  tail_scrub_t   tail_scrub_todo[$];
  longint        tail_owner_write[int];
  longint        tail_scrub_read[int];
  int            tail_scrub_writes;
  int            take_unwritten;
  int            take_write_max;
  longint        take_clock[int];
  int            tail_scrub_dropped;
  int            tail_single_seen;
  int            tail_double_seen;
  int            tail_single_allowed;
  int            tail_double_allowed;
  int            err_single_seen;
  int            err_double_seen;
  int            err_allowed;

  // Free stack operations go to the port of their node's channel
  int            aux_together = 0;

  function automatic void aux_push(aux_op_t op);
    aux_todo[int'(node_chan(op.node)) % StackPorts].push_back(op);
  endfunction

  function automatic bit aux_busy();
    for (int port = 0; port < StackPorts; port++) begin
      if ((aux_todo[port].size() != 0) || (aux_expect[port].size() != 0)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Scrub walker against a stalled enqueue
  typedef struct {
    longint              due;
    ctm_bufm_pkg::word_t used;
  } peek_answer_t;

  peek_answer_t  peek_answers[$];
  bit            node_used[int];
  longint        node_take[int];
  bit            written[int];
  bit            stall_on;
  int            stall_left;
  int            stall_kind;
  int            walk_reads;
  int            walk_masked;
  int            walk_pending_reads;
  int            walk_restarts;

  // Measurements
  longint        meas_first;
  longint        meas_last;
  int            meas_count;
  bit            meas_on;
  int            start_cases[3];
  int            waiting_max;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void fail(string text);
    errors++;
    if (errors <= 20) begin
      $display("%0t: ERROR %s", $time, text);
    end
  endfunction

  function automatic longint bkey(queue_t queue, pkt_count_t seq);
    return (longint'(queue) << 32) | longint'(seq);
  endfunction

  function automatic int pick_len();
    int choice;
    choice = $urandom_range(0, 99);
    case (len_mode)
      1: return 64;
      2: return (choice < 50) ? 64 : ((choice < 75) ? 257 : 2032);
      3: return (choice < 50) ? 9216 : ((choice < 75) ? 2032 : $urandom_range(2049, 9216));
      default: begin
        if (choice < 30) return 64;
        if (choice < 40) return 65;
        if (choice < 50) return 257;
        if (choice < 58) return 1500;
        if (choice < 62) return 9216;
        if (choice < 70) return 240 + 256 * $urandom_range(0, 7);
        return $urandom_range(1, 9216);
      end
    endcase
  endfunction

  function automatic adm_res_t make_res(int pipe, queue_t queue, int length);
    adm_res_t res;
    res          = '0;
    res.accept   = ($urandom_range(0, 99) < accept_rate);
    res.reason   = res.accept ? DropNone : DropShared;
    res.pipe     = pipe_t'(pipe);
    res.queue    = queue;
    res.in_port  = port_t'($urandom_range(0, 3));
    res.length   = len_t'(length);
    res.cells    = pkt_cells(len_t'(length));
    res.nodes    = res.accept ? pkt_node_reserve(res.cells) : '0;
    res.ecn      = $urandom_range(0, 1);
    res.stg_line = stg_next[pipe];
    stg_next[pipe] = stg_next[pipe] + stg_line_t'(2 * int'(res.cells));
    return res;
  endfunction

  function automatic bit queue_inflight(queue_t queue);
    for (int entry = 0; entry < QmInflight; entry++) begin
      if (inflight[entry].valid && (inflight[entry].queue == queue)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of one packet, in EOP order
  // ---------------------------------------------------------------------------
  function automatic void process(int idx);
    pkt_t        pkt;
    wr_plan_t    rec[$];
    int          queue;
    bit          fresh;
    int          mode;
    int          start;
    int          pos_end;
    int          records;
    int          last_fill;
    bit          pol;
    pkt_count_t  seq;
    stg_line_t   stg;
    node_t       nodes[$];
    int          new_nodes;
    link_entry_t entry;
    int          first_slot;
    int          slots;

    pkt   = pkts[idx];
    rec   = recs[idx];
    queue = int'(pkt.res.queue);
    if (!mq_valid.exists(queue)) begin
      mq_valid[queue]   = 1'b0;
      mq_drained[queue] = 1'b0;
      mq_fill[queue]    = 0;
      mq_pol[queue]     = 1'b0;
      mq_count[queue]   = '0;
    end

    fresh = !mq_valid[queue] || mq_drained[queue];
    mode  = fresh ? 2 : ((mq_fill[queue] == 8) ? 1 : 0);
    start_cases[mode]++;
    start     = (mode == 0) ? mq_fill[queue] : 0;
    pos_end   = start + int'(pkt.res.cells);
    records   = (pos_end + 7) / 8;
    last_fill = ((pos_end - 1) % 8) + 1;
    pol       = !mq_pol[queue];
    seq       = mq_count[queue] + pkt_count_t'(1);
    stg       = pkt.res.stg_line;

    if (rec.size() != records) begin
      fail($sformatf("packet %0d queue %0d: %0d records, expected %0d", idx, queue,
                     rec.size(), records));
      return;
    end

    new_nodes = 0;
    for (int index = 0; index < records; index++) begin
      first_slot = (index == 0) ? start : 0;
      slots      = ((index == records - 1) ? last_fill : 8) - first_slot;
      if ((index == 0) && (mode == 0)) begin
        if (rec[index].node != mq_nodes[queue][$]) begin
          fail($sformatf("packet %0d: continues in node %h, tail is %h", idx, rec[index].node,
                         mq_nodes[queue][$]));
        end
      end else begin
        if (!taken.exists(int'(rec[index].node))) begin
          fail($sformatf("packet %0d: node %h was not taken from the allocator", idx,
                         rec[index].node));
        end else begin
          taken.delete(int'(rec[index].node));
        end
        new_nodes++;
      end
      nodes.push_back(rec[index].node);
      if ((int'(rec[index].first_slot) != first_slot) || (int'(rec[index].slots) != slots) ||
          (rec[index].last_beats != ((index == records - 1) ?
                                      pkt_last_beats(pkt.res.length) : beats_t'(8))) ||
          (rec[index].stg_line != stg) || (rec[index].pkt_first != (index == 0)) ||
          (rec[index].pkt_last != (index == records - 1)) ||
          (rec[index].tag != commit_tag_t'(idx)) || (rec[index].queue != pkt.res.queue) ||
          (rec[index].in_port != pkt.res.in_port) || (rec[index].length != pkt.res.length) ||
          (rec[index].ecn != pkt.res.ecn) || (rec[index].seq != seq)) begin
        fail($sformatf("packet %0d record %0d: got %h, expected slot %0d slots %0d stg %0d seq %0d",
                       idx, index, rec[index], first_slot, slots, stg, seq));
      end
      stg = stg + stg_line_t'(2 * slots);
    end
    if (new_nodes > int'(pkt.res.nodes)) begin
      fail($sformatf("packet %0d: %0d nodes taken over a reserve of %0d", idx, new_nodes,
                     pkt.res.nodes));
    end

    // Link entries
    if (mode == 1) begin
      exp_entry[int'(mq_nodes[queue][$])].next = nodes[0];
    end
    if (fresh) begin
      mq_nodes[queue].delete();
    end
    for (int index = 0; index < records; index++) begin
      first_slot = (index == 0) ? start : 0;
      slots      = ((index == records - 1) ? last_fill : 8) - first_slot;
      if ((index == 0) && (mode == 0)) begin
        entry = exp_entry[int'(nodes[0])];
      end else begin
        entry = '0;
        mq_nodes[queue].push_back(nodes[index]);
      end
      entry.owner_valid = 1'b1;
      entry.owner       = pkt.res.queue;
      entry.next        = (index < records - 1) ? nodes[index+1] : '0;
      for (int slot = first_slot; slot < first_slot + slots; slot++) begin
        entry.ami[slot] = pol;
      end
      entry.fill = slot_count_t'(first_slot + slots);
      if (index == 0) begin
        entry.cum_bytes       = entry.cum_bytes + CumBytesWidth'(pkt.res.length);
        entry.cum_cells       = entry.cum_cells + CumCellsWidth'(pkt.res.cells);
        entry.in_port[start]  = pkt.res.in_port;
      end
      if (index == records - 1) begin
        entry.last_beats[first_slot + slots - 1] = 3'(pkt_last_beats(pkt.res.length) - 1);
      end
      exp_entry[int'(nodes[index])] = entry;
    end

    mq_valid[queue]   = 1'b1;
    mq_drained[queue] = 1'b0;
    mq_fill[queue]    = last_fill;
    mq_pol[queue]     = pol;
    mq_count[queue]   = seq;

    // Linked count broadcast
    if (!bcast.exists(bkey(pkt.res.queue, seq))) begin
      fail($sformatf("packet %0d: no linked count %0d for queue %0d", idx, seq, queue));
    end else begin
      if ((bcast[bkey(pkt.res.queue, seq)].fresh != (mode == 2)) ||
          (bcast[bkey(pkt.res.queue, seq)].first_node != nodes[0])) begin
        fail($sformatf("packet %0d: linked count fresh %0d node %h, expected %0d %h", idx,
                       bcast[bkey(pkt.res.queue, seq)].fresh,
                       bcast[bkey(pkt.res.queue, seq)].first_node, mode == 2, nodes[0]));
      end
      bcast.delete(bkey(pkt.res.queue, seq));
    end

    commit_seq[idx] = seq;
    commit_q.push_back('{idx: idx, due: now + longint'($urandom_range(0, commit_delay_max))});
    recs.delete(idx);
    complete.delete(idx);
  endfunction

  // ---------------------------------------------------------------------------
  // Drive phase, just after the falling edge
  // ---------------------------------------------------------------------------
  task automatic drive();
    adm_slot_t slot;
    int        commits;
    node_t     node;

    // Stretches with no write plan taken, no node offered, or both
    if (stall_on && (stall_left == 0) && ($urandom_range(0, 99) < 3)) begin
      stall_left = $urandom_range(10, 150);
      stall_kind = $urandom_range(0, 2);
    end else if (stall_left > 0) begin
      stall_left--;
    end

    // Free bitmap answers of the scrub walker, four clocks after the peek
    peek_ready     = walker_on && ($urandom_range(0, 99) < 75);
    peek_rsp_valid = 1'b0;
    peek_used      = '0;
    if ((peek_answers.size() != 0) && (peek_answers[0].due == now)) begin
      peek_rsp_valid = 1'b1;
      peek_used      = peek_answers.pop_front().used;
    end

    // Admission requests accepted while the queue manager has room
    slot.due   = now + AdmLatency;
    slot.valid = '0;
    slot.res   = '0;
    if (enq_ready) begin
      if (directed.size() != 0) begin
        for (int pipe = 0; pipe < NumPipes; pipe++) begin
          if (directed[0].valid[pipe]) begin
            slot.valid[pipe] = 1'b1;
            slot.res[pipe]   = make_res(pipe, directed[0].queue[pipe], directed[0].length[pipe]);
            slot.res[pipe].accept = 1'b1;
            slot.res[pipe].reason = DropNone;
            slot.res[pipe].nodes  = pkt_node_reserve(slot.res[pipe].cells);
          end
        end
        void'(directed.pop_front());
      end else begin
        for (int pipe = 0; pipe < NumPipes; pipe++) begin
          if ((gen_remaining > 0) && ($urandom_range(0, 99) < gen_rate)) begin
            slot.valid[pipe] = 1'b1;
            slot.res[pipe]   = make_res(pipe, pool[$urandom_range(0, pool.size() - 1)],
                                        pick_len());
            gen_remaining--;
          end
        end
      end
    end
    adm_line.push_back(slot);

    enq_valid = '0;
    enq       = '0;
    if ((adm_line.size() != 0) && (adm_line[0].due == now)) begin
      slot = adm_line.pop_front();
      enq_valid = slot.valid;
      enq       = slot.res;
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (slot.valid[pipe] && slot.res[pipe].accept) begin
          pkts[next_idx] = '{idx: next_idx, res: slot.res[pipe]};
          pipe_pend[pipe].push_back(next_idx);
          ret_expected += longint'(slot.res[pipe].nodes);
          if (meas_on && (meas_first < 0)) begin
            meas_first = now;
          end
          next_idx++;
          generated++;
        end
      end
    end

    // Allocator offers, two channels
    for (int port = 0; port < NumPipes; port++) begin
      if (!offer_valid[port] && ($urandom_range(0, 99) < alloc_rate) &&
          !((stall_left > 0) && (stall_kind != 0))) begin
        int base;
        base = $urandom_range(0, NumChannels - 1);
        for (int step = 0; step < NumChannels; step++) begin
          int chan;
          chan = (base + step) % NumChannels;
          if (!offer_valid[port] && (free_list[chan].size() != 0) &&
              !(offer_valid[1-port] && (node_chan(offer_node[1-port]) == chan_t'(chan)))) begin
            offer_valid[port] = 1'b1;
            offer_node[port]  = free_list[chan].pop_front();
          end
        end
      end
      alloc_valid[port] = offer_valid[port];
      alloc_node[port]  = offer_node[port];
    end

    // Write path and commits in tag order
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      plan_ready[pipe] = ($urandom_range(0, 99) < plan_ready_rate) &&
                         !((stall_left > 0) && (stall_kind != 1));
    end
    if (trickle) begin
      hold_commits = ($urandom_range(0, 99) < 85);
    end
    commit_valid = '0;
    commit       = '0;
    commits      = 0;
    while (!hold_commits && (commits < NumPipes) && (commit_q.size() > commits) &&
           (commit_q[commits].due <= now)) begin
      commit_valid[commits]  = 1'b1;
      commit[commits].queue  = pkts[commit_q[commits].idx].res.queue;
      commit[commits].seq    = commit_seq[commit_q[commits].idx];
      commits++;
    end

    // Drains where the dequeue side could decide them
    drain_valid = '0;
    drain       = '0;
    if (drains_on) begin
      for (int pick = 0; pick < 4; pick++) begin
        queue_t queue;
        int     qi;
        queue = pool[$urandom_range(0, pool.size() - 1)];
        qi    = int'(queue);
        if (!drain_valid[queue_pipe(queue)] && mq_valid.exists(qi) && mq_valid[qi] &&
            !mq_drained[qi] && committed.exists(qi) && (committed[qi] == bcast_l[qi]) &&
            (mq_count[qi] == bcast_l[qi]) && !queue_inflight(queue) &&
            ($urandom_range(0, 3) == 0)) begin
          epoch_tb[qi] = epoch_tb.exists(qi) ? epoch_tb[qi] + epoch_t'(1) : epoch_t'(1);
          drain_valid[queue_pipe(queue)] = 1'b1;
          drain[queue_pipe(queue)].queue = queue;
          drain[queue_pipe(queue)].epoch = epoch_tb[qi];
          mq_drained[qi] = 1'b1;
          foreach (mq_nodes[qi][index]) begin
            node = mq_nodes[qi][index];
            free_list[node_chan(node)].push_back(node);
            exp_entry.delete(int'(node));
            node_used.delete(int'(node));
          end
          mq_nodes[qi].delete();
          drains_done++;
        end
      end
    end

    // Link reads, free stack and scrub
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      rd_valid[pipe] = (rd_todo[pipe].size() != 0);
      rd_node[pipe]  = rd_valid[pipe] ? rd_todo[pipe][0] : '0;
    end
    for (int port = 0; port < StackPorts; port++) begin
      aux_valid[port] = (aux_todo[port].size() != 0);
      aux_req[port]   = '0;
      if (aux_valid[port]) begin
        aux_req[port].write = aux_todo[port][0].write;
        aux_req[port].node  = aux_todo[port][0].node;
        aux_req[port].next  = aux_todo[port][0].next;
      end
    end
    scrub_valid = (scrub_todo.size() != 0);
    scrub_node  = scrub_valid ? scrub_todo[0] : '0;
    tail_scrub_valid = (tail_scrub_todo.size() != 0);
    tail_scrub_queue = tail_scrub_valid ? tail_scrub_todo[0].queue : '0;
    tail_scrub_lane  = tail_scrub_valid ? tail_scrub_todo[0].lane : 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sample phase, before the rising edge
  // ---------------------------------------------------------------------------
  task automatic sample();
    if (int'(enq_waiting) > waiting_max) begin
      waiting_max = int'(enq_waiting);
    end

    // Allocations. An offer passed over by a single take of the other one
    // must be the next taken, so no channel is held out of the choice.
    for (int port = 0; port < NumPipes; port++) begin
      if (offer_valid[port] && !alloc_take[port] && alloc_take[1-port]) begin
        offer_passed[port]++;
        if (offer_passed[port] > 1) begin
          fail($sformatf("offer %0d passed over by %0d takes of the other offer", port,
                         offer_passed[port]));
        end
      end
      if (alloc_take[port]) begin
        offer_passed[port] = 0;
        if (!offer_valid[port]) begin
          fail("take without an offer");
        end
        taken[int'(offer_node[port])] = 1'b1;
        take_clock[int'(offer_node[port])] = now;
        node_used[int'(offer_node[port])] = 1'b1;
        node_take[int'(offer_node[port])] = now;
        offer_valid[port] = 1'b0;
      end
    end

    // Write plan records, in packet order per pipe
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (plan_valid[pipe] && plan_ready[pipe]) begin
        int idx;
        last_progress = now;
        if (pipe_pend[pipe].size() == 0) begin
          fail($sformatf("pipe %0d: record with no packet pending", pipe));
        end else begin
          idx = pipe_pend[pipe][0];
          if (plan[pipe].pkt_first) begin
            planned_total++;
          end
          recs[idx].push_back(plan[pipe]);
          if (plan[pipe].pkt_last) begin
            complete[idx] = 1'b1;
            void'(pipe_pend[pipe].pop_front());
          end
        end
      end
    end
    if ((planned_total - committed_total) > max_uncommitted) begin
      max_uncommitted = planned_total - committed_total;
    end
    if ((planned_total - committed_total) > int'(CommitTags)) begin
      fail($sformatf("%0d packets between plan and commit", planned_total - committed_total));
    end

    // Linked counts
    for (int lane = 0; lane < EnqLanes; lane++) begin
      if (lnk_cnt_valid[lane]) begin
        if (!queue_inflight(lnk_cnt[lane].queue)) begin
          fail($sformatf("linked count of queue %0d not listed in flight", lnk_cnt[lane].queue));
        end
        bcast[bkey(lnk_cnt[lane].queue, lnk_cnt[lane].seq)] =
          '{fresh: lnk_cnt[lane].fresh, first_node: lnk_cnt[lane].first_node};
        bcast_l[int'(lnk_cnt[lane].queue)] = lnk_cnt[lane].seq;
        if (meas_on) begin
          meas_last = now;
          meas_count++;
        end
      end
      if (node_ret_valid[lane]) begin
        ret_got += longint'(node_ret[lane]);
      end
    end

    // Reference model in EOP order
    while (complete.exists(next_proc)) begin
      process(next_proc);
      next_proc++;
    end

    // Commits taken this clock
    for (int lane = 0; lane < NumPipes; lane++) begin
      if (commit_valid[lane]) begin
        commit_item_t item;
        item = commit_q.pop_front();
        committed[int'(commit[lane].queue)] = commit[lane].seq;
        committed_total++;
        pkts.delete(item.idx);
        commit_seq.delete(item.idx);
      end
    end

    // Link memory reads
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (rd_valid[pipe] && rd_ready[pipe]) begin
        rd_expect[pipe].push_back(rd_todo[pipe].pop_front());
      end
      if (rsp_valid[pipe]) begin
        node_t node;
        if (rd_expect[pipe].size() == 0) begin
          fail("link response without a read");
        end else begin
          node = rd_expect[pipe].pop_front();
          reads_checked++;
          if (!exp_entry.exists(int'(node))) begin
            fail($sformatf("read of node %h with no expected entry", node));
          end else if ((rsp[pipe].entry != exp_entry[int'(node)]) || rsp[pipe].err_double ||
                       rsp[pipe].err_single) begin
            fail($sformatf("node %h entry %p, expected %p", node, rsp[pipe].entry,
                           exp_entry[int'(node)]));
          end
        end
      end
    end

    if (($countones(aux_valid & aux_ready) > 1)) begin
      aux_together++;
    end
    for (int port = 0; port < StackPorts; port++) begin
      if (aux_valid[port] && aux_ready[port]) begin
        aux_op_t op;
        op = aux_todo[port].pop_front();
        if (op.write) begin
          aux_model[int'(op.node)] = op.next;
        end else begin
          aux_expect[port].push_back(aux_model[int'(op.node)]);
          aux_expect_double[port].push_back(op.double);
        end
      end
      if (aux_rsp_valid[port]) begin
        if (aux_expect[port].size() == 0) begin
          fail($sformatf("free stack response without a read on port %0d", port));
        end else begin
          node_t next;
          bit    double;
          next   = aux_expect[port].pop_front();
          double = aux_expect_double[port].pop_front();
          if ((aux_rsp[port].err_double != double) || (!double && (aux_rsp[port].next != next))) begin
            fail($sformatf("free stack read %h double %0d, expected %h double %0d on port %0d",
                           aux_rsp[port].next, aux_rsp[port].err_double, next, double, port));
          end
        end
      end
    end
    if (scrub_valid && scrub_ready) begin
      void'(scrub_todo.pop_front());
    end

    // Error events
    for (int source = 0; source < LinkErrSources; source++) begin
      if (link_err_valid[source]) begin
        if (link_err[source].code == ErrEccSingle) err_single_seen++;
        if (link_err[source].code == ErrEccDouble) err_double_seen++;
      end
    end
    for (int source = 0; source < TailErrSources; source++) begin
      if (tail_err_valid[source]) begin
        if (tail_err[source].code == ErrEccSingle) tail_single_seen++;
        else tail_double_seen++;
        if ((tail_single_seen > tail_single_allowed) || (tail_double_seen > tail_double_allowed)) begin
          fail($sformatf("tail state error %p", tail_err[source]));
          tail_single_allowed = tail_single_seen;
          tail_double_allowed = tail_double_seen;
        end
      end
    end

    // A scrub write-back must not follow an owner write made in or after the
    // clock of its read
    if (tail_scrub_valid && tail_scrub_ready) begin
      tail_scrub_read[int'(tail_scrub_queue)] = now;
      void'(tail_scrub_todo.pop_front());
    end
    if (u_tail.fix_tail_wr != '0) begin
      int queue;
      queue = int'(u_tail.fix_tail_queue);
      tail_scrub_writes++;
      if (!tail_scrub_read.exists(queue) ||
          (tail_owner_write.exists(queue) && (tail_owner_write[queue] >= tail_scrub_read[queue]))) begin
        fail($sformatf("scrub write-back to queue %0h after its owner wrote it", queue));
      end
    end
    if (u_tail.sc_ret && u_tail.state_single[u_tail.ret_lane] && !u_tail.ret_kept[0]) begin
      tail_scrub_dropped++;
    end
    for (int lane = 0; lane < EnqLanes; lane++) begin
      if (tail_wr_en[lane]) tail_owner_write[int'(tail_wr_queue[lane])] = now;
    end
    for (int port = 0; port < EnqLanes; port++) begin
      if (link_wr_valid[port] && take_clock.exists(int'(link_wr[port].node))) begin
        if (now - take_clock[int'(link_wr[port].node)] > take_write_max)
          take_write_max = now - take_clock[int'(link_wr[port].node)];
        take_clock.delete(int'(link_wr[port].node));
      end
    end
    sample_walker();
    if ((err_single_seen + err_double_seen) > err_allowed) begin
      fail("unexpected link memory error event");
      err_allowed = err_single_seen + err_double_seen;
    end
  endtask

  // A peek reads the bitmap in the clock after it is accepted. A node reads
  // used from the fifth clock after its take, the earliest that the free-node
  // manager allows. A walker read must find an entry written before its clock.
  task automatic sample_walker();
    if (walker_on && walker_rst_n && peek_valid && peek_ready) begin
      ctm_bufm_pkg::word_t used;
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        int node;
        node = int'(peek_node) + bit_index;
        used[bit_index] = node_used.exists(node) && (now + 1 > node_take[node] + 4);
      end
      peek_answers.push_back('{due: now + 4, used: used});
    end
    if (u_walker.peek_rsp_valid_i && (u_walker.answer_used != u_walker.peek_used_i)) begin
      walk_masked++;
    end
    if (walker_on && walk_link_valid && scrub_ready) begin
      walk_reads++;
      if (!written.exists(int'(walk_link_node))) begin
        fail($sformatf("scrub read of node %h before its link entry was written", walk_link_node));
      end
      for (int lane = 0; lane < EnqLanes; lane++) begin
        if (unwritten_valid[lane] && (unwritten_node[lane] == walk_link_node)) begin
          walk_pending_reads++;
        end
      end
    end
    for (int port = 0; port < EnqLanes; port++) begin
      if (link_wr_valid[port]) begin
        written[int'(link_wr[port].node)] = 1'b1;
      end
    end
    for (int port = 0; port < StackPorts; port++) begin
      if (aux_valid[port] && aux_ready[port] && aux_req[port].write) begin
        written[int'(aux_req[port].node)] = 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clock loop
  // ---------------------------------------------------------------------------
  bit running;

  initial begin
    running = 1'b0;
    forever begin
      @(negedge clk);
      now++;
      if (running && rst_n) begin
        drive();
        #1;
        sample();
      end
      if (now > WatchdogClocks) begin
        $display("TEST FAILED qm_enq: watchdog at clock %0d", now);
        $finish;
      end
      if (running && ((now - last_progress) > StallClocks)) begin
        $display("TEST FAILED qm_enq: no progress for %0d clocks at clock %0d", StallClocks, now);
        $finish;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic clear_state();
    adm_line.delete();
    pkts.delete();
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      pipe_pend[pipe].delete();
      stg_next[pipe] = '0;
      rd_todo[pipe].delete();
      rd_expect[pipe].delete();
      offer_valid[pipe]  = 1'b0;
      offer_node[pipe]   = '0;
      offer_passed[pipe] = 0;
    end
    recs.delete();
    complete.delete();
    commit_q.delete();
    commit_seq.delete();
    mq_valid.delete();
    mq_drained.delete();
    mq_nodes.delete();
    mq_fill.delete();
    mq_pol.delete();
    mq_count.delete();
    committed.delete();
    bcast_l.delete();
    epoch_tb.delete();
    exp_entry.delete();
    bcast.delete();
    taken.delete();
    node_used.delete();
    node_take.delete();
    peek_answers.delete();
    for (int port = 0; port < StackPorts; port++) begin
      aux_todo[port].delete();
      aux_expect[port].delete();
      aux_expect_double[port].delete();
    end
    aux_model.delete();
    scrub_todo.delete();
    tail_scrub_todo.delete();
    directed.delete();
    for (int chan = 0; chan < NumChannels; chan++) begin
      free_list[chan].delete();
      for (int index = 0; index < NodesPerChan; index++) begin
        free_list[chan].push_back(node_t'((chan << NodeIndexWidth) | index));
      end
    end
    next_idx        = 0;
    next_proc       = 0;
    gen_remaining   = 0;
    planned_total   = 0;
    committed_total = 0;
    ret_expected    = 0;
    ret_got         = 0;
    enq_valid       = '0;
    enq             = '0;
    alloc_valid     = '0;
    alloc_node      = '0;
    plan_ready      = '0;
    commit_valid    = '0;
    commit          = '0;
    drain_valid     = '0;
    drain           = '0;
    rd_valid        = '0;
    rd_node         = '0;
    aux_valid       = '0;
    aux_req         = '0;
    scrub_valid     = 1'b0;
    scrub_node      = '0;
    tail_scrub_valid = 1'b0;
    tail_scrub_queue = '0;
    tail_scrub_lane  = 1'b0;
  endtask

  task automatic wait_init(output longint clocks);
    longint start;
    start = now;
    while (!enq_ready) begin
      @(negedge clk);
      if ((now - start) > InitLimit + 100) begin
        break;
      end
    end
    clocks = now - start;
  endtask

  function automatic bit adm_busy();
    foreach (adm_line[index]) begin
      if (adm_line[index].valid != '0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic settle(string name);
    longint start;
    start = now;
    while ((gen_remaining != 0) || (directed.size() != 0) || adm_busy() ||
           (pipe_pend[0].size() != 0) || (pipe_pend[1].size() != 0) || (commit_q.size() != 0) ||
           (rd_todo[0].size() != 0) || (rd_todo[1].size() != 0) || (rd_expect[0].size() != 0) ||
           (rd_expect[1].size() != 0) || aux_busy() ||
           (scrub_todo.size() != 0) || (tail_scrub_todo.size() != 0)) begin
      @(negedge clk);
      if ((now - start) > 200000) begin
        fail($sformatf("%s: did not settle", name));
        break;
      end
    end
    repeat (20) @(negedge clk);
  endtask

  // Every live node is read back and compared with the model
  task automatic check_links(string name);
    int count;
    bit drains;
    drains    = drains_on;
    drains_on = 1'b0;
    count     = 0;
    foreach (mq_nodes[queue]) begin
      foreach (mq_nodes[queue][index]) begin
        rd_todo[count % NumPipes].push_back(mq_nodes[queue][index]);
        count++;
      end
    end
    settle(name);
    if (taken.size() != 0) begin
      fail($sformatf("%s: %0d taken nodes never used", name, taken.size()));
    end
    if (ret_got != ret_expected) begin
      fail($sformatf("%s: %0d reserved nodes returned, expected %0d", name, ret_got, ret_expected));
    end
    $display("%0t: %s: %0d packets, %0d drains, %0d nodes compared, max %0d uncommitted",
             $time, name, next_idx, drains_done, count, max_uncommitted);
    drains_on = drains;
  endtask

  task automatic run_random(string name, int packets, int queues, int mode);
    pool.delete();
    for (int index = 0; index < queues; index++) begin
      // Pairs share every low index bit, so they meet in the same banks
      queue_t queue;
      queue = queue_t'($urandom_range(0, NumQueues - 1));
      pool.push_back(queue);
      pool.push_back(queue ^ queue_t'(1 << (QueueIndexWidth - 1)));
    end
    len_mode      = mode;
    gen_remaining = packets;
    drains_on     = 1'b1;
    while (gen_remaining > packets / 8) begin
      @(negedge clk);
    end
    // Late packets stay linked so that the check sees full chains
    drains_on = 1'b0;
    settle(name);
    check_links(name);
    drains_on = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  function automatic pair_t pair(bit valid0, queue_t queue0, int length0, bit valid1,
                                 queue_t queue1, int length1);
    pair_t item;
    item.valid     = {valid1, valid0};
    item.queue[0]  = queue0;
    item.queue[1]  = queue1;
    item.length[0] = length0;
    item.length[1] = length1;
    return item;
  endfunction

  task automatic run_boundary();
    queue_t queue_a;
    queue_t queue_b;
    queue_a = queue_t'(16'h0123);
    queue_b = queue_t'(16'h2a07);
    pool.delete();
    pool.push_back(queue_a);
    pool.push_back(queue_b);

    // Eight buffers fill a fresh node to slot 7, then a small packet appends
    directed.push_back(pair(1, queue_a, 2032, 0, queue_a, 0));
    directed.push_back(pair(1, queue_a, 64, 0, queue_a, 0));
    // Four two-buffer packets end on slot 7, the next one in the same group
    for (int index = 0; index < 3; index++) begin
      directed.push_back(pair(1, queue_b, 400, 0, queue_b, 0));
    end
    directed.push_back(pair(1, queue_b, 300, 1, queue_b, 64));
    // Chained pair where lane 0 ends on slot 7 and lane 1 continues the packet
    directed.push_back(pair(1, queue_a, 1500, 1, queue_a, 9216));
    // Same queue from both pipes for a while
    for (int index = 0; index < 40; index++) begin
      directed.push_back(pair(1, queue_b, (index % 3 == 0) ? 257 : 64, 1, queue_b,
                              (index % 5 == 0) ? 2032 : 65));
    end
    drains_on = 1'b0;
    settle("boundary");
    check_links("boundary");

    // Drain after a node-boundary end, then a fresh node
    drains_on = 1'b1;
    repeat (200) @(negedge clk);
    drains_on = 1'b0;
    directed.push_back(pair(1, queue_a, 64, 1, queue_b, 2032));
    directed.push_back(pair(1, queue_b, 64, 1, queue_a, 64));
    settle("boundary drain");
    check_links("boundary drain");
  endtask

  // Both pipes end a packet that needs a new node in every clock while no
  // node is offered, so the enqueue takes none. Ready must hold back exactly
  // the results still in admission, so the FIFO fills to its depth.
  task automatic run_enqueue_room();
    queue_t queue_a;
    queue_t queue_b;
    queue_a = queue_t'(16'h0321);
    queue_b = queue_t'(16'h2321);
    pool.delete();
    pool.push_back(queue_a);
    pool.push_back(queue_b);
    drains_on   = 1'b0;
    accept_rate = 100;
    alloc_rate  = 0;
    for (int index = 0; index < 64; index++) begin
      directed.push_back(pair(1, queue_a, 2032, 1, queue_b, 2032));
    end
    waiting_max = 0;
    repeat (200) @(negedge clk);
    $display("%0t: enqueue room: FIFO filled to %0d of %0d", $time, waiting_max, EnqFifoDepth);
    if (waiting_max != int'(EnqFifoDepth)) begin
      fail($sformatf("enqueue FIFO filled to %0d, expected %0d", waiting_max, EnqFifoDepth));
    end
    alloc_rate = 85;
    settle("enqueue room");
    check_links("enqueue room");
    accept_rate = 95;
  endtask

  task automatic run_throughput(string name, queue_t queue_a, queue_t queue_b, int packets);
    real rate;
    pool.delete();
    pool.push_back(queue_a);
    pool.push_back(queue_b);
    plan_ready_rate  = 100;
    alloc_rate       = 100;
    commit_delay_max = 4;
    accept_rate      = 100;
    drains_on        = 1'b0;
    meas_on          = 1'b1;
    meas_first       = -1;
    meas_count       = 0;
    for (int index = 0; index < packets / 2; index++) begin
      directed.push_back(pair(1, queue_a, 64, 1, queue_b, 64));
    end
    settle(name);
    meas_on = 1'b0;
    rate    = real'(meas_count) / real'(meas_last - meas_first + 1);
    $display("%0t: %s: %0d packets in %0d clocks, %0.3f per clock", $time, name, meas_count,
             meas_last - meas_first + 1, rate);
    if (rate < LineRate64) begin
      fail($sformatf("%s: %0.3f packets per clock, below %0.2f", name, rate, LineRate64));
    end
    check_links(name);
  endtask

  task automatic run_commit_hold();
    pool.delete();
    for (int index = 0; index < 8; index++) begin
      pool.push_back(queue_t'($urandom_range(0, NumQueues - 1)));
    end
    len_mode      = 1;
    hold_commits  = 1'b1;
    gen_remaining = 700;
    repeat (3000) @(negedge clk);
    // A two-packet group waits when only one tag is left
    if (max_uncommitted < int'(CommitTags) - 1) begin
      fail($sformatf("commit hold: %0d packets planned without commit, expected %0d or one less",
                     max_uncommitted, CommitTags));
    end
    hold_commits = 1'b0;
    settle("commit hold");
    check_links("commit hold");

    // Commits trickle in at the tag limit, so groups enter the node stage one
    // at a time with full read slots behind them
    pool.delete();
    for (int index = 0; index < 5; index++) begin
      pool.push_back(queue_t'($urandom_range(0, NumQueues - 1)));
    end
    gen_remaining = 4000;
    trickle       = 1'b1;
    while (gen_remaining > 0) begin
      @(negedge clk);
    end
    trickle      = 1'b0;
    hold_commits = 1'b0;
    drains_on    = 1'b0;
    settle("commit trickle");
    check_links("commit trickle");
  endtask

  // Free stack port, scrub correction, and a scrub rewrite dropped after a
  // newer write to the same node
  task automatic run_link_maintenance();
    node_t nodes[$];
    node_t victim;

    for (int index = 0; index < 24; index++) begin
      nodes.push_back(free_list[index % NumChannels].pop_back());
    end
    foreach (nodes[index]) begin
      aux_push('{write: 1'b1, node: nodes[index], next: node_t'($urandom), double: 1'b0});
      aux_push('{write: 1'b0, node: nodes[index], next: '0, double: 1'b0});
    end
    settle("free stack");
    if (aux_together == 0) begin
      fail("free stack ports never accepted operations in the same clock");
    end

    // Single flip corrected and rewritten
    victim = nodes[0];
    flip(victim, 5);
    err_allowed = err_single_seen + err_double_seen + 1;
    scrub_todo.push_back(victim);
    settle("scrub single");
    flip(victim, 40);
    err_allowed++;
    scrub_todo.push_back(victim);
    settle("scrub second");
    aux_push('{write: 1'b0, node: victim, next: '0, double: 1'b0});
    settle("scrub read back");

    // Double flip reported
    victim = nodes[1];
    flip(victim, 3);
    flip(victim, 9);
    err_allowed++;
    scrub_todo.push_back(victim);
    settle("scrub double");
    err_allowed++;
    aux_push('{write: 1'b0, node: victim, next: '0, double: 1'b1});
    settle("double read back");
    aux_push('{write: 1'b1, node: victim, next: node_t'(7), double: 1'b0});
    settle("double repair");

    // Newer write between the scrub read and its rewrite wins
    victim = nodes[2];
    flip(victim, 2);
    err_allowed++;
    scrub_todo.push_back(victim);
    aux_push('{write: 1'b1, node: victim, next: node_t'(16'h1234), double: 1'b0});
    settle("scrub race");
    aux_push('{write: 1'b0, node: victim, next: '0, double: 1'b0});
    settle("scrub race read back");

    if (err_single_seen != 3 || err_double_seen != 2) begin
      fail($sformatf("scrub: %0d single and %0d double events, expected 3 and 2",
                     err_single_seen, err_double_seen));
    end

    // Clean words back to back: one scrub read per clock
    begin
      longint start;
      for (int round = 0; round < 4; round++) begin
        foreach (nodes[index]) scrub_todo.push_back(nodes[index]);
      end
      start = now;
      while (scrub_todo.size() != 0) @(negedge clk);
      if (now - start > 4 * nodes.size() + 4) begin
        fail($sformatf("%0d scrub reads took %0d clocks", 4 * nodes.size(), now - start));
      end
      $display("%0t: link scrub: %0d reads in %0d clocks", $time, 4 * nodes.size(), now - start);
      settle("scrub rate");
    end
    foreach (nodes[index]) begin
      free_list[node_chan(nodes[index])].push_back(nodes[index]);
    end
    $display("%0t: link maintenance: %0d single, %0d double events", $time, err_single_seen,
             err_double_seen);
  endtask

  // The scrub walker runs its link walk again and again while the enqueue side
  // stalls on write plans and on node offers with multi-node packets, so that
  // successors wait unwritten for up to 150 clocks
  task automatic run_scrub_stall();
    node_t node;

    settle("scrub stall start");
    foreach (free_list[chan]) begin
      foreach (free_list[chan][index]) begin
        node = free_list[chan][index];
        scramble_node[int'(node)] = 1'b1;
        written.delete(int'(node));
      end
    end
    @(negedge clk);
    scramble_req = 1'b1;
    @(negedge clk);
    scramble_req = 1'b0;
    foreach (scramble_node[index]) scramble_node[index] = 1'b0;

    pool.delete();
    for (int index = 0; index < 8; index++) begin
      pool.push_back(queue_t'($urandom_range(0, NumQueues - 1)));
    end
    take_write_max = 0;
    len_mode       = 3;
    drains_on      = 1'b1;
    stall_on       = 1'b1;
    walker_on      = 1'b1;
    walker_rst_n   = 1'b1;
    gen_remaining  = 1500;
    while (gen_remaining > 0) begin
      @(negedge clk);
      if (u_walker.done_q[0]) begin
        walker_rst_n = 1'b0;
        peek_answers.delete();
        @(negedge clk);
        walker_rst_n = 1'b1;
        walk_restarts++;
      end
    end
    stall_on = 1'b0;
    repeat (200) @(negedge clk);
    walker_on    = 1'b0;
    walker_rst_n = 1'b0;
    peek_answers.delete();
    drains_on = 1'b0;
    settle("scrub stall");
    check_links("scrub stall");
    drains_on = 1'b1;

    $display("%0t: scrub stall: %0d walks, %0d link reads, %0d unwritten nodes dropped from answers, %0d reads of nodes taken again, take to write at most %0d clocks",
             $time, walk_restarts, walk_reads, walk_masked, walk_pending_reads, take_write_max);
    if (walk_masked == 0) begin
      fail("scrub stall: no answer showed a node taken and not yet written");
    end
    if (take_write_max <= 6) begin
      fail($sformatf("scrub stall: a link entry waited at most %0d clocks", take_write_max));
    end
  endtask

  task automatic flip(node_t node, int bit_index);
    @(negedge clk);
    flip_bank  = node_chan(node);
    flip_index = node_index(node);
    flip_bit   = bit_index;
    flip_req   = 1'b1;
    @(negedge clk);
    flip_req   = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Tail state scrub
  // ---------------------------------------------------------------------------
  task automatic tail_flip(queue_t queue, logic [5:0] copies, int bit_index);
    @(negedge clk);
    tail_flip_queue  = queue;
    tail_flip_copies = copies;
    tail_flip_bit    = bit_index;
    tail_flip_req    = 1'b1;
    @(negedge clk);
    tail_flip_req    = 1'b0;
  endtask

  task automatic tail_scrub(queue_t queue);
    tail_scrub_todo.push_back('{queue: queue, lane: 1'b0});
    tail_scrub_todo.push_back('{queue: queue, lane: 1'b1});
  endtask

  function automatic queue_t unused_queue();
    queue_t queue;
    do begin
      queue = queue_t'($urandom_range(0, NumQueues - 1));
    end while (mq_valid.exists(int'(queue)) || tail_scrub_read.exists(int'(queue)));
    return queue;
  endfunction

  // An idle queue: every copy corrected by the scrub alone. A double-bit
  // flip is reported and kept. Then scrub under traffic with the owner racing
  // the write-backs.
  task automatic run_tail_scrub();
    queue_t idle;
    queue_t broken;
    int     singles;
    int     writes;
    int     passes;

    idle = unused_queue();
    tail_flip(idle, 6'b111111, 17);
    tail_single_allowed = tail_single_seen + 6;
    singles = tail_single_seen;
    writes  = tail_scrub_writes;
    tail_scrub(idle);
    settle("tail scrub single");
    // Each lane's read finds the flip before the first write-back lands, so
    // two or four writes follow
    if ((tail_single_seen - singles < 2) ||
        ((tail_scrub_writes - writes != 2) && (tail_scrub_writes - writes != 4))) begin
      fail($sformatf("idle tail word: %0d events, %0d write-backs, expected 2 or more and 2 or 4",
                     tail_single_seen - singles, tail_scrub_writes - writes));
    end
    tail_single_allowed = tail_single_seen;
    tail_scrub(idle);
    settle("tail scrub again");

    // Both tags were rewritten too, so packets to the queue find no error
    pool.delete();
    pool.push_back(idle);
    len_mode      = 0;
    gen_remaining = 40;
    settle("tail scrub then traffic");
    check_links("tail scrub then traffic");

    broken = unused_queue();
    tail_flip(broken, 6'b000001, 3);
    tail_flip(broken, 6'b000001, 30);
    tail_double_allowed = tail_double_seen + 2;
    writes = tail_scrub_writes;
    tail_scrub(broken);
    tail_scrub(broken);
    settle("tail scrub double");
    if ((tail_double_seen != tail_double_allowed) || (tail_scrub_writes != writes)) begin
      fail($sformatf("double-bit tail flip: %0d double events, %0d write-backs",
                     tail_double_seen - tail_double_allowed + 2, tail_scrub_writes - writes));
    end
    tail_flip(broken, 6'b000001, 3);
    tail_flip(broken, 6'b000001, 30);
    tail_scrub(broken);
    settle("tail scrub repaired");

    // Flips keep landing on the busy queues while they are scrubbed
    tail_single_allowed = 1 << 30;
    fork
      run_random("tail scrub traffic", 4000, 3, 0);
      begin
        repeat (20) @(negedge clk);
        while (gen_remaining > 0) begin
          foreach (pool[index]) begin
            tail_flip(pool[index], 6'b000001 << (index % 6), 11);
            if (tail_scrub_todo.size() < 8) tail_scrub(pool[index]);
          end
          repeat (10) @(negedge clk);
        end
      end
    join

    // Two clean passes: the first may still fix stale copies, the second
    // must find nothing
    for (passes = 0; passes < 2; passes++) begin
      foreach (pool[index]) tail_scrub(pool[index]);
      settle("tail scrub pass");
    end
    singles = tail_single_seen;
    tail_single_allowed = singles;
    foreach (pool[index]) tail_scrub(pool[index]);
    settle("tail scrub last pass");
    if (tail_scrub_dropped == 0) fail("no tail write-back was overtaken by its owner");
    $display("%0t: tail scrub: %0d write-backs, %0d dropped after an owner write, %0d single events",
             $time, tail_scrub_writes, tail_scrub_dropped, tail_single_seen);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint init_clocks;

    now              = 0;
    errors           = 0;
    last_progress    = 0;
    flip_req         = 1'b0;
    flip_bank        = '0;
    tail_flip_req    = 1'b0;
    tail_flip_queue  = '0;
    tail_flip_copies = '0;
    tail_flip_bit    = 0;
    scramble_req     = 1'b0;
    walker_on        = 1'b0;
    walker_rst_n     = 1'b0;
    stall_on         = 1'b0;
    stall_left       = 0;
    stall_kind       = 0;
    walk_reads       = 0;
    walk_masked      = 0;
    walk_pending_reads = 0;
    walk_restarts    = 0;
    tail_scrub_writes   = 0;
    take_unwritten      = 0;
    take_write_max      = 0;
    tail_scrub_dropped  = 0;
    tail_single_seen    = 0;
    tail_double_seen    = 0;
    tail_single_allowed = 0;
    tail_double_allowed = 0;
    flip_index       = '0;
    flip_bit         = 0;
    gen_rate         = 90;
    accept_rate      = 95;
    commit_delay_max = 40;
    plan_ready_rate  = 80;
    alloc_rate       = 85;
    hold_commits     = 1'b0;
    trickle          = 1'b0;
    drains_on        = 1'b1;
    drains_done      = 0;
    max_uncommitted  = 0;
    reads_checked    = 0;
    err_single_seen  = 0;
    err_double_seen  = 0;
    err_allowed      = 0;
    meas_on          = 1'b0;
    meas_first       = -1;
    meas_last        = 0;
    meas_count       = 0;
    generated        = 0;
    start_cases    = '{0, 0, 0};
    waiting_max      = 0;
    len_mode         = 0;
    clear_state();

    repeat (4) @(negedge clk);
    rst_n     = 1'b1;
    lvt_rst_n = 1'b1;
    wait_init(init_clocks);
    $display("%0t: initialization took %0d clocks", $time, init_clocks);
    if (init_clocks > InitLimit) begin
      fail($sformatf("initialization took %0d clocks", init_clocks));
    end
    running       = 1'b1;
    last_progress = now;

    run_random("random", 3000, 6, 0);
    run_random("small frames", 3000, 3, 2);
    run_boundary();
    run_enqueue_room();
    run_throughput("two queues, shared banks", queue_t'(16'h0045), queue_t'(16'h0145), 4000);
    run_throughput("two queues, two pipes", queue_t'(16'h0045), queue_t'(16'h2145), 2000);
    run_throughput("one queue from both pipes", queue_t'(16'h1c45), queue_t'(16'h1c45), 2000);
    plan_ready_rate  = 80;
    alloc_rate       = 85;
    commit_delay_max = 40;
    accept_rate      = 95;
    drains_on        = 1'b1;
    run_commit_hold();
    run_link_maintenance();
    run_tail_scrub();

    // Reset in the middle of traffic
    pool.delete();
    for (int index = 0; index < 6; index++) begin
      pool.push_back(queue_t'($urandom_range(0, NumQueues - 1)));
    end
    len_mode      = 0;
    gen_remaining = 100000;
    repeat (1500 + $urandom_range(0, 200)) @(negedge clk);
    rst_n   = 1'b0;
    running = 1'b0;
    aux_valid   = '1;
    for (int port = 0; port < StackPorts; port++) begin
      aux_req[port] = '{write: 1'b1, node: node_t'(5 + port), next: node_t'(9)};
    end
    scrub_valid = 1'b1;
    rd_valid    = '1;
    repeat (3) begin
      @(negedge clk);
      #1;
      if (enq_ready || link_wr_ready || (aux_ready != '0) || scrub_ready || (rd_ready != '0) ||
          (plan_valid != '0) || (alloc_take != '0) || (lnk_cnt_valid != '0)) begin
        fail("a port is ready or valid in reset");
      end
    end
    clear_state();
    // A free stack access in the first clock after reset
    aux_push('{write: 1'b1, node: node_t'(5), next: node_t'(9), double: 1'b0});
    aux_push('{write: 1'b0, node: node_t'(5), next: '0, double: 1'b0});
    rst_n   = 1'b1;
    running = 1'b1;
    @(negedge clk);
    if (enq_ready) begin
      fail("ready in the first clock after reset");
    end
    wait_init(init_clocks);
    if (aux_busy()) begin
      fail("free stack access after reset did not complete");
    end
    $display("%0t: initialization after reset took %0d clocks", $time, init_clocks);
    if (init_clocks > InitLimit) begin
      fail($sformatf("initialization after reset took %0d clocks", init_clocks));
    end
    last_progress = now;
    run_random("after reset", 2000, 6, 0);

    // Reported only: the scrubber skips nodes that wait for their first write
    $display("%0t: take to first link write: at most %0d clocks", $time, take_write_max);
    run_scrub_stall();

    wait (lvt_done === 1'b1);
    wait (top_done === 1'b1);
    if (top_errors != 0) begin
      fail($sformatf("queue manager top: %0d errors", top_errors));
    end
    if (lvt_errors != 0) begin
      fail($sformatf("two-read two-write RAM: %0d errors", lvt_errors));
    end
    $display("%0t: starts: %0d continue, %0d append, %0d fresh; %0d link reads checked", $time,
             start_cases[0], start_cases[1], start_cases[2], reads_checked);
    if (errors == 0) begin
      $display("TEST PASSED qm_enq");
    end else begin
      $display("TEST FAILED qm_enq: %0d errors", errors);
    end
    $finish;
  end

endmodule
