// =============================================================================
// ctm_tb_src.sv : MAC source model for one ingress pipe
// =============================================================================

module ctm_tb_src
  import ctm_pkg::*;
  import ctm_cfg_pkg::*;
  import ctm_tb_pkg::*;
#(
  parameter int unsigned Pipe = 0
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  output logic                    tvalid_o,
  input  logic                    tready_i,
  output logic [LineBits-1:0]     tdata_o,
  output logic [TkeepWidth-1:0]   tkeep_o,
  output logic                    tlast_o,
  output logic [TuserInWidth-1:0] tuser_o,
  input  logic [NumGroups-1:0]    pfc_xoff_i
);

  localparam int unsigned FirstPort  = 2 * Pipe;
  localparam int unsigned ScanDepth  = 256;

  tb_pkt       current;
  int unsigned line_index;
  int unsigned turn;

  // Bytes each group may still send since its XOFF rose
  longint      xoff_left[NumGroups];
  logic        xoff_seen[NumGroups];

  // ---------------------------------------------------------------------------
  // Packet choice, honouring XOFF
  // ---------------------------------------------------------------------------
  // A group that cannot send its oldest due packet sends nothing more in this
  // scan, so a queue is never reordered by a smaller packet that still fits.
  function automatic bit allowed(tb_pkt pkt);
    int unsigned g;
    g = pkt.ingress_group();
    if (!model.pfc_react || !xoff_seen[g]) return 1;
    return xoff_left[g] >= longint'(pkt.length);
  endfunction

  // Any class of the port held by XOFF
  function automatic bit port_paused(int unsigned port);
    if (!model.pfc_react) return 0;
    for (int c = 0; c < NumClasses; c++) if (xoff_seen[port * NumClasses + c]) return 1;
    return 0;
  endfunction

  function automatic tb_pkt pick();
    int unsigned port;
    tb_pkt       pkt;
    bit          blocked[NumGroups];
    for (int k = 0; k < 2; k++) begin
      port = FirstPort + ((turn + k) % 2);
      model.gen[port].xoff_held = port_paused(port);
      model.generate_for(port);
      for (int i = 0; i < ScanDepth && i < model.txq[port].size(); i++) begin
        pkt = model.txq[port][i];
        if (pkt.due > model.now) break;
        if (blocked[pkt.ingress_group()]) continue;
        if (allowed(pkt)) begin
          model.txq[port].delete(i);
          turn = (turn + k + 1) % 2;
          return pkt;
        end
        blocked[pkt.ingress_group()] = 1'b1;
      end
    end
    return null;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat driver
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    line_t                data;
    logic [LineBytes-1:0] keep;
    logic                 last;
    logic                 err;
    int unsigned          g;

    if (!rst_ni) begin
      // The partner reset abandons a packet in progress
      if (current != null) model.lost_by_reset++;
      current    = null;
      line_index = 0;
      tvalid_o  <= 1'b0;
      tlast_o   <= 1'b0;
      for (int i = 0; i < NumGroups; i++) begin
        xoff_seen[i] = 1'b0;
        xoff_left[i] = 0;
      end
    end else begin

      // XOFF edges of this pipe's groups
      for (int i = 0; i < NumGroups; i++) begin
        if ((i / NumClasses) / 2 == Pipe) begin
          if (pfc_xoff_i[i] && !xoff_seen[i]) begin
            xoff_left[i] = XoffBudget;
            model.on_xoff_seen(i, (current != null && current.ingress_group() == i) ?
                                  current : null);
          end
          xoff_seen[i] = pfc_xoff_i[i];
        end
      end

      // Handshake of the beat on the bus, charged to the budget once XOFF is seen
      if (tvalid_o && tready_i) begin
        g = current.ingress_group();
        if (xoff_seen[g]) begin
          xoff_left[g] -= $countones(tkeep_o);
          model.after_xoff_bytes(g, $countones(tkeep_o));
        end
        if (tlast_o) begin
          model.on_eop(current, Pipe);
          current    = null;
          line_index = 0;
        end else begin
          line_index++;
        end
      end

      if (current == null) current = pick();

      if (current != null) begin
        current.line(line_index, data, keep, last, err);
        tvalid_o <= 1'b1;
        tdata_o  <= data;
        tkeep_o  <= keep;
        tlast_o  <= last;
        tuser_o  <= TuserInWidth'({current.ect, err, PortWidth'(current.in_port),
                                   QueueWidth'(current.queue)});
      end else begin
        tvalid_o <= 1'b0;
        tlast_o  <= 1'b0;
      end
    end
  end

endmodule
