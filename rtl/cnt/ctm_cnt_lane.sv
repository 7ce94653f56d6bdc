// =============================================================================
// ctm_cnt_lane.sv : one lane copy of the per-queue counters
// =============================================================================

`include "ctm_assert.svh"

module ctm_cnt_lane
  import ctm_pkg::*;
  import ctm_cnt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Clear after reset
  input logic sweep_busy_i,
  input row_t sweep_row_i,

  // Admission outcome of this lane
  input cnt_evt_t evt_i,

  // Software access
  input  logic      access_valid_i,
  input  logic      access_clear_i,
  input  queue_t    access_queue_i,
  output logic      access_issue_o,
  output logic      result_valid_o,
  output cnt_word_t result_o,

  // SECDED events
  output logic     [NumSlots-1:0] err_valid_o,
  output err_evt_t [NumSlots-1:0] err_o
);

  localparam int unsigned SlotUpdate = 0;
  localparam int unsigned SlotAccess = 1;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // A software access waits while the update of the clock uses its bank for
  // another queue, so the update never waits and each bank sees one read and
  // one write per clock. An access to the update's own queue rides on it.
  cnt_op_t [NumSlots-1:0] issue;
  logic                   same_queue;
  logic                   bank_clash;
  bank_t                  evt_bank;
  bank_t                  access_bank;

  assign evt_bank       = queue_bank(evt_i.queue);
  assign access_bank    = queue_bank(access_queue_i);
  assign same_queue     = evt_i.valid && (evt_i.queue == access_queue_i);
  assign bank_clash     = evt_i.valid && !same_queue && (evt_bank == access_bank);
  assign access_issue_o = access_valid_i && !sweep_busy_i && !bank_clash;

  always_comb begin
    issue = '0;

    // Update slot
    issue[SlotUpdate].valid    = evt_i.valid;
    issue[SlotUpdate].queue    = evt_i.queue;
    issue[SlotUpdate].read_ram = 1'b1;
    issue[SlotUpdate].write    = 1'b1;
    issue[SlotUpdate].admitted = evt_i.admitted;
    issue[SlotUpdate].dropped  = evt_i.dropped;
    issue[SlotUpdate].marked   = evt_i.marked;
    issue[SlotUpdate].length   = evt_i.length;

    // Software slot
    if (access_issue_o && same_queue) begin
      issue[SlotUpdate].read_ram = !access_clear_i;
      issue[SlotUpdate].clear    = access_clear_i;
      issue[SlotUpdate].report   = 1'b1;
    end else if (access_issue_o) begin
      issue[SlotAccess].valid    = 1'b1;
      issue[SlotAccess].queue    = access_queue_i;
      issue[SlotAccess].read_ram = !access_clear_i;
      issue[SlotAccess].clear    = access_clear_i;
      issue[SlotAccess].write    = access_clear_i;
      issue[SlotAccess].report   = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  cnt_op_t   [NumSlots-1:0] s1_q;
  cnt_op_t   [NumSlots-1:0] s2_q;
  cnt_word_t [NumSlots-1:0] s2_word_q;
  logic      [NumSlots-1:0] s2_single_q;
  logic      [NumSlots-1:0] s2_double_q;
  cnt_op_t   [NumSlots-1:0] s3_q;
  cnt_word_t [NumSlots-1:0] s3_word_q;
  cnt_fwd_t  [NumSlots-1:0] fwd_now;
  cnt_fwd_t  [NumSlots-1:0] fwd_one_q;
  cnt_fwd_t  [NumSlots-1:0] fwd_two_q;

  code_t [NumBanks-1:0] bank_code;
  code_t [NumSlots-1:0] s3_code;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic                 rd_en;
    row_t                 rd_row;
    logic                 wr_en;
    row_t                 wr_row;
    code_t                wr_code;
    logic  [NumSlots-1:0] rd_hit;
    logic  [NumSlots-1:0] wr_hit;

    always_comb begin
      rd_en   = 1'b0;
      rd_row  = '0;
      wr_en   = 1'b0;
      wr_row  = '0;
      wr_code = '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        rd_hit[slot] = issue[slot].valid && issue[slot].read_ram &&
            (queue_bank(issue[slot].queue) == bank_t'(bank));
        wr_hit[slot] = s3_q[slot].valid && s3_q[slot].write &&
            (queue_bank(s3_q[slot].queue) == bank_t'(bank));
        if (rd_hit[slot]) begin
          rd_en  = 1'b1;
          rd_row = queue_row(issue[slot].queue);
        end
        if (wr_hit[slot]) begin
          wr_en   = 1'b1;
          wr_row  = queue_row(s3_q[slot].queue);
          wr_code = s3_code[slot];
        end
      end

      // An all-zero word is a valid code word of zero counts
      if (sweep_busy_i) begin
        wr_en   = 1'b1;
        wr_row  = sweep_row_i;
        wr_code = '0;
      end
    end

    ctm_ram_1r1w #(
      .Depth(BankRows),
      .Width(CodeWidth)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_row),
      .wr_data_i(wr_code),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_row),
      .rd_data_o(bank_code[bank])
    );

    `CTM_ASSERT(cnt_bank_one_read, $countones(rd_hit) <= 1)
    `CTM_ASSERT(cnt_bank_one_write, $countones(wr_hit) <= 1)
    `CTM_ASSERT(cnt_bank_sweep_alone, sweep_busy_i |-> (wr_hit == '0) && (rd_hit == '0))
  end

  // ---------------------------------------------------------------------------
  // Read and decode
  // ---------------------------------------------------------------------------
  cnt_word_t [NumSlots-1:0] decoded;
  logic      [NumSlots-1:0] err_single;
  logic      [NumSlots-1:0] err_double;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_decode
    ctm_secded_dec #(
      .DataWidth(WordWidth)
    ) u_dec (
      .code_i      (bank_code[queue_bank(s1_q[slot].queue)]),
      .data_o      (decoded[slot]),
      .err_single_o(err_single[slot]),
      .err_double_o(err_double[slot])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q        <= '0;
      s2_q        <= '0;
      s2_word_q   <= '0;
      s2_single_q <= '0;
      s2_double_q <= '0;
    end else begin
      s1_q <= issue;
      s2_q <= s1_q;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        s2_word_q[slot]   <= decoded[slot];
        s2_single_q[slot] <= s1_q[slot].valid && s1_q[slot].read_ram && err_single[slot];
        s2_double_q[slot] <= s1_q[slot].valid && s1_q[slot].read_ram && err_double[slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forward and add
  // ---------------------------------------------------------------------------
  // A read misses the writes of the three operations issued just before it;
  // those words are taken from the write stage and the two clocks after it.
  cnt_word_t [NumSlots-1:0] next_word;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      cnt_word_t base;
      logic      fwd_hit;
      cnt_word_t fwd_word;

      // Oldest first, so the newest match stands
      fwd_hit  = 1'b0;
      fwd_word = '0;
      for (int unsigned source = 0; source < NumSlots; source++) begin
        if (fwd_two_q[source].valid && (fwd_two_q[source].queue == s2_q[slot].queue)) begin
          fwd_hit  = 1'b1;
          fwd_word = fwd_two_q[source].word;
        end
      end
      for (int unsigned source = 0; source < NumSlots; source++) begin
        if (fwd_one_q[source].valid && (fwd_one_q[source].queue == s2_q[slot].queue)) begin
          fwd_hit  = 1'b1;
          fwd_word = fwd_one_q[source].word;
        end
      end
      for (int unsigned source = 0; source < NumSlots; source++) begin
        if (fwd_now[source].valid && (fwd_now[source].queue == s2_q[slot].queue)) begin
          fwd_hit  = 1'b1;
          fwd_word = fwd_now[source].word;
        end
      end

      // Base value
      if (s2_q[slot].clear) begin
        base = '0;
      end else if (fwd_hit) begin
        base = fwd_word;
      end else if (s2_double_q[slot]) begin
        base           = '0;
        base.restarted = 1'b1;
      end else begin
        base = s2_word_q[slot];
      end

      // Increments
      next_word[slot] = base;
      if (s2_q[slot].admitted) begin
        next_word[slot].enq_pkts  = base.enq_pkts + CntPktWidth'(1);
        next_word[slot].enq_bytes = base.enq_bytes + CntByteWidth'(s2_q[slot].length);
      end
      if (s2_q[slot].admitted && s2_q[slot].marked) begin
        next_word[slot].ecn_pkts = base.ecn_pkts + CntPktWidth'(1);
      end
      if (s2_q[slot].dropped) begin
        next_word[slot].drop_pkts  = base.drop_pkts + CntPktWidth'(1);
        next_word[slot].drop_bytes = base.drop_bytes + CntByteWidth'(s2_q[slot].length);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q        <= '0;
      s3_word_q   <= '0;
      fwd_one_q   <= '0;
      fwd_two_q   <= '0;
      err_valid_o <= '0;
      err_o       <= '0;
    end else begin
      s3_q      <= s2_q;
      s3_word_q <= next_word;
      fwd_one_q <= fwd_now;
      fwd_two_q <= fwd_one_q;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        err_valid_o[slot] <= s2_single_q[slot] || s2_double_q[slot];
        err_o[slot].code  <= s2_double_q[slot] ? ErrEccDouble : ErrEccSingle;
        err_o[slot].unit  <= UnitCsr;
        err_o[slot].queue <= s2_q[slot].queue;
        err_o[slot].node  <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write back and report
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_encode
    ctm_secded_enc #(
      .DataWidth(WordWidth)
    ) u_enc (
      .data_i(s3_word_q[slot]),
      .code_o(s3_code[slot])
    );

    assign fwd_now[slot].valid = s3_q[slot].valid && s3_q[slot].write;
    assign fwd_now[slot].queue = s3_q[slot].queue;
    assign fwd_now[slot].word  = s3_word_q[slot];
  end

  always_comb begin
    result_valid_o = 1'b0;
    result_o       = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (s3_q[slot].valid && s3_q[slot].report) begin
        result_valid_o = 1'b1;
        result_o       = s3_word_q[slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic                 issue_both;
  bank_t [NumSlots-1:0] issue_bank;
  logic  [NumSlots-1:0] s3_report;
  logic                 same_update_queue;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      issue_bank[slot] = queue_bank(issue[slot].queue);
      s3_report[slot]  = s3_q[slot].valid && s3_q[slot].report;
    end
  end

  assign issue_both        = issue[SlotAccess].valid && issue[SlotUpdate].valid;
  assign same_update_queue = issue[SlotUpdate].queue == s1_q[SlotUpdate].queue;

  `CTM_ASSERT(cnt_no_update_in_sweep, sweep_busy_i |-> !evt_i.valid)
  `CTM_ASSERT(cnt_update_one_outcome, evt_i.valid |-> !(evt_i.admitted && evt_i.dropped))
  `CTM_ASSERT(cnt_issue_requested, access_issue_o |-> access_valid_i)
  `CTM_ASSERT(cnt_slots_differ, issue_both |-> issue_bank[SlotAccess] != issue_bank[SlotUpdate])
  `CTM_ASSERT(cnt_one_report, $countones({s3_report[SlotUpdate], s3_report[SlotAccess]}) <= 1)
  `CTM_ASSERT_KNOWN(cnt_result_known, result_valid_o)

  `CTM_COVER(cnt_cover_access_rides_update, access_issue_o && same_queue)
  `CTM_COVER(cnt_cover_access_waits, access_valid_i && bank_clash)
  `CTM_COVER(cnt_cover_restart, s2_q[SlotUpdate].valid && s2_double_q[SlotUpdate])
  `CTM_COVER(cnt_cover_back_to_back,
             issue[SlotUpdate].valid && s1_q[SlotUpdate].valid && same_update_queue)

endmodule
