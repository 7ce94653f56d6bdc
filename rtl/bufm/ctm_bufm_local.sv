// =============================================================================
// ctm_bufm_local.sv : on-chip free stack of one channel
// =============================================================================

`include "ctm_assert.svh"

module ctm_bufm_local
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
#(
  parameter  int unsigned Depth      = 256,
  localparam int unsigned CountWidth = $clog2(Depth + 1),
  localparam int unsigned AddrWidth  = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         clear_i,
  input  logic                         push_i,
  input  node_index_t                  push_index_i,
  input  logic                         pop_i,
  output logic                         pop_valid_o,
  output node_index_t                  pop_index_o,
  output logic                         pop_single_o,
  output logic                         pop_double_o,
  output logic        [CountWidth-1:0] count_o,
  output logic                         full_o
);

  localparam int unsigned IndexParityWidth = ctm_secded_pkg::parity_width(NodeIndexWidth);
  localparam int unsigned CodeWidth = NodeIndexWidth + IndexParityWidth + 1;

  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [AddrWidth-1:0] addr_t;

  // ---------------------------------------------------------------------------
  // Stack pointer
  // ---------------------------------------------------------------------------
  // A pop reads the top entry and the pointer moves at once, so a push in the
  // next clock writes the entry whose old value is already on its way out.
  count_t count_q;
  logic   pop_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      pop_valid_q <= 1'b0;
    end else begin
      pop_valid_q <= pop_i && !clear_i;
      if (clear_i) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + count_t'(push_i) - count_t'(pop_i);
      end
    end
  end

  assign count_o = count_q;
  assign full_o  = (count_q == count_t'(Depth));

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Writes are registered, so the check code and the fanout to the macro rows
  // get a clock of their own. A pop in the next clock reads the entry still
  // being written, so it takes the word from the write register instead.
  code_t push_code;
  code_t ram_code;
  code_t pop_code;
  addr_t pop_addr;
  logic  push_q;
  addr_t push_addr_q;
  code_t push_code_q;
  logic  bypass_q;
  code_t bypass_code_q;

  assign pop_addr = addr_t'(count_q - count_t'(1));

  ctm_secded_enc #(
    .DataWidth(NodeIndexWidth)
  ) u_enc (
    .data_i(push_index_i),
    .code_o(push_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q   <= 1'b0;
      bypass_q <= 1'b0;
    end else begin
      push_q <= push_i;
      if (pop_i) begin
        bypass_q <= push_q && (pop_addr == push_addr_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      push_addr_q <= addr_t'(count_q);
      push_code_q <= push_code;
    end
    if (pop_i) begin
      bypass_code_q <= push_code_q;
    end
  end

  ctm_ram_1r1w #(
    .Depth(Depth),
    .Width(CodeWidth)
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (push_q),
    .wr_addr_i(push_addr_q),
    .wr_data_i(push_code_q),
    .rd_en_i  (pop_i),
    .rd_addr_i(pop_addr),
    .rd_data_o(ram_code)
  );

  assign pop_code = bypass_q ? bypass_code_q : ram_code;

  ctm_secded_dec #(
    .DataWidth(NodeIndexWidth)
  ) u_dec (
    .code_i      (pop_code),
    .data_o      (pop_index_o),
    .err_single_o(pop_single_o),
    .err_double_o(pop_double_o)
  );

  assign pop_valid_o = pop_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(local_push_room, push_i |-> !full_o || pop_i)
  `CTM_ASSERT(local_pop_some, pop_i |-> (count_q != '0))
  `CTM_ASSERT(local_one_way, !(push_i && pop_i))
  `CTM_ASSERT(local_count_bound, count_q <= count_t'(Depth))
  `CTM_ASSERT(local_bypass_top, (pop_i && push_q) |-> (pop_addr == push_addr_q))
  `CTM_COVER(local_pop_after_push, pop_i && push_q)

endmodule
