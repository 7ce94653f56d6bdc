// =============================================================================
// ctm_fakeregfile_model.v : behaviour of the ASAP7 fake register files
// =============================================================================

// Write and read ports share no state but the array, so a read of the
// address written on the same edge returns the old word. The output holds
// while ren_in is low.
module ctm_fakeregfile_model #(
  parameter integer Depth     = 32,
  parameter integer AddrWidth = 5,
  parameter integer Width     = 32
) (
  input  wire                 rclk,
  input  wire                 wclk,
  output reg  [Width-1:0]     rdata_out,
  input  wire                 wen_in,
  input  wire                 ren_in,
  input  wire [AddrWidth-1:0] raddr_in,
  input  wire [AddrWidth-1:0] waddr_in,
  input  wire [Width-1:0]     wdata_in,
  input  wire [Width-1:0]     wmask_in
);

  reg [Width-1:0] mem [0:Depth-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
