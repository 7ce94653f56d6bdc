// =============================================================================
// ctm_bufm_bitmap.sv : two-lane free bitmap bank of one channel
// =============================================================================

`include "ctm_assert.svh"

module ctm_bufm_bitmap
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  bitmap_op_t  [NumPipes-1:0]   op_i,
  input  logic        [HoldCount-1:0]  hold_valid_i,
  input  node_index_t [HoldCount-1:0]  hold_index_i,
  output bitmap_res_t [NumPipes-1:0]   res_o,
  output logic                         init_done_o
);

  // Each lane owns one copy of the bitmap and the stored word is the XOR of
  // both copies, so both lanes can read-modify-write in the same clock. Every
  // copy is replicated once per reading lane.
  localparam int unsigned NumLanes   = NumPipes;
  localparam int unsigned FwdStages  = 3;

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------
  logic       init_q;
  word_addr_t init_addr_q;

  ctm_init_sweep #(
    .Rows (BitmapWords)
  ) u_init (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .busy_o (init_q),
    .done_o (init_done_o),
    .row_o  (init_addr_q)
  );

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  bitmap_op_t [NumLanes-1:0] b_op_q;
  bitmap_op_t [NumLanes-1:0] c_op_q;
  word_t      [NumLanes-1:0] c_copy0_q;
  word_t      [NumLanes-1:0] c_copy1_q;
  word_t      [NumLanes-1:0] rd_copy0;
  word_t      [NumLanes-1:0] rd_copy1;

  // Write history per lane: index 0 writes this clock, 1 and 2 wrote earlier
  logic       [NumLanes-1:0][FwdStages-1:0] hist_valid_q;
  word_addr_t [NumLanes-1:0][FwdStages-1:0] hist_addr_q;
  word_t      [NumLanes-1:0][FwdStages-1:0] hist_data_q;

  logic       [NumLanes-1:0] wr_valid;
  word_t      [NumLanes-1:0] wr_data;
  word_addr_t [NumLanes-1:0] c_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_op_q       <= '0;
      c_op_q       <= '0;
      hist_valid_q <= '0;
    end else begin
      b_op_q <= op_i;
      c_op_q <= b_op_q;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        hist_valid_q[lane] <= {hist_valid_q[lane][FwdStages-2:0], wr_valid[lane]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    c_copy0_q <= rd_copy0;
    c_copy1_q <= rd_copy1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      hist_addr_q[lane] <= {hist_addr_q[lane][FwdStages-2:0], c_addr[lane]};
      hist_data_q[lane] <= {hist_data_q[lane][FwdStages-2:0], wr_data[lane]};
    end
  end

  // ---------------------------------------------------------------------------
  // Bitmap copies: copy[owner] replicated per reading lane
  // ---------------------------------------------------------------------------
  for (genvar owner = 0; owner < NumLanes; owner++) begin : g_owner
    logic       ram_wr_en;
    word_addr_t ram_wr_addr;
    word_t      ram_wr_data;

    assign ram_wr_en   = init_q || hist_valid_q[owner][0];
    assign ram_wr_addr = init_q ? init_addr_q : hist_addr_q[owner][0];
    assign ram_wr_data = init_q ? '0 : hist_data_q[owner][0];

    for (genvar reader = 0; reader < NumLanes; reader++) begin : g_reader
      word_t rd_data;

      ctm_ram_1r1w #(
        .Depth (BitmapWords),
        .Width (WordBits)
      ) u_ram (
        .clk_i     (clk_i),
        .wr_en_i   (ram_wr_en),
        .wr_addr_i (ram_wr_addr),
        .wr_data_i (ram_wr_data),
        .rd_en_i   (op_i[reader].valid),
        .rd_addr_i (op_i[reader].index[NodeIndexWidth-1 -: WordAddrWidth]),
        .rd_data_o (rd_data)
      );

      if (owner == 0) begin : g_copy0
        assign rd_copy0[reader] = rd_data;
      end else begin : g_copy1
        assign rd_copy1[reader] = rd_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Check and update, lane 0 prior lane 1
  // ---------------------------------------------------------------------------
  // A read misses the writes of the three clocks after it, so the newest of
  // those to the same word replaces the RAM data.
  function automatic word_t forward(word_addr_t addr, word_t ram_data,
                                    logic [FwdStages-1:0] valid,
                                    word_addr_t [FwdStages-1:0] hist_addr,
                                    word_t [FwdStages-1:0] hist_data);
    word_t data;
    data = ram_data;
    for (int stage = FwdStages - 1; stage >= 0; stage--) begin
      if (valid[stage] && hist_addr[stage] == addr) begin
        data = hist_data[stage];
      end
    end
    return data;
  endfunction

  word_t      [NumLanes-1:0] copy0;
  word_t      [NumLanes-1:0] copy1;
  word_t      [NumLanes-1:0] word_old;
  word_t      [NumLanes-1:0] word_new;
  word_t      [NumLanes-1:0] mask;
  logic       [NumLanes-1:0] bit_set;
  logic       [NumLanes-1:0] held;
  logic       [NumLanes-1:0] lane_ok;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic same_as_lane0;

    assign c_addr[lane] = c_op_q[lane].index[NodeIndexWidth-1 -: WordAddrWidth];
    assign mask[lane]   = word_t'(1) << c_op_q[lane].index[WordBitWidth-1:0];

    // Lane 1 sees the word lane 0 writes in the same clock
    if (lane == 0) begin : g_first
      assign same_as_lane0 = 1'b0;
      assign copy0[lane]   = forward(c_addr[lane], c_copy0_q[lane], hist_valid_q[0],
                                     hist_addr_q[0], hist_data_q[0]);
    end else begin : g_later
      assign same_as_lane0 = wr_valid[0] && (c_addr[0] == c_addr[lane]);
      assign copy0[lane]   = same_as_lane0 ? wr_data[0] :
                             forward(c_addr[lane], c_copy0_q[lane], hist_valid_q[0],
                                     hist_addr_q[0], hist_data_q[0]);
    end

    assign copy1[lane]    = forward(c_addr[lane], c_copy1_q[lane], hist_valid_q[1],
                                    hist_addr_q[1], hist_data_q[1]);
    assign word_old[lane] = copy0[lane] ^ copy1[lane];
    assign bit_set[lane]  = |(word_old[lane] & mask[lane]);

    // A node held for allocation is set in the bitmap but is still free, and
    // one taken since the free arrived was not allocated at its arrival
    always_comb begin
      held[lane] = 1'b0;
      for (int unsigned hold = 0; hold < HoldCount; hold++) begin
        if (hold_valid_i[hold] && hold_index_i[hold] == c_op_q[lane].index) begin
          held[lane] = 1'b1;
        end
      end
      if (same_as_lane0 && c_op_q[0].check && c_op_q[0].index == c_op_q[lane].index) begin
        held[lane] = 1'b1;
      end
    end

    always_comb begin
      if (c_op_q[lane].check) begin
        lane_ok[lane]  = !bit_set[lane];
        word_new[lane] = word_old[lane] | mask[lane];
      end else begin
        lane_ok[lane]  = !c_op_q[lane].range_err && bit_set[lane] && !held[lane];
        word_new[lane] = word_old[lane] & ~mask[lane];
      end
    end

    assign wr_valid[lane] = c_op_q[lane].valid && lane_ok[lane];
    assign wr_data[lane]  = (lane == 0) ? (word_new[lane] ^ copy1[lane]) :
                                          (word_new[lane] ^ copy0[lane]);

    always_comb begin
      res_o[lane].valid = c_op_q[lane].valid;
      res_o[lane].check = c_op_q[lane].check;
      res_o[lane].ok    = lane_ok[lane];
      res_o[lane].index = c_op_q[lane].index;
      if (lane_ok[lane]) begin
        res_o[lane].code = ErrNone;
      end else if (!c_op_q[lane].check && c_op_q[lane].range_err) begin
        res_o[lane].code = ErrNodeRange;
      end else begin
        res_o[lane].code = ErrDoubleFree;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(bitmap_no_op_in_init, init_q |-> !(op_i[0].valid || op_i[1].valid))
  `CTM_ASSERT(bitmap_one_check_per_clock, !(op_i[0].valid && op_i[0].check &&
                                            op_i[1].valid && op_i[1].check))
  `CTM_ASSERT_KNOWN(bitmap_res_valid_known, {res_o[0].valid, res_o[1].valid})

endmodule
