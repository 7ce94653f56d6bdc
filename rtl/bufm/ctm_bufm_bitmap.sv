// =============================================================================
// ctm_bufm_bitmap.sv : two-lane free and mark bitmap bank of one channel
// =============================================================================

`include "ctm_assert.svh"

module ctm_bufm_bitmap
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  bitmap_op_t  [ NumPipes-1:0] op_i,
  input  word_t                       sweep_hold_i,
  input  logic        [HoldCount-1:0] hold_valid_i,
  input  node_index_t [HoldCount-1:0] hold_index_i,
  input  logic                        block_i,
  input  logic                        mark_clear_i,
  input  logic                        repair_valid_i,
  input  word_addr_t                  repair_addr_i,
  input  word_t                       repair_mark_i,
  input  word_t                       repair_free_i,
  output bitmap_res_t [ NumPipes-1:0] res_o,
  output word_t                       sweep_release_o,
  output word_t                       sweep_rebuild_o,
  output logic                        peek_valid_o,
  output word_t                       peek_used_o,
  output logic                        peek_error_o,
  output logic                        init_done_o
);

  // Each lane owns one copy of the bitmap and the stored entry is the XOR of
  // both copies, so both lanes can read-modify-write in the same clock. Every
  // copy is replicated once per reading lane and stored with SECDED.
  localparam int unsigned NumLanes = NumPipes;
  localparam int unsigned NumCopies = NumPipes;
  localparam int unsigned FwdStages = 4;
  localparam int unsigned CodeWidth = EntryBits + ctm_secded_pkg::parity_width(EntryBits) + 1;

  typedef logic [CodeWidth-1:0] code_t;

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------
  logic       init_q;
  word_addr_t init_addr_q;

  ctm_init_sweep #(
    .Rows(BitmapWords)
  ) u_init (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .busy_o(init_q),
    .done_o(init_done_o),
    .row_o (init_addr_q)
  );

  // ---------------------------------------------------------------------------
  // Pipeline registers: read, decode, update
  // ---------------------------------------------------------------------------
  bitmap_op_t [NumLanes-1:0] b_op_q;
  bitmap_op_t [NumLanes-1:0] c_op_q;
  bitmap_op_t [NumLanes-1:0] d_op_q;
  word_t                     b_hold_q;
  word_t                     c_hold_q;
  word_t                     d_hold_q;

  code_t         [NumLanes-1:0][NumCopies-1:0] rd_code;
  code_t         [NumLanes-1:0][NumCopies-1:0] c_code_q;
  bitmap_entry_t [NumLanes-1:0][NumCopies-1:0] c_entry;
  logic          [NumLanes-1:0][NumCopies-1:0] c_single;
  logic          [NumLanes-1:0][NumCopies-1:0] c_double;
  bitmap_entry_t [NumLanes-1:0][NumCopies-1:0] d_entry_q;
  logic          [NumLanes-1:0][NumCopies-1:0] d_single_q;
  logic          [NumLanes-1:0][NumCopies-1:0] d_double_q;

  // Write history per lane: index 0 writes this clock, later ones wrote earlier
  logic          [NumLanes-1:0][FwdStages-1:0] hist_valid_q;
  word_addr_t    [NumLanes-1:0][FwdStages-1:0] hist_addr_q;
  bitmap_entry_t [NumLanes-1:0][FwdStages-1:0] hist_data_q;

  logic          [ NumLanes-1:0] wr_valid;
  bitmap_entry_t [ NumLanes-1:0] wr_data;
  word_addr_t    [ NumLanes-1:0] d_addr;
  word_addr_t    [HoldCount-1:0] hold_addr;

  always_comb begin
    for (int unsigned hold = 0; hold < HoldCount; hold++) begin
      hold_addr[hold] = hold_index_i[hold][NodeIndexWidth-1-:WordAddrWidth];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_op_q       <= '0;
      c_op_q       <= '0;
      d_op_q       <= '0;
      hist_valid_q <= '0;
    end else begin
      b_op_q <= op_i;
      c_op_q <= b_op_q;
      d_op_q <= c_op_q;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        hist_valid_q[lane] <= {hist_valid_q[lane][FwdStages-2:0], wr_valid[lane]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    b_hold_q   <= sweep_hold_i;
    c_hold_q   <= b_hold_q;
    d_hold_q   <= c_hold_q;
    c_code_q   <= rd_code;
    d_entry_q  <= c_entry;
    d_single_q <= c_single;
    d_double_q <= c_double;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      hist_addr_q[lane] <= {hist_addr_q[lane][FwdStages-2:0], d_addr[lane]};
      hist_data_q[lane] <= {hist_data_q[lane][FwdStages-2:0], wr_data[lane]};
    end
  end

  // ---------------------------------------------------------------------------
  // Bitmap copies: copy[owner] replicated per reading lane
  // ---------------------------------------------------------------------------
  for (genvar owner = 0; owner < NumCopies; owner++) begin : g_owner
    logic       ram_wr_en;
    word_addr_t ram_wr_addr;
    code_t      ram_wr_code;
    code_t      hist_code;

    ctm_secded_enc #(
      .DataWidth(EntryBits)
    ) u_enc (
      .data_i(hist_data_q[owner][0]),
      .code_o(hist_code)
    );

    assign ram_wr_en   = init_q || hist_valid_q[owner][0];
    assign ram_wr_addr = init_q ? init_addr_q : hist_addr_q[owner][0];
    assign ram_wr_code = init_q ? '0 : hist_code;

    for (genvar reader = 0; reader < NumLanes; reader++) begin : g_reader
      ctm_ram_1r1w #(
        .Depth(BitmapWords),
        .Width(CodeWidth)
      ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ram_wr_en),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(ram_wr_code),
        .rd_en_i  (op_i[reader].valid),
        .rd_addr_i(op_i[reader].index[NodeIndexWidth-1-:WordAddrWidth]),
        .rd_data_o(rd_code[reader][owner])
      );

      ctm_secded_dec #(
        .DataWidth(EntryBits)
      ) u_dec (
        .code_i      (c_code_q[reader][owner]),
        .data_o      (c_entry[reader][owner]),
        .err_single_o(c_single[reader][owner]),
        .err_double_o(c_double[reader][owner])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Marks cleared at audit start
  // ---------------------------------------------------------------------------
  // A word's marks read as zero until its first write after the start.
  logic [BitmapWords-1:0] stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else if (mark_clear_i) begin
      stale_q <= '1;
    end else begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (wr_valid[lane]) begin
          stale_q[d_addr[lane]] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Update, lane 0 prior lane 1
  // ---------------------------------------------------------------------------
  // A read misses the writes of the four clocks after it, so the newest of
  // those to the same word replaces the RAM data.
  function automatic logic forward_hit(word_addr_t addr, logic [FwdStages-1:0] valid,
                                       word_addr_t [FwdStages-1:0] hist_addr);
    logic hit;
    hit = 1'b0;
    for (int unsigned stage = 0; stage < FwdStages; stage++) begin
      hit |= valid[stage] && (hist_addr[stage] == addr);
    end
    return hit;
  endfunction

  function automatic bitmap_entry_t forward(
      word_addr_t addr, bitmap_entry_t ram_data, logic [FwdStages-1:0] valid,
      word_addr_t [FwdStages-1:0] hist_addr, bitmap_entry_t [FwdStages-1:0] hist_data);
    bitmap_entry_t data;
    data = ram_data;
    for (int stage = FwdStages - 1; stage >= 0; stage--) begin
      if (valid[stage] && hist_addr[stage] == addr) begin
        data = hist_data[stage];
      end
    end
    return data;
  endfunction

  bitmap_entry_t [NumLanes-1:0] copy0;
  bitmap_entry_t [NumLanes-1:0] copy1;
  logic          [NumLanes-1:0] copy0_hit;
  logic          [NumLanes-1:0] copy1_hit;
  bitmap_entry_t [NumLanes-1:0] entry_old;
  bitmap_entry_t [NumLanes-1:0] entry_new;
  word_t         [NumLanes-1:0] mask;
  word_t         [NumLanes-1:0] held_word;
  word_t         [NumLanes-1:0] marked_word;
  word_t         [NumLanes-1:0] release_word;
  word_t         [NumLanes-1:0] rebuild_word;
  logic          [NumLanes-1:0] used_set;
  logic          [NumLanes-1:0] held;
  logic          [NumLanes-1:0] ecc_single;
  logic          [NumLanes-1:0] ecc_double;
  logic          [NumLanes-1:0] lane_ok;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic          same_as_lane0;
    logic          is_free;
    logic          loud_mark;
    logic          repair_freed;
    bitmap_entry_t forwarded0;
    logic          forwarded0_hit;
    bitmap_entry_t resolved;

    assign d_addr[lane] = d_op_q[lane].index[NodeIndexWidth-1-:WordAddrWidth];
    assign mask[lane] = word_t'(1) << d_op_q[lane].index[WordBitWidth-1:0];
    assign is_free      = !(d_op_q[lane].check || d_op_q[lane].mark || d_op_q[lane].sweep ||
                            d_op_q[lane].peek || d_op_q[lane].repair);
    assign loud_mark = d_op_q[lane].mark && !d_op_q[lane].quiet;

    // A node of the broken word remembered as freed is free, whatever the
    // copy read here holds, so a loud mark of it is a conflict
    assign repair_freed = repair_valid_i && (d_addr[lane] == repair_addr_i) &&
                          |(repair_free_i & mask[lane]);

    assign forwarded0_hit = forward_hit(d_addr[lane], hist_valid_q[0], hist_addr_q[0]);
    assign forwarded0 = forward(
        d_addr[lane], d_entry_q[lane][0], hist_valid_q[0], hist_addr_q[0], hist_data_q[0]
    );

    // Lane 1 sees the entry lane 0 writes in the same clock
    if (lane == 0) begin : g_first
      assign same_as_lane0   = 1'b0;
      assign copy0_hit[lane] = forwarded0_hit;
      assign copy0[lane]     = forwarded0;
    end else begin : g_later
      assign same_as_lane0   = wr_valid[0] && (d_addr[0] == d_addr[lane]);
      assign copy0_hit[lane] = same_as_lane0 || forwarded0_hit;
      assign copy0[lane]     = same_as_lane0 ? wr_data[0] : forwarded0;
    end

    assign copy1_hit[lane] = forward_hit(d_addr[lane], hist_valid_q[1], hist_addr_q[1]);
    assign copy1[lane] = forward(
        d_addr[lane], d_entry_q[lane][1], hist_valid_q[1], hist_addr_q[1], hist_data_q[1]
    );

    // An error in a copy that a newer write replaces does not count
    assign ecc_single[lane] = (d_single_q[lane][0] && !copy0_hit[lane]) ||
                              (d_single_q[lane][1] && !copy1_hit[lane]);
    assign ecc_double[lane] = d_op_q[lane].valid &&
                              ((d_double_q[lane][0] && !copy0_hit[lane]) ||
                               (d_double_q[lane][1] && !copy1_hit[lane]));

    always_comb begin
      resolved = copy0[lane] ^ copy1[lane];
      if (stale_q[d_addr[lane]] && !same_as_lane0) begin
        resolved.mark = '0;
      end
    end

    assign entry_old[lane] = resolved;
    assign used_set[lane]  = |(entry_old[lane].used & mask[lane]);

    // A node held for allocation is set in the bitmap but is still free, and
    // one taken since the free arrived was not allocated at its arrival
    always_comb begin
      held[lane]        = 1'b0;
      held_word[lane]   = '0;
      marked_word[lane] = (lane == 1 && d_op_q[lane].sweep) ? d_hold_q : '0;
      for (int unsigned hold = 0; hold < HoldCount; hold++) begin
        if (hold_valid_i[hold] && hold_index_i[hold] == d_op_q[lane].index) begin
          held[lane] = 1'b1;
        end
        if (hold_valid_i[hold] && hold_addr[hold] == d_addr[lane]) begin
          held_word[lane][hold_index_i[hold][WordBitWidth-1:0]] = 1'b1;
        end
      end
      if (same_as_lane0 && d_op_q[0].check) begin
        if (d_op_q[0].index == d_op_q[lane].index) begin
          held[lane] = 1'b1;
        end
        held_word[lane] = held_word[lane] | mask[0];
      end
    end

    // Repair: the stored word is unknown, so the marked nodes not freed since,
    // the nodes with a mark still queued and the held nodes stay used, and
    // every other node is listed
    word_t repair_used;

    assign repair_used = (repair_mark_i & ~repair_free_i) | marked_word[lane] | held_word[lane];

    // Sweep: unmarked used nodes go back, and a rebuild also lists free ones.
    // A queued mark keeps its node from release but never from the rebuild,
    // because a stray mark of a node freed after the walk read it is allowed
    // and the node would otherwise stay out of every list.
    assign release_word[lane] = (d_op_q[lane].keep_used || d_op_q[lane].repair) ? '0 :
                                (entry_old[lane].used & ~entry_old[lane].mark &
                                 ~marked_word[lane] & ~held_word[lane]);
    assign rebuild_word[lane] = d_op_q[lane].repair ? ~repair_used :
                                d_op_q[lane].rebuild ?
                                (~entry_old[lane].used & ~held_word[lane]) : '0;

    always_comb begin
      entry_new[lane] = entry_old[lane];
      lane_ok[lane]   = 1'b0;
      if (d_op_q[lane].check) begin
        lane_ok[lane]        = !ecc_double[lane] && !block_i && !used_set[lane];
        entry_new[lane].used = entry_old[lane].used | mask[lane];
      end else if (d_op_q[lane].mark) begin
        lane_ok[lane]        = !ecc_double[lane];
        entry_new[lane].mark = entry_old[lane].mark | mask[lane];
      end else if (d_op_q[lane].sweep && d_op_q[lane].repair) begin
        lane_ok[lane]        = 1'b1;
        entry_new[lane].used = repair_used;
        entry_new[lane].mark = repair_mark_i;
      end else if (d_op_q[lane].sweep) begin
        lane_ok[lane]        = !ecc_double[lane];
        entry_new[lane].used = entry_old[lane].used & ~release_word[lane];
      end else if (d_op_q[lane].repair) begin
        lane_ok[lane] = 1'b1;
      end else if (d_op_q[lane].peek) begin
        lane_ok[lane] = 1'b0;
      end else begin
        lane_ok[lane]        = !ecc_double[lane] && !d_op_q[lane].range_err &&
                               used_set[lane] && !held[lane];
        entry_new[lane].used = entry_old[lane].used & ~mask[lane];
      end
    end

    assign wr_valid[lane] = d_op_q[lane].valid && lane_ok[lane];
    // Lane 0 repairs by clearing copy 0, which lane 1 sees in the same clock
    if (lane == 0) begin : g_write_first
      assign wr_data[lane] = d_op_q[lane].repair ? '0 : (entry_new[lane] ^ copy1[lane]);
    end else begin : g_write_later
      assign wr_data[lane] = entry_new[lane] ^ copy0[lane];
    end

    always_comb begin
      res_o[lane].valid = d_op_q[lane].valid;
      res_o[lane].check = d_op_q[lane].check;
      res_o[lane].mark = d_op_q[lane].mark;
      res_o[lane].sweep = d_op_q[lane].sweep;
      res_o[lane].repair = d_op_q[lane].repair;
      res_o[lane].ok = lane_ok[lane];
      res_o[lane].conflict = loud_mark && ((lane_ok[lane] && !used_set[lane]) || repair_freed);
      res_o[lane].ecc_single = d_op_q[lane].valid && ecc_single[lane] && !ecc_double[lane] &&
                               !d_op_q[lane].repair;
      res_o[lane].ecc_double = ecc_double[lane] && !d_op_q[lane].repair;
      res_o[lane].index = d_op_q[lane].index;
      if (lane_ok[lane]) begin
        res_o[lane].code = ErrNone;
      end else if (ecc_double[lane]) begin
        res_o[lane].code = ErrEccDouble;
      end else if (is_free && d_op_q[lane].range_err) begin
        res_o[lane].code = ErrNodeRange;
      end else begin
        res_o[lane].code = ErrDoubleFree;
      end
      // A peek or the lane 0 half of a repair leaves no result
      if (d_op_q[lane].peek || (d_op_q[lane].repair && !d_op_q[lane].sweep)) begin
        res_o[lane] = '0;
      end
    end
  end

  always_comb begin
    sweep_release_o = '0;
    sweep_rebuild_o = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (d_op_q[lane].valid && d_op_q[lane].sweep && lane_ok[lane]) begin
        sweep_release_o |= release_word[lane];
        sweep_rebuild_o |= rebuild_word[lane];
      end
    end
  end

  // Peek: nodes held for allocation count as free. A word that cannot be
  // decoded answers with the error flag and no node used, so the link walker
  // never reads an entry on the word's behalf.
  always_comb begin
    peek_valid_o = 1'b0;
    peek_used_o  = '0;
    peek_error_o = 1'b0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (d_op_q[lane].valid && d_op_q[lane].peek) begin
        peek_valid_o = 1'b1;
        peek_used_o  = ecc_double[lane] ? '0 : (entry_old[lane].used & ~held_word[lane]);
        peek_error_o = ecc_double[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(bitmap_one_peek, !(op_i[0].valid && op_i[0].peek && op_i[1].valid && op_i[1].peek))
  `CTM_ASSERT(bitmap_no_op_in_init, init_q |-> !(op_i[0].valid || op_i[1].valid))
  `CTM_ASSERT(bitmap_one_check_per_clock,
              !(op_i[0].valid && op_i[0].check && op_i[1].valid && op_i[1].check))
  `CTM_ASSERT(bitmap_sweep_lane_1, !(op_i[0].valid && op_i[0].sweep))
  `CTM_ASSERT(bitmap_one_kind_0, $onehot0({op_i[0].check, op_i[0].mark, op_i[0].sweep, op_i[0].peek
                                            }))
  `CTM_ASSERT(bitmap_one_kind_1, $onehot0({op_i[1].check, op_i[1].mark, op_i[1].sweep, op_i[1].peek
                                            }))
  `CTM_ASSERT(bitmap_repair_pair, op_i[0].repair == (op_i[1].repair && op_i[1].valid))
  `CTM_ASSERT(bitmap_repair_same_word,
              op_i[0].repair |-> op_i[0].valid && (op_i[0].index == op_i[1].index) && op_i[1].sweep)
  `CTM_ASSERT(bitmap_repair_kind,
              op_i[0].repair |-> !(op_i[0].check || op_i[0].mark || op_i[0].sweep || op_i[0].peek))
  `CTM_ASSERT(bitmap_release_used, (sweep_release_o & ~entry_old[1].used) == '0)
  `CTM_ASSERT(bitmap_release_unmarked, (sweep_release_o & entry_old[1].mark) == '0)
  `CTM_ASSERT_KNOWN(bitmap_res_valid_known, {res_o[0].valid, res_o[1].valid})

endmodule
