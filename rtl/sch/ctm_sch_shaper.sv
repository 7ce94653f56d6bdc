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

  input logic               res_valid_i,
  input sch_class_t         res_class_i,
  input sch_shape_reserve_t res_amount_i,
  input logic               res_class_on_i,
  input logic               res_port_on_i,

  input logic               rsp_valid_i,
  input sch_class_t         rsp_class_i,
  input op_charge_t         rsp_charge_i,
  input op_pkts_t           rsp_packets_i,
  input sch_shape_reserve_t rsp_reserve_i,
  input logic               rsp_class_on_i,
  input logic               rsp_port_on_i,

  input logic                        cor_valid_i,
  input sch_class_t                  cor_class_i,
  input logic signed [CorrWidth-1:0] cor_delta_i,

  output logic             [ PipeClasses-1:0] class_hold_o,
  output logic             [ PipeClasses-1:0] class_spent_o,
  output logic             [PortsPerPipe-1:0] port_hold_o,
  output sch_shape_limit_t [ PipeClasses-1:0] class_limit_o,
  output sch_shape_limit_t [PortsPerPipe-1:0] port_limit_o
);

  localparam int unsigned DebitWidth = TokenWidth - TokenFrac;

  typedef logic signed [DebitWidth-1:0] debit_t;

  // ---------------------------------------------------------------------------
  // Stage 1: reservation, return of a response, correction
  // ---------------------------------------------------------------------------
  // A response gives back what its issue reserved, less the wire bytes it
  // consumed. A bucket that was off at the issue reserved nothing and is only
  // charged the consumption.
  logic               res_valid_q;
  sch_class_t         res_class_q;
  sch_shape_reserve_t res_amount_q;
  logic               res_class_on_q;
  logic               res_port_on_q;
  logic               rsp_valid_q;
  sch_class_t         rsp_class_q;
  sch_shape_reserve_t rsp_class_reserve_q;
  debit_t             rsp_class_back_q;
  debit_t             rsp_port_back_q;
  logic               cor_valid_q;
  sch_class_t         cor_class_q;
  debit_t             cor_debit_q;
  sch_wire_t          rsp_wire;

  assign rsp_wire = sch_wire_t'(rsp_charge_i) +
                    sch_wire_t'(rsp_packets_i) * sch_wire_t'(overhead_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      cor_valid_q <= 1'b0;
    end else begin
      res_valid_q <= res_valid_i;
      rsp_valid_q <= rsp_valid_i;
      cor_valid_q <= cor_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      res_class_q    <= res_class_i;
      res_amount_q   <= res_amount_i;
      res_class_on_q <= res_class_on_i;
      res_port_on_q  <= res_port_on_i;
    end
    if (rsp_valid_i) begin
      rsp_class_q         <= rsp_class_i;
      rsp_class_reserve_q <= rsp_class_on_i ? rsp_reserve_i : '0;
      rsp_class_back_q    <= (rsp_class_on_i ? debit_t'(rsp_reserve_i) : '0) - debit_t'(rsp_wire);
      rsp_port_back_q     <= (rsp_port_on_i ? debit_t'(rsp_reserve_i) : '0) - debit_t'(rsp_wire);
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
  // bucket below its burst gains the rate, and one above it is set back to
  // the burst before the events of the clock are added. Returned reservations
  // can lift it above the burst for one clock, which selection cannot tell
  // from a full bucket.
  sch_token_t       [PipeBuckets-1:0] token_q;
  sch_token_t       [PipeBuckets-1:0] token_d;
  logic             [PipeBuckets-1:0] bucket_on;
  sch_shape_limit_t [PipeBuckets-1:0] bucket_limit;

  always_comb begin
    for (int unsigned bucket = 0; bucket < PipeBuckets; bucket++) begin
      logic       res_hit;
      logic       rsp_hit;
      logic       cor_hit;
      logic       below;
      sch_token_t burst;
      sch_token_t base;
      debit_t     back;
      debit_t     delta;
      if (bucket < PipeClasses) begin
        res_hit = res_valid_q && res_class_on_q && (res_class_q == sch_class_t'(bucket));
        rsp_hit = rsp_valid_q && (rsp_class_q == sch_class_t'(bucket));
        cor_hit = cor_valid_q && (cor_class_q == sch_class_t'(bucket));
        back    = rsp_class_back_q;
      end else begin
        res_hit = res_valid_q && res_port_on_q &&
                  (res_class_q[PipeClassWidth-1] == 1'(bucket - PipeClasses));
        rsp_hit = rsp_valid_q && (rsp_class_q[PipeClassWidth-1] == 1'(bucket - PipeClasses));
        cor_hit = cor_valid_q && (cor_class_q[PipeClassWidth-1] == 1'(bucket - PipeClasses));
        back = rsp_port_back_q;
      end
      bucket_on[bucket] = (cfg_i[bucket].rate != '0);
      if ((cfg_i[bucket].rate >> ShapeFastShift) != '0) begin
        bucket_limit[bucket] = 2'd3;
      end else if ((cfg_i[bucket].rate >> ShapeMidShift) != '0) begin
        bucket_limit[bucket] = 2'd2;
      end else begin
        bucket_limit[bucket] = 2'd1;
      end
      burst = sch_token_t'({cfg_i[bucket].burst, TokenFrac'(0)});
      below = (token_q[bucket] < burst);
      base = below ? (token_q[bucket] + sch_token_t'(cfg_i[bucket].rate)) : burst;
      delta = (rsp_hit ? back : '0) - (res_hit ? debit_t'(res_amount_q) : '0) -
              (cor_hit ? cor_debit_q : '0);
      token_d[bucket] = base + sch_token_t'({delta, TokenFrac'(0)});
      if (!bucket_on[bucket]) begin
        token_d[bucket] = '0;
      end
    end
  end

  // The limits are registered so that decoding the rate fields stays off the
  // selection path. They follow a rate change one clock after the count does.
  sch_shape_limit_t [PipeBuckets-1:0] limit_q;
  logic             [PipeBuckets-1:0] limit_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
      limit_q <= '0;
    end else begin
      token_q <= token_d;
      for (int unsigned bucket = 0; bucket < PipeBuckets; bucket++) begin
        limit_q[bucket] <= bucket_on[bucket] ? bucket_limit[bucket] : 2'd0;
      end
    end
  end

  always_comb begin
    for (int unsigned bucket = 0; bucket < PipeBuckets; bucket++) begin
      limit_on[bucket] = limit_q[bucket] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Reservations in flight per class
  // ---------------------------------------------------------------------------
  // The count plus these is what the bucket would hold if services were
  // charged only at their responses. A class refill asks that count, so a
  // class whose reservations alone make it negative keeps its weight.
  sch_shape_reserved_t [PipeClasses-1:0] reserved_q;
  logic                [PipeClasses-1:0] spent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
        logic res_hit;
        logic rsp_hit;
        res_hit = res_valid_q && res_class_on_q && (res_class_q == sch_class_t'(cls));
        rsp_hit = rsp_valid_q && (rsp_class_q == sch_class_t'(cls));
        reserved_q[cls] <= reserved_q[cls] + (res_hit ? sch_shape_reserved_t'(res_amount_q) : '0) -
                       (rsp_hit ? sch_shape_reserved_t'(rsp_class_reserve_q) : '0);
      end
    end
  end

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      sch_token_t sum;
      sum        = token_q[cls] + sch_token_t'({reserved_q[cls], TokenFrac'(0)});
      spent[cls] = limit_on[cls] && sum[TokenWidth-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned bucket = 0; bucket < PipeBuckets; bucket++) begin
      if (bucket < PipeClasses) begin
        class_hold_o[bucket]  = limit_on[bucket] && token_q[bucket][TokenWidth-1];
        class_limit_o[bucket] = limit_q[bucket];
      end else begin
        port_hold_o[bucket-PipeClasses]  = limit_on[bucket] && token_q[bucket][TokenWidth-1];
        port_limit_o[bucket-PipeClasses] = limit_q[bucket];
      end
    end
  end

  assign class_spent_o = spent;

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

  logic [PipeClasses-1:0] reserved_short;

  always_comb begin
    for (int unsigned cls = 0; cls < PipeClasses; cls++) begin
      reserved_short[cls] = rsp_valid_q && (rsp_class_q == sch_class_t'(cls)) &&
                        (reserved_q[cls] + ((res_valid_q && res_class_on_q &&
                                         (res_class_q == sch_class_t'(cls))) ?
                                        sch_shape_reserved_t'(res_amount_q) : '0) <
                         sch_shape_reserved_t'(rsp_class_reserve_q));
    end
  end

  `CTM_ASSERT(shaper_no_wrap, token_far == '0)
  `CTM_ASSERT(shaper_reserved_covers_return, reserved_short == '0)
  `CTM_ASSERT(shaper_reserve_covers_charge,
              rsp_valid_i |-> (32'(rsp_charge_i) <= 32'(rsp_reserve_i)))
  `CTM_ASSERT_KNOWN(shaper_hold_known, {class_hold_o, port_hold_o})

endmodule
