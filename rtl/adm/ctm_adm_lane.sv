// =============================================================================
// ctm_adm_lane.sv : one ingress pipe's copy of the charge sums
// =============================================================================

`include "ctm_assert.svh"

module ctm_adm_lane
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_adm_pkg::*;
#(
  parameter  int unsigned Entries    = 16384,
  localparam int unsigned IndexWidth = $clog2(Entries),
  localparam int unsigned HalfWidth  = IndexWidth - 1
) (
  input logic      clk_i,
  input logic      rst_ni,
  input depth_op_t op_i,

  // Queue totals for the decision lanes
  input  logic   [NumPipes-1:0]                 rd_en_i,
  input  logic   [NumPipes-1:0][IndexWidth-1:0] rd_index_i,
  output depth_t [NumPipes-1:0]                 rd_total_o,

  // Whole words for the release lane of each egress pipe
  input  logic       [NumPipes-1:0]                word_rd_en_i,
  input  logic       [NumPipes-1:0][HalfWidth-1:0] word_rd_index_i,
  output lane_word_t [NumPipes-1:0]                word_rd_o,

  output ecc_evt_t ecc_o,
  output logic     init_done_o
);

  // The sums only grow, so this lane is the only writer of its words and two
  // lanes never meet on one RAM port. The reader copies miss at most the two
  // writes issued after their read.
  localparam int unsigned WordWidth = $bits(lane_word_t);
  localparam int unsigned History = 2;

  // ---------------------------------------------------------------------------
  // Read-modify-write of the owner copy
  // ---------------------------------------------------------------------------
  depth_op_t  b_op_q;
  depth_op_t  c_op_q;
  lane_word_t c_word_q;
  lane_word_t rd_word;
  lane_word_t cur_word;
  lane_word_t new_word;

  logic       [History-1:0]                 hist_valid_q;
  logic       [History-1:0][IndexWidth-1:0] hist_index_q;
  lane_word_t [History-1:0]                 hist_word_q;

  logic     [2*NumPipes:0]                 ram_init_done;
  ecc_evt_t [2*NumPipes:0]                 ram_ecc;
  logic     [2*NumPipes:0]                 ram_single;
  logic     [2*NumPipes:0]                 ram_double;
  logic     [2*NumPipes:0][IndexWidth-1:0] ram_err_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_op_q       <= '0;
      c_op_q       <= '0;
      hist_valid_q <= '0;
    end else begin
      b_op_q       <= op_i;
      c_op_q       <= b_op_q;
      hist_valid_q <= {hist_valid_q[History-2:0], c_op_q.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    c_word_q     <= rd_word;
    hist_index_q <= {hist_index_q[History-2:0], IndexWidth'(c_op_q.queue)};
    hist_word_q  <= {hist_word_q[History-2:0], new_word};
  end

  always_comb begin
    depth_t cells;
    port_t  port;
    cur_word = c_word_q;
    for (int age = History - 1; age >= 0; age--) begin
      if (hist_valid_q[age] && hist_index_q[age] == IndexWidth'(c_op_q.queue)) begin
        cur_word = hist_word_q[age];
      end
    end

    cells                     = depth_t'(c_op_q.cells);
    port                      = c_op_q.in_port;
    new_word                  = cur_word;
    new_word.total            = cur_word.total + cells;
    new_word.port[port].count = cur_word.port[port].count + cells;
    if (c_op_q.kind != ChargeReserve) begin
      new_word.port[port].unreserved = cur_word.port[port].unreserved + cells;
    end
    if (c_op_q.kind == ChargeHeadroom) begin
      new_word.port[port].headroom = cur_word.port[port].headroom + cells;
    end
  end

  ctm_adm_ram #(
    .Entries(Entries),
    .Width  (WordWidth)
  ) u_owner (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_en_i     (c_op_q.valid),
    .wr_index_i  (IndexWidth'(c_op_q.queue)),
    .wr_data_i   (new_word),
    .rd_en_i     (op_i.valid),
    .rd_index_i  (IndexWidth'(op_i.queue)),
    .rd_data_o   (rd_word),
    .err_single_o(ram_single[2*NumPipes]),
    .err_double_o(ram_double[2*NumPipes]),
    .err_index_o (ram_err_index[2*NumPipes]),
    .init_done_o (ram_init_done[2*NumPipes])
  );

  // ---------------------------------------------------------------------------
  // Reader copies
  // ---------------------------------------------------------------------------
  for (genvar reader = 0; reader < NumPipes; reader++) begin : g_reader
    logic half_hit;

    assign half_hit = (c_op_q.queue[IndexWidth-1] == 1'(reader));

    ctm_adm_ram #(
      .Entries(Entries),
      .Width  (DepthWidth)
    ) u_total (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (c_op_q.valid),
      .wr_index_i  (IndexWidth'(c_op_q.queue)),
      .wr_data_i   (new_word.total),
      .rd_en_i     (rd_en_i[reader]),
      .rd_index_i  (rd_index_i[reader]),
      .rd_data_o   (rd_total_o[reader]),
      .err_single_o(ram_single[reader]),
      .err_double_o(ram_double[reader]),
      .err_index_o (ram_err_index[reader]),
      .init_done_o (ram_init_done[reader])
    );

    // Queues of egress pipe "reader" only
    ctm_adm_ram #(
      .Entries(Entries / 2),
      .Width  (WordWidth)
    ) u_word (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (c_op_q.valid && half_hit),
      .wr_index_i  (HalfWidth'(c_op_q.queue)),
      .wr_data_i   (new_word),
      .rd_en_i     (word_rd_en_i[reader]),
      .rd_index_i  (word_rd_index_i[reader]),
      .rd_data_o   (word_rd_o[reader]),
      .err_single_o(ram_single[NumPipes+reader]),
      .err_double_o(ram_double[NumPipes+reader]),
      .err_index_o (ram_err_index[NumPipes+reader][HalfWidth-1:0]),
      .init_done_o (ram_init_done[NumPipes+reader])
    );

    assign ram_err_index[NumPipes+reader][IndexWidth-1] = 1'(reader);
  end

  assign init_done_o = &ram_init_done;

  always_comb begin
    for (int unsigned ram = 0; ram <= 2 * NumPipes; ram++) begin
      ram_ecc[ram].single = ram_single[ram];
      ram_ecc[ram].double = ram_double[ram];
      ram_ecc[ram].queue  = queue_t'(ram_err_index[ram]);
    end
    ecc_o = ram_ecc[0];
    for (int unsigned ram = 1; ram <= 2 * NumPipes; ram++) begin
      ecc_o = ecc_merge(ecc_o, ram_ecc[ram]);
    end
  end

  `CTM_ASSERT(adm_lane_no_op_in_init, !init_done_o |-> !op_i.valid)

endmodule
