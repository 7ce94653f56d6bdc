// =============================================================================
// ctm_sch_issue.sv : issue stages from the deficit read to the operation
// =============================================================================

`include "ctm_assert.svh"

module ctm_sch_issue
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_sch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic            pop_i,
  input logic            pop_port_i,
  input sch_pipe_queue_t pop_queue_i,
  input sch_meta_t       pop_meta_i,

  input quantum_t [PortsPerPipe-1:0] quantum_i,
  input sch_ecc_t [PortsPerPipe-1:0] quantum_ecc_i,
  input deficit_t [PortsPerPipe-1:0] dq_i,
  input sch_ecc_t [PortsPerPipe-1:0] dq_ecc_i,
  input deficit_t [PortsPerPipe-1:0] dc_i,
  input sch_ecc_t [PortsPerPipe-1:0] dc_ecc_i,

  output logic [2:0] pending_o,

  output logic            i2_valid_o,
  output logic            i2_port_o,
  output sch_pipe_queue_t i2_queue_o,
  output deficit_t        i2_deficit_o,
  output deficit_t        i2_base_o,
  output logic            i2_epoch_o,
  output sch_round_t      i2_tag_o,
  output sch_mode_e       i2_mode_o,

  output logic            ecc_valid_o,
  output sch_ecc_t        ecc_o,
  output sch_pipe_queue_t ecc_queue_o,
  output logic            clear_valid_o,
  output sch_pipe_queue_t clear_queue_o
);

  // ---------------------------------------------------------------------------
  // Pop stage: queue and list element
  // ---------------------------------------------------------------------------
  logic            i1_valid_q;
  logic            ix_valid_q;
  logic            i2_valid_q;
  logic            i2_port_q;
  sch_pipe_queue_t i2_queue_q;
  deficit_t        i2_deficit_q;
  deficit_t        i2_base_q;
  logic            i2_epoch_q;
  sch_round_t      i2_tag_q;
  sch_mode_e       i2_mode_q;

  logic            i1_port_q;
  sch_pipe_queue_t i1_queue_q;
  sch_mode_e       i1_mode_q;
  logic            i1_epoch_q;
  sch_round_t      i1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i1_valid_q <= 1'b0;
    end else begin
      i1_valid_q <= pop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      i1_port_q  <= pop_port_i;
      i1_queue_q <= pop_queue_i;
      i1_mode_q  <= pop_meta_i.mode;
      i1_epoch_q <= pop_meta_i.epoch;
      i1_tag_q   <= pop_meta_i.tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Decode stage: SECDED on the words read
  // ---------------------------------------------------------------------------
  // A quantum with a double error is taken as the default, and a double error
  // in either deficit word resets the queue's deficit to its quantum.
  sch_ecc_t        i1_ecc;
  quantum_t        i1_quantum;
  logic            ix_port_q;
  sch_pipe_queue_t ix_queue_q;
  sch_mode_e       ix_mode_q;
  logic            ix_epoch_q;
  sch_round_t      ix_tag_q;
  deficit_t        ix_quantum_q;
  deficit_t        ix_dq_q;
  deficit_t        ix_dc_q;
  logic            ix_reset_q;

  assign i1_quantum = quantum_i[i1_port_q];
  assign i1_ecc     = quantum_ecc_i[i1_port_q] | dq_ecc_i[i1_port_q] | dc_ecc_i[i1_port_q];

  assign ecc_valid_o = i1_valid_q && (i1_ecc.single || i1_ecc.double);
  assign ecc_o       = i1_ecc;
  assign ecc_queue_o = i1_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ix_valid_q <= 1'b0;
    end else begin
      ix_valid_q <= i1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (i1_valid_q) begin
      ix_port_q <= i1_port_q;
      ix_queue_q <= i1_queue_q;
      ix_mode_q <= i1_mode_q;
      ix_epoch_q <= i1_epoch_q;
      ix_tag_q <= i1_tag_q;
      ix_quantum_q <= ((i1_quantum == '0) || quantum_ecc_i[i1_port_q].double) ?
                      deficit_t'(DefaultQuantum) : deficit_t'(i1_quantum);
      ix_dq_q <= dq_i[i1_port_q];
      ix_dc_q <= dc_i[i1_port_q];
      ix_reset_q <= dq_ecc_i[i1_port_q].double || dc_ecc_i[i1_port_q].double;
    end
  end

  // ---------------------------------------------------------------------------
  // Deficit stage: deficit of the operation
  // ---------------------------------------------------------------------------
  // The stored deficit is split in two: dq is written by responses and dc sums
  // corrections. A response stores dq so that dq + dc equals its result with
  // the dc seen at issue, so corrections that land meanwhile still count. A
  // queue that joins again keeps both, so no correction is lost while idle.
  // A reset clears dc through the correction lane and starts from the quantum.
  deficit_t ix_base;
  deficit_t ix_deficit;

  always_comb begin
    if (ix_reset_q) begin
      ix_base    = ix_quantum_q;
      ix_deficit = ix_quantum_q;
    end else begin
      ix_base    = ix_dq_q + ((ix_mode_q == ModeNewRound) ? ix_quantum_q : '0);
      ix_deficit = ix_base + ix_dc_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i2_valid_q <= 1'b0;
    end else begin
      i2_valid_q <= ix_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ix_valid_q) begin
      i2_port_q    <= ix_port_q;
      i2_queue_q   <= ix_queue_q;
      i2_deficit_q <= ix_deficit;
      i2_base_q    <= ix_base;
      i2_epoch_q   <= ix_epoch_q;
      i2_tag_q     <= ix_tag_q;
      i2_mode_q    <= ix_mode_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign pending_o     = 3'(i1_valid_q) + 3'(ix_valid_q) + 3'(i2_valid_q);
  assign i2_valid_o    = i2_valid_q;
  assign i2_port_o     = i2_port_q;
  assign i2_queue_o    = i2_queue_q;
  assign i2_deficit_o  = i2_deficit_q;
  assign i2_base_o     = i2_base_q;
  assign i2_epoch_o    = i2_epoch_q;
  assign i2_tag_o      = i2_tag_q;
  assign i2_mode_o     = i2_mode_q;
  assign clear_valid_o = ix_valid_q && ix_reset_q;
  assign clear_queue_o = ix_queue_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(issue_port_matches, i2_valid_q |-> (i2_port_q == i2_queue_q.port))
  `CTM_ASSERT(issue_handed_known, i2_valid_q |-> !$isunknown(i2_deficit_q))

endmodule
