// =============================================================================
// ctm_qm_deq_count.sv : per-lane event count per queue
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_deq_count
  import ctm_pkg::*;
  import ctm_qm_deq_pkg::*;
#(
  parameter bit Toggle = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,

  // Events of this lane
  input logic        ev_valid_i,
  input pipe_queue_t ev_index_i,
  input logic        ev_flip_i,

  // Count written two clocks after its event
  output logic        wr_valid_o,
  output pipe_queue_t wr_index_o,
  output pkt_count_t  wr_count_o,
  output logic        wr_toggle_o,
  output logic        wr_flip_o,

  // Reader copy
  input  logic        rd_en_i,
  input  pipe_queue_t rd_index_i,
  output pkt_count_t  rd_count_o,

  output logic init_done_o
);

  localparam int unsigned WordWidth = PktCountWidth + (Toggle ? 1 : 0);

  typedef logic [WordWidth-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------
  // The update copy is read by the event itself, the reader copy by the
  // dequeue pipeline, and both take the same writes.
  logic  [1:0] ram_init_done;
  logic        c2_valid_q;
  word_t       c2_word;
  word_t       upd_rd;
  word_t       c2_ram_q;

  ctm_qm_deq_ram #(
    .Depth(PipeQueues),
    .Width(WordWidth)
  ) u_upd_ram (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_data_i('0),
    .init_done_o(ram_init_done[0]),
    .wr_en_i    (c2_valid_q),
    .wr_addr_i  (wr_index_o),
    .wr_data_i  (c2_word),
    .rd_en_i    (ev_valid_i),
    .rd_addr_i  (ev_index_i),
    .rd_data_o  (upd_rd)
  );

  ctm_qm_deq_ram #(
    .Depth(PipeQueues),
    .Width(PktCountWidth)
  ) u_rd_ram (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_data_i('0),
    .init_done_o(ram_init_done[1]),
    .wr_en_i    (c2_valid_q),
    .wr_addr_i  (wr_index_o),
    .wr_data_i  (wr_count_o),
    .rd_en_i    (rd_en_i),
    .rd_addr_i  (rd_index_i),
    .rd_data_o  (rd_count_o)
  );

  assign init_done_o = &ram_init_done;

  // ---------------------------------------------------------------------------
  // Read, register, add
  // ---------------------------------------------------------------------------
  logic c1_valid_q;
  pipe_queue_t c1_index_q, c2_index_q;
  logic c1_flip_q, c2_flip_q;
  logic w1_valid_q, w2_valid_q;
  pipe_queue_t w1_index_q, w2_index_q;
  word_t w1_word_q, w2_word_q;
  word_t c2_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= ev_valid_i;
      c2_valid_q <= c1_valid_q;
      w1_valid_q <= c2_valid_q;
      w2_valid_q <= w1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c1_index_q <= ev_index_i;
    c1_flip_q  <= ev_flip_i;
    c2_index_q <= c1_index_q;
    c2_flip_q  <= c1_flip_q;
    c2_ram_q   <= upd_rd;
    w1_index_q <= c2_index_q;
    w1_word_q  <= c2_word;
    w2_index_q <= w1_index_q;
    w2_word_q  <= w1_word_q;
  end

  // The read missed the writes of the two events before, so they are taken
  // from the write registers, youngest first.
  always_comb begin
    if (w1_valid_q && (w1_index_q == c2_index_q)) begin
      c2_base = w1_word_q;
    end else if (w2_valid_q && (w2_index_q == c2_index_q)) begin
      c2_base = w2_word_q;
    end else begin
      c2_base = c2_ram_q;
    end
    c2_word = c2_base + word_t'(1);
    if (Toggle) begin
      c2_word[WordWidth-1] = c2_base[WordWidth-1] ^ c2_flip_q;
    end
  end

  assign wr_valid_o  = c2_valid_q;
  assign wr_index_o  = c2_index_q;
  assign wr_count_o  = c2_word[PktCountWidth-1:0];
  assign wr_toggle_o = Toggle ? c2_word[WordWidth-1] : 1'b0;
  assign wr_flip_o   = c2_flip_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(count_no_event_before_init, !init_done_o |-> !ev_valid_i)
  if (!Toggle) begin : g_no_toggle
    `CTM_ASSERT(count_no_flip, !(ev_valid_i && ev_flip_i))
  end
  `CTM_ASSERT_KNOWN(count_wr_valid_known, wr_valid_o)

endmodule
