// =============================================================================
// ctm_adm_group.sv : ingress group usage and PFC XOFF state
// =============================================================================

`include "ctm_assert.svh"

module ctm_adm_group
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_adm_pkg::*;
(
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic [    NumClasses-1:0]       lossless_i,
  input logic [     NumGroups-1:0][15:0] xoff_thresh_i,
  input logic [     NumGroups-1:0][15:0] xon_thresh_i,
  input logic [NodeCountWidth-1:0]       node_watermark_i,

  // Admitted charges, one per decision lane
  input logic         [NumPipes-1:0] charge_valid_i,
  input group_t       [NumPipes-1:0] charge_group_i,
  input charge_kind_e [NumPipes-1:0] charge_kind_i,
  input cells_t       [NumPipes-1:0] charge_cells_i,

  // Releases and flushes, one per egress pipe
  input rel_ret_t [NumPipes-1:0] ret_i,

  input avail_t avail_i,

  output depth_t [NumGroups-1:0] head_used_o,
  output depth_t [NumGroups-1:0] shared_used_o,
  output logic   [NumGroups-1:0] xoff_o
);

  // ---------------------------------------------------------------------------
  // Usage counts
  // ---------------------------------------------------------------------------
  depth_t [NumGroups-1:0] head_q;
  depth_t [NumGroups-1:0] shared_q;
  depth_t [NumGroups-1:0] head_d;
  depth_t [NumGroups-1:0] shared_d;

  // Charges come from registers and are narrow, so each count is one add of
  // the charges and one subtract of the summed releases
  always_comb begin
    for (int unsigned group = 0; group < NumGroups; group++) begin
      port_t  port;
      class_t cls;
      depth_t head_charged;
      depth_t shared_charged;
      depth_t head_released;
      depth_t shared_released;
      port            = port_t'(group >> ClassWidth);
      cls             = class_t'(group);
      head_charged    = '0;
      shared_charged  = '0;
      head_released   = '0;
      shared_released = '0;
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        if (charge_valid_i[lane] && charge_group_i[lane] == group_t'(group)) begin
          if (charge_kind_i[lane] == ChargeHeadroom) begin
            head_charged = head_charged + depth_t'(charge_cells_i[lane]);
          end else if (charge_kind_i[lane] == ChargeShared) begin
            shared_charged = shared_charged + depth_t'(charge_cells_i[lane]);
          end
        end
        if (ret_i[lane].valid && queue_class(ret_i[lane].queue) == cls) begin
          head_released   = head_released + ret_i[lane].headroom[port];
          shared_released = shared_released + ret_i[lane].shared[port];
        end
      end
      head_d[group]   = (head_q[group] + head_charged) - head_released;
      shared_d[group] = (shared_q[group] + shared_charged) - shared_released;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      shared_q <= '0;
    end else begin
      head_q   <= head_d;
      shared_q <= shared_d;
    end
  end

  assign head_used_o   = head_q;
  assign shared_used_o = shared_q;

  // ---------------------------------------------------------------------------
  // XOFF with hysteresis
  // ---------------------------------------------------------------------------
  logic [NumGroups-1:0] xoff_q;
  logic                 low_nodes;

  assign low_nodes = avail_i < avail_t'({1'b0, node_watermark_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xoff_q <= '0;
    end else begin
      for (int unsigned group = 0; group < NumGroups; group++) begin
        logic set;
        logic clear;
        set   = (head_q[group] != '0) ||
                (shared_q[group] > depth_t'(xoff_thresh_i[group])) || low_nodes;
        clear = (head_q[group] == '0) &&
                (shared_q[group] < depth_t'(xon_thresh_i[group])) && !low_nodes;
        if (!lossless_i[class_t'(group)]) begin
          xoff_q[group] <= 1'b0;
        end else if (set) begin
          xoff_q[group] <= 1'b1;
        end else if (clear) begin
          xoff_q[group] <= 1'b0;
        end
      end
    end
  end

  assign xoff_o = xoff_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic head_only_pause;

  always_comb begin
    head_only_pause = 1'b0;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      head_only_pause = head_only_pause ||
                        (xoff_q[group] && head_q[group] != '0 && shared_q[group] == '0);
    end
  end

  `CTM_COVER(adm_group_cover_head_only, head_only_pause)
  `CTM_COVER(adm_group_cover_watermark, low_nodes && xoff_q != '0)

  for (genvar group = 0; group < NumGroups; group++) begin : g_check
    `CTM_ASSERT(adm_group_head_range, !head_q[group][DepthWidth-1])
    `CTM_ASSERT(adm_group_shared_range, !shared_q[group][DepthWidth-1])
  end

endmodule
