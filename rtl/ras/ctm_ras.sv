// =============================================================================
// ctm_ras.sv : error log, interrupt status and scrub pacing
// =============================================================================

`include "ctm_assert.svh"

module ctm_ras
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  cfg_t                          cfg_i,
  input  logic                          init_done_i,

  // Error events, one per unit
  input  logic     [NumErrSources-1:0]  err_valid_i,
  input  err_evt_t [NumErrSources-1:0]  err_i,

  // Scrub reads of link memory
  output logic                          scrub_req_valid_o,
  output node_t                         scrub_req_node_o,
  input  logic                          scrub_req_ready_i,

  // Log and interrupt registers
  output logic [7:0]                    log_count_o,
  output err_evt_t                      log_head_o,
  input  logic                          log_pop_i,
  output logic [31:0]                   irq_status_o,
  input  logic [31:0]                   irq_clear_i,
  input  logic [31:0]                   irq_enable_i,
  output logic [31:0]                   ecc_corrected_o,
  output logic                          irq_o
);

  localparam int unsigned LogDepth       = 32;
  localparam int unsigned LogPtrWidth    = 5;
  localparam int unsigned LogCountWidth  = 6;
  localparam int unsigned DropCountWidth = 16;
  localparam int unsigned SourceWidth    = $clog2(NumErrSources + 1);

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------
  logic     [NumErrSources-1:0] evt_valid_q;
  err_evt_t [NumErrSources-1:0] evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= '0;
    end else begin
      evt_valid_q <= err_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    evt_q <= err_i;
  end

  // ---------------------------------------------------------------------------
  // Error log, every event of a clock in unit order
  // ---------------------------------------------------------------------------
  err_evt_t [LogDepth-1:0]      log_q;
  logic [LogPtrWidth-1:0]       log_head_q;
  logic [LogCountWidth-1:0]     log_count_q;
  logic [DropCountWidth-1:0]    log_drop_q;
  logic                         log_pop;
  logic [LogCountWidth-1:0]     log_space;
  logic [NumErrSources-1:0]     log_take;
  logic [NumErrSources-1:0][LogCountWidth-1:0] log_slot;
  logic [LogCountWidth-1:0]     log_pushes;
  logic [SourceWidth-1:0]       log_drops;

  assign log_pop   = log_pop_i && (log_count_q != '0);
  assign log_space = LogCountWidth'(LogDepth) - log_count_q;

  always_comb begin
    log_pushes = '0;
    log_drops  = '0;
    log_take   = '0;
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      log_slot[source] = log_count_q + log_pushes;
      if (evt_valid_q[source]) begin
        if (log_pushes < log_space) begin
          log_take[source] = 1'b1;
          log_pushes       = log_pushes + LogCountWidth'(1);
        end else begin
          log_drops = log_drops + SourceWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_head_q  <= '0;
      log_count_q <= '0;
      log_drop_q  <= '0;
    end else begin
      log_head_q  <= log_head_q + LogPtrWidth'(log_pop);
      log_count_q <= log_count_q + log_pushes - LogCountWidth'(log_pop);
      if (log_drops != '0) begin
        log_drop_q <= ((log_drop_q + DropCountWidth'(log_drops)) < log_drop_q) ?
                      '1 : log_drop_q + DropCountWidth'(log_drops);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      if (log_take[source]) begin
        log_q[log_head_q + LogPtrWidth'(log_slot[source])] <= evt_q[source];
      end
    end
  end

  assign log_count_o = 8'(log_count_q);
  assign log_head_o  = (log_count_q != '0) ? log_q[log_head_q] : '0;

  // ---------------------------------------------------------------------------
  // Interrupt status, one bit per error code
  // ---------------------------------------------------------------------------
  logic [31:0] irq_status_q;
  logic [31:0] irq_set;
  logic        irq_q;

  always_comb begin
    irq_set = '0;
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      if (evt_valid_q[source]) begin
        irq_set[5'(evt_q[source].code)] = 1'b1;
      end
    end
  end

  // A new event wins over a clear in the same clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear_i) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_i);
    end
  end

  assign irq_status_o = irq_status_q;
  assign irq_o        = irq_q;

  // ---------------------------------------------------------------------------
  // Corrected single-bit errors, saturating
  // ---------------------------------------------------------------------------
  logic [31:0]            ecc_count_q;
  logic [SourceWidth-1:0] ecc_new;

  always_comb begin
    ecc_new = '0;
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      if (evt_valid_q[source] && evt_q[source].code == ErrEccSingle) begin
        ecc_new = ecc_new + SourceWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_count_q <= '0;
    end else if (ecc_new != '0) begin
      ecc_count_q <= ((ecc_count_q + 32'(ecc_new)) < ecc_count_q) ? '1 :
                     ecc_count_q + 32'(ecc_new);
    end
  end

  assign ecc_corrected_o = ecc_count_q;

  // ---------------------------------------------------------------------------
  // Scrub pacing: one node every scrub_interval clocks, in node order
  // ---------------------------------------------------------------------------
  logic        scrub_valid_q;
  node_t       scrub_node_q;
  logic [15:0] scrub_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_valid_q <= 1'b0;
      scrub_node_q  <= '0;
      scrub_wait_q  <= '0;
    end else begin
      if (scrub_valid_q && scrub_req_ready_i) begin
        scrub_valid_q <= 1'b0;
        scrub_node_q  <= scrub_node_q + node_t'(1);
        scrub_wait_q  <= cfg_i.scrub_interval;
      end else if (!scrub_valid_q) begin
        if (scrub_wait_q != '0) begin
          scrub_wait_q <= scrub_wait_q - 16'd1;
        end else if (cfg_i.scrub_enable && init_done_i) begin
          scrub_valid_q <= 1'b1;
        end
      end
    end
  end

  assign scrub_req_valid_o = scrub_valid_q;
  assign scrub_req_node_o  = scrub_node_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.cls, cfg_i.lossless, cfg_i.port_credit, cfg_i.node_reserve,
                        cfg_i.headroom, cfg_i.xoff_thresh, cfg_i.xon_thresh,
                        cfg_i.node_watermark, cfg_i.wire_overhead, cfg_i.shape_rate,
                        cfg_i.shape_burst, cfg_i.port_rate, cfg_i.port_burst};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(ras_log_bound, log_count_q <= LogCountWidth'(LogDepth))
  `CTM_ASSERT(ras_scrub_hold, scrub_req_valid_o && !scrub_req_ready_i |=>
                              scrub_req_valid_o && $stable(scrub_req_node_o))
  `CTM_ASSERT(ras_irq_level, irq_o == $past(|(irq_status_q & irq_enable_i)))
  `CTM_COVER(ras_log_overflow, log_drops != '0)

endmodule
