// =============================================================================
// ctm_qm_tail_epoch.sv : drain epoch per queue, one copy per lane
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_tail_epoch
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,

  input logic      [NumPipes-1:0] drain_valid_i,
  input qm_drain_t [NumPipes-1:0] drain_i,

  input  logic   [EnqLanes-1:0] rd_en_i,
  input  queue_t [EnqLanes-1:0] rd_queue_i,
  output logic   [EnqLanes-1:0] rd_valid_o,
  output epoch_t [EnqLanes-1:0] rd_epoch_o,
  output logic   [EnqLanes-1:0] rd_err_single_o,
  output logic   [EnqLanes-1:0] rd_err_double_o,

  // Scrub write-back to both lane copies, never in a clock with a drain on
  // the queue's pipe
  input logic   fix_valid_i,
  input queue_t fix_queue_i,
  input epoch_t fix_epoch_i
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned EpochDepth = NumQueues / NumPipes;
  localparam int unsigned Banks = init_banks(EpochDepth);
  localparam int unsigned BankDepth = EpochDepth / Banks;
  localparam int unsigned BankShift = $clog2(Banks);
  localparam int unsigned BankWidth = (Banks > 1) ? BankShift : 1;
  localparam int unsigned IndexWidth = $clog2(BankDepth);
  localparam int unsigned CodeWidth = EpochWidth + ctm_secded_pkg::parity_width(EpochWidth) + 1;

  typedef logic [PipeQueueWidth-1:0] pipe_queue_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CodeWidth-1:0] code_t;

  function automatic bank_t bank_of(pipe_queue_t row);
    return BankWidth'(row & pipe_queue_t'(Banks - 1));
  endfunction

  function automatic index_t index_of(pipe_queue_t row);
    return IndexWidth'(row >> BankShift);
  endfunction

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------
  logic   init_busy_q;
  index_t init_index_q;

  ctm_init_sweep #(
    .Rows(BankDepth)
  ) u_init (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .busy_o(init_busy_q),
    .done_o(init_done_o),
    .row_o (init_index_q)
  );

  // ---------------------------------------------------------------------------
  // Storage: per pipe, one copy per lane, banked for the sweep
  // ---------------------------------------------------------------------------
  code_t       [NumPipes-1:0]                          drain_code;
  pipe_queue_t [NumPipes-1:0]                          drain_row;
  pipe_queue_t [EnqLanes-1:0]                          rd_row;
  bank_t       [NumPipes-1:0]                          drain_bank;
  index_t      [NumPipes-1:0]                          drain_index;
  pipe_t       [EnqLanes-1:0]                          rd_pipe;
  bank_t       [EnqLanes-1:0]                          rd_bank;
  index_t      [EnqLanes-1:0]                          rd_index;
  code_t       [NumPipes-1:0][EnqLanes-1:0][Banks-1:0] rd_code;

  code_t       fix_code;
  pipe_t       fix_pipe;
  pipe_queue_t fix_row;
  bank_t       fix_bank;
  index_t      fix_index;

  assign fix_pipe  = queue_pipe(fix_queue_i);
  assign fix_row   = fix_queue_i[PipeQueueWidth-1:0];
  assign fix_bank  = bank_of(fix_row);
  assign fix_index = index_of(fix_row);

  ctm_secded_enc #(
    .DataWidth(EpochWidth)
  ) u_fix_enc (
    .data_i(fix_epoch_i),
    .code_o(fix_code)
  );

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      drain_row[pipe]   = drain_i[pipe].queue[PipeQueueWidth-1:0];
      drain_bank[pipe]  = bank_of(drain_row[pipe]);
      drain_index[pipe] = index_of(drain_row[pipe]);
    end
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      rd_row[lane]   = rd_queue_i[lane][PipeQueueWidth-1:0];
      rd_pipe[lane]  = queue_pipe(rd_queue_i[lane]);
      rd_bank[lane]  = bank_of(rd_row[lane]);
      rd_index[lane] = index_of(rd_row[lane]);
    end
  end

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    ctm_secded_enc #(
      .DataWidth(EpochWidth)
    ) u_enc (
      .data_i(drain_i[pipe].epoch),
      .code_o(drain_code[pipe])
    );

    for (genvar lane = 0; lane < EnqLanes; lane++) begin : g_lane
      for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
        logic   drain_hit;
        logic   fix_hit;
        logic   wr_en;
        logic   rd_en;
        index_t wr_index;

        assign drain_hit = drain_valid_i[pipe] && (drain_bank[pipe] == bank_t'(bank));
        assign fix_hit = fix_valid_i && (fix_pipe == pipe_t'(pipe)) && (fix_bank == bank_t'(bank));
        assign wr_en = init_busy_q || drain_hit || fix_hit;
        assign rd_en = rd_en_i[lane] && (rd_pipe[lane] == pipe_t'(pipe)) &&
                       (rd_bank[lane] == bank_t'(bank));
        assign wr_index = init_busy_q ? init_index_q :
                          drain_valid_i[pipe] ? drain_index[pipe] : fix_index;

        ctm_ram_1r1w #(
          .Depth(BankDepth),
          .Width(CodeWidth)
        ) u_ram (
          .clk_i    (clk_i),
          .wr_en_i  (wr_en),
          .wr_addr_i(wr_index),
          .wr_data_i(init_busy_q ? '0 : drain_valid_i[pipe] ? drain_code[pipe] : fix_code),
          .rd_en_i  (rd_en),
          .rd_addr_i(rd_index[lane]),
          .rd_data_o(rd_code[pipe][lane][bank])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipeline, same latency as the tail state
  // ---------------------------------------------------------------------------
  logic [EnqLanes-1:0] r1_valid_q;
  logic [EnqLanes-1:0] r2_valid_q;
  logic [EnqLanes-1:0] r3_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= '0;
      r2_valid_q <= '0;
      r3_valid_q <= '0;
    end else begin
      r1_valid_q <= rd_en_i;
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
    end
  end

  assign rd_valid_o = r3_valid_q;

  for (genvar lane = 0; lane < EnqLanes; lane++) begin : g_rd
    pipe_t  r1_pipe_q;
    bank_t  r1_bank_q;
    code_t  r2_code_q;
    epoch_t dec_epoch;
    logic   dec_single;
    logic   dec_double;

    always_ff @(posedge clk_i) begin
      r1_pipe_q             <= queue_pipe(rd_queue_i[lane]);
      r1_bank_q             <= bank_of(rd_row[lane]);
      r2_code_q             <= rd_code[r1_pipe_q][lane][r1_bank_q];
      rd_epoch_o[lane]      <= dec_epoch;
      rd_err_single_o[lane] <= r2_valid_q[lane] && dec_single;
      rd_err_double_o[lane] <= r2_valid_q[lane] && dec_double;
    end

    ctm_secded_dec #(
      .DataWidth(EpochWidth)
    ) u_dec (
      .code_i      (r2_code_q),
      .data_o      (dec_epoch),
      .err_single_o(dec_single),
      .err_double_o(dec_double)
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(epoch_fix_apart, fix_valid_i |-> !drain_valid_i[fix_pipe])
  `CTM_COVER(epoch_scrub_fix, fix_valid_i)

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_chk
    `CTM_ASSERT(epoch_drain_own_pipe,
                drain_valid_i[pipe] |-> (queue_pipe(drain_i[pipe].queue) == pipe_t'(pipe)))
  end
  `CTM_ASSERT(epoch_no_drain_in_init, init_busy_q |-> (drain_valid_i == '0))
  `CTM_ASSERT(epoch_no_read_in_init, init_busy_q |-> (rd_en_i == '0))
  `CTM_ASSERT(epoch_sweep_fits, BankDepth <= InitClocksMax)

endmodule
