// =============================================================================
// ctm_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

module ctm_ram_1rw #(
  parameter int unsigned Depth = 512,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 en_i,
  input  logic                 wr_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wr_data_i,
  output logic [Width-1:0]     rd_data_o
);

  logic [Width-1:0] mem_q [Depth];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (wr_i) begin
        mem_q[addr_i] <= wr_data_i;
      end else begin
        rd_data_o <= mem_q[addr_i];
      end
    end
  end

endmodule
