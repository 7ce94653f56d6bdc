// =============================================================================
// ctm_qm_tail.sv : per-queue tail state and drain epoch
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_tail
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  output logic                              init_done_o,

  // Reads, data three clocks later
  input  logic      [EnqLanes-1:0]          rd_en_i,
  input  queue_t    [EnqLanes-1:0]          rd_queue_i,
  output logic      [EnqLanes-1:0]          rd_valid_o,
  output qm_tail_t  [EnqLanes-1:0]          rd_tail_o,
  output epoch_t    [EnqLanes-1:0]          rd_epoch_o,
  output logic      [EnqLanes-1:0]          rd_bad_o,

  // Writes, lane 1 wins on one queue
  input  logic      [EnqLanes-1:0]          wr_en_i,
  input  queue_t    [EnqLanes-1:0]          wr_queue_i,
  input  qm_tail_t  [EnqLanes-1:0]          wr_tail_i,

  // Drain events from the dequeue pipes
  input  logic      [NumPipes-1:0]          drain_valid_i,
  input  qm_drain_t [NumPipes-1:0]          drain_i,

  // Scrub of the drain epoch
  input  logic                              scrub_valid_i,
  input  queue_t                            scrub_queue_i,
  input  logic                              scrub_lane_i,
  output logic                              scrub_ready_o,
  output logic                              scrub_err_valid_o,
  output err_evt_t                          scrub_err_o,

  // Errors: tail reads, epoch reads, tag reads
  output logic      [TailErrSources-1:0]    err_valid_o,
  output err_evt_t  [TailErrSources-1:0]    err_o
);

  logic                             state_init_done;
  logic                             epoch_init_done;
  logic [EnqLanes-1:0][TailWidth-1:0] rd_word;
  logic [EnqLanes-1:0][TailWidth-1:0] wr_word;
  logic [EnqLanes-1:0]              state_single;
  logic [EnqLanes-1:0]              state_double;
  logic [EnqLanes-1:0]              epoch_valid;
  logic [EnqLanes-1:0]              epoch_single;
  logic [EnqLanes-1:0]              epoch_double;
  logic [EnqLanes-1:0]              tag_single;
  logic [EnqLanes-1:0]              tag_double;
  queue_t [EnqLanes-1:0]            tag_queue;

  assign init_done_o = state_init_done && epoch_init_done;

  // ---------------------------------------------------------------------------
  // Tail state
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      wr_word[lane]   = wr_tail_i[lane];
      rd_tail_o[lane] = qm_tail_t'(rd_word[lane]);
    end
  end

  ctm_ram_2r2w_lvt #(
    .Depth         (NumQueues),
    .Width         (TailWidth),
    .InitClocksMax (InitClocksMax)
  ) u_state (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_done_o     (state_init_done),
    .wr_en_i         (wr_en_i),
    .wr_addr_i       (wr_queue_i),
    .wr_data_i       (wr_word),
    .wr_err_single_o (tag_single),
    .wr_err_double_o (tag_double),
    .wr_err_addr_o   (tag_queue),
    .rd_en_i         (rd_en_i),
    .rd_addr_i       (rd_queue_i),
    .rd_valid_o      (rd_valid_o),
    .rd_data_o       (rd_word),
    .rd_err_single_o (state_single),
    .rd_err_double_o (state_double)
  );

  // ---------------------------------------------------------------------------
  // Drain epoch
  // ---------------------------------------------------------------------------
  logic   scrub_single;
  logic   scrub_double;
  queue_t scrub_queue;

  ctm_qm_tail_epoch u_epoch (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_done_o     (epoch_init_done),
    .drain_valid_i   (drain_valid_i),
    .drain_i         (drain_i),
    .rd_en_i         (rd_en_i),
    .rd_queue_i      (rd_queue_i),
    .rd_valid_o      (epoch_valid),
    .rd_epoch_o      (rd_epoch_o),
    .rd_err_single_o (epoch_single),
    .rd_err_double_o   (epoch_double),
    .scrub_valid_i     (scrub_valid_i),
    .scrub_queue_i     (scrub_queue_i),
    .scrub_lane_i      (scrub_lane_i),
    .scrub_ready_o     (scrub_ready_o),
    .scrub_single_o    (scrub_single),
    .scrub_double_o    (scrub_double),
    .scrub_err_queue_o (scrub_queue)
  );

  assign scrub_err_valid_o = scrub_single || scrub_double;
  assign scrub_err_o.code  = scrub_double ? ErrEccDouble : ErrEccSingle;
  assign scrub_err_o.unit  = UnitQm;
  assign scrub_err_o.queue = scrub_queue;
  assign scrub_err_o.node  = '0;

  // A word that cannot be trusted starts the queue on a fresh node
  assign rd_bad_o = state_double | epoch_double;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  queue_t [EnqLanes-1:0] q1_q;
  queue_t [EnqLanes-1:0] q2_q;
  queue_t [EnqLanes-1:0] q3_q;

  always_ff @(posedge clk_i) begin
    q1_q <= rd_queue_i;
    q2_q <= q1_q;
    q3_q <= q2_q;
  end

  for (genvar lane = 0; lane < EnqLanes; lane++) begin : g_err
    assign err_valid_o[lane]            = state_single[lane] || state_double[lane];
    assign err_o[lane].code             = state_double[lane] ? ErrEccDouble : ErrEccSingle;
    assign err_o[lane].unit             = UnitQm;
    assign err_o[lane].queue            = q3_q[lane];
    assign err_o[lane].node             = '0;

    assign err_valid_o[EnqLanes + lane] = epoch_single[lane] || epoch_double[lane];
    assign err_o[EnqLanes + lane].code  = epoch_double[lane] ? ErrEccDouble : ErrEccSingle;
    assign err_o[EnqLanes + lane].unit  = UnitQm;
    assign err_o[EnqLanes + lane].queue = q3_q[lane];
    assign err_o[EnqLanes + lane].node  = '0;

    assign err_valid_o[2 * EnqLanes + lane]  = tag_single[lane] || tag_double[lane];
    assign err_o[2 * EnqLanes + lane].code   = tag_double[lane] ? ErrEccDouble : ErrEccSingle;
    assign err_o[2 * EnqLanes + lane].unit   = UnitQm;
    assign err_o[2 * EnqLanes + lane].queue  = tag_queue[lane];
    assign err_o[2 * EnqLanes + lane].node   = '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(tail_epoch_aligned, epoch_valid == rd_valid_o)
  `CTM_ASSERT(tail_err_sources, TailErrSources == 3 * EnqLanes)

endmodule
