// =============================================================================
// ctm_tb_mac.sv : MAC buffer model that returns port credits
// =============================================================================

module ctm_tb_mac
  import ctm_pkg::*;
  import ctm_cfg_pkg::*;
  import ctm_tb_pkg::*;
#(
  parameter int unsigned Port = 0
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  beat_i,
  input  logic [TkeepWidth-1:0] tkeep_i,
  input  logic                  tlast_i,
  output logic                  credit_o
);

  longint level;
  longint peak;
  longint drained;
  longint returned;
  bit     overrun;

  // The buffer counts wire bytes, so a frame adds WireOverhead with its last
  // beat, and the credit count carries the remainder of every frame.
  always @(posedge clk_i or negedge rst_ni) begin
    longint take;

    if (!rst_ni) begin
      level     = 0;
      peak      = 0;
      drained   = 0;
      returned  = 0;
      overrun   = 0;
      credit_o <= 1'b0;
    end else if (model.mac_drain[Port] == 0) begin
      credit_o <= 1'b0;
    end else begin
      // Bytes in
      if (beat_i) begin
        level += $countones(tkeep_i);
        if (tlast_i) level += WireOverhead;
      end
      if (level > peak) peak = level;
      if (!overrun && model.mac_limit[Port] > 0 && level > model.mac_limit[Port]) begin
        overrun = 1;
        model.fail($sformatf("port %0d: MAC buffer holds %0d bytes, limit %0d", Port, level,
                             model.mac_limit[Port]));
      end

      // Drain
      take     = (level < model.mac_drain[Port]) ? level : model.mac_drain[Port];
      level   -= take;
      drained += take;

      // One pulse per 64 bytes sent, at most one per clock
      if (drained / 64 > returned) begin
        returned++;
        credit_o <= 1'b1;
      end else begin
        credit_o <= 1'b0;
      end
    end
  end

endmodule
