// =============================================================================
// fakeregfile_64x64.v : simulation model of the ASAP7 fake register file
// =============================================================================

// Write and read ports share no state but the array, so a read of the
// address written on the same edge returns the old word. The output holds
// while ren_in is low.
module fakeregfile_64x64 (
  input  wire         rclk,
  input  wire         wclk,
  output reg  [63:0]  rdata_out,
  input  wire         wen_in,
  input  wire         ren_in,
  input  wire [5:0]   raddr_in,
  input  wire [5:0]   waddr_in,
  input  wire [63:0]  wdata_in,
  input  wire [63:0]  wmask_in
);

  reg [63:0] mem [0:64-1];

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
