// =============================================================================
// ctm_bufm_audit.sv : audit state, returned count and conflicts
// =============================================================================

`include "ctm_assert.svh"

module ctm_bufm_audit
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Registered audit requests
  input logic start_i,
  input logic sweep_i,

  // Channel sweeps and conflicts
  input logic        [NumChannels-1:0] sweep_busy_i,
  input logic        [NumChannels-1:0] sweep_push_i,
  input logic        [NumChannels-1:0] rebuilt_i,
  input logic        [NumChannels-1:0] conflict_i,
  input node_index_t [NumChannels-1:0] conflict_index_i,

  // Audit status
  output logic                           active_o,
  output logic                           busy_o,
  output logic                           sweep_done_o,
  output node_count_t                    returned_o,
  output logic        [RebuildWidth-1:0] rebuilds_o,
  output logic                           conflict_valid_o,
  output node_t                          conflict_node_o
);

  logic active_q;

  // ---------------------------------------------------------------------------
  // Audit: marking from start to sweep end, returned count
  // ---------------------------------------------------------------------------
  logic                           sweeping_q;
  logic                           sweep_end;
  node_count_t                    returned_q;
  logic        [     ChanWidth:0] pushes;
  logic        [RebuildWidth-1:0] rebuilds_q;

  assign sweep_end = sweeping_q && (sweep_busy_i == '0);

  always_comb begin
    pushes = '0;
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      pushes = pushes + (ChanWidth + 1)'(sweep_push_i[chan]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      sweeping_q <= 1'b0;
      returned_q <= '0;
      rebuilds_q <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
      end else if (sweep_end) begin
        active_q <= 1'b0;
      end
      if (sweep_i && !sweeping_q) begin
        sweeping_q <= 1'b1;
        returned_q <= '0;
      end else begin
        if (sweep_end) begin
          sweeping_q <= 1'b0;
        end
        returned_q <= returned_q + node_count_t'(pushes);
      end
      if (rebuilds_q != '1) begin
        rebuilds_q <= rebuilds_q + RebuildWidth'($countones(rebuilt_i));
      end
    end
  end

  assign busy_o       = active_q || sweeping_q || start_i || sweep_i;
  assign sweep_done_o = sweep_end;
  assign returned_o   = returned_q;
  assign rebuilds_o   = rebuilds_q;

  // Conflicts wait one per channel and leave one per clock, lowest channel first
  logic        [NumChannels-1:0] conflict_q;
  node_index_t [NumChannels-1:0] conflict_index_q;
  logic        [NumChannels-1:0] conflict_pick;
  logic                          conflict_valid_q;
  node_t                         conflict_node_q;

  always_comb begin
    conflict_pick = '0;
    for (int chan = NumChannels - 1; chan >= 0; chan--) begin
      if (conflict_q[chan]) begin
        conflict_pick       = '0;
        conflict_pick[chan] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conflict_q       <= '0;
      conflict_valid_q <= 1'b0;
    end else begin
      conflict_q       <= (conflict_q & ~conflict_pick) | conflict_i;
      conflict_valid_q <= (conflict_pick != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      if (conflict_i[chan] && !(conflict_q[chan] && !conflict_pick[chan])) begin
        conflict_index_q[chan] <= conflict_index_i[chan];
      end
      if (conflict_pick[chan]) begin
        conflict_node_q <= {chan_t'(chan), conflict_index_q[chan]};
      end
    end
  end

  assign conflict_valid_o = conflict_valid_q;
  assign conflict_node_o  = conflict_node_q;

  assign active_o = active_q;

  `CTM_COVER(bufm_conflict_dropped, (conflict_i & conflict_q & ~conflict_pick) != '0)
  `CTM_ASSERT(bufm_sweep_in_audit, sweeping_q |-> busy_o)

endmodule
