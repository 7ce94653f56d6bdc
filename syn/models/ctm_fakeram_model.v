// =============================================================================
// ctm_fakeram_model.v : behaviour of the ASAP7 fake single-port RAMs
// =============================================================================

// A write leaves the output as it was, and the output holds while ce_in is
// low, as the wrapper expects of a single-port RAM.
module ctm_fakeram_model #(
  parameter integer Depth     = 64,
  parameter integer AddrWidth = 6,
  parameter integer Width     = 32
) (
  input  wire                 clk,
  input  wire                 ce_in,
  input  wire                 we_in,
  input  wire [AddrWidth-1:0] addr_in,
  input  wire [Width-1:0]     wd_in,
  output reg  [Width-1:0]     rd_out
);

  reg [Width-1:0] mem [0:Depth-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
