// =============================================================================
// ctm_init_sweep.sv : row counter of the clear after reset
// =============================================================================

`include "ctm_assert.svh"

module ctm_init_sweep #(
  parameter  int unsigned Rows     = 1024,
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  output logic                busy_o,
  output logic                done_o,
  output logic [RowWidth-1:0] row_o
);

  typedef logic [RowWidth-1:0] row_t;

  logic busy_q;
  logic done_q;
  row_t row_q;

  // Busy from reset, one row per clock, done stays set until the next reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
      done_q <= 1'b0;
      row_q  <= '0;
    end else if (busy_q) begin
      row_q <= row_q + row_t'(1);
      if (row_q == row_t'(Rows - 1)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
        row_q  <= '0;
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign row_o  = row_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(sweep_busy_or_done, busy_q != done_q)
  `CTM_ASSERT(sweep_done_holds, done_q |=> done_q)
  `CTM_ASSERT(sweep_rows_positive, Rows > 0)

endmodule
