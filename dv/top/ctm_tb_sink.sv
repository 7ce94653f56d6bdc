// =============================================================================
// ctm_tb_sink.sv : egress sink model for one egress pipe
// =============================================================================

module ctm_tb_sink
  import ctm_pkg::*;
  import ctm_cfg_pkg::*;
  import ctm_tb_pkg::*;
#(
  parameter int unsigned Pipe = 0
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     tvalid_i,
  output logic                     tready_o,
  input  logic [LineBits-1:0]      tdata_i,
  input  logic [TkeepWidth-1:0]    tkeep_i,
  input  logic                     tlast_i,
  input  logic [PortWidth-1:0]     tdest_i,
  input  logic [TuserOutWidth-1:0] tuser_i,
  output logic [1:0]               credit_o
);

  tb_rx        rx;
  longint      credit_due[2][$];
  int unsigned credit_rest[2];
  int unsigned stall_left;
  logic        held_valid;
  line_t       held_data;
  logic [TkeepWidth-1:0]    held_keep;
  logic                     held_last;
  logic [PortWidth-1:0]     held_dest;
  logic [TuserOutWidth-1:0] held_user;

  // ---------------------------------------------------------------------------
  // Beat checks and packet collection
  // ---------------------------------------------------------------------------
  function automatic int unsigned keep_count(logic [TkeepWidth-1:0] keep, output bit contiguous);
    int unsigned count;
    count      = 0;
    contiguous = 1;
    for (int i = 0; i < TkeepWidth; i++) begin
      if (keep[i]) begin
        if (count != i) contiguous = 0;
        count++;
      end
    end
    return count;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    logic [QueueWidth-1:0] queue;
    logic                  ecn;
    logic                  err;
    bit                    contiguous;
    int unsigned           count;
    int unsigned           port;

    if (!rst_ni) begin
      if (rx != null) model.lost_by_reset++;
      rx         = null;
      held_valid = 1'b0;
      stall_left = 0;
      tready_o  <= 1'b0;
      credit_o  <= '0;
      credit_due[0].delete();
      credit_due[1].delete();
      credit_rest = '{0, 0};
    end else begin
      queue = tuser_i[QueueWidth-1:0];
      ecn   = tuser_i[QueueWidth];
      err   = tuser_i[QueueWidth+1];

      // A valid beat must hold until taken
      if (held_valid && !(tvalid_i && tdata_i == held_data && tkeep_i == held_keep &&
                          tlast_i == held_last && tdest_i == held_dest && tuser_i == held_user))
        model.fail($sformatf("egress pipe %0d: beat changed or dropped before tready", Pipe));
      held_valid = tvalid_i && !tready_o;
      held_data  = tdata_i;
      held_keep  = tkeep_i;
      held_last  = tlast_i;
      held_dest  = tdest_i;
      held_user  = tuser_i;

      if (tvalid_i && tready_o) begin
        count = keep_count(tkeep_i, contiguous);
        if (rx == null) begin
          rx             = new();
          rx.pipe        = Pipe;
          rx.tdest       = tdest_i;
          rx.queue       = queue;
          rx.ecn         = ecn;
          rx.first_cycle = model.now;
        end else if (rx.tdest != tdest_i || rx.queue != queue || rx.ecn != ecn) begin
          model.fail($sformatf("egress pipe %0d: tdest or tuser changed inside a packet", Pipe));
        end
        if (!tlast_i && count != TkeepWidth)
          model.fail($sformatf("egress pipe %0d: tkeep not full on a middle beat", Pipe));
        if (!contiguous || count == 0)
          model.fail($sformatf("egress pipe %0d: tkeep 0x%h not contiguous from bit 0", Pipe,
                               tkeep_i));
        if (!tlast_i && err)
          model.fail($sformatf("egress pipe %0d: error bit on a middle beat", Pipe));
        rx.lines.push_back(tdata_i);
        rx.length += count;
        if (tlast_i) begin
          rx.err        = err;
          rx.last_keep  = tkeep_i;
          rx.last_cycle = model.now;
          model.on_packet(rx);
          port = rx.tdest;
          // One pulse per 64 wire bytes, the rest carried to the next frame
          if (model.credit_enable && port / 2 == Pipe && !model.credit_paced[port]) begin
            credit_rest[port%2] += rx.length + WireOverhead;
            while (credit_rest[port%2] >= 64) begin
              credit_due[port%2].push_back(model.now + model.credit_delay);
              credit_rest[port%2] -= 64;
            end
          end
          rx = null;
        end
      end

      // Credit pulses, one per clock per port
      for (int k = 0; k < 2; k++) begin
        credit_o[k] <= (credit_due[k].size() != 0 && credit_due[k][0] <= model.now);
        if (credit_due[k].size() != 0 && credit_due[k][0] <= model.now) void'(credit_due[k].pop_front());
      end

      // Random stalls in runs
      if (model.sink_hold[Pipe]) begin
        tready_o <= 1'b0;
      end else if (stall_left != 0) begin
        stall_left--;
        tready_o <= 1'b0;
      end else if (model.sink_stall_pct != 0 && ($urandom % 100) < model.sink_stall_pct) begin
        stall_left = $urandom % 8;
        tready_o <= 1'b0;
      end else begin
        tready_o <= 1'b1;
      end
    end
  end

endmodule
