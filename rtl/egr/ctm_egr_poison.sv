// =============================================================================
// ctm_egr_poison.sv : table of packets with a failed write
// =============================================================================

`include "ctm_assert.svh"

module ctm_egr_poison
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic  insert_i,
  input  node_t insert_node_i,
  input  slot_t insert_slot_i,
  output logic  insert_full_o,

  input  logic  lookup_i,
  input  node_t lookup_node_i,
  input  slot_t lookup_slot_i,
  output logic  lookup_hit_o
);

  typedef logic [$clog2(PoisonEntries)-1:0] entry_idx_t;

  logic       [PoisonEntries-1:0] valid_q;
  node_t      [PoisonEntries-1:0] node_q;
  slot_t      [PoisonEntries-1:0] slot_q;
  logic       [PoisonEntries-1:0] match;
  logic                           free_found;
  entry_idx_t                     free_idx;

  // ---------------------------------------------------------------------------
  // Lookup and free entry
  // ---------------------------------------------------------------------------
  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int unsigned entry = 0; entry < PoisonEntries; entry++) begin
      match[entry] = lookup_i && valid_q[entry] && (node_q[entry] == lookup_node_i) &&
                     (slot_q[entry] == lookup_slot_i);
      if (!free_found && !valid_q[entry]) begin
        free_found = 1'b1;
        free_idx   = entry_idx_t'(entry);
      end
    end
  end

  assign lookup_hit_o  = |match;
  assign insert_full_o = insert_i && !free_found;

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------
  // A hit clears its entry, so a node reused later is not taken for poisoned.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < PoisonEntries; entry++) begin
        if (match[entry]) begin
          valid_q[entry] <= 1'b0;
        end
      end
      if (insert_i && free_found) begin
        valid_q[free_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_i && free_found) begin
      node_q[free_idx] <= insert_node_i;
      slot_q[free_idx] <= insert_slot_i;
    end
  end

  `CTM_ASSERT(poison_single_hit, $onehot0(match))
  `CTM_ASSERT_KNOWN(poison_insert_known, insert_i)

endmodule
