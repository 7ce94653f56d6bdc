// =============================================================================
// tb_qm_enq_top.sv : queue manager top with both pipelines, end to end
// =============================================================================

module tb_qm_enq_top #(
  parameter int unsigned Packets = 3000
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   errors_o
);

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_qm_pkg::*;

  localparam int unsigned AdmLatency  = ctm_adm_pkg::AdmLatency;
  localparam int unsigned PoolQueues  = 8;
  localparam int unsigned StallLimit  = 20000;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic         [NumPipes-1:0] enq_valid;
  adm_res_t     [NumPipes-1:0] enq;
  logic                        enq_ready;
  logic         [NumPipes-1:0] node_ret_valid;
  node_res_t    [NumPipes-1:0] node_ret;
  logic         [NumPipes-1:0] alloc_valid;
  node_t        [NumPipes-1:0] alloc_node;
  logic         [NumPipes-1:0] alloc_take;
  logic         [NumPipes-1:0] plan_valid;
  wr_plan_t     [NumPipes-1:0] plan;
  logic         [NumPipes-1:0] plan_ready;
  logic         [NumPipes-1:0] commit_valid;
  commit_t      [NumPipes-1:0] commit;
  logic                        commit_ready;
  logic         [1:0]          room_seen = '0;
  logic         [NumPipes-1:0] bl_valid;
  queue_t       [NumPipes-1:0] bl_queue;
  logic         [NumPipes-1:0] op_valid;
  deq_op_t      [NumPipes-1:0] op;
  logic         [NumPipes-1:0] op_ready;
  logic         [NumPipes-1:0] rsp_valid;
  deq_rsp_t     [NumPipes-1:0] rsp;
  logic         [NumPipes-1:0] seg_valid;
  seg_t         [NumPipes-1:0] seg;
  logic         [NumPipes-1:0] seg_ready;
  logic                        aux_valid;
  lnk_aux_req_t                aux_req;
  logic                        aux_ready;
  logic                        aux_rsp_valid;
  lnk_aux_rsp_t                aux_rsp;
  logic                        scrub_valid;
  node_t                       scrub_node;
  logic                        scrub_ready;
  logic                        init_done;
  logic                        err_valid;
  err_evt_t                    err;
  logic                        cause_valid;
  qm_cause_t                   cause;
  logic                        scrub_tail_valid;
  queue_t                      scrub_tail_queue;
  logic                        scrub_tail_lane;
  logic                        scrub_tail_ready;
  logic                        cause_ready;
  evt_lost_t                   err_lost;

  ctm_qm u_qm (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .enq_valid_i         (enq_valid),
    .enq_i               (enq),
    .enq_ready_o         (enq_ready),
    .node_ret_valid_o    (node_ret_valid),
    .node_ret_o          (node_ret),
    .alloc_valid_i       (alloc_valid),
    .alloc_node_i        (alloc_node),
    .alloc_take_o        (alloc_take),
    .plan_valid_o        (plan_valid),
    .plan_o              (plan),
    .plan_ready_i        (plan_ready),
    .commit_valid_i      (commit_valid),
    .commit_i            (commit),
    .commit_ready_o      (commit_ready),
    .bl_valid_o          (bl_valid),
    .bl_queue_o          (bl_queue),
    .op_valid_i          (op_valid),
    .op_i                (op),
    .op_ready_o          (op_ready),
    .rsp_valid_o         (rsp_valid),
    .rsp_o               (rsp),
    .seg_valid_o         (seg_valid),
    .seg_o               (seg),
    .seg_ready_i         (seg_ready),
    .lnk_aux_req_valid_i (aux_valid),
    .lnk_aux_req_i       (aux_req),
    .lnk_aux_req_ready_o (aux_ready),
    .lnk_aux_rsp_valid_o (aux_rsp_valid),
    .lnk_aux_rsp_o       (aux_rsp),
    .scrub_req_valid_i   (scrub_valid),
    .scrub_req_node_i    (scrub_node),
    .scrub_req_ready_o   (scrub_ready),
    .unwritten_valid_o   (),
    .unwritten_node_o    (),
    .scrub_tail_valid_i (scrub_tail_valid),
    .scrub_tail_queue_i (scrub_tail_queue),
    .scrub_tail_lane_i  (scrub_tail_lane),
    .scrub_tail_ready_o (scrub_tail_ready),
    .scrub_head_valid_i  ('0),
    .scrub_head_index_i  ('0),
    .scrub_head_ready_o  (),
    .ctl_valid_i         ('0),
    .ctl_i               ('0),
    .ctl_ready_o         (),
    .ctl_done_valid_o    (),
    .ctl_done_o          (),
    .cause_valid_o       (cause_valid),
    .cause_o             (cause),
    .cause_ready_i       (cause_ready),
    .enq_waiting_o       (),
    .enq_issued_o        (),
    .enq_linked_o        (),
    .walk_mark_valid_o   (),
    .walk_mark_node_o    (),
    .rel_mark_valid_o    (),
    .rel_mark_node_o     (),
    .init_done_o         (init_done),
    .err_valid_o         (err_valid),
    .err_o               (err),
    .err_lost_o          (err_lost)
  );


  // ---------------------------------------------------------------------------
  // Models: admission, allocator, write path, scheduler, read path
  // ---------------------------------------------------------------------------
  typedef struct {
    longint              due;
    logic [NumPipes-1:0] valid;
    adm_res_t            res[NumPipes];
  } adm_slot_t;

  typedef struct {
    bit       done;
    queue_t   queue;
    pkt_count_t seq;
    wr_plan_t recs[$];
  } tag_entry_t;

  adm_slot_t   adm_line[$];
  queue_t      pool[PoolQueues];
  stg_line_t   stg_next[NumPipes];
  int          generated;
  int          accepted;
  node_t       free_list[NumChannels][$];
  bit          in_use[int];
  bit          offer_valid[NumPipes];
  node_t       offer_node[NumPipes];
  int          pipe_tags[NumPipes][$];
  tag_entry_t  tags[int];
  int          next_tag;
  int          commit_ptr;
  longint      commit_due[int];
  wr_plan_t    expect_recs[int][$];
  bit          active[int];
  bit          outstanding[int];
  queue_t      op_queue[NumPipes][$];
  int          packets_out;
  int          releases;
  int          records_out;
  longint      now;
  longint      last_progress;

  // Double-bit flip in every copy of one queue's drain epoch while it is empty
  localparam int unsigned EpochRows  = NumQueues / NumPipes;
  localparam int unsigned EpochBanks = (EpochRows > 4096) ? EpochRows / 4096 : 1;

  int          packet_limit;
  int          only_queue;
  bit          epoch_phase;
  bit          flip_epoch;
  int          causes_seen;
  int          epoch_errors;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_flip
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      for (genvar bank = 0; bank < EpochBanks; bank++) begin : g_bank
        always @(posedge clk_i) begin
          int row;
          row = int'(pool[0]) % EpochRows;
          if (flip_epoch && (int'(queue_pipe(pool[0])) == pipe) && (row % EpochBanks == bank)) begin
            u_qm.u_tail.u_epoch.g_pipe[pipe].g_lane[lane].g_bank[bank].u_ram.mem_q[row / EpochBanks] <=
              u_qm.u_tail.u_epoch.g_pipe[pipe].g_lane[lane].g_bank[bank].u_ram.mem_q[row / EpochBanks] ^ 'b11;
          end
        end
      end
    end
  end

  // Flips in one lane copy of one queue's epoch, for the scrub phase
  `define EPOCH_WORD(p, l, b) u_qm.u_tail.u_epoch.g_pipe[p].g_lane[l].g_bank[b].u_ram.mem_q[copy_row / EpochBanks]

  bit          copy_flip;
  int          copy_queue;
  int          copy_lane;
  int          copy_mask;
  int          copy_row;
  int          scrub_events;
  int          scrub_causes;
  bit          scrub_phase;

  assign copy_row = copy_queue % EpochRows;

  always @(posedge clk_i) begin
    if (copy_flip) begin
      case ({1'(copy_queue / EpochRows), 1'(copy_lane), 1'(copy_row % EpochBanks)})
        3'b000: `EPOCH_WORD(0, 0, 0) <= `EPOCH_WORD(0, 0, 0) ^ copy_mask;
        3'b001: `EPOCH_WORD(0, 0, 1) <= `EPOCH_WORD(0, 0, 1) ^ copy_mask;
        3'b010: `EPOCH_WORD(0, 1, 0) <= `EPOCH_WORD(0, 1, 0) ^ copy_mask;
        3'b011: `EPOCH_WORD(0, 1, 1) <= `EPOCH_WORD(0, 1, 1) ^ copy_mask;
        3'b100: `EPOCH_WORD(1, 0, 0) <= `EPOCH_WORD(1, 0, 0) ^ copy_mask;
        3'b101: `EPOCH_WORD(1, 0, 1) <= `EPOCH_WORD(1, 0, 1) ^ copy_mask;
        3'b110: `EPOCH_WORD(1, 1, 0) <= `EPOCH_WORD(1, 1, 0) ^ copy_mask;
        default: `EPOCH_WORD(1, 1, 1) <= `EPOCH_WORD(1, 1, 1) ^ copy_mask;
      endcase
    end
  end

  function automatic int epoch_word(int queue, int lane);
    int row;
    row = queue % EpochRows;
    case ({1'(queue / EpochRows), 1'(lane), 1'(row % EpochBanks)})
      3'b000: return int'(u_qm.u_tail.u_epoch.g_pipe[0].g_lane[0].g_bank[0].u_ram.mem_q[row / EpochBanks]);
      3'b001: return int'(u_qm.u_tail.u_epoch.g_pipe[0].g_lane[0].g_bank[1].u_ram.mem_q[row / EpochBanks]);
      3'b010: return int'(u_qm.u_tail.u_epoch.g_pipe[0].g_lane[1].g_bank[0].u_ram.mem_q[row / EpochBanks]);
      3'b011: return int'(u_qm.u_tail.u_epoch.g_pipe[0].g_lane[1].g_bank[1].u_ram.mem_q[row / EpochBanks]);
      3'b100: return int'(u_qm.u_tail.u_epoch.g_pipe[1].g_lane[0].g_bank[0].u_ram.mem_q[row / EpochBanks]);
      3'b101: return int'(u_qm.u_tail.u_epoch.g_pipe[1].g_lane[0].g_bank[1].u_ram.mem_q[row / EpochBanks]);
      3'b110: return int'(u_qm.u_tail.u_epoch.g_pipe[1].g_lane[1].g_bank[0].u_ram.mem_q[row / EpochBanks]);
      default: return int'(u_qm.u_tail.u_epoch.g_pipe[1].g_lane[1].g_bank[1].u_ram.mem_q[row / EpochBanks]);
    endcase
  endfunction

  `undef EPOCH_WORD

  // Single-bit flips in the link banks, and the error event overflow phase
  logic        link_flip;
  node_t       link_flip_node;
  int          link_flip_bit;
  bit          overflow_phase;
  int          overflow_events;
  int          lost_total;
  node_t       aux_reads[$];
  node_t       scrub_reads[$];

  for (genvar bank = 0; bank < NumChannels; bank++) begin : g_link_flip
    always @(posedge clk_i) begin
      if (link_flip && (node_chan(link_flip_node) == chan_t'(bank))) begin
        u_qm.u_link.g_bank[bank].u_bank.u_ram.mem_q[node_index(link_flip_node)][link_flip_bit] <=
          !u_qm.u_link.g_bank[bank].u_bank.u_ram.mem_q[node_index(link_flip_node)][link_flip_bit];
      end
    end
  end

  function automatic void fail(string text);
    errors_o++;
    if (errors_o <= 10) begin
      $display("%0t: ERROR qm top: %s", $time, text);
    end
  endfunction

  function automatic int pick_len();
    int choice;
    choice = $urandom_range(0, 99);
    if (choice < 35) return 64;
    if (choice < 50) return 257;
    if (choice < 60) return 2032;
    if (choice < 68) return 1500;
    if (choice < 72) return 9216;
    return $urandom_range(1, 9216);
  endfunction

  task automatic drive();
    adm_slot_t slot;
    int        count;

    // Admission results after a fixed latency
    slot.due   = now + AdmLatency;
    slot.valid = '0;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      slot.res[pipe] = '0;
      if (enq_ready && (generated < packet_limit) && ($urandom_range(0, 99) < 60)) begin
        adm_res_t res;
        res          = '0;
        res.accept   = 1'b1;
        res.pipe     = pipe_t'(pipe);
        res.queue    = (only_queue >= 0) ? queue_t'(only_queue) :
                       pool[$urandom_range(0, PoolQueues - 1)];
        res.in_port  = port_t'($urandom_range(0, 3));
        res.length   = len_t'(pick_len());
        res.cells    = pkt_cells(res.length);
        res.nodes    = pkt_node_reserve(res.cells);
        res.stg_line = stg_next[pipe];
        stg_next[pipe] = stg_next[pipe] + stg_line_t'(2 * int'(res.cells));
        slot.valid[pipe] = 1'b1;
        slot.res[pipe]   = res;
        generated++;
      end
    end
    adm_line.push_back(slot);
    enq_valid = '0;
    enq       = '0;
    if (adm_line[0].due == now) begin
      slot = adm_line.pop_front();
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        enq_valid[pipe] = slot.valid[pipe];
        enq[pipe]       = slot.res[pipe];
        if (slot.valid[pipe]) begin
          pipe_tags[pipe].push_back(next_tag);
          tags[next_tag].done  = 1'b0;
          tags[next_tag].queue = slot.res[pipe].queue;
          tags[next_tag].seq   = '0;
          tags[next_tag].recs.delete();
          next_tag++;
          accepted++;
        end
      end
    end

    // Allocator offers in two different channels
    for (int port = 0; port < NumPipes; port++) begin
      if (!offer_valid[port]) begin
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
      plan_ready[port]  = ($urandom_range(0, 99) < 80);
      seg_ready[port]   = ($urandom_range(0, 99) < 75);
    end

    // Commits in tag order once every record is written, as a reorder buffer
    // that retires two clocks after it saw room
    commit_valid = '0;
    commit       = '0;
    count        = 0;
    while (room_seen[1] && (count < NumPipes) && tags.exists(commit_ptr + count) &&
           tags[commit_ptr + count].done && (commit_due[commit_ptr + count] <= now)) begin
      commit_valid[count] = 1'b1;
      commit[count].queue = tags[commit_ptr + count].queue;
      commit[count].seq   = tags[commit_ptr + count].seq;
      count++;
    end
    room_seen = {room_seen[0], commit_ready};

    // Scheduler: one op per pipe per clock on an active queue
    op_valid = '0;
    op       = '0;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      int base;
      base = $urandom_range(0, PoolQueues - 1);
      for (int step = 0; step < PoolQueues; step++) begin
        queue_t queue;
        queue = pool[(base + step) % PoolQueues];
        if (!op_valid[pipe] && (queue_pipe(queue) == pipe_t'(pipe)) && active[int'(queue)] &&
            !outstanding[int'(queue)]) begin
          op_valid[pipe]   = 1'b1;
          op[pipe].queue   = queue;
          op[pipe].deficit = deficit_t'(20000);
        end
      end
    end

    aux_valid   = (aux_reads.size() != 0);
    aux_req     = '0;
    aux_req.node = aux_valid ? aux_reads[0] : '0;
    scrub_valid = (scrub_reads.size() != 0);
    scrub_node  = scrub_valid ? scrub_reads[0] : '0;
  endtask

  task automatic sample();
    lost_total += int'(err_lost);
    if (aux_valid && aux_ready) begin
      void'(aux_reads.pop_front());
    end
    if (scrub_valid && scrub_ready) begin
      void'(scrub_reads.pop_front());
    end

    for (int port = 0; port < NumPipes; port++) begin
      if (alloc_take[port]) begin
        in_use[int'(offer_node[port])] = 1'b1;
        offer_valid[port] = 1'b0;
      end
    end

    // Write plans
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (plan_valid[pipe] && plan_ready[pipe]) begin
        int tag;
        tag = pipe_tags[pipe][0];
        if (plan[pipe].tag != commit_tag_t'(tag)) begin
          fail($sformatf("record tag %0d, expected %0d", plan[pipe].tag, tag));
        end
        tags[tag].recs.push_back(plan[pipe]);
        if (plan[pipe].pkt_last) begin
          tags[tag].done  = 1'b1;
          tags[tag].seq   = plan[pipe].seq;
          commit_due[tag] = now + longint'($urandom_range(2, 30));
          void'(pipe_tags[pipe].pop_front());
        end
        last_progress = now;
      end
      if (commit_valid[pipe]) begin
        foreach (tags[commit_ptr].recs[index]) begin
          expect_recs[int'(tags[commit_ptr].queue)].push_back(tags[commit_ptr].recs[index]);
        end
        tags.delete(commit_ptr);
        commit_due.delete(commit_ptr);
        commit_ptr++;
      end
    end

    // Scheduler bookkeeping
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (bl_valid[pipe]) begin
        active[int'(bl_queue[pipe])] = 1'b1;
      end
      if (op_valid[pipe] && op_ready[pipe]) begin
        outstanding[int'(op[pipe].queue)] = 1'b1;
        op_queue[pipe].push_back(op[pipe].queue);
      end
      if (rsp_valid[pipe]) begin
        queue_t queue;
        if (op_queue[pipe].size() == 0) begin
          fail("response without an op");
        end else begin
          queue = op_queue[pipe].pop_front();
          if (rsp[pipe].queue != queue) begin
            fail($sformatf("response for queue %0d, op was %0d", rsp[pipe].queue, queue));
          end
          outstanding[int'(queue)] = 1'b0;
          if (rsp[pipe].empty) begin
            active[int'(queue)] = 1'b0;
          end
        end
      end
      if (bl_valid[pipe]) begin
        active[int'(bl_queue[pipe])] = 1'b1;
      end
    end

    // Segments against the write plans of the committed packets
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (seg_valid[pipe] && seg_ready[pipe]) begin
        int qi;
        last_progress = now;
        qi = int'(seg[pipe].queue);
        if (!in_use.exists(int'(seg[pipe].node))) begin
          fail($sformatf("segment on node %h that is not in use", seg[pipe].node));
        end
        if (seg[pipe].kind == SegData) begin
          wr_plan_t exp;
          records_out++;
          if (expect_recs[qi].size() == 0) begin
            fail($sformatf("queue %0d: segment with no committed record", qi));
          end else begin
            exp = expect_recs[qi].pop_front();
            if ((seg[pipe].node != exp.node) || (seg[pipe].first_slot != exp.first_slot) ||
                (seg[pipe].slots != exp.slots) || (seg[pipe].last_beats != exp.last_beats) ||
                (seg[pipe].pkt_first != exp.pkt_first) || (seg[pipe].pkt_last != exp.pkt_last) ||
                (seg[pipe].in_port != exp.in_port) ||
                (seg[pipe].cells != pkt_cells(exp.length))) begin
              fail($sformatf({"queue %0d: segment node %h slot %0d slots %0d beats %0d ",
                              "first %0d last %0d port %0d cells %0d, record node %h slot %0d ",
                              "slots %0d beats %0d first %0d last %0d port %0d length %0d ",
                              "seq %0d"},
                             qi, seg[pipe].node, seg[pipe].first_slot, seg[pipe].slots,
                             seg[pipe].last_beats, seg[pipe].pkt_first, seg[pipe].pkt_last,
                             seg[pipe].in_port, seg[pipe].cells, exp.node, exp.first_slot,
                             exp.slots, exp.last_beats, exp.pkt_first, exp.pkt_last,
                             exp.in_port, exp.length, exp.seq));
            end
            if (exp.pkt_last) begin
              packets_out++;
            end
          end
        end else if (seg[pipe].kind != SegRelease) begin
          fail($sformatf("queue %0d: segment kind %0d", qi, seg[pipe].kind));
        end
        if ((seg[pipe].kind == SegRelease) || seg[pipe].free_node) begin
          releases++;
          if (in_use.exists(int'(seg[pipe].node))) begin
            in_use.delete(int'(seg[pipe].node));
            free_list[node_chan(seg[pipe].node)].push_back(seg[pipe].node);
          end else begin
            fail($sformatf("node %h released twice", seg[pipe].node));
          end
        end
      end
    end

    if (err_valid && epoch_phase && (err.code == ErrEccDouble) && (err.queue == pool[0])) begin
      epoch_errors++;
    end else if (err_valid && scrub_phase && (err.queue == queue_t'(copy_queue))) begin
      scrub_events++;
    end else if (err_valid && overflow_phase && (err.code == ErrEccSingle)) begin
      overflow_events++;
    end else if (err_valid) begin
      fail($sformatf("error event code %0d unit %0d queue %0d node %h", err.code, err.unit,
                     err.queue, err.node));
    end
    if (cause_valid && epoch_phase && (cause.code == ErrEccDouble) && (cause.queue == pool[0])) begin
      causes_seen++;
    end else if (cause_valid && scrub_phase && (cause.queue == queue_t'(copy_queue))) begin
      scrub_causes += int'(cause_ready);
    end else if (cause_valid) begin
      fail($sformatf("quarantine cause code %0d for queue %0h", cause.code, cause.queue));
    end
  endtask

  // One clock of the models
  task automatic step();
    @(negedge clk_i);
    now++;
    drive();
    #1;
    sample();
  endtask

  // A free stack write of a clean word, outside the models
  task automatic link_write_clean(node_t node);
    @(negedge clk_i);
    aux_valid     = 1'b1;
    aux_req       = '0;
    aux_req.write = 1'b1;
    aux_req.node  = node;
    #1;
    while (!aux_ready) begin
      @(negedge clk_i);
      #1;
    end
    @(negedge clk_i);
    aux_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    done_o        = 1'b0;
    errors_o      = 0;
    generated     = 0;
    accepted      = 0;
    next_tag      = 0;
    commit_ptr    = 0;
    packets_out   = 0;
    releases      = 0;
    records_out   = 0;
    now           = 0;
    last_progress = 0;
    enq_valid     = '0;
    enq           = '0;
    alloc_valid   = '0;
    alloc_node    = '0;
    plan_ready    = '0;
    commit_valid  = '0;
    commit        = '0;
    op_valid      = '0;
    op            = '0;
    seg_ready     = '0;
    aux_valid     = 1'b0;
    aux_req       = '0;
    scrub_valid   = 1'b0;
    scrub_node    = '0;
    cause_ready   = 1'b1;
    link_flip     = 1'b0;
    link_flip_node = '0;
    link_flip_bit  = 0;
    overflow_phase = 1'b0;
    overflow_events = 0;
    lost_total    = 0;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      stg_next[pipe]    = '0;
      offer_valid[pipe] = 1'b0;
      offer_node[pipe]  = '0;
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      for (int index = 0; index < NodesPerChan; index++) begin
        free_list[chan].push_back(node_t'((chan << NodeIndexWidth) | index));
      end
    end
    for (int index = 0; index < PoolQueues; index++) begin
      // Two queues per port, the pair sharing its low index bits
      pool[index] = queue_t'(((index % NumPorts) << (QueueWidth - PortWidth)) |
                             ((index / NumPorts) << (QueueIndexWidth - 1)) | 5);
    end

    wait (rst_ni === 1'b1);
    wait (init_done === 1'b1);
    packet_limit = int'(Packets);
    only_queue   = -1;
    epoch_phase  = 1'b0;
    flip_epoch   = 1'b0;
    causes_seen  = 0;
    epoch_errors = 0;
    scrub_phase  = 1'b0;
    copy_flip    = 1'b0;
    copy_queue   = 0;
    copy_lane    = 0;
    copy_mask    = 0;
    scrub_tail_valid = 1'b0;
    scrub_tail_queue = '0;
    scrub_tail_lane  = 1'b0;
    for (int phase = 0; phase < 2; phase++) begin
      last_progress = now;
      while (((generated < packet_limit) || (accepted < generated) || (packets_out < accepted) ||
              (in_use.size() != 0)) &&
             ((now - last_progress) < StallLimit)) begin
        @(negedge clk_i);
        now++;
        drive();
        #1;
        sample();
      end
      if (phase == 0) begin
        // One packet to the drained queue: the bad epoch starts it on a fresh
        // node, as the drain would have, and is passed on for quarantine
        @(negedge clk_i);
        flip_epoch = 1'b1;
        @(negedge clk_i);
        flip_epoch   = 1'b0;
        epoch_phase  = 1'b1;
        only_queue   = int'(pool[0]);
        packet_limit = packet_limit + 1;
      end
    end
    if ((causes_seen != 1) || (epoch_errors != 1)) begin
      fail($sformatf("drain epoch flip gave %0d causes and %0d error events", causes_seen,
                     epoch_errors));
    end

    // Scrub of single lane copies of idle queues' epochs: a single-bit flip is
    // written back, a double-bit flip is reported for quarantine and kept
    epoch_phase = 1'b0;
    scrub_phase = 1'b1;
    for (int step = 0; step < 2; step++) begin
      int word_before;
      int word_after;
      copy_queue = int'(pool[1 + step]);
      copy_lane  = 1 - step;
      copy_mask  = (step == 0) ? 'b100 : 'b101;
      word_before     = epoch_word(copy_queue, copy_lane);
      scrub_events = 0;
      scrub_causes = 0;
      @(negedge clk_i);
      copy_flip = 1'b1;
      @(negedge clk_i);
      copy_flip         = 1'b0;
      scrub_tail_valid = 1'b1;
      scrub_tail_queue = queue_t'(copy_queue);
      scrub_tail_lane  = 1'(copy_lane);
      // The read is taken at the posedge before its first pipeline stage shows
      do begin
        @(negedge clk_i);
      end while (!u_qm.u_tail.u_fix_queue.stage_valid_q[1]);
      scrub_tail_valid = 1'b0;
      repeat (10) begin
        @(negedge clk_i);
        #1;
        sample();
      end
      word_after = epoch_word(copy_queue, copy_lane);
      if ((step == 0) && ((word_after != word_before) || (scrub_events != 1) || (scrub_causes != 0))) begin
        fail($sformatf("single-bit epoch flip: word %0h then %0h, %0d events, %0d causes", word_before,
                       word_after, scrub_events, scrub_causes));
      end
      if ((step == 1) && ((word_after != (word_before ^ copy_mask)) || (scrub_events != 1) ||
                          (scrub_causes != 1))) begin
        fail($sformatf("double-bit epoch flip: word %0h then %0h, %0d events, %0d causes", word_before,
                       word_after, scrub_events, scrub_causes));
      end
    end

    // Quarantine causes of one source while the containment unit takes none:
    // five scrub reads of a double-bit flip in one epoch copy meet a queue of
    // two, so three are counted lost
    begin
      int fired;
      copy_queue   = int'(pool[3]);
      copy_lane    = 1;
      copy_mask    = 'b101;
      scrub_events = 0;
      scrub_causes = 0;
      cause_ready  = 1'b0;
      @(negedge clk_i);
      copy_flip = 1'b1;
      @(negedge clk_i);
      copy_flip        = 1'b0;
      scrub_tail_queue = queue_t'(copy_queue);
      scrub_tail_lane  = 1'(copy_lane);
      lost_total       = 0;
      fired            = 0;
      repeat (40) begin
        @(negedge clk_i);
        now++;
        drive();
        scrub_tail_valid = (fired < 5);
        #1;
        fired += int'(scrub_tail_valid && scrub_tail_ready);
        sample();
      end
      repeat (20) begin
        @(negedge clk_i);
        now++;
        drive();
        cause_ready = 1'b1;
        #1;
        sample();
      end
      $display("%0t: qm top: %0d causes of one source raised, %0d taken, %0d counted lost",
               $time, fired, scrub_causes, lost_total);
      if ((fired != 5) || (scrub_events != fired) || (scrub_causes + lost_total != fired) ||
          (lost_total == 0)) begin
        fail($sformatf("cause overflow: %0d raised, %0d events, %0d taken, %0d lost", fired,
                       scrub_events, scrub_causes, lost_total));
      end
      @(negedge clk_i);
      copy_flip = 1'b1;
      @(negedge clk_i);
      copy_flip = 1'b0;
    end
    scrub_phase = 1'b0;

    // Error events from two link banks in one clock: free stack reads in banks
    // 0 to 7 and scrub reads in banks 8 to 15, each of a word with a
    // single-bit flip, against one event drained per clock. Every event must
    // be reported or counted lost.
    begin
      int    raised;
      node_t words[$];

      // The scrubber reads only written words, so every one is written clean
      // before its flip
      for (int index = 0; index < 128; index++) begin
        words.push_back(node_t'(((8 + index % 8) << NodeIndexWidth) | (300 + index)));
        scrub_reads.push_back(words[$]);
      end
      for (int index = 0; index < 8; index++) begin
        words.push_back(node_t'((index << NodeIndexWidth) | 300));
        for (int count = 0; count < 24; count++) begin
          aux_reads.push_back(words[$]);
        end
      end
      foreach (words[index]) begin
        link_write_clean(words[index]);
      end
      foreach (words[index]) begin
        @(negedge clk_i);
        link_flip_node = words[index];
        link_flip_bit  = 1 + index % 20;
        link_flip      = 1'b1;
        @(negedge clk_i);
        link_flip = 1'b0;
      end

      raised          = aux_reads.size() + scrub_reads.size();
      overflow_phase  = 1'b1;
      overflow_events = 0;
      lost_total      = 0;
      while ((aux_reads.size() != 0) || (scrub_reads.size() != 0)) begin
        step();
      end
      repeat (40) step();
      overflow_phase = 1'b0;
      $display("%0t: qm top: %0d link error events raised, %0d reported, %0d counted lost",
               $time, raised, overflow_events, lost_total);
      if ((overflow_events + lost_total != raised) || (lost_total == 0)) begin
        fail($sformatf("link error overflow: %0d raised, %0d reported, %0d lost", raised,
                       overflow_events, lost_total));
      end

      // Free stack words stay flipped until rewritten
      for (int index = 128; index < words.size(); index++) begin
        link_write_clean(words[index]);
      end
    end

    if (packets_out != accepted) begin
      fail($sformatf("%0d of %0d packets left", packets_out, accepted));
    end
    if (in_use.size() != 0) begin
      fail($sformatf("%0d nodes never released", in_use.size()));
    end
    $display("%0t: qm top: %0d packets, %0d records, %0d releases", $time, packets_out,
             records_out, releases);
    done_o = 1'b1;
  end

endmodule
