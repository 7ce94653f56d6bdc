// =============================================================================
// ctm_fifo.sv : synchronous FIFO, flop storage
// =============================================================================

`include "ctm_assert.svh"

module ctm_fifo #(
  parameter  int unsigned Depth      = 4,
  parameter  int unsigned Width      = 8,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  push_i,
  input  logic [     Width-1:0] push_data_i,
  output logic                  full_o,
  input  logic                  pop_i,
  output logic [     Width-1:0] pop_data_o,
  output logic                  empty_o,
  output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_d, wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_d, rd_ptr_q;
  logic [CountWidth-1:0] count_d, count_q;

  function automatic logic [PtrWidth-1:0] ptr_next(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + PtrWidth'(1);
  endfunction

  always_comb begin
    wr_ptr_d = push_i ? ptr_next(wr_ptr_q) : wr_ptr_q;
    rd_ptr_d = pop_i ? ptr_next(rd_ptr_q) : rd_ptr_q;
    count_d  = count_q + CountWidth'(push_i) - CountWidth'(pop_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = mem_q[rd_ptr_q];
  assign full_o     = (count_q == CountWidth'(Depth));
  assign empty_o    = (count_q == '0);
  assign count_o    = count_q;

  `CTM_ASSERT(fifo_no_overflow, !(push_i && full_o && !pop_i))
  `CTM_ASSERT(fifo_no_underflow, !(pop_i && empty_o))

endmodule
