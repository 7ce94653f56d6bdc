// =============================================================================
// ctm_rd_recq.sv : segment record queue in RAM
// =============================================================================

`include "ctm_assert.svh"

module ctm_rd_recq #(
  parameter  int unsigned Depth      = 256,
  parameter  int unsigned Width      = 64,
  parameter  int unsigned OutDepth   = 3,
  localparam int unsigned AddrWidth  = $clog2(Depth),
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             push_i,
  input  logic [Width-1:0] push_data_i,
  output logic             full_o,
  output logic             valid_o,
  output logic [Width-1:0] data_o,
  input  logic             ready_i
);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [CountWidth-1:0] count_t;

  addr_t                           wr_ptr_q;
  addr_t                           rd_ptr_q;
  count_t                          stored_q;
  logic                            pending_q;
  logic                            read;
  logic   [             Width-1:0] ram_data;
  logic                            out_full;
  logic                            out_empty;
  logic   [$clog2(OutDepth+1)-1:0] out_count;

  if ((1 << AddrWidth) != Depth) begin : g_depth_check
    $error("Depth must be a power of two");
  end

  // ---------------------------------------------------------------------------
  // RAM pointers
  // ---------------------------------------------------------------------------
  // An entry is read no earlier than the clock after its write, because the
  // RAM returns old data on a same-address collision.
  assign read   = (stored_q != '0) && ((32'(out_count) + 32'(pending_q)) < OutDepth);
  assign full_o = (stored_q == count_t'(Depth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      stored_q  <= '0;
      pending_q <= 1'b0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + addr_t'(1);
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + addr_t'(1);
      end
      stored_q  <= stored_q + count_t'(push_i) - count_t'(read);
      pending_q <= read;
    end
  end

  ctm_ram_1r1w #(
    .Depth(Depth),
    .Width(Width)
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (push_i),
    .wr_addr_i(wr_ptr_q),
    .wr_data_i(push_data_i),
    .rd_en_i  (read),
    .rd_addr_i(rd_ptr_q),
    .rd_data_o(ram_data)
  );

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  ctm_fifo #(
    .Depth(OutDepth),
    .Width(Width)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (pending_q),
    .push_data_i(ram_data),
    .full_o     (out_full),
    .pop_i      (valid_o && ready_i),
    .pop_data_o (data_o),
    .empty_o    (out_empty),
    .count_o    (out_count)
  );

  assign valid_o = !out_empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(recq_no_overflow, push_i |-> !full_o)
  `CTM_ASSERT(recq_out_room, pending_q |-> !out_full)
  `CTM_ASSERT(recq_hold, valid_o && !ready_i |=> valid_o && $stable(data_o))

endmodule
