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

  localparam int unsigned ReadLatency = 3;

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
  // Lane reads, enqueue first and the scrub in an idle slot
  // ---------------------------------------------------------------------------
  logic                 sc_fire;
  logic                 sc_room;
  logic                 sc_ret;
  logic [ReadLatency:1] sc_lane_q;

  assign scrub_ready_o = init_done_o && !rd_en_i[scrub_lane_i] && sc_room;
  assign sc_fire       = scrub_valid_i && scrub_ready_o;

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
      enq_valid[lane] = state_valid[lane] && !(sc_ret && (sc_lane_q[ReadLatency] == 1'(lane)));
    end
  end

  assign rd_valid_o = enq_valid;

  // A word that cannot be trusted starts the queue on a fresh node
  assign rd_bad_o = (state_double | epoch_double) & enq_valid;

  // ---------------------------------------------------------------------------
  // Scrub write-back
  // ---------------------------------------------------------------------------
  // The tail word is rewritten through both write ports, one per clock, so
  // that every copy and both live-value tags are replaced. The epoch word is
  // rewritten through the drain port of its pipe in a clock without a drain.
  // An enqueue write replaces both tail parts, a drain the epoch part.
  localparam int unsigned FixParts = EnqLanes + 1;
  localparam int unsigned FixEpoch = EnqLanes;
  localparam int unsigned FixOwners = EnqLanes + NumPipes;

  typedef logic [FixParts-1:0] fix_parts_t;

  typedef struct packed {
    logic [TailWidth-1:0] tail_word;
    epoch_t               epoch;
  } fix_word_t;

  logic       [FixOwners-1:0] owner_valid;
  queue_t     [FixOwners-1:0] owner_queue;
  fix_parts_t [FixOwners-1:0] owner_parts;
  logic                       ret_lane;
  fix_parts_t                 ret_parts;
  fix_word_t                  ret_word;
  fix_word_t                  fix_word;
  fix_parts_t                 fix_parts;
  logic       [ EnqLanes-1:0] fix_tail_ok;
  pipe_t                      fix_epoch_pipe;

  // verilator lint_off UNUSEDSIGNAL
  queue_t     ret_queue;
  fix_parts_t ret_kept;
  logic       fix_valid;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      owner_valid[lane] = wr_en_i[lane];
      owner_queue[lane] = wr_queue_i[lane];
      owner_parts[lane] = fix_parts_t'((1 << EnqLanes) - 1);
    end
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      owner_valid[EnqLanes+pipe] = drain_valid_i[pipe];
      owner_queue[EnqLanes+pipe] = drain_i[pipe].queue;
      owner_parts[EnqLanes+pipe] = fix_parts_t'(1 << FixEpoch);
    end
  end

  always_ff @(posedge clk_i) begin
    sc_lane_q <= {sc_lane_q[ReadLatency-1:1], scrub_lane_i};
  end

  assign ret_lane           = sc_lane_q[ReadLatency];
  assign ret_parts          = {epoch_single[ret_lane], {EnqLanes{state_single[ret_lane]}}};
  assign ret_word.tail_word = rd_word[ret_lane];
  assign ret_word.epoch     = rd_epoch_o[ret_lane];

  ctm_qm_fix_queue #(
    .key_t  (queue_t),
    .data_t (fix_word_t),
    .Parts  (FixParts),
    .Writers(FixOwners),
    .Latency(ReadLatency),
    .Depth  (4)
  ) u_fix_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_valid_i  (owner_valid),
    .wr_key_i    (owner_queue),
    .wr_parts_i  (owner_parts),
    .rd_room_o   (sc_room),
    .rd_fire_i   (sc_fire),
    .rd_key_i    (scrub_queue_i),
    .ret_valid_o (sc_ret),
    .ret_key_o   (ret_queue),
    .ret_parts_i (ret_parts),
    .ret_data_i  (ret_word),
    .ret_kept_o  (ret_kept),
    .head_valid_o(fix_valid),
    .head_key_o  (fix_tail_queue),
    .head_data_o (fix_word),
    .head_parts_o(fix_parts),
    .head_done_i ({fix_epoch_valid, fix_tail_wr})
  );

  // One tail port per clock, lowest idle port first
  always_comb begin
    fix_tail_ok = fix_parts[EnqLanes-1:0] & ~wr_en_i;
    fix_tail_wr = '0;
    for (int lane = EnqLanes - 1; lane >= 0; lane--) begin
      if (fix_tail_ok[lane]) begin
        fix_tail_wr       = '0;
        fix_tail_wr[lane] = 1'b1;
      end
    end
  end

  assign fix_tail_word   = fix_word.tail_word;
  assign fix_epoch_queue = fix_tail_queue;
  assign fix_epoch       = fix_word.epoch;
  assign fix_epoch_pipe  = queue_pipe(fix_tail_queue);
  assign fix_epoch_valid = fix_parts[FixEpoch] && !drain_valid_i[fix_epoch_pipe];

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
  `CTM_ASSERT(tail_fix_apart, (fix_tail_wr & wr_en_i) == '0)
  `CTM_ASSERT(tail_fix_one_port, $onehot0(fix_tail_wr))
  `CTM_COVER(tail_scrub_fix, fix_tail_wr != '0)
  `CTM_COVER(tail_scrub_overtaken, sc_ret && state_single[ret_lane] && !ret_kept[0])
  `CTM_ASSERT(tail_err_sources, TailErrSources == 3 * EnqLanes)

endmodule
