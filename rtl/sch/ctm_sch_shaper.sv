// =============================================================================
// ctm_sch_shaper.sv : class and port token buckets of one pipe
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_shaper
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input sch_shape_cfg_t [PipeBuckets-1:0] cfg_i,
  input logic           [            7:0] overhead_i,

  input logic       rsp_valid_i,
  input sch_class_t rsp_class_i,
  input op_charge_t rsp_charge_i,
  input op_pkts_t   rsp_packets_i,

  input logic                        cor_valid_i,
  input sch_class_t                  cor_class_i,
  input logic signed [CorrWidth-1:0] cor_delta_i,

  output logic [ PipeClasses-1:0] class_hold_o,
  output logic [PortsPerPipe-1:0] port_hold_o
);

  localparam int unsigned DebitWidth = TokenWidth - TokenFrac;

  typedef logic signed [DebitWidth-1:0] debit_t;

  // ---------------------------------------------------------------------------
  // Stage 1: wire bytes of a response, correction in bytes
  // ---------------------------------------------------------------------------
  logic       rsp_valid_q;
  sch_class_t rsp_class_q;
  sch_wire_t  rsp_wire_q;
  logic       cor_valid_q;
  sch_class_t cor_class_q;
  debit_t     cor_debit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      cor_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_i;
      cor_valid_q <= cor_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      rsp_class_q <= rsp_class_i;
      rsp_wire_q  <= sch_wire_t'(rsp_charge_i) + sch_wire_t'(rsp_packets_i) * sch_wire_t'(overhead_i);
    end
    if (cor_valid_i) begin
      cor_class_q <= cor_class_i;
      cor_debit_q <= debit_t'(cor_delta_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: buckets
  // ---------------------------------------------------------------------------
  // Buckets 0 to 15 are the classes of the pipe, 16 and 17 its ports. A
  // bucket stops filling once it holds the burst, so it can end up to one
  // clock's rate above it.
  sch_token_t [PipeBuckets-1:0] token_q;
  sch_token_t [PipeBuckets-1:0] token_d;
  logic       [PipeBuckets-1:0] bucket_on;

  always_comb begin
    for (int unsigned bucket = 0; bucket < PipeBuckets; bucket++) begin
      logic       rsp_hit;
      logic       cor_hit;
      logic       below;
      sch_token_t burst;
      debit_t     debit;
      if (bucket < PipeClasses) begin
        rsp_hit = rsp_valid_q && (rsp_class_q == sch_class_t'(bucket));
        cor_hit = cor_valid_q && (cor_class_q == sch_class_t'(bucket));
      end else begin
        rsp_hit = rsp_valid_q && (rsp_class_q[PipeClassWidth-1] == 1'(bucket - PipeClasses));
        cor_hit = cor_valid_q && (cor_class_q[PipeClassWidth-1] == 1'(bucket - PipeClasses));
      end
      bucket_on[bucket] = (cfg_i[bucket].rate != '0);
      burst = sch_token_t'({cfg_i[bucket].burst, TokenFrac'(0)});
      below = (token_q[bucket] < burst);
      debit = (rsp_hit ? debit_t'(rsp_wire_q) : '0) + (cor_hit ? cor_debit_q : '0);
      token_d[bucket] = token_q[bucket] +
                        (below ? sch_token_t'(cfg_i[bucket].rate) : '0) -
                        sch_token_t'({debit, TokenFrac'(0)});
      if (!bucket_on[bucket]) begin
        token_d[bucket] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= token_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned bucket = 0; bucket < PipeBuckets; bucket++) begin
      if (bucket < PipeClasses) begin
        class_hold_o[bucket] = bucket_on[bucket] && token_q[bucket][TokenWidth-1];
      end else begin
        port_hold_o[bucket-PipeClasses] = bucket_on[bucket] && token_q[bucket][TokenWidth-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // No bucket may wrap: the most negative count stays far from the range end
  logic [PipeBuckets-1:0] token_far;

  always_comb begin
    for (int unsigned bucket = 0; bucket < PipeBuckets; bucket++) begin
      token_far[bucket] = token_q[bucket][TokenWidth-1] != token_q[bucket][TokenWidth-2];
    end
  end

  `CTM_ASSERT(shaper_no_wrap, token_far == '0)
  `CTM_ASSERT_KNOWN(shaper_hold_known, {class_hold_o, port_hold_o})

endmodule
