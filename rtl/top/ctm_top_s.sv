// =============================================================================
// ctm_top_s.sv : build S top, on-chip bank groups on every channel
// =============================================================================

module ctm_top_s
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

  logic      sram_err_valid;
  err_evt_t  sram_err;
  evt_lost_t sram_err_lost;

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
    .sram_err_valid_i(sram_err_valid),
    .sram_err_i      (sram_err),
    .sram_err_lost_i (sram_err_lost)
  );

  // ---------------------------------------------------------------------------
  // Bank groups
  // ---------------------------------------------------------------------------
  logic     [NumChannels-1:0] chan_err_valid;
  err_evt_t [NumChannels-1:0] chan_err;
  logic     [NumChannels-1:0] chan_err_take;
  logic     [NumChannels-1:0] chan_err_lost;
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    ctm_sram_chan #(
      .Chan(chan)
    ) u_sram_chan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .aw_valid_i (aw_valid[chan]),
      .aw_i       (aw[chan]),
      .aw_ready_o (aw_ready[chan]),
      .w_valid_i  (w_valid[chan]),
      .w_i        (w[chan]),
      .w_ready_o  (w_ready[chan]),
      .b_valid_o  (b_valid[chan]),
      .b_o        (b[chan]),
      .b_ready_i  (b_ready[chan]),
      .ar_valid_i (ar_valid[chan]),
      .ar_i       (ar[chan]),
      .ar_ready_o (ar_ready[chan]),
      .r_valid_o  (r_valid[chan]),
      .r_o        (r[chan]),
      .r_ready_i  (r_ready[chan]),
      .err_valid_o(chan_err_valid[chan]),
      .err_o      (chan_err[chan]),
      .err_ready_i(chan_err_take[chan]),
      .err_lost_o (chan_err_lost[chan])
    );
  end

  ctm_sram_err u_sram_err (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .chan_valid_i(chan_err_valid),
    .chan_evt_i  (chan_err),
    .chan_take_o (chan_err_take),
    .chan_lost_i (chan_err_lost),
    .err_valid_o (sram_err_valid),
    .err_o       (sram_err),
    .err_lost_o  (sram_err_lost)
  );

endmodule
