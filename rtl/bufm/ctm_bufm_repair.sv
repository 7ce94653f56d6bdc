// =============================================================================
// ctm_bufm_repair.sv : broken bitmap word of one channel
// =============================================================================

`include "ctm_assert.svh"

module ctm_bufm_repair
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  bitmap_res_t [NumPipes-1:0] res_i,
  input  logic                       mark_clear_i,
  output logic                       valid_o,
  output logic                       ready_o,
  output logic                       new_o,
  output word_addr_t                 addr_o,
  output word_t                      mark_o,
  output word_t                      free_o
);

  logic                      repair_valid_q;
  logic                      repair_ready_q;
  logic                      repair_new_q;
  word_addr_t                repair_addr_q;
  word_t                     repair_mark_q;
  word_t                     repair_free_q;
  logic       [NumPipes-1:0] is_free;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      is_free[lane] = res_i[lane].valid && !res_i[lane].check && !res_i[lane].mark &&
                      !res_i[lane].sweep;
    end
  end

  // The first word found with a double-bit error is kept with every mark and
  // free seen on it since. The channel is lost in the next clock, and the
  // marks count for a repair only once an audit has started after the error.
  logic       repair_found;
  word_addr_t repair_found_addr;
  logic       repair_load;
  logic       repair_done;
  word_addr_t repair_track_addr;
  word_t      repair_mark_set;
  word_t      repair_free_set;

  always_comb begin
    repair_found      = 1'b0;
    repair_found_addr = '0;
    for (int lane = NumPipes - 1; lane >= 0; lane--) begin
      if (res_i[lane].valid && res_i[lane].ecc_double) begin
        repair_found      = 1'b1;
        repair_found_addr = res_i[lane].index[NodeIndexWidth-1-:WordAddrWidth];
      end
    end
  end

  assign repair_load       = repair_found && !repair_valid_q;
  assign repair_done       = res_i[1].valid && res_i[1].repair;
  assign repair_track_addr = repair_valid_q ? repair_addr_q : repair_found_addr;

  // A free counts whether the error refused it or a good copy accepted it.
  // A conflict mark after the free undoes it, so that the node stays used
  // while the queue that reached it is quarantined and flushed.
  word_t repair_free_clear;

  always_comb begin
    repair_mark_set   = '0;
    repair_free_set   = '0;
    repair_free_clear = '0;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      if (res_i[lane].valid &&
          (res_i[lane].index[NodeIndexWidth-1-:WordAddrWidth] == repair_track_addr)) begin
        if (res_i[lane].mark) begin
          repair_mark_set[res_i[lane].index[WordBitWidth-1:0]] = 1'b1;
        end
        if (res_i[lane].mark && res_i[lane].conflict) begin
          repair_free_clear[res_i[lane].index[WordBitWidth-1:0]] = 1'b1;
        end
        if (is_free[lane] && (res_i[lane].ok || res_i[lane].code == ErrEccDouble)) begin
          repair_free_set[res_i[lane].index[WordBitWidth-1:0]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_valid_q <= 1'b0;
      repair_ready_q <= 1'b0;
      repair_new_q   <= 1'b0;
      repair_addr_q  <= '0;
      repair_mark_q  <= '0;
      repair_free_q  <= '0;
    end else begin
      repair_new_q <= repair_load;
      if (repair_load) begin
        repair_valid_q <= 1'b1;
        repair_ready_q <= 1'b0;
        repair_addr_q  <= repair_found_addr;
        repair_mark_q  <= repair_mark_set;
        repair_free_q  <= repair_free_set & ~repair_free_clear;
      end else if (repair_done) begin
        repair_valid_q <= 1'b0;
        repair_ready_q <= 1'b0;
      end else if (repair_valid_q) begin
        repair_mark_q <= repair_mark_q | repair_mark_set;
        repair_free_q <= (repair_free_q | repair_free_set) & ~repair_free_clear;
        if (mark_clear_i) begin
          repair_ready_q <= 1'b1;
          repair_mark_q  <= '0;
        end
      end
    end
  end

  assign valid_o = repair_valid_q;
  assign ready_o = repair_ready_q;
  assign new_o   = repair_new_q;
  assign addr_o  = repair_addr_q;
  assign mark_o  = repair_mark_q;
  assign free_o  = repair_free_q;

  `CTM_ASSERT(repair_done_tracked, repair_done |-> repair_valid_q)
  `CTM_ASSERT(repair_conflict_used, $past(repair_valid_q && !repair_done)
                                    |-> ((repair_free_q & $past(repair_free_clear)) == '0))
  `CTM_COVER(repair_conflict_after_free, repair_valid_q && |(repair_free_q & repair_free_clear))
  `CTM_COVER(repair_loaded, repair_load)

endmodule
