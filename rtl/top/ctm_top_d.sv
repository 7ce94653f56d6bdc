// =============================================================================
// ctm_top_d.sv : build D top, sixteen AXI4 master channels
// =============================================================================

module ctm_top_d
  import ctm_pkg::*;
  import ctm_cfg_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  output logic partner_rst_no,

  // Ingress pipes
  input  logic [NumPipes-1:0]                   s_axis_tvalid_i,
  output logic [NumPipes-1:0]                   s_axis_tready_o,
  input  logic [NumPipes-1:0][    LineBits-1:0] s_axis_tdata_i,
  input  logic [NumPipes-1:0][  TkeepWidth-1:0] s_axis_tkeep_i,
  input  logic [NumPipes-1:0]                   s_axis_tlast_i,
  input  logic [NumPipes-1:0][TuserInWidth-1:0] s_axis_tuser_i,

  // Egress pipes
  output logic [NumPipes-1:0]                    m_axis_tvalid_o,
  input  logic [NumPipes-1:0]                    m_axis_tready_i,
  output logic [NumPipes-1:0][     LineBits-1:0] m_axis_tdata_o,
  output logic [NumPipes-1:0][   TkeepWidth-1:0] m_axis_tkeep_o,
  output logic [NumPipes-1:0]                    m_axis_tlast_o,
  output logic [NumPipes-1:0][    PortWidth-1:0] m_axis_tdest_o,
  output logic [NumPipes-1:0][TuserOutWidth-1:0] m_axis_tuser_o,
  input  logic [NumPorts-1:0]                    port_credit_i,

  // Memory channels
  output logic [NumChannels-1:0]                    m_axi_awvalid_o,
  input  logic [NumChannels-1:0]                    m_axi_awready_i,
  output logic [NumChannels-1:0][   AxiIdWidth-1:0] m_axi_awid_o,
  output logic [NumChannels-1:0][ChanAddrWidth-1:0] m_axi_awaddr_o,
  output logic [NumChannels-1:0][  AxiLenWidth-1:0] m_axi_awlen_o,
  output logic [NumChannels-1:0][              2:0] m_axi_awsize_o,
  output logic [NumChannels-1:0][              1:0] m_axi_awburst_o,
  output logic [NumChannels-1:0]                    m_axi_wvalid_o,
  input  logic [NumChannels-1:0]                    m_axi_wready_i,
  output logic [NumChannels-1:0][ AxiDataWidth-1:0] m_axi_wdata_o,
  output logic [NumChannels-1:0][ AxiStrbWidth-1:0] m_axi_wstrb_o,
  output logic [NumChannels-1:0]                    m_axi_wlast_o,
  input  logic [NumChannels-1:0]                    m_axi_bvalid_i,
  output logic [NumChannels-1:0]                    m_axi_bready_o,
  input  logic [NumChannels-1:0][   AxiIdWidth-1:0] m_axi_bid_i,
  input  logic [NumChannels-1:0][              1:0] m_axi_bresp_i,
  output logic [NumChannels-1:0]                    m_axi_arvalid_o,
  input  logic [NumChannels-1:0]                    m_axi_arready_i,
  output logic [NumChannels-1:0][   AxiIdWidth-1:0] m_axi_arid_o,
  output logic [NumChannels-1:0][ChanAddrWidth-1:0] m_axi_araddr_o,
  output logic [NumChannels-1:0][  AxiLenWidth-1:0] m_axi_arlen_o,
  output logic [NumChannels-1:0][              2:0] m_axi_arsize_o,
  output logic [NumChannels-1:0][              1:0] m_axi_arburst_o,
  input  logic [NumChannels-1:0]                    m_axi_rvalid_i,
  output logic [NumChannels-1:0]                    m_axi_rready_o,
  input  logic [NumChannels-1:0][   AxiIdWidth-1:0] m_axi_rid_i,
  input  logic [NumChannels-1:0][ AxiDataWidth-1:0] m_axi_rdata_i,
  input  logic [NumChannels-1:0][              1:0] m_axi_rresp_i,
  input  logic [NumChannels-1:0]                    m_axi_rlast_i,

  // Priority flow control
  output logic [NumGroups-1:0] pfc_xoff_o,
  input  logic [NumGroups-1:0] pfc_pause_i,

  // Control
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [ApbAddrWidth-1:0] paddr_i,
  input  logic [            31:0] pwdata_i,
  output logic [            31:0] prdata_o,
  output logic                    pready_o,
  output logic                    pslverr_o,
  output logic                    irq_o
);

  logic   [NumChannels-1:0] aw_valid;
  axi_a_t [NumChannels-1:0] aw;
  logic   [NumChannels-1:0] aw_ready;
  logic   [NumChannels-1:0] w_valid;
  axi_w_t [NumChannels-1:0] w;
  logic   [NumChannels-1:0] w_ready;
  logic   [NumChannels-1:0] b_valid;
  axi_b_t [NumChannels-1:0] b;
  logic   [NumChannels-1:0] b_ready;
  logic   [NumChannels-1:0] ar_valid;
  axi_a_t [NumChannels-1:0] ar;
  logic   [NumChannels-1:0] ar_ready;
  logic   [NumChannels-1:0] r_valid;
  axi_r_t [NumChannels-1:0] r;
  logic   [NumChannels-1:0] r_ready;

  ctm_core u_core (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .partner_rst_no  (partner_rst_no),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready_o),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tkeep_i  (s_axis_tkeep_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tkeep_o  (m_axis_tkeep_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
    .m_axis_tdest_o  (m_axis_tdest_o),
    .m_axis_tuser_o  (m_axis_tuser_o),
    .port_credit_i   (port_credit_i),
    .aw_valid_o      (aw_valid),
    .aw_o            (aw),
    .aw_ready_i      (aw_ready),
    .w_valid_o       (w_valid),
    .w_o             (w),
    .w_ready_i       (w_ready),
    .b_valid_i       (b_valid),
    .b_i             (b),
    .b_ready_o       (b_ready),
    .ar_valid_o      (ar_valid),
    .ar_o            (ar),
    .ar_ready_i      (ar_ready),
    .r_valid_i       (r_valid),
    .r_i             (r),
    .r_ready_o       (r_ready),
    .pfc_xoff_o      (pfc_xoff_o),
    .pfc_pause_i     (pfc_pause_i),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .irq_o           (irq_o),
    .sram_err_valid_i(1'b0),
    .sram_err_i      ('0),
    .sram_err_lost_i ('0)
  );

  // ---------------------------------------------------------------------------
  // Channel fields
  // ---------------------------------------------------------------------------
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    assign m_axi_awvalid_o[chan] = aw_valid[chan];
    assign aw_ready[chan]        = m_axi_awready_i[chan];
    assign m_axi_awid_o[chan]    = aw[chan].id;
    assign m_axi_awaddr_o[chan]  = aw[chan].addr;
    assign m_axi_awlen_o[chan]   = aw[chan].len;
    assign m_axi_awsize_o[chan]  = AxiSize32;
    assign m_axi_awburst_o[chan] = AxiBurstIncr;

    assign m_axi_wvalid_o[chan] = w_valid[chan];
    assign w_ready[chan]        = m_axi_wready_i[chan];
    assign m_axi_wdata_o[chan]  = w[chan].data;
    assign m_axi_wstrb_o[chan]  = w[chan].strb;
    assign m_axi_wlast_o[chan]  = w[chan].last;

    assign b_valid[chan]        = m_axi_bvalid_i[chan];
    assign m_axi_bready_o[chan] = b_ready[chan];
    assign b[chan].id           = m_axi_bid_i[chan];
    assign b[chan].resp         = m_axi_bresp_i[chan];

    assign m_axi_arvalid_o[chan] = ar_valid[chan];
    assign ar_ready[chan]        = m_axi_arready_i[chan];
    assign m_axi_arid_o[chan]    = ar[chan].id;
    assign m_axi_araddr_o[chan]  = ar[chan].addr;
    assign m_axi_arlen_o[chan]   = ar[chan].len;
    assign m_axi_arsize_o[chan]  = AxiSize32;
    assign m_axi_arburst_o[chan] = AxiBurstIncr;

    assign r_valid[chan]        = m_axi_rvalid_i[chan];
    assign m_axi_rready_o[chan] = r_ready[chan];
    assign r[chan].id           = m_axi_rid_i[chan];
    assign r[chan].data         = m_axi_rdata_i[chan];
    assign r[chan].resp         = m_axi_rresp_i[chan];
    assign r[chan].last         = m_axi_rlast_i[chan];
  end

endmodule
