// =============================================================================
// ctm_adm_lane.sv : one writer's copy of the queue depth counters
// =============================================================================

`include "ctm_assert.svh"

module ctm_adm_lane
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_adm_pkg::*;
#(
  parameter int unsigned Entries = 16384,
  localparam int unsigned IndexWidth = $clog2(Entries)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  op_valid_i,
  input  logic [IndexWidth-1:0]                 op_index_i,
  input  port_t                                 op_port_i,
  input  cells_t                                op_cells_i,
  input  logic [NumPipes-1:0]                   rd_en_i,
  input  logic [NumPipes-1:0][IndexWidth-1:0]   rd_index_i,
  output depth_t [NumPipes-1:0]                 rd_total_o,
  output logic                                  init_done_o
);

  // The lane's counters only grow. A queue's depth is the sum of the charge
  // lanes minus the release lane of its pipe, taken modulo 2^DepthWidth. The
  // owner copy also splits the count by ingress port; the reader copies hold
  // the total only.
  localparam int unsigned OwnerWidth = DepthWidth * (NumPorts + 1);
  localparam int unsigned History    = 2;

  typedef struct packed {
    depth_t [NumPorts-1:0] port;
    depth_t                total;
  } owner_word_t;

  // ---------------------------------------------------------------------------
  // Read-modify-write of the owner copy
  // ---------------------------------------------------------------------------
  logic                  b_valid_q;
  logic [IndexWidth-1:0] b_index_q;
  port_t                 b_port_q;
  cells_t                b_cells_q;
  logic                  c_valid_q;
  logic [IndexWidth-1:0] c_index_q;
  port_t                 c_port_q;
  cells_t                c_cells_q;
  owner_word_t           c_word_q;
  owner_word_t           rd_word;
  owner_word_t           cur_word;
  owner_word_t           new_word;

  logic        [History-1:0]                 hist_valid_q;
  logic        [History-1:0][IndexWidth-1:0] hist_index_q;
  owner_word_t [History-1:0]                 hist_word_q;

  logic [NumPipes:0] ram_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q    <= 1'b0;
      c_valid_q    <= 1'b0;
      hist_valid_q <= '0;
    end else begin
      b_valid_q    <= op_valid_i;
      c_valid_q    <= b_valid_q;
      hist_valid_q <= {hist_valid_q[History-2:0], c_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    b_index_q    <= op_index_i;
    b_port_q     <= op_port_i;
    b_cells_q    <= op_cells_i;
    c_index_q    <= b_index_q;
    c_port_q     <= b_port_q;
    c_cells_q    <= b_cells_q;
    c_word_q     <= rd_word;
    hist_index_q <= {hist_index_q[History-2:0], c_index_q};
    hist_word_q  <= {hist_word_q[History-2:0], new_word};
  end

  // The read misses the two writes issued after it
  always_comb begin
    cur_word = c_word_q;
    for (int age = History - 1; age >= 0; age--) begin
      if (hist_valid_q[age] && hist_index_q[age] == c_index_q) begin
        cur_word = hist_word_q[age];
      end
    end
    new_word                 = cur_word;
    new_word.total           = cur_word.total + depth_t'(c_cells_q);
    new_word.port[c_port_q]  = cur_word.port[c_port_q] + depth_t'(c_cells_q);
  end

  ctm_adm_ram #(
    .Entries (Entries),
    .Width   (OwnerWidth)
  ) u_owner (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_en_i     (c_valid_q),
    .wr_index_i  (c_index_q),
    .wr_data_i   (new_word),
    .rd_en_i     (op_valid_i),
    .rd_index_i  (op_index_i),
    .rd_data_o   (rd_word),
    .init_done_o (ram_init_done[NumPipes])
  );

  // ---------------------------------------------------------------------------
  // Reader copies of the total
  // ---------------------------------------------------------------------------
  for (genvar reader = 0; reader < NumPipes; reader++) begin : g_reader
    ctm_adm_ram #(
      .Entries (Entries),
      .Width   (DepthWidth)
    ) u_copy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (c_valid_q),
      .wr_index_i  (c_index_q),
      .wr_data_i   (new_word.total),
      .rd_en_i     (rd_en_i[reader]),
      .rd_index_i  (rd_index_i[reader]),
      .rd_data_o   (rd_total_o[reader]),
      .init_done_o (ram_init_done[reader])
    );
  end

  assign init_done_o = &ram_init_done;

  `CTM_ASSERT(adm_lane_no_op_in_init, !init_done_o |-> !op_valid_i)

endmodule
