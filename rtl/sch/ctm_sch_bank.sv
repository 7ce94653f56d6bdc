// =============================================================================
// ctm_sch_bank.sv : per-queue scheduler RAMs of one port
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_bank
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic            init_i,
  input sch_port_queue_t init_addr_i,

  input  logic            quantum_wr_i,
  input  sch_port_queue_t quantum_wr_addr_i,
  input  quantum_t        quantum_wdata_i,
  input  logic            quantum_rd_i,
  input  sch_port_queue_t quantum_rd_addr_i,
  output quantum_t        quantum_o,
  output sch_ecc_t        quantum_ecc_o,

  input  logic            iss_rd_i,
  input  sch_port_queue_t iss_addr_i,
  output deficit_t        dq_o,
  output sch_ecc_t        dq_ecc_o,
  output deficit_t        dc_iss_o,
  output sch_ecc_t        dc_iss_ecc_o,

  input logic            dq_wr_i,
  input sch_port_queue_t dq_wr_addr_i,
  input deficit_t        dq_wdata_i,

  input  logic            dc_wr_i,
  input  sch_port_queue_t dc_wr_addr_i,
  input  deficit_t        dc_wdata_i,
  input  logic            dc_rd_i,
  input  sch_port_queue_t dc_rd_addr_i,
  output deficit_t        dc_o,
  output sch_ecc_t        dc_ecc_o,

  input  logic            set_wr_i,
  input  sch_port_queue_t set_wr_addr_i,
  input  logic            set_wdata_i,
  input  logic            clr_wr_i,
  input  sch_port_queue_t clr_wr_addr_i,
  input  logic            clr_wdata_i,
  input  logic            act_rd_i,
  input  sch_port_queue_t act_rd_addr_i,
  output logic            set_o,
  output sch_ecc_t        set_ecc_o,
  output logic            clr_o,
  output sch_ecc_t        clr_ecc_o
);

  // ---------------------------------------------------------------------------
  // Initialization writes
  // ---------------------------------------------------------------------------
  // The sweep clears every word the scheduler reads before writing it: the
  // quantum (0 means the default), the deficit lanes and the active flags.
  logic            quantum_wr;
  sch_port_queue_t quantum_wr_addr;
  quantum_t        quantum_wdata;
  logic            dq_wr;
  sch_port_queue_t dq_wr_addr;
  deficit_t        dq_wdata;
  logic            dc_wr;
  sch_port_queue_t dc_wr_addr;
  deficit_t        dc_wdata;
  logic            set_wr;
  sch_port_queue_t set_wr_addr;
  logic            set_wdata;
  logic            clr_wr;
  sch_port_queue_t clr_wr_addr;
  logic            clr_wdata;

  assign quantum_wr      = init_i || quantum_wr_i;
  assign quantum_wr_addr = init_i ? init_addr_i : quantum_wr_addr_i;
  assign quantum_wdata   = init_i ? '0 : quantum_wdata_i;
  assign dq_wr           = init_i || dq_wr_i;
  assign dq_wr_addr      = init_i ? init_addr_i : dq_wr_addr_i;
  assign dq_wdata        = init_i ? '0 : dq_wdata_i;
  assign dc_wr           = init_i || dc_wr_i;
  assign dc_wr_addr      = init_i ? init_addr_i : dc_wr_addr_i;
  assign dc_wdata        = init_i ? '0 : dc_wdata_i;
  assign set_wr          = init_i || set_wr_i;
  assign set_wr_addr     = init_i ? init_addr_i : set_wr_addr_i;
  assign set_wdata       = init_i ? 1'b0 : set_wdata_i;
  assign clr_wr          = init_i || clr_wr_i;
  assign clr_wr_addr     = init_i ? init_addr_i : clr_wr_addr_i;
  assign clr_wdata       = init_i ? 1'b0 : clr_wdata_i;

  // ---------------------------------------------------------------------------
  // Quantum
  // ---------------------------------------------------------------------------
  ctm_sch_ecc_ram #(
    .Depth    (PortQueues),
    .DataWidth($bits(quantum_t))
  ) u_quantum (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wr_en_i    (quantum_wr),
    .wr_addr_i  (quantum_wr_addr),
    .wr_data_i  (quantum_wdata),
    .rd_en_i    (quantum_rd_i),
    .rd_addr_i  (quantum_rd_addr_i),
    .rd_data_o  (quantum_o),
    .rd_single_o(quantum_ecc_o.single),
    .rd_double_o(quantum_ecc_o.double)
  );

  // ---------------------------------------------------------------------------
  // Deficit, response lane
  // ---------------------------------------------------------------------------
  ctm_sch_ecc_ram #(
    .Depth    (PortQueues),
    .DataWidth($bits(deficit_t))
  ) u_dq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wr_en_i    (dq_wr),
    .wr_addr_i  (dq_wr_addr),
    .wr_data_i  (dq_wdata),
    .rd_en_i    (iss_rd_i),
    .rd_addr_i  (iss_addr_i),
    .rd_data_o  (dq_o),
    .rd_single_o(dq_ecc_o.single),
    .rd_double_o(dq_ecc_o.double)
  );

  // ---------------------------------------------------------------------------
  // Deficit, correction lane, one copy per reader
  // ---------------------------------------------------------------------------
  ctm_sch_ecc_ram #(
    .Depth    (PortQueues),
    .DataWidth($bits(deficit_t))
  ) u_dc_cor (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wr_en_i    (dc_wr),
    .wr_addr_i  (dc_wr_addr),
    .wr_data_i  (dc_wdata),
    .rd_en_i    (dc_rd_i),
    .rd_addr_i  (dc_rd_addr_i),
    .rd_data_o  (dc_o),
    .rd_single_o(dc_ecc_o.single),
    .rd_double_o(dc_ecc_o.double)
  );

  ctm_sch_ecc_ram #(
    .Depth    (PortQueues),
    .DataWidth($bits(deficit_t))
  ) u_dc_iss (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wr_en_i    (dc_wr),
    .wr_addr_i  (dc_wr_addr),
    .wr_data_i  (dc_wdata),
    .rd_en_i    (iss_rd_i),
    .rd_addr_i  (iss_addr_i),
    .rd_data_o  (dc_iss_o),
    .rd_single_o(dc_iss_ecc_o.single),
    .rd_double_o(dc_iss_ecc_o.double)
  );

  // ---------------------------------------------------------------------------
  // Active flag lanes
  // ---------------------------------------------------------------------------
  ctm_sch_ecc_ram #(
    .Depth    (PortQueues),
    .DataWidth(1)
  ) u_act_set (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wr_en_i    (set_wr),
    .wr_addr_i  (set_wr_addr),
    .wr_data_i  (set_wdata),
    .rd_en_i    (act_rd_i),
    .rd_addr_i  (act_rd_addr_i),
    .rd_data_o  (set_o),
    .rd_single_o(set_ecc_o.single),
    .rd_double_o(set_ecc_o.double)
  );

  ctm_sch_ecc_ram #(
    .Depth    (PortQueues),
    .DataWidth(1)
  ) u_act_clr (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wr_en_i    (clr_wr),
    .wr_addr_i  (clr_wr_addr),
    .wr_data_i  (clr_wdata),
    .rd_en_i    (act_rd_i),
    .rd_addr_i  (act_rd_addr_i),
    .rd_data_o  (clr_o),
    .rd_single_o(clr_ecc_o.single),
    .rd_double_o(clr_ecc_o.double)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(bank_quiet_during_init,
              init_i |-> !(quantum_wr_i || dq_wr_i || dc_wr_i || set_wr_i || clr_wr_i))
  `CTM_ASSERT(bank_one_quantum_read,
              !(quantum_rd_i && iss_rd_i && (quantum_rd_addr_i != iss_addr_i)))

endmodule
