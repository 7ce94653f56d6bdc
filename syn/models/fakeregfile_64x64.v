// =============================================================================
// fakeregfile_64x64.v : simulation model of the ASAP7 fake register file
// =============================================================================

module fakeregfile_64x64 (
  input  wire         rclk,
  input  wire         wclk,
  output wire [63:0]  rdata_out,
  input  wire         wen_in,
  input  wire         ren_in,
  input  wire [5:0]   raddr_in,
  input  wire [5:0]   waddr_in,
  input  wire [63:0]  wdata_in,
  input  wire [63:0]  wmask_in
);

  ctm_fakeregfile_model #(
    .Depth     (64),
    .AddrWidth (6),
    .Width     (64)
  ) u_model (
    .rclk      (rclk),
    .wclk      (wclk),
    .rdata_out (rdata_out),
    .wen_in    (wen_in),
    .ren_in    (ren_in),
    .raddr_in  (raddr_in),
    .waddr_in  (waddr_in),
    .wdata_in  (wdata_in),
    .wmask_in  (wmask_in)
  );

endmodule
