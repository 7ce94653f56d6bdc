// =============================================================================
// ctm_csr.sv : APB register file and configuration
// =============================================================================

`include "ctm_assert.svh"

module ctm_csr
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // APB
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [ApbAddrWidth-1:0] paddr_i,
  input  logic [            31:0] pwdata_i,
  output logic [            31:0] prdata_o,
  output logic                    pready_o,
  output logic                    pslverr_o,

  // Configuration and status
  output cfg_t              cfg_o,
  output logic        [1:0] read_burst_o,
  input  logic              init_done_i,
  input  node_count_t       free_nodes_i,

  // Indirect table access
  output logic            tab_req_valid_o,
  output tab_req_t        tab_req_o,
  input  logic            tab_req_ready_i,
  input  logic            tab_rsp_valid_i,
  input  logic     [31:0] tab_rsp_i,
  output logic            cnt_req_valid_o,
  input  logic            cnt_req_ready_i,
  input  logic            cnt_rsp_valid_i,
  input  logic     [63:0] cnt_rsp_i,

  // Error log and interrupt
  input  logic     [ 7:0] log_count_i,
  input  err_evt_t        log_head_i,
  output logic            log_pop_o,
  input  logic     [31:0] irq_status_i,
  output logic     [31:0] irq_clear_o,
  output logic     [31:0] irq_enable_o,
  input  logic     [31:0] ecc_corrected_i,

  // Free stacks
  input  logic        [NumChannels-1:0] stack_lost_i,
  input  logic        [           15:0] stack_rebuilds_i,
  // Admission status
  input  adm_stat_t                     adm_stat_i,
  // Containment requests and status
  output ras_req_t                      ras_req_o,
  input  ras_status_t                   ras_status_i
);

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam logic [7:0] WeightReset = 8'd1;
  localparam logic [15:0] ReservedMinReset = 16'd16;
  localparam int unsigned NodeReserveReset = 64;
  localparam int unsigned NodeWaterReset = 0;
  localparam logic [15:0] ThreshReset = 16'hFFFF;
  localparam int unsigned GroupWidth = 5;
  localparam int unsigned PortFieldWidth = 2;
  localparam logic [7:0] WireOverheadReset = 8'(WireOverhead);
  localparam logic [ShapeBurstWidth-1:0] ShapeBurstReset = ShapeBurstWidth'(16384);
  localparam logic [1:0] ReadBurstReset = 2'(ReadBurstPackets);

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  // Registers answer in the access phase with no wait state. TabCtrl waits
  // for the end of initialization because it reaches a RAM.
  typedef enum logic [5:0] {
    SelNone,
    SelId,
    SelCtrl,
    SelStatus,
    SelCommit,
    SelIrqStatus,
    SelIrqEnable,
    SelErrCount,
    SelErrLog0,
    SelErrLog1,
    SelErrPop,
    SelEccCorrected,
    SelFreeNodes,
    SelScrub,
    SelLossless,
    SelNodeReserve,
    SelNodeWater,
    SelTabCtrl,
    SelTabWdata,
    SelTabRdata,
    SelTabRdataHi,
    SelPortCredit,
    SelClassCfg,
    SelClassMin,
    SelHeadroom,
    SelXoff,
    SelXon,
    SelWireOverhead,
    SelReadBurst,
    SelShapeRate,
    SelShapeBurst,
    SelPortRate,
    SelPortBurst,
    SelStackLost,
    SelRebuilds,
    SelEcnCfg,
    SelLossDrops,
    SelQuarDrops,
    SelEcnMarks,
    SelXoffStatus,
    SelAuditCtrl,
    SelAuditPeriod,
    SelAuditStatus,
    SelAuditRet,
    SelPortFlush,
    SelQuarStatus,
    SelQuarRelease,
    SelLostEvents,
    SelQuarEntry,
    SelEccUncorr,
    SelScrubPasses
  } sel_e;

  sel_e                      sel;
  logic [    GroupWidth-1:0] group;
  logic [PortFieldWidth-1:0] port;
  logic                      access;
  logic                      write;

  logic [    GroupWidth+2:3] shape_offset;
  logic [    GroupWidth-1:0] shape_group;
  logic [PortFieldWidth-1:0] shape_port;

  logic [QuarEntryWidth-1:0] quar_index;

  assign group      = paddr_i[GroupWidth+1:2];
  assign port       = paddr_i[PortFieldWidth+1:2];
  assign quar_index = paddr_i[QuarEntryWidth+1:2];

  // Shaper registers come in rate and burst pairs, eight bytes apart
  assign shape_offset = paddr_i[GroupWidth+2:3] - RegShapeRate[GroupWidth+2:3];
  assign shape_group  = shape_offset[GroupWidth+2:3];
  assign shape_port   = shape_offset[PortFieldWidth+2:3];

  always_comb begin
    sel = SelNone;
    case (paddr_i)
      RegId:           sel = SelId;
      RegCtrl:         sel = SelCtrl;
      RegStatus:       sel = SelStatus;
      RegCommit:       sel = SelCommit;
      RegIrqStatus:    sel = SelIrqStatus;
      RegIrqEnable:    sel = SelIrqEnable;
      RegErrCount:     sel = SelErrCount;
      RegErrLog0:      sel = SelErrLog0;
      RegErrLog1:      sel = SelErrLog1;
      RegErrPop:       sel = SelErrPop;
      RegEccCorrected: sel = SelEccCorrected;
      RegFreeNodes:    sel = SelFreeNodes;
      RegScrub:        sel = SelScrub;
      RegLossless:     sel = SelLossless;
      RegNodeReserve:  sel = SelNodeReserve;
      RegNodeWater:    sel = SelNodeWater;
      RegTabCtrl:      sel = SelTabCtrl;
      RegTabWdata:     sel = SelTabWdata;
      RegTabRdata:     sel = SelTabRdata;
      RegTabRdataHi:   sel = SelTabRdataHi;
      RegWireOverhead: sel = SelWireOverhead;
      RegReadBurst:    sel = SelReadBurst;
      RegStackLost:    sel = SelStackLost;
      RegRebuilds:     sel = SelRebuilds;
      RegLossDrops:    sel = SelLossDrops;
      RegQuarDrops:    sel = SelQuarDrops;
      RegEcnMarks:     sel = SelEcnMarks;
      RegXoffStatus:   sel = SelXoffStatus;
      RegAuditCtrl:    sel = SelAuditCtrl;
      RegAuditPeriod:  sel = SelAuditPeriod;
      RegAuditStatus:  sel = SelAuditStatus;
      RegAuditRet:     sel = SelAuditRet;
      RegPortFlush:    sel = SelPortFlush;
      RegQuarStatus:   sel = SelQuarStatus;
      RegQuarRelease:  sel = SelQuarRelease;
      RegLostEvents:   sel = SelLostEvents;
      RegEccUncorr:    sel = SelEccUncorr;
      RegScrubPasses:  sel = SelScrubPasses;
      default: begin
        if (paddr_i[1:0] == 2'b00) begin
          if (paddr_i[11:4] == RegPortCredit[11:4]) begin
            sel = SelPortCredit;
          end else if (paddr_i[11:7] == RegClassCfg[11:7]) begin
            sel = SelClassCfg;
          end else if (paddr_i[11:7] == RegClassMin[11:7]) begin
            sel = SelClassMin;
          end else if (paddr_i[11:7] == RegHeadroom[11:7]) begin
            sel = SelHeadroom;
          end else if (paddr_i[11:7] == RegXoff[11:7]) begin
            sel = SelXoff;
          end else if (paddr_i[11:7] == RegXon[11:7]) begin
            sel = SelXon;
          end else if ((paddr_i >= RegShapeRate) && (paddr_i < RegPortRate)) begin
            sel = paddr_i[2] ? SelShapeBurst : SelShapeRate;
          end else if ((paddr_i >= RegPortRate) && (paddr_i < RegShapeEnd)) begin
            sel = paddr_i[2] ? SelPortBurst : SelPortRate;
          end else if (paddr_i[11:7] == RegEcnCfg[11:7]) begin
            sel = SelEcnCfg;
          end else if ((paddr_i[11:5] == RegQuarEntry[11:5]) &&
                       (32'(quar_index) < QuarEntries)) begin
            sel = SelQuarEntry;
          end
        end
      end
    endcase
  end

  assign pready_o  = psel_i && penable_i && ((sel != SelTabCtrl) || init_done_i);
  assign pslverr_o = pready_o && (sel == SelNone);
  assign access    = pready_o && (sel != SelNone);
  assign write     = access && pwrite_i;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic                                                 scrub_enable_q;
  logic       [              15:0]                      scrub_interval_q;
  logic       [              31:0]                      irq_enable_q;
  logic       [    NumClasses-1:0]                      lossless_q;
  logic       [NodeCountWidth-1:0]                      node_reserve_q;
  logic       [NodeCountWidth-1:0]                      node_water_q;
  logic       [      NumPorts-1:0][               15:0] port_credit_q;
  class_cfg_t [     NumGroups-1:0]                      class_q;
  logic       [     NumGroups-1:0][               15:0] headroom_q;
  logic       [     NumGroups-1:0][               15:0] xoff_q;
  logic       [     NumGroups-1:0][               15:0] xon_q;
  logic       [               7:0]                      wire_overhead_q;
  logic       [               1:0]                      read_burst_q;
  logic       [     NumGroups-1:0][ ShapeRateWidth-1:0] shape_rate_q;
  logic       [     NumGroups-1:0][ShapeBurstWidth-1:0] shape_burst_q;
  logic       [      NumPorts-1:0][ ShapeRateWidth-1:0] port_rate_q;
  logic       [      NumPorts-1:0][ShapeBurstWidth-1:0] port_burst_q;
  ecn_cfg_t   [     NumGroups-1:0]                      ecn_q;
  logic                                                 audit_periodic_q;
  logic       [              31:0]                      audit_period_q;

  // Indirect access
  logic            tab_busy_q;
  logic            tab_valid_q;
  tab_req_t        tab_req_q;
  logic     [31:0] tab_wdata_q;
  logic     [31:0] tab_rdata_q;
  logic     [31:0] tab_rdata_hi_q;

  // Commit
  logic commit;
  logic loaded_q;
  logic pending_q;
  cfg_t active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_enable_q   <= 1'b0;
      scrub_interval_q <= '0;
      irq_enable_q     <= '0;
      lossless_q       <= '0;
      node_reserve_q   <= NodeCountWidth'(NodeReserveReset);
      node_water_q     <= NodeCountWidth'(NodeWaterReset);
      port_credit_q    <= '0;
      headroom_q       <= '0;
      wire_overhead_q  <= WireOverheadReset;
      read_burst_q     <= ReadBurstReset;
      shape_rate_q     <= '0;
      port_rate_q      <= '0;
      for (int unsigned index = 0; index < NumGroups; index++) begin
        shape_burst_q[index] <= ShapeBurstReset;
      end
      for (int unsigned index = 0; index < NumPorts; index++) begin
        port_burst_q[index] <= ShapeBurstReset;
      end
      xoff_q           <= {NumGroups{ThreshReset}};
      xon_q            <= {NumGroups{ThreshReset}};
      ecn_q            <= '0;
      audit_periodic_q <= 1'b0;
      audit_period_q   <= '0;
      for (int unsigned index = 0; index < NumGroups; index++) begin
        class_q[index].reserved_min <= ReservedMinReset;
        class_q[index].weight       <= WeightReset;
        class_q[index].strict       <= 1'b0;
        class_q[index].alpha_log2   <= '0;
      end
    end else if (write) begin
      case (sel)
        SelCtrl:         scrub_enable_q <= pwdata_i[0];
        SelIrqEnable:    irq_enable_q <= pwdata_i;
        SelScrub:        scrub_interval_q <= pwdata_i[15:0];
        SelLossless:     lossless_q <= pwdata_i[NumClasses-1:0];
        SelNodeReserve:  node_reserve_q <= pwdata_i[NodeCountWidth-1:0];
        SelNodeWater:    node_water_q <= pwdata_i[NodeCountWidth-1:0];
        SelPortCredit:   port_credit_q[port] <= pwdata_i[15:0];
        SelClassCfg: begin
          class_q[group].alpha_log2 <= pwdata_i[3:0];
          class_q[group].strict     <= pwdata_i[4];
          class_q[group].weight     <= pwdata_i[15:8];
        end
        SelClassMin:     class_q[group].reserved_min <= pwdata_i[15:0];
        SelHeadroom:     headroom_q[group] <= pwdata_i[15:0];
        SelXoff:         xoff_q[group] <= pwdata_i[15:0];
        SelXon:          xon_q[group] <= pwdata_i[15:0];
        SelWireOverhead: wire_overhead_q <= pwdata_i[7:0];
        SelReadBurst: begin
          // Build S reads one packet per burst, so its field ignores writes
          if (ReadBurstPackets > 1) begin
            read_burst_q <= pwdata_i[1:0];
          end
        end
        SelShapeRate:    shape_rate_q[shape_group] <= pwdata_i[ShapeRateWidth-1:0];
        SelShapeBurst:   shape_burst_q[shape_group] <= pwdata_i[ShapeBurstWidth-1:0];
        SelPortRate:     port_rate_q[shape_port] <= pwdata_i[ShapeRateWidth-1:0];
        SelPortBurst:    port_burst_q[shape_port] <= pwdata_i[ShapeBurstWidth-1:0];
        SelEcnCfg: begin
          ecn_q[group].min_thresh <= pwdata_i[15:0];
          ecn_q[group].ramp_log2  <= pwdata_i[19:16];
          ecn_q[group].enable     <= pwdata_i[31];
        end
        SelAuditCtrl:    audit_periodic_q <= pwdata_i[1];
        SelAuditPeriod:  audit_period_q <= pwdata_i;
        default: begin
        end
      endcase
    end
  end

  // A go write starts one table access. Tables 8 and up go to the counters,
  // the others to the scheduler, and each answers every access it takes.
  logic tab_counter;
  logic tab_taken;
  logic tab_answered;

  assign tab_counter  = tab_req_q.table_id[3];
  assign tab_taken    = tab_valid_q && (tab_counter ? cnt_req_ready_i : tab_req_ready_i);
  assign tab_answered = tab_counter ? cnt_rsp_valid_i : tab_rsp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_busy_q     <= 1'b0;
      tab_valid_q    <= 1'b0;
      tab_req_q      <= '0;
      tab_wdata_q    <= '0;
      tab_rdata_q    <= '0;
      tab_rdata_hi_q <= '0;
    end else begin
      if (write && sel == SelTabWdata) begin
        tab_wdata_q <= pwdata_i;
      end
      if (write && sel == SelTabCtrl && pwdata_i[31] && !tab_busy_q) begin
        tab_busy_q         <= 1'b1;
        tab_valid_q        <= 1'b1;
        tab_req_q.write    <= pwdata_i[30];
        tab_req_q.table_id <= tab_id_e'(pwdata_i[27:24]);
        tab_req_q.index    <= pwdata_i[15:0];
        tab_req_q.wdata    <= tab_wdata_q;
      end
      if (tab_taken) begin
        tab_valid_q <= 1'b0;
      end
      if (tab_busy_q && !tab_valid_q && tab_answered) begin
        tab_busy_q     <= 1'b0;
        tab_rdata_q    <= tab_counter ? cnt_rsp_i[31:0] : tab_rsp_i;
        tab_rdata_hi_q <= tab_counter ? cnt_rsp_i[63:32] : '0;
      end
    end
  end

  assign tab_req_valid_o = tab_valid_q && !tab_counter;
  assign cnt_req_valid_o = tab_valid_q && tab_counter;
  assign tab_req_o       = tab_req_q;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    prdata_o = '0;
    if (access && !pwrite_i) begin
      case (sel)
        SelId: prdata_o = BlockId;
        SelCtrl: prdata_o = {31'd0, scrub_enable_q};
        SelStatus: prdata_o = {31'd0, init_done_i};
        SelCommit: prdata_o = {30'd0, pending_q, 1'b0};
        SelIrqStatus: prdata_o = irq_status_i;
        SelIrqEnable: prdata_o = irq_enable_q;
        SelErrCount: prdata_o = {24'd0, log_count_i};
        SelErrLog0: prdata_o = {log_head_i.code, log_head_i.unit, 8'd0, 16'(log_head_i.queue)};
        SelErrLog1: prdata_o = 32'(log_head_i.node);
        SelEccCorrected: prdata_o = ecc_corrected_i;
        SelFreeNodes: prdata_o = 32'(free_nodes_i);
        SelScrub: prdata_o = {16'd0, scrub_interval_q};
        SelLossless: prdata_o = 32'(lossless_q);
        SelNodeReserve: prdata_o = 32'(node_reserve_q);
        SelNodeWater: prdata_o = 32'(node_water_q);
        SelTabCtrl:
        prdata_o = {tab_busy_q, tab_req_q.write, 2'd0, tab_req_q.table_id, 8'd0, tab_req_q.index};
        SelTabWdata: prdata_o = tab_wdata_q;
        SelTabRdata: prdata_o = tab_rdata_q;
        SelTabRdataHi: prdata_o = tab_rdata_hi_q;
        SelPortCredit: prdata_o = {16'd0, port_credit_q[port]};
        SelClassCfg:
        prdata_o = {
          16'd0, class_q[group].weight, 3'd0, class_q[group].strict, class_q[group].alpha_log2
        };
        SelClassMin: prdata_o = {16'd0, class_q[group].reserved_min};
        SelHeadroom: prdata_o = {16'd0, headroom_q[group]};
        SelXoff: prdata_o = {16'd0, xoff_q[group]};
        SelXon: prdata_o = {16'd0, xon_q[group]};
        SelWireOverhead: prdata_o = 32'(wire_overhead_q);
        SelReadBurst: prdata_o = 32'(read_burst_q);
        SelShapeRate: prdata_o = 32'(shape_rate_q[shape_group]);
        SelShapeBurst: prdata_o = 32'(shape_burst_q[shape_group]);
        SelPortRate: prdata_o = 32'(port_rate_q[shape_port]);
        SelPortBurst: prdata_o = 32'(port_burst_q[shape_port]);
        SelStackLost: prdata_o = 32'(stack_lost_i);
        SelRebuilds: prdata_o = {16'd0, stack_rebuilds_i};
        SelEcnCfg:
        prdata_o = {ecn_q[group].enable, 11'd0, ecn_q[group].ramp_log2, ecn_q[group].min_thresh};
        SelLossDrops: prdata_o = adm_stat_i.loss_drops;
        SelQuarDrops: prdata_o = adm_stat_i.quar_drops;
        SelEcnMarks: prdata_o = adm_stat_i.ecn_marks;
        SelXoffStatus: prdata_o = adm_stat_i.xoff;
        SelAuditCtrl: prdata_o = {30'd0, audit_periodic_q, ras_status_i.audit_requested};
        SelAuditPeriod: prdata_o = audit_period_q;
        SelAuditStatus:
        prdata_o = {
          ras_status_i.audit_count, 14'd0, ras_status_i.audit_held, ras_status_i.audit_busy
        };
        SelAuditRet: prdata_o = 32'(ras_status_i.audit_returned);
        SelPortFlush: prdata_o = 32'(ras_status_i.port_flush_busy);
        SelQuarStatus: prdata_o = {ras_status_i.quar_refused, 13'd0, ras_status_i.quar_used};
        SelLostEvents: prdata_o = {ras_status_i.lost_unit, ras_status_i.lost_log};
        SelQuarEntry:
        prdata_o = {
          ras_status_i.quar_entry[quar_index].valid,
          ras_status_i.quar_entry[quar_index].flushed,
          ras_status_i.quar_entry[quar_index].brk,
          1'b0,
          ras_status_i.quar_entry[quar_index].code,
          8'd0,
          16'(ras_status_i.quar_entry[quar_index].queue)
        };
        SelEccUncorr: prdata_o = ras_status_i.ecc_uncorrected;
        SelScrubPasses: prdata_o = ras_status_i.scrub_passes;
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Pulses and configuration
  // ---------------------------------------------------------------------------
  assign irq_clear_o  = (write && sel == SelIrqStatus) ? pwdata_i : '0;
  assign log_pop_o    = write && (sel == SelErrPop);
  assign irq_enable_o = irq_enable_q;

  always_comb begin
    ras_req_o                = '0;
    ras_req_o.audit_periodic = audit_periodic_q;
    ras_req_o.audit_period   = audit_period_q;
    ras_req_o.audit_start    = write && (sel == SelAuditCtrl) && pwdata_i[0];
    ras_req_o.port_flush     = (write && (sel == SelPortFlush)) ? pwdata_i[NumPorts-1:0] : '0;
    ras_req_o.release_valid  = write && (sel == SelQuarRelease);
    ras_req_o.release_queue  = queue_t'(pwdata_i);
  end

  cfg_t shadow;

  always_comb begin
    shadow                = '0;
    shadow.cls            = class_q;
    shadow.lossless       = lossless_q;
    shadow.port_credit    = port_credit_q;
    shadow.node_reserve   = node_reserve_q;
    shadow.headroom       = headroom_q;
    shadow.xoff_thresh    = xoff_q;
    shadow.xon_thresh     = xon_q;
    shadow.node_watermark = node_water_q;
    shadow.ecn            = ecn_q;
    shadow.scrub_enable   = scrub_enable_q;
    shadow.scrub_interval = scrub_interval_q;
    shadow.wire_overhead  = wire_overhead_q;
    shadow.shape_rate     = shape_rate_q;
    shadow.shape_burst    = shape_burst_q;
    shadow.port_rate      = port_rate_q;
    shadow.port_burst     = port_burst_q;
  end

  // ---------------------------------------------------------------------------
  // Shadowed configuration
  // ---------------------------------------------------------------------------
  // The units see a field set here only from the commit after its write
  function automatic cfg_t shadow_mask();
    cfg_t mask;
    mask                = '0;
    mask.cls            = '1;
    mask.lossless       = '1;
    mask.node_reserve   = '1;
    mask.headroom       = '1;
    mask.xoff_thresh    = '1;
    mask.xon_thresh     = '1;
    mask.node_watermark = '1;
    mask.ecn            = '1;
    mask.wire_overhead  = '1;
    mask.shape_rate     = '1;
    mask.shape_burst    = '1;
    mask.port_rate      = '1;
    mask.port_burst     = '1;
    return mask;
  endfunction

  localparam cfg_t ShadowMask = shadow_mask();

  assign commit = write && (sel == SelCommit) && pwdata_i[0];

  // The active copy loads in the first clock after reset, so it starts from
  // the same reset values as the shadow copy without a second list of them
  // The read burst limit is kept apart from cfg_t, which only the read path needs
  logic [1:0] read_burst_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_burst_active_q <= ReadBurstReset;
    end else if (commit) begin
      read_burst_active_q <= read_burst_q;
    end
  end

  assign read_burst_o = read_burst_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= '0;
      loaded_q  <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      if (commit || !loaded_q) begin
        active_q <= shadow;
      end
      loaded_q <= 1'b1;
      pending_q <= (((shadow ^ active_q) & ShadowMask) != '0) ||
                   (read_burst_q != read_burst_active_q);
    end
  end

  assign cfg_o = ((loaded_q ? active_q : shadow) & ShadowMask) | (shadow & ~ShadowMask);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic apb_wait;
  logic tab_stall;
  logic cnt_stall;

  assign apb_wait  = psel_i && penable_i && !pready_o;
  assign tab_stall = tab_req_valid_o && !tab_req_ready_i;
  assign cnt_stall = cnt_req_valid_o && !cnt_req_ready_i;

  `CTM_ASSERT(csr_apb_stable, apb_wait |=> psel_i && penable_i && $stable({paddr_i, pwrite_i}))
  `CTM_ASSERT(csr_tab_hold, tab_stall |=> tab_req_valid_o && $stable(tab_req_o))
  `CTM_ASSERT(csr_tab_rsp_expected, tab_rsp_valid_i |-> tab_busy_q && !tab_valid_q && !tab_counter)
  `CTM_ASSERT(csr_cnt_hold, cnt_stall |=> cnt_req_valid_o && $stable(tab_req_o))
  `CTM_ASSERT(csr_cnt_rsp_expected, cnt_rsp_valid_i |-> tab_busy_q && !tab_valid_q && tab_counter)
  `CTM_ASSERT(csr_active_at_commit, $past(loaded_q) && !$past(commit) |-> $stable(active_q))
  `CTM_ASSERT_KNOWN(csr_pready_known, pready_o)

endmodule
