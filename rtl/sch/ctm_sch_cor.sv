// =============================================================================
// ctm_sch_cor.sv : deficit correction lane of one pipe
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_cor
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic         cor_valid_i,
  input deficit_cor_t cor_i,

  input logic            clear_valid_i,
  input sch_pipe_queue_t clear_queue_i,

  output logic                               rd_valid_o,
  output sch_pipe_queue_t                    rd_queue_o,
  input  deficit_t        [PortsPerPipe-1:0] rd_data_i,
  input  sch_ecc_t        [PortsPerPipe-1:0] rd_ecc_i,

  output logic            wr_valid_o,
  output sch_pipe_queue_t wr_queue_o,
  output deficit_t        wr_value_o,

  output logic                        c1_valid_o,
  output sch_class_t                  c1_class_o,
  output logic signed [CorrWidth-1:0] c1_delta_o,

  output logic            ecc_valid_o,
  output sch_ecc_t        ecc_o,
  output sch_pipe_queue_t ecc_queue_o
);

  logic                            c1_valid_q;
  sch_pipe_queue_t                 c1_queue_q;
  logic signed     [CorrWidth-1:0] c1_delta_q;

  // ---------------------------------------------------------------------------
  // Correction stages
  // ---------------------------------------------------------------------------
  // Stage 0 reads the correction word, stage 1 decodes it and subtracts, and
  // stage 2 writes both copies. Values of the two younger writes are
  // forwarded. A clear requested by a deficit reset takes a clock with no
  // correction; a correction word with a double error is taken as zero.
  sch_pipe_queue_t        cor_queue;
  logic                   clear_wait_q;
  sch_pipe_queue_t        clear_queue_q;
  logic                   clear_inject;
  logic                   c0_valid;
  sch_pipe_queue_t        c0_queue;
  logic                   c1_clear_q;
  logic                   c2_valid_q;
  sch_pipe_queue_t        c2_queue_q;
  deficit_t               c2_value_q;
  logic                   c3_valid_q;
  sch_pipe_queue_t        c3_queue_q;
  deficit_t               c3_value_q;
  logic                   c1_fwd2;
  logic                   c1_fwd3;
  sch_ecc_t               c1_ecc;
  deficit_t               c1_old;
  deficit_t               c1_new;
  logic            [15:0] clear_lost_q;

  assign cor_queue    = cor_i.queue[PipeQueueWidth-1:0];
  assign clear_inject = clear_wait_q && !cor_valid_i;
  assign c0_valid     = cor_valid_i || clear_inject;
  assign c0_queue     = cor_valid_i ? cor_queue : clear_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_wait_q <= 1'b0;
      clear_lost_q <= '0;
      c1_valid_q   <= 1'b0;
      c1_clear_q   <= 1'b0;
      c2_valid_q   <= 1'b0;
      c3_valid_q   <= 1'b0;
    end else begin
      clear_wait_q <= (clear_wait_q && !clear_inject) || clear_valid_i;
      if (clear_valid_i && clear_wait_q && !clear_inject && (clear_lost_q != '1)) begin
        clear_lost_q <= clear_lost_q + 16'd1;
      end
      c1_valid_q <= cor_valid_i;
      c1_clear_q <= clear_inject;
      c2_valid_q <= c1_valid_q || c1_clear_q;
      c3_valid_q <= c2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_valid_i && (!clear_wait_q || clear_inject)) begin
      clear_queue_q <= clear_queue_i;
    end
    if (c0_valid) begin
      c1_queue_q <= c0_queue;
      c1_delta_q <= cor_valid_i ? cor_i.delta : '0;
    end
    if (c1_valid_q || c1_clear_q) begin
      c2_queue_q <= c1_queue_q;
      c2_value_q <= c1_new;
    end
    if (c2_valid_q) begin
      c3_queue_q <= c2_queue_q;
      c3_value_q <= c2_value_q;
    end
  end

  always_comb begin
    c1_ecc  = rd_ecc_i[c1_queue_q.port];
    c1_fwd2 = c2_valid_q && (c2_queue_q == c1_queue_q);
    c1_fwd3 = c3_valid_q && (c3_queue_q == c1_queue_q);
    if (c1_fwd2) begin
      c1_old = c2_value_q;
    end else if (c1_fwd3) begin
      c1_old = c3_value_q;
    end else if (c1_ecc.double) begin
      c1_old = '0;
    end else begin
      c1_old = rd_data_i[c1_queue_q.port];
    end
    c1_new = c1_clear_q ? '0 : c1_old - deficit_t'(c1_delta_q);
  end

  assign ecc_valid_o = c1_valid_q && !c1_fwd2 && !c1_fwd3 && (c1_ecc.single || c1_ecc.double);
  assign ecc_o       = c1_ecc;
  assign ecc_queue_o = c1_queue_q;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign rd_valid_o = c0_valid;
  assign rd_queue_o = c0_queue;
  assign wr_valid_o = c2_valid_q;
  assign wr_queue_o = c2_queue_q;
  assign wr_value_o = c2_value_q;
  assign c1_valid_o = c1_valid_q;
  assign c1_class_o = {c1_queue_q.port, c1_queue_q.cls};
  assign c1_delta_o = c1_delta_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(cor_clear_none_lost, clear_lost_q == '0)
  `CTM_ASSERT(cor_one_kind, !(c1_valid_q && c1_clear_q))

endmodule
