// =============================================================================
// ctm_adm_release.sv : release and flush sums of one egress pipe
// =============================================================================

`include "ctm_assert.svh"

module ctm_adm_release
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_adm_pkg::*;
#(
  parameter  int unsigned Pipe       = 0,
  localparam int unsigned Entries    = NumQueues / NumPipes,
  localparam int unsigned IndexWidth = PipeQueueWidth
) (
  input logic    clk_i,
  input logic    rst_ni,
  input rel_op_t op_i,

  // Charge sums of this pipe's queues, one clock after the read
  output logic                        word_rd_en_o,
  output logic       [IndexWidth-1:0] word_rd_index_o,
  input  lane_word_t [  NumPipes-1:0] charge_word_i,

  // Queue totals for the decision lanes
  input  logic   [NumPipes-1:0]                 rd_en_i,
  input  logic   [NumPipes-1:0][IndexWidth-1:0] rd_index_i,
  output depth_t [NumPipes-1:0]                 rd_total_o,

  output rel_ret_t ret_o,
  output logic     count_err_o,
  output ecc_evt_t ecc_o,
  output logic     init_done_o
);

  // A release takes from the headroom part first, then from the shared part,
  // and the rest from the reserve. Both parts are kept as released sums, so
  // the new sum is the old one plus the smaller of the cells and the part
  // still held. The charge side may miss charges of the last few clocks,
  // which only makes the held parts look smaller, never negative.
  localparam int unsigned WordWidth = $bits(lane_word_t);
  localparam int unsigned History = 2;

  // ---------------------------------------------------------------------------
  // Reads and charge sums
  // ---------------------------------------------------------------------------
  rel_op_t    b_op_q;
  rel_op_t    c_op_q;
  lane_word_t c_word_q;
  lane_word_t c_charged_q;
  lane_word_t rd_word;
  lane_word_t charged;

  logic     [NumPipes:0]                 ram_init_done;
  ecc_evt_t [NumPipes:0]                 ram_ecc;
  logic     [NumPipes:0]                 ram_single;
  logic     [NumPipes:0]                 ram_double;
  logic     [NumPipes:0][IndexWidth-1:0] ram_err_index;

  assign word_rd_en_o    = op_i.valid;
  assign word_rd_index_o = IndexWidth'(op_i.queue);

  always_comb begin
    charged.total = charge_word_i[0].total + charge_word_i[1].total;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      charged.port[port].count      = charge_word_i[0].port[port].count +
                                      charge_word_i[1].port[port].count;
      charged.port[port].unreserved = charge_word_i[0].port[port].unreserved +
                                      charge_word_i[1].port[port].unreserved;
      charged.port[port].headroom   = charge_word_i[0].port[port].headroom +
                                      charge_word_i[1].port[port].headroom;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_op_q <= '0;
      c_op_q <= '0;
    end else begin
      b_op_q <= op_i;
      c_op_q <= b_op_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c_word_q    <= rd_word;
    c_charged_q <= charged;
  end

  // ---------------------------------------------------------------------------
  // Read-modify-write
  // ---------------------------------------------------------------------------
  logic       [History-1:0]                 hist_valid_q;
  logic       [History-1:0][IndexWidth-1:0] hist_index_q;
  lane_word_t [History-1:0]                 hist_word_q;
  lane_word_t                               cur_word;
  lane_word_t                               new_word;
  rel_ret_t                                 ret;
  logic                                     short;

  always_comb begin
    depth_t cells;
    port_t  port;
    part_t  held;
    depth_t take_headroom;
    depth_t take_unreserved;

    cur_word = c_word_q;
    for (int age = History - 1; age >= 0; age--) begin
      if (hist_valid_q[age] && hist_index_q[age] == IndexWidth'(c_op_q.queue)) begin
        cur_word = hist_word_q[age];
      end
    end

    cells           = depth_t'(c_op_q.cells);
    port            = c_op_q.in_port;
    held.count      = c_charged_q.port[port].count - cur_word.port[port].count;
    held.unreserved = c_charged_q.port[port].unreserved - cur_word.port[port].unreserved;
    held.headroom   = c_charged_q.port[port].headroom - cur_word.port[port].headroom;
    take_headroom   = (held.headroom < cells) ? held.headroom : cells;
    take_unreserved = (held.unreserved < cells) ? held.unreserved : cells;

    ret       = '0;
    ret.valid = c_op_q.valid;
    ret.flush = c_op_q.flush;
    ret.queue = c_op_q.queue;
    new_word  = cur_word;
    short     = 1'b0;

    if (c_op_q.flush) begin
      new_word  = c_charged_q;
      ret.total = c_charged_q.total - cur_word.total;
      for (int unsigned each = 0; each < NumPorts; each++) begin
        ret.headroom[each] = c_charged_q.port[each].headroom - cur_word.port[each].headroom;
        ret.shared[each]   = c_charged_q.port[each].unreserved - cur_word.port[each].unreserved -
                             ret.headroom[each];
      end
    end else begin
      new_word.total                 = cur_word.total + cells;
      new_word.port[port].count      = cur_word.port[port].count + cells;
      new_word.port[port].unreserved = cur_word.port[port].unreserved + take_unreserved;
      new_word.port[port].headroom   = cur_word.port[port].headroom + take_headroom;
      ret.total                      = cells;
      ret.headroom[port]             = take_headroom;
      ret.shared[port]               = take_unreserved - take_headroom;
      short                          = c_op_q.valid && (held.count < cells);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
      ret_o        <= '0;
      count_err_o  <= 1'b0;
    end else begin
      hist_valid_q <= {hist_valid_q[History-2:0], c_op_q.valid};
      ret_o        <= ret;
      count_err_o  <= short;
    end
  end

  always_ff @(posedge clk_i) begin
    hist_index_q <= {hist_index_q[History-2:0], IndexWidth'(c_op_q.queue)};
    hist_word_q  <= {hist_word_q[History-2:0], new_word};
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
    .err_single_o(ram_single[NumPipes]),
    .err_double_o(ram_double[NumPipes]),
    .err_index_o (ram_err_index[NumPipes]),
    .init_done_o (ram_init_done[NumPipes])
  );

  // ---------------------------------------------------------------------------
  // Reader copies of the total
  // ---------------------------------------------------------------------------
  for (genvar reader = 0; reader < NumPipes; reader++) begin : g_reader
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
  end

  assign init_done_o = &ram_init_done;

  always_comb begin
    for (int unsigned ram = 0; ram <= NumPipes; ram++) begin
      ram_ecc[ram].single = ram_single[ram];
      ram_ecc[ram].double = ram_double[ram];
      ram_ecc[ram].queue  = {pipe_t'(Pipe), ram_err_index[ram]};
    end
    ecc_o = ram_ecc[0];
    for (int unsigned ram = 1; ram <= NumPipes; ram++) begin
      ecc_o = ecc_merge(ecc_o, ram_ecc[ram]);
    end
  end

  `CTM_ASSERT(adm_rel_no_op_in_init, !init_done_o |-> !op_i.valid)
  `CTM_ASSERT(adm_rel_own_pipe, op_i.valid |-> queue_pipe(op_i.queue) == pipe_t'(Pipe))

endmodule
