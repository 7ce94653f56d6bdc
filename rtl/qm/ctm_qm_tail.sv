// =============================================================================
// ctm_qm_tail.sv : per-queue tail state and drain epoch
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_tail
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,

  // Reads, data three clocks later
  input  logic     [EnqLanes-1:0] rd_en_i,
  input  queue_t   [EnqLanes-1:0] rd_queue_i,
  output logic     [EnqLanes-1:0] rd_valid_o,
  output qm_tail_t [EnqLanes-1:0] rd_tail_o,
  output epoch_t   [EnqLanes-1:0] rd_epoch_o,
  output logic     [EnqLanes-1:0] rd_bad_o,

  // Writes, lane 1 wins on one queue
  input logic     [EnqLanes-1:0] wr_en_i,
  input queue_t   [EnqLanes-1:0] wr_queue_i,
  input qm_tail_t [EnqLanes-1:0] wr_tail_i,

  // Drain events from the dequeue pipes
  input logic      [NumPipes-1:0] drain_valid_i,
  input qm_drain_t [NumPipes-1:0] drain_i,

  // Scrub of one lane's copies of the tail state and drain epoch
  input  logic   scrub_valid_i,
  input  queue_t scrub_queue_i,
  input  logic   scrub_lane_i,
  output logic   scrub_ready_o,

  // Errors: tail reads, epoch reads, tag reads
  output logic     [TailErrSources-1:0] err_valid_o,
  output err_evt_t [TailErrSources-1:0] err_o
);

  localparam int unsigned FixDepth = 4;
  localparam int unsigned ReadLatency = 3;
  localparam int unsigned FixCountWidth = $clog2(FixDepth + 1);

  logic                                 state_init_done;
  logic                                 epoch_init_done;
  logic   [EnqLanes-1:0]                lane_rd_en;
  queue_t [EnqLanes-1:0]                lane_rd_queue;
  logic   [EnqLanes-1:0]                state_valid;
  logic   [EnqLanes-1:0][TailWidth-1:0] rd_word;
  logic   [EnqLanes-1:0]                lvt_wr_en;
  queue_t [EnqLanes-1:0]                lvt_wr_queue;
  logic   [EnqLanes-1:0][TailWidth-1:0] lvt_wr_word;
  logic   [EnqLanes-1:0]                state_single;
  logic   [EnqLanes-1:0]                state_double;
  logic   [EnqLanes-1:0]                epoch_valid;
  logic   [EnqLanes-1:0]                epoch_single;
  logic   [EnqLanes-1:0]                epoch_double;
  logic   [EnqLanes-1:0]                tag_single;
  logic   [EnqLanes-1:0]                tag_double;
  queue_t [EnqLanes-1:0]                tag_queue;
  logic                                 fix_epoch_valid;
  queue_t                               fix_epoch_queue;
  epoch_t                               fix_epoch;

  assign init_done_o = state_init_done && epoch_init_done;

  // ---------------------------------------------------------------------------
  // Owner writes seen by the scrub
  // ---------------------------------------------------------------------------
  function automatic logic tail_written(queue_t queue, logic [EnqLanes-1:0] wr_en,
                                        queue_t [EnqLanes-1:0] wr_queue);
    logic hit;
    hit = 1'b0;
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      hit |= wr_en[lane] && (wr_queue[lane] == queue);
    end
    return hit;
  endfunction

  function automatic logic epoch_written(queue_t queue, logic [NumPipes-1:0] valid,
                                         qm_drain_t [NumPipes-1:0] drain);
    logic hit;
    hit = 1'b0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      hit |= valid[pipe] && (drain[pipe].queue == queue);
    end
    return hit;
  endfunction

  // ---------------------------------------------------------------------------
  // Lane reads, enqueue first and the scrub in an idle slot
  // ---------------------------------------------------------------------------
  logic                       sc_fire;
  logic   [    ReadLatency:1] sc_valid_q;
  queue_t [    ReadLatency:1] sc_queue_q;
  logic   [    ReadLatency:1] sc_lane_q;
  logic   [    ReadLatency:1] sc_tail_dirty_q;
  logic   [    ReadLatency:1] sc_epoch_dirty_q;
  logic   [    ReadLatency:1] sc_tail_written;
  logic   [    ReadLatency:1] sc_epoch_written;
  logic   [FixCountWidth-1:0] fix_count_q;
  logic   [FixCountWidth-1:0] sc_used;

  always_comb begin
    sc_used = fix_count_q;
    for (int unsigned stage = 1; stage <= ReadLatency; stage++) begin
      sc_used = sc_used + FixCountWidth'(sc_valid_q[stage]);
    end
  end

  assign scrub_ready_o = init_done_o && !rd_en_i[scrub_lane_i] &&
                         (sc_used < FixCountWidth'(FixDepth));
  assign sc_fire = scrub_valid_i && scrub_ready_o;

  always_comb begin
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      lane_rd_en[lane]    = rd_en_i[lane] || (sc_fire && (scrub_lane_i == 1'(lane)));
      lane_rd_queue[lane] = rd_en_i[lane] ? rd_queue_i[lane] : scrub_queue_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Tail state
  // ---------------------------------------------------------------------------
  logic   [ EnqLanes-1:0] fix_tail_wr;
  queue_t                 fix_tail_queue;
  logic   [TailWidth-1:0] fix_tail_word;

  always_comb begin
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      lvt_wr_en[lane]    = wr_en_i[lane] || fix_tail_wr[lane];
      lvt_wr_queue[lane] = wr_en_i[lane] ? wr_queue_i[lane] : fix_tail_queue;
      lvt_wr_word[lane]  = wr_en_i[lane] ? TailWidth'(wr_tail_i[lane]) : fix_tail_word;
      rd_tail_o[lane]    = qm_tail_t'(rd_word[lane]);
    end
  end

  ctm_ram_2r2w_lvt #(
    .Depth        (NumQueues),
    .Width        (TailWidth),
    .InitClocksMax(InitClocksMax)
  ) u_state (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_o    (state_init_done),
    .wr_en_i        (lvt_wr_en),
    .wr_addr_i      (lvt_wr_queue),
    .wr_data_i      (lvt_wr_word),
    .wr_err_single_o(tag_single),
    .wr_err_double_o(tag_double),
    .wr_err_addr_o  (tag_queue),
    .rd_en_i        (lane_rd_en),
    .rd_addr_i      (lane_rd_queue),
    .rd_valid_o     (state_valid),
    .rd_data_o      (rd_word),
    .rd_err_single_o(state_single),
    .rd_err_double_o(state_double)
  );

  // ---------------------------------------------------------------------------
  // Drain epoch
  // ---------------------------------------------------------------------------
  ctm_qm_tail_epoch u_epoch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_o    (epoch_init_done),
    .drain_valid_i  (drain_valid_i),
    .drain_i        (drain_i),
    .rd_en_i        (lane_rd_en),
    .rd_queue_i     (lane_rd_queue),
    .rd_valid_o     (epoch_valid),
    .rd_epoch_o     (rd_epoch_o),
    .rd_err_single_o(epoch_single),
    .rd_err_double_o(epoch_double),
    .fix_valid_i    (fix_epoch_valid),
    .fix_queue_i    (fix_epoch_queue),
    .fix_epoch_i    (fix_epoch)
  );

  // Scrub returns are not enqueue reads
  logic [EnqLanes-1:0] enq_valid;

  always_comb begin
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      enq_valid[lane] = state_valid[lane] &&
                        !(sc_valid_q[ReadLatency] && (sc_lane_q[ReadLatency] == 1'(lane)));
    end
  end

  assign rd_valid_o = enq_valid;

  // A word that cannot be trusted starts the queue on a fresh node
  assign rd_bad_o = (state_double | epoch_double) & enq_valid;

  // ---------------------------------------------------------------------------
  // Scrub reads in flight
  // ---------------------------------------------------------------------------
  // A read is dirty once an owner has written its queue in or after the clock
  // of the read, because the read cannot have seen that write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_valid_q <= '0;
    end else begin
      sc_valid_q <= {sc_valid_q[ReadLatency-1:1], sc_fire};
    end
  end

  always_comb begin
    for (int unsigned stage = 1; stage <= ReadLatency; stage++) begin
      sc_tail_written[stage]  = tail_written(sc_queue_q[stage], wr_en_i, wr_queue_i);
      sc_epoch_written[stage] = epoch_written(sc_queue_q[stage], drain_valid_i, drain_i);
    end
  end

  always_ff @(posedge clk_i) begin
    sc_queue_q[1]       <= scrub_queue_i;
    sc_lane_q[1]        <= scrub_lane_i;
    sc_tail_dirty_q[1]  <= tail_written(scrub_queue_i, wr_en_i, wr_queue_i);
    sc_epoch_dirty_q[1] <= epoch_written(scrub_queue_i, drain_valid_i, drain_i);
    for (int unsigned stage = 2; stage <= ReadLatency; stage++) begin
      sc_queue_q[stage]       <= sc_queue_q[stage-1];
      sc_lane_q[stage]        <= sc_lane_q[stage-1];
      sc_tail_dirty_q[stage]  <= sc_tail_dirty_q[stage-1] || sc_tail_written[stage-1];
      sc_epoch_dirty_q[stage] <= sc_epoch_dirty_q[stage-1] || sc_epoch_written[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back queue
  // ---------------------------------------------------------------------------
  // The tail word is rewritten through both write ports, one per clock, so
  // that every copy and both live-value tags are replaced. The epoch word is
  // rewritten through the drain port of its pipe in a clock without a drain.
  typedef struct packed {
    queue_t               queue;
    logic [EnqLanes-1:0]  tail_left;
    logic [TailWidth-1:0] tail_word;
    logic                 epoch_left;
    epoch_t               epoch;
  } fix_t;

  fix_t  [        FixDepth-1:0] fix_q;
  fix_t  [        FixDepth-1:0] fix_kept;
  fix_t                         fix_new;
  logic  [$clog2(FixDepth)-1:0] fix_slot;
  logic                         fix_push;
  logic                         fix_pop;
  logic                         ret_lane;
  logic                         ret_tail_fix;
  logic                         ret_epoch_fix;
  logic  [        EnqLanes-1:0] head_tail_ok;
  pipe_t                        fix_epoch_pipe;

  assign ret_lane = sc_lane_q[ReadLatency];
  assign ret_tail_fix = state_single[ret_lane] && !sc_tail_dirty_q[ReadLatency] &&
                        !sc_tail_written[ReadLatency];
  assign ret_epoch_fix = epoch_single[ret_lane] && !sc_epoch_dirty_q[ReadLatency] &&
                         !sc_epoch_written[ReadLatency];
  assign fix_push = sc_valid_q[ReadLatency] && (ret_tail_fix || ret_epoch_fix);

  always_comb begin
    fix_new            = '0;
    fix_new.queue      = sc_queue_q[ReadLatency];
    fix_new.tail_left  = {EnqLanes{ret_tail_fix}};
    fix_new.tail_word  = rd_word[ret_lane];
    fix_new.epoch_left = ret_epoch_fix;
    fix_new.epoch      = rd_epoch_o[ret_lane];
  end

  // Head entry: one tail port per clock, lowest idle port first
  assign fix_tail_queue  = fix_q[0].queue;
  assign fix_tail_word   = fix_q[0].tail_word;
  assign fix_epoch_queue = fix_q[0].queue;
  assign fix_epoch       = fix_q[0].epoch;

  always_comb begin
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      head_tail_ok[lane] = (fix_count_q != '0) && fix_q[0].tail_left[lane] && !wr_en_i[lane] &&
                           !tail_written(fix_q[0].queue, wr_en_i, wr_queue_i);
    end
    fix_tail_wr = '0;
    for (int lane = EnqLanes - 1; lane >= 0; lane--) begin
      if (head_tail_ok[lane]) begin
        fix_tail_wr       = '0;
        fix_tail_wr[lane] = 1'b1;
      end
    end
  end

  assign fix_epoch_pipe = queue_pipe(fix_q[0].queue);
  assign fix_epoch_valid = (fix_count_q != '0) && fix_q[0].epoch_left &&
                           !drain_valid_i[fix_epoch_pipe];

  // Every entry drops the writes an owner overtook
  always_comb begin
    for (int unsigned entry = 0; entry < FixDepth; entry++) begin
      fix_kept[entry] = fix_q[entry];
      if (tail_written(fix_q[entry].queue, wr_en_i, wr_queue_i)) begin
        fix_kept[entry].tail_left = '0;
      end
      if (epoch_written(fix_q[entry].queue, drain_valid_i, drain_i)) begin
        fix_kept[entry].epoch_left = 1'b0;
      end
    end
    fix_kept[0].tail_left = fix_kept[0].tail_left & ~fix_tail_wr;
    if (fix_epoch_valid) begin
      fix_kept[0].epoch_left = 1'b0;
    end
  end

  assign fix_pop  = (fix_count_q != '0) && (fix_kept[0].tail_left == '0) && !fix_kept[0].epoch_left;
  assign fix_slot = $bits(fix_slot)'(fix_count_q - FixCountWidth'(fix_pop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_count_q <= '0;
    end else begin
      fix_count_q <= fix_count_q + FixCountWidth'(fix_push) - FixCountWidth'(fix_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < FixDepth; entry++) begin
      if (fix_pop) begin
        fix_q[entry] <= (entry + 1 < FixDepth) ? fix_kept[entry+1] : fix_kept[entry];
      end else begin
        fix_q[entry] <= fix_kept[entry];
      end
    end
    if (fix_push) begin
      fix_q[fix_slot] <= fix_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  queue_t [EnqLanes-1:0] q1_q;
  queue_t [EnqLanes-1:0] q2_q;
  queue_t [EnqLanes-1:0] q3_q;

  always_ff @(posedge clk_i) begin
    q1_q <= lane_rd_queue;
    q2_q <= q1_q;
    q3_q <= q2_q;
  end

  for (genvar lane = 0; lane < EnqLanes; lane++) begin : g_err
    assign err_valid_o[lane] = state_single[lane] || state_double[lane];
    assign err_o[lane].code  = state_double[lane] ? ErrEccDouble : ErrEccSingle;
    assign err_o[lane].unit  = UnitQm;
    assign err_o[lane].queue = q3_q[lane];
    assign err_o[lane].node  = '0;

    assign err_valid_o[EnqLanes+lane] = epoch_single[lane] || epoch_double[lane];
    assign err_o[EnqLanes+lane].code  = epoch_double[lane] ? ErrEccDouble : ErrEccSingle;
    assign err_o[EnqLanes+lane].unit  = UnitQm;
    assign err_o[EnqLanes+lane].queue = q3_q[lane];
    assign err_o[EnqLanes+lane].node  = '0;

    assign err_valid_o[2*EnqLanes+lane] = tag_single[lane] || tag_double[lane];
    assign err_o[2*EnqLanes+lane].code  = tag_double[lane] ? ErrEccDouble : ErrEccSingle;
    assign err_o[2*EnqLanes+lane].unit  = UnitQm;
    assign err_o[2*EnqLanes+lane].queue = tag_queue[lane];
    assign err_o[2*EnqLanes+lane].node  = '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(tail_epoch_aligned, epoch_valid == state_valid)
  `CTM_ASSERT(tail_scrub_slot, sc_fire |-> !rd_en_i[scrub_lane_i])
  `CTM_ASSERT(tail_fix_bound, fix_count_q <= FixCountWidth'(FixDepth))
  `CTM_ASSERT(tail_fix_room, fix_push |-> (fix_count_q < FixCountWidth'(FixDepth)) || fix_pop)
  `CTM_ASSERT(tail_fix_apart, (fix_tail_wr & wr_en_i) == '0)
  `CTM_ASSERT(tail_fix_one_port, $onehot0(fix_tail_wr))
  `CTM_COVER(tail_scrub_fix, fix_tail_wr != '0)
  `CTM_COVER(tail_scrub_overtaken,
             sc_valid_q[ReadLatency] && state_single[ret_lane] && !ret_tail_fix)
  `CTM_ASSERT(tail_err_sources, TailErrSources == 3 * EnqLanes)

endmodule
