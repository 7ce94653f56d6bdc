// =============================================================================
// ctm_wr_poison.sv : slot poison bits, clears and sets
// =============================================================================

`include "ctm_assert.svh"

module ctm_wr_poison
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic  [NumPipes-1:0] clear_valid_i,
  input node_t [NumPipes-1:0] clear_node_i,

  input  logic  set_valid_i,
  input  node_t set_node_i,
  input  slot_t set_slot_i,
  output logic  set_done_o,

  output poison_wr_t [PoisonWrLanes-1:0] wr_o,

  output logic     err_valid_o,
  output err_evt_t err_o
);

  typedef enum logic [1:0] {
    SetIdle  = 2'd0,
    SetMerge = 2'd1,
    SetIssue = 2'd2,
    SetDone  = 2'd3
  } set_state_e;

  // ---------------------------------------------------------------------------
  // Code words
  // ---------------------------------------------------------------------------
  logic         [SlotsPerNode-1:0] merged;
  poison_code_t                    merged_code;
  poison_code_t                    clear_code;
  poison_code_t                    rd_code;
  logic         [SlotsPerNode-1:0] rd_data;
  logic                            rd_single;
  logic                            rd_double;

  ctm_secded_enc #(
    .DataWidth(SlotsPerNode)
  ) u_clear_enc (
    .data_i('0),
    .code_o(clear_code)
  );

  ctm_secded_enc #(
    .DataWidth(SlotsPerNode)
  ) u_merge_enc (
    .data_i(merged),
    .code_o(merged_code)
  );

  ctm_secded_dec #(
    .DataWidth(SlotsPerNode)
  ) u_dec (
    .code_i      (rd_code),
    .data_o      (rd_data),
    .err_single_o(rd_single),
    .err_double_o(rd_double)
  );

  // ---------------------------------------------------------------------------
  // Clears of taken nodes
  // ---------------------------------------------------------------------------
  // A node is cleared two clocks after it is taken. The stage in between lets
  // a set see which banks the next clock's clears will write.
  logic  [NumPipes-1:0] clear_valid_q;
  node_t [NumPipes-1:0] clear_node_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_valid_q <= '0;
    end else begin
      clear_valid_q <= clear_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    clear_node_q <= clear_node_i;
  end

  // ---------------------------------------------------------------------------
  // Set, one at a time
  // ---------------------------------------------------------------------------
  set_state_e   state_q;
  node_t        set_node_q;
  slot_t        set_slot_q;
  poison_code_t set_code_q;
  logic         issue_waited_q;
  logic         set_conflict;
  logic         set_accept;

  assign set_accept = (state_q == SetIdle) && set_valid_i;

  always_comb begin
    set_conflict = 1'b0;
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      if (clear_valid_q[lane] && (node_chan(clear_node_q[lane]) == node_chan(set_node_q))) begin
        set_conflict = 1'b1;
      end
    end
  end

  // A double error leaves the other slots unknown, so all of them are marked
  assign merged = rd_double ? '1 : (rd_data | (SlotsPerNode'(1) << set_slot_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SetIdle;
      issue_waited_q <= 1'b0;
    end else begin
      issue_waited_q <= (state_q == SetIssue) && set_conflict;
      case (state_q)
        SetIdle: begin
          if (set_valid_i) begin
            state_q <= SetMerge;
          end
        end
        SetMerge: begin
          state_q <= SetIssue;
        end
        SetIssue: begin
          if (!set_conflict) begin
            state_q <= SetDone;
          end
        end
        default: begin
          state_q <= SetIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_accept) begin
      set_node_q <= set_node_i;
      set_slot_q <= set_slot_i;
    end
    if (state_q == SetMerge) begin
      set_code_q <= merged_code;
    end
  end

  assign set_done_o = (state_q == SetDone);

  // ---------------------------------------------------------------------------
  // Write bus and own copy
  // ---------------------------------------------------------------------------
  logic         [PoisonWrLanes-1:0] wr_valid_q;
  node_t        [PoisonWrLanes-1:0] wr_node_q;
  poison_code_t [PoisonWrLanes-1:0] wr_code_q;
  poison_wr_t   [PoisonWrLanes-1:0] wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= '0;
    end else begin
      wr_valid_q <= {(state_q == SetIssue) && !set_conflict, clear_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    wr_node_q <= {set_node_q, clear_node_q};
    wr_code_q <= {set_code_q, clear_code, clear_code};
  end

  always_comb begin
    for (int unsigned lane = 0; lane < PoisonWrLanes; lane++) begin
      wr_q[lane].valid = wr_valid_q[lane];
      wr_q[lane].node  = wr_node_q[lane];
      wr_q[lane].code  = wr_code_q[lane];
    end
  end

  assign wr_o = wr_q;

  ctm_egr_poison u_copy (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .wr_i     (wr_q),
    .rd_en_i  (set_accept),
    .rd_node_i(set_node_i),
    .rd_code_o(rd_code)
  );

  // ---------------------------------------------------------------------------
  // Check-bit errors of the read
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      err_valid_o <= (state_q == SetMerge) && (rd_single || rd_double);
      if (state_q == SetMerge) begin
        err_o.code  <= rd_double ? ErrEccDouble : ErrEccSingle;
        err_o.unit  <= UnitWr;
        err_o.queue <= '0;
        err_o.node  <= set_node_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The allocator never offers a channel in the clock after it was taken,
  // which bounds a set's wait for its bank to one clock
  logic [NumPipes-1:0] clear_repeat;

  always_comb begin
    for (int unsigned lane = 0; lane < NumPipes; lane++) begin
      clear_repeat[lane] = 1'b0;
      for (int unsigned prev = 0; prev < NumPipes; prev++) begin
        if (clear_valid_i[lane] && clear_valid_q[prev] && (node_chan(
                clear_node_i[lane]
            ) == node_chan(
                clear_node_q[prev]
            ))) begin
          clear_repeat[lane] = 1'b1;
        end
      end
    end
  end

  `CTM_ASSERT(poison_clear_spacing, clear_repeat == '0)
  `CTM_ASSERT(poison_clear_distinct, &clear_valid_i |-> (node_chan(clear_node_i[0]) != node_chan(
                                     clear_node_i[1])))
  `CTM_ASSERT(poison_issue_bound, (state_q == SetIssue) && issue_waited_q |-> !set_conflict)
  `CTM_ASSERT(poison_set_held, set_valid_i && !set_done_o |=> set_valid_i)
  `CTM_ASSERT(poison_set_stable, (state_q != SetIdle) |-> set_valid_i && (set_node_i == set_node_q))
  `CTM_ASSERT(
      poison_set_not_cleared,
      set_accept |-> !(clear_valid_q[0] && (clear_node_q[0] == set_node_i)) && !(clear_valid_q[1] && (clear_node_q[1] == set_node_i)))
  `CTM_ASSERT_KNOWN(poison_set_valid_known, set_valid_i)
  `CTM_ASSERT_KNOWN(poison_clear_valid_known, clear_valid_i)
  `CTM_COVER(poison_cover_set_waits, (state_q == SetIssue) && set_conflict)

endmodule
