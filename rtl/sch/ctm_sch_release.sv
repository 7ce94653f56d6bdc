// =============================================================================
// ctm_sch_release.sv : answered operations awaiting their last packet
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_release
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic         push_i,
  input sch_release_t push_entry_i,

  input  logic         pop_i,
  output logic         head_valid_o,
  output sch_release_t head_o,

  output logic [ReleaseCountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = $clog2(ReleaseDepth);
  localparam int unsigned OutDepth = 2;

  typedef logic [PtrWidth-1:0] ptr_t;

  // ---------------------------------------------------------------------------
  // RAM part
  // ---------------------------------------------------------------------------
  // Entries go through the RAM and a two-entry output buffer. A read is
  // started whenever the output buffer will have room for its word, so the
  // head can be popped every clock.
  ptr_t                                 wr_ptr_q;
  ptr_t                                 rd_ptr_q;
  logic         [ReleaseCountWidth-1:0] ram_count_q;
  logic         [ReleaseCountWidth-1:0] count_q;
  logic                                 rd_busy_q;
  logic                                 rd_start;
  sch_release_t                         rd_data;

  logic         [         1:0] out_count_q;
  sch_release_t [OutDepth-1:0] out_q;

  assign rd_start = (ram_count_q != '0) &&
                    ((3'(out_count_q) + 3'(rd_busy_q) - 3'(pop_i)) < 3'(OutDepth));

  ctm_ram_1r1w #(
    .Depth(ReleaseDepth),
    .Width($bits(sch_release_t))
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (push_i),
    .wr_addr_i(wr_ptr_q),
    .wr_data_i(push_entry_i),
    .rd_en_i  (rd_start),
    .rd_addr_i(rd_ptr_q),
    .rd_data_o(rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      count_q     <= '0;
      rd_busy_q   <= 1'b0;
    end else begin
      wr_ptr_q    <= wr_ptr_q + ptr_t'(push_i);
      rd_ptr_q    <= rd_ptr_q + ptr_t'(rd_start);
      ram_count_q <= ram_count_q + ReleaseCountWidth'(push_i) - ReleaseCountWidth'(rd_start);
      count_q     <= count_q + ReleaseCountWidth'(push_i) - ReleaseCountWidth'(pop_i);
      rd_busy_q   <= rd_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + 2'(rd_busy_q) - 2'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      out_q[0] <= out_q[1];
    end
    if (rd_busy_q) begin
      if (out_count_q == 2'd0 || (out_count_q == 2'd1 && pop_i)) begin
        out_q[0] <= rd_data;
      end else begin
        out_q[1] <= rd_data;
      end
    end
  end

  assign head_valid_o = (out_count_q != '0);
  assign head_o       = out_q[0];
  assign count_o      = count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(release_no_overflow, push_i |-> (32'(count_q) < ReleaseDepth))
  `CTM_ASSERT(release_no_underflow, pop_i |-> head_valid_o)
  `CTM_ASSERT(release_out_bounded, out_count_q <= 2'(OutDepth))
  `CTM_ASSERT(
      release_count_sum,
      count_q == ram_count_q + ReleaseCountWidth'(out_count_q) + ReleaseCountWidth'(rd_busy_q))

endmodule
