// =============================================================================
// ctm_sch_list.sv : per-class linked lists of active queues
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_list
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic       pop_i,
  input sch_class_t pop_class_i,

  input logic       push_i,
  input logic       push_front_i,
  input sch_class_t push_class_i,
  input sch_elem_t  push_elem_i,

  output logic      [PipeClasses-1:0] nonempty_o,
  output logic      [PipeClasses-1:0] pending_o,
  output sch_elem_t [PipeClasses-1:0] head_o,

  output logic       ecc_valid_o,
  output sch_ecc_t   ecc_o,
  output sch_class_t ecc_class_o,
  output sch_index_t ecc_index_o
);

  localparam int unsigned NextDepth = PipeClasses << QueueIndexWidth;
  localparam int unsigned NextAddrWidth = PipeClassWidth + QueueIndexWidth;

  // ---------------------------------------------------------------------------
  // Per-class state
  // ---------------------------------------------------------------------------
  sch_list_count_t [PipeClasses-1:0] count_d, count_q;
  sch_elem_t [PipeClasses-1:0] head_d, head_q;
  sch_index_t [PipeClasses-1:0] tail_d, tail_q;
  logic [PipeClasses-1:0] pending_d, pending_q;

  logic                          next_rd_en;
  logic      [NextAddrWidth-1:0] next_rd_addr;
  sch_elem_t                     next_rd_data;
  logic                          next_wr_en;
  logic      [NextAddrWidth-1:0] next_wr_addr;
  sch_elem_t                     next_wr_data;
  sch_ecc_t                      next_ecc;
  logic      [NextAddrWidth-1:0] next_rd_addr_q;
  logic                          cut;

  // ---------------------------------------------------------------------------
  // Pop, push and head reload
  // ---------------------------------------------------------------------------
  // A pop of a list with more than one element reads the successor, which
  // becomes the head one clock later. The class is pending meanwhile and is not
  // popped again; a front push in that clock links to the word being read.
  // A successor word with a double error cuts the list there, because its
  // index cannot be trusted.
  // Every push writes a successor word, so the write enable does not wait for
  // the pop decision. A push into an empty list, or into a list of one whose
  // element is popped in the same clock, writes the word of a queue that is
  // not in the list, which is rewritten before it is next read.
  // The pop decision arrives late, so whether a push makes a list of one is
  // taken from the registered count and only then qualified by the pop
  logic push_single;

  assign push_single = (count_q[push_class_i] == '0) || (pending_q[push_class_i] && cut) ||
                       (pop_i && (pop_class_i == push_class_i) &&
                        (count_q[push_class_i] == sch_list_count_t'(1)));

  always_comb begin
    count_d = count_q;
    head_d = head_q;
    tail_d = tail_q;
    pending_d = '0;
    next_rd_en = 1'b0;
    next_rd_addr = {pop_class_i, head_q[pop_class_i].index};
    next_wr_en = push_i;
    next_wr_addr = push_front_i ? {push_class_i, push_elem_i.index} :
                                  {push_class_i, tail_q[push_class_i]};
    next_wr_data = (push_front_i && pending_q[push_class_i]) ? next_rd_data :
                   push_front_i ? head_q[push_class_i] : push_elem_i;

    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      if (pending_q[cls]) begin
        head_d[cls] = next_rd_data;
        if (cut) begin
          count_d[cls] = '0;
        end
      end
    end

    if (pop_i) begin
      count_d[pop_class_i] = count_q[pop_class_i] - sch_list_count_t'(1);
      if (count_q[pop_class_i] > sch_list_count_t'(1)) begin
        next_rd_en             = 1'b1;
        pending_d[pop_class_i] = 1'b1;
      end
    end

    if (push_i) begin
      count_d[push_class_i] = count_d[push_class_i] + sch_list_count_t'(1);
      if (push_single) begin
        head_d[push_class_i] = push_elem_i;
        tail_d[push_class_i] = push_elem_i.index;
      end else if (push_front_i) begin
        head_d[push_class_i] = push_elem_i;
      end else begin
        tail_d[push_class_i] = push_elem_i.index;
      end
    end
  end

  // Head and tail are reset because a push into an empty list writes at the
  // old tail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      pending_q <= '0;
      head_q    <= '0;
      tail_q    <= '0;
    end else begin
      count_q   <= count_d;
      pending_q <= pending_d;
      head_q    <= head_d;
      tail_q    <= tail_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Successor words
  // ---------------------------------------------------------------------------
  ctm_sch_ecc_ram #(
    .Depth    (NextDepth),
    .DataWidth($bits(sch_elem_t))
  ) u_next (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wr_en_i    (next_wr_en),
    .wr_addr_i  (next_wr_addr),
    .wr_data_i  (next_wr_data),
    .rd_en_i    (next_rd_en),
    .rd_addr_i  (next_rd_addr),
    .rd_data_o  (next_rd_data),
    .rd_single_o(next_ecc.single),
    .rd_double_o(next_ecc.double)
  );

  always_ff @(posedge clk_i) begin
    if (next_rd_en) begin
      next_rd_addr_q <= next_rd_addr;
    end
  end

  // Only one class is pending at a time, because one pop is taken per clock
  assign cut         = (pending_q != '0) && next_ecc.double;
  assign ecc_valid_o = (pending_q != '0) && (next_ecc.single || next_ecc.double);
  assign ecc_o       = next_ecc;
  assign ecc_class_o = next_rd_addr_q[NextAddrWidth-1-:PipeClassWidth];
  assign ecc_index_o = next_rd_addr_q[QueueIndexWidth-1:0];

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      nonempty_o[cls] = (count_q[cls] != '0);
    end
  end

  assign pending_o = pending_q;
  assign head_o    = head_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(list_pop_nonempty, pop_i |-> (count_q[pop_class_i] != '0))
  `CTM_ASSERT(list_single_matches_count,
              push_i |-> (push_single == (count_d[push_class_i] == sch_list_count_t'(1))))
  `CTM_ASSERT(list_one_pending, $onehot0(pending_q))
  `CTM_ASSERT(list_pop_not_pending, pop_i |-> !pending_q[pop_class_i])
  `CTM_ASSERT(list_front_not_popped,
              (pop_i && push_i && push_front_i) |-> (pop_class_i != push_class_i))
  `CTM_ASSERT(list_no_overflow,
              push_i |-> (count_q[push_class_i] < sch_list_count_t'(1 << QueueIndexWidth)))
  `CTM_ASSERT_KNOWN(list_pop_known, pop_i)
  `CTM_ASSERT_KNOWN(list_push_known, push_i)

endmodule
