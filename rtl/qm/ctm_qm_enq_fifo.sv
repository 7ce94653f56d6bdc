// =============================================================================
// ctm_qm_enq_fifo.sv : flop FIFO with several pushes and pops per clock
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_enq_fifo #(
  parameter  int unsigned Depth      = 32,
  parameter  int unsigned Width      = 8,
  parameter  int unsigned NumPush    = 2,
  parameter  int unsigned NumPop     = 2,
  localparam int unsigned CountWidth = $clog2(Depth + 1),
  localparam int unsigned PopWidth   = $clog2(NumPop + 1)
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic [   NumPush-1:0]            push_i,
  input  logic [   NumPush-1:0][Width-1:0] push_data_i,
  input  logic [  PopWidth-1:0]            pop_count_i,
  output logic [    NumPop-1:0]            head_valid_o,
  output logic [    NumPop-1:0][Width-1:0] head_data_o,
  output logic [CountWidth-1:0]            count_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);

  logic [     Width-1:0] mem_q      [Depth];
  logic [  PtrWidth-1:0] wr_ptr_q;
  logic [  PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [  PtrWidth-1:0] push_count;

  logic [NumPush-1:0][PtrWidth-1:0] push_pos;

  // Pushes are packed in port order from the write pointer
  always_comb begin
    push_count = '0;
    for (int unsigned port = 0; port < NumPush; port++) begin
      push_pos[port] = wr_ptr_q + push_count;
      push_count += PtrWidth'(push_i[port]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumPush; port++) begin
      if (push_i[port]) begin
        mem_q[push_pos[port]] <= push_data_i[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + push_count;
      rd_ptr_q <= rd_ptr_q + PtrWidth'(pop_count_i);
      count_q  <= count_q + CountWidth'(push_count) - CountWidth'(pop_count_i);
    end
  end

  for (genvar lane = 0; lane < NumPop; lane++) begin : g_head
    assign head_valid_o[lane] = (count_q > CountWidth'(lane));
    assign head_data_o[lane]  = mem_q[rd_ptr_q+PtrWidth'(lane)];
  end

  assign count_o = count_q;

  `CTM_ASSERT(enq_fifo_no_overflow, (int'(count_q) + $countones(push_i)
              - int'(pop_count_i)) <= int'(Depth))
  `CTM_ASSERT(enq_fifo_no_underflow, int'(pop_count_i) <= int'(count_q))
  `CTM_ASSERT(enq_fifo_pow2, (Depth & (Depth - 1)) == 0)
  `CTM_ASSERT_KNOWN(enq_fifo_push_known, push_i)
  `CTM_ASSERT_KNOWN(enq_fifo_pop_known, pop_count_i)

endmodule
