// =============================================================================
// ctm_qm_link_bank.sv : one link memory bank with its write queue
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_link_bank
  import ctm_pkg::*;
#(
  parameter  int unsigned PushPorts       = 3,
  parameter  int unsigned QueueDepth      = 8,
  localparam int unsigned LinkParityWidth = ctm_secded_pkg::parity_width(LinkEntryWidth),
  localparam int unsigned CodeWidth       = LinkEntryWidth + LinkParityWidth + 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic        [PushPorts-1:0] push_valid_i,
  input  node_index_t [PushPorts-1:0] push_index_i,
  input  link_entry_t [PushPorts-1:0] push_entry_i,
  output logic                        room_o,

  input  logic                        rd_en_i,
  input  node_index_t                 rd_index_i,
  output logic                        fwd_hit_o,
  output link_entry_t                 fwd_entry_o,
  output logic        [CodeWidth-1:0] rd_code_o
);

  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned PosWidth = CountWidth + 1;

  typedef struct packed {
    node_index_t index;
    link_entry_t entry;
  } bank_wr_t;

  // ---------------------------------------------------------------------------
  // Write queue, head at position 0
  // ---------------------------------------------------------------------------
  bank_wr_t [QueueDepth-1:0] queue_q;
  bank_wr_t [QueueDepth-1:0] queue_d;
  logic     [CountWidth-1:0] count_q;
  logic     [CountWidth-1:0] count_d;
  logic                      pop;

  assign pop = (count_q != '0);

  always_comb begin
    logic [PosWidth-1:0] position;

    queue_d = queue_q;
    if (pop) begin
      for (int unsigned entry = 0; entry + 1 < QueueDepth; entry++) begin
        queue_d[entry] = queue_q[entry+1];
      end
    end

    position = {1'b0, count_q} - PosWidth'(pop);
    for (int unsigned port = 0; port < PushPorts; port++) begin
      if (push_valid_i[port]) begin
        if (position < PosWidth'(QueueDepth)) begin
          queue_d[position[CountWidth-1:0]] = '{
              index: push_index_i[port],
              entry: push_entry_i[port]
          };
        end
        position = position + PosWidth'(1);
      end
    end
    count_d = position[CountWidth-1:0];
  end

  // Room for a push on every port is kept as a register, so the enqueue ready
  // does not start from the count and its compare
  logic room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      room_q  <= 1'b1;
    end else begin
      count_q <= count_d;
      room_q  <= ({1'b0, count_d} + PosWidth'(PushPorts)) <= PosWidth'(QueueDepth);
    end
  end

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  assign room_o = room_q;

  // ---------------------------------------------------------------------------
  // Forwarding from queued writes, newest wins
  // ---------------------------------------------------------------------------
  // The head written this clock is still searched because the bank returns
  // the old word on a same-address read.
  always_comb begin
    fwd_hit_o   = 1'b0;
    fwd_entry_o = queue_q[0].entry;
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      if ((CountWidth'(entry) < count_q) && (queue_q[entry].index == rd_index_i)) begin
        fwd_hit_o   = 1'b1;
        fwd_entry_o = queue_q[entry].entry;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  logic [CodeWidth-1:0] wr_code;
  logic [CodeWidth-1:0] ram_rd_code;
  logic                 rd_pending_q;

  ctm_secded_enc #(
    .DataWidth(LinkEntryWidth)
  ) u_enc (
    .data_i(queue_q[0].entry),
    .code_o(wr_code)
  );

  ctm_ram_1r1w #(
    .Depth(NodesPerChan),
    .Width(CodeWidth)
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (pop),
    .wr_addr_i(queue_q[0].index),
    .wr_data_i(wr_code),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_index_i),
    .rd_data_o(ram_rd_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q <= 1'b0;
    end else begin
      rd_pending_q <= rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pending_q) begin
      rd_code_o <= ram_rd_code;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(link_bank_no_overflow, (int'(count_q) - int'(pop) + $countones(push_valid_i)
              ) <= int'(QueueDepth))
  `CTM_ASSERT(link_bank_room, room_q == ((int'(count_q) + int'(PushPorts)) <= int'(QueueDepth)))
  `CTM_ASSERT_KNOWN(link_bank_push_known, push_valid_i)
  `CTM_ASSERT_KNOWN(link_bank_rd_known, rd_en_i)

endmodule
