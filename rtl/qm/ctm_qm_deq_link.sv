// =============================================================================
// ctm_qm_deq_link.sv : link memory reads of one dequeue pipe
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_deq_link
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_deq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Head entry reads of ops entering the op queue
  input logic  head_rd_i,
  input node_t head_rd_node_i,

  // Successor reads of the executor and the prepare stages
  input  logic      x_req_valid_i,
  input  node_t     x_req_node_i,
  input  slot_pos_t x_req_base_i,
  input  queue_t    x_req_queue_i,
  output logic      x_req_taken_o,
  input  logic      p_req_valid_i,
  input  node_t     p_req_node_i,
  input  slot_pos_t p_req_base_i,
  input  queue_t    p_req_queue_i,
  output logic      p_req_taken_o,
  output read_id_t  read_id_o,
  output logic      spec_ok_o,

  // Link memory
  output logic        lnk_rd_valid_o,
  output node_t       lnk_rd_node_o,
  input  logic        lnk_rd_ready_i,
  input  logic        lnk_rsp_valid_i,
  input  qm_lnk_rsp_t lnk_rsp_i,

  // Head entries for the prepare stages
  input  logic                               head_pop_i,
  output link_hold_t                         head_o,
  output logic                               head_empty_o,
  input  logic       [$clog2(XqDepth+1)-1:0] xq_count_i,

  // Successor entries, two clocks after the response
  output logic      b2_valid_o,
  output read_id_t  b2_id_o,
  output logic      b2_fault_o,
  output err_code_e b2_code_o,
  output node_ctx_t b_ctx_o,

  output logic     err_valid_o,
  output err_evt_t err_o
);

  // ---------------------------------------------------------------------------
  // Link requests
  // ---------------------------------------------------------------------------
  logic freq_full, freq_empty;
  node_t freq_head;
  logic  freq_pop;
  logic  req_valid_q;
  node_t req_node_q;
  logic  req_exec_q;
  logic  req_load;
  logic ltag_full, ltag_empty;
  link_tag_t ltag_head;
  link_tag_t ltag_push;
  logic frsp_full, frsp_empty;
  link_hold_t                          frsp_push;
  logic       [$clog2(LinkTags+1)-1:0] ltag_count;
  logic       [ $clog2(XqDepth+1)-1:0] freq_count;
  logic       [ $clog2(XqDepth+1)-1:0] frsp_count;

  ctm_fifo #(
    .Depth(XqDepth),
    .Width(NodeWidth)
  ) u_freq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (head_rd_i),
    .push_data_i(head_rd_node_i),
    .full_o     (freq_full),
    .pop_i      (freq_pop),
    .pop_data_o (freq_head),
    .empty_o    (freq_empty),
    .count_o    (freq_count)
  );

  // Executor reads go first because the executor waits on them, then the
  // successor read of the op about to enter it, then head entry prefetches
  read_id_t        req_id_q;
  slot_pos_t       req_base_q;
  queue_t          req_queue_q;
  read_id_t        read_id_q;
  logic      [2:0] exec_out_q;

  assign req_load      = !req_valid_q || lnk_rd_ready_i;
  assign x_req_taken_o = req_load && x_req_valid_i;
  assign p_req_taken_o = req_load && !x_req_valid_i && p_req_valid_i;
  assign freq_pop      = req_load && !x_req_valid_i && !p_req_valid_i && !freq_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_exec_q  <= 1'b0;
      read_id_q   <= '0;
    end else if (req_load) begin
      req_valid_q <= x_req_valid_i || p_req_valid_i || !freq_empty;
      req_exec_q  <= x_req_valid_i || p_req_valid_i;
      if (x_req_valid_i || p_req_valid_i) begin
        read_id_q <= read_id_q + read_id_t'(1);
      end
    end
  end

  // Successor reads in flight, including those of finished ops. Speculative
  // ones start only below two, so at most four are out and the tag queue,
  // sized for them and a full op queue of head reads, cannot fill.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exec_out_q <= '0;
    end else begin
      exec_out_q <= exec_out_q + 3'(req_load && (x_req_valid_i || p_req_valid_i)) -
                    3'(lnk_rsp_valid_i && ltag_head.exec);
    end
  end

  assign spec_ok_o = (exec_out_q < 3'd2);
  assign read_id_o = read_id_q;

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_node_q  <= x_req_valid_i ? x_req_node_i : p_req_valid_i ? p_req_node_i : freq_head;
      req_id_q    <= read_id_q;
      req_base_q  <= x_req_valid_i ? x_req_base_i : p_req_base_i;
      req_queue_q <= x_req_valid_i ? x_req_queue_i : p_req_queue_i;
    end
  end

  assign lnk_rd_valid_o  = req_valid_q;
  assign lnk_rd_node_o   = req_node_q;
  assign ltag_push.exec  = req_exec_q;
  assign ltag_push.id    = req_id_q;
  assign ltag_push.node  = req_node_q;
  assign ltag_push.base  = req_base_q;
  assign ltag_push.queue = req_queue_q;

  ctm_fifo #(
    .Depth(LinkTags),
    .Width($bits(link_tag_t))
  ) u_ltag (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (lnk_rd_valid_o && lnk_rd_ready_i),
    .push_data_i(ltag_push),
    .full_o     (ltag_full),
    .pop_i      (lnk_rsp_valid_i),
    .pop_data_o (ltag_head),
    .empty_o    (ltag_empty),
    .count_o    (ltag_count)
  );

  // ---------------------------------------------------------------------------
  // Link responses
  // ---------------------------------------------------------------------------
  // Responses are registered, then split between prefetches and the executor
  logic        r_valid_q;
  qm_lnk_rsp_t r_rsp_q;
  link_tag_t   r_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= lnk_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    r_rsp_q <= lnk_rsp_i;
    r_tag_q <= ltag_head;
  end

  assign frsp_push.entry      = r_rsp_q.entry;
  assign frsp_push.err_double = r_rsp_q.err_double;

  ctm_fifo #(
    .Depth(XqDepth),
    .Width($bits(link_hold_t))
  ) u_frsp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (r_valid_q && !r_tag_q.exec),
    .push_data_i(frsp_push),
    .full_o     (frsp_full),
    .pop_i      (head_pop_i),
    .pop_data_o (head_o),
    .empty_o    (frsp_empty),
    .count_o    (frsp_count)
  );

  assign head_empty_o = frsp_empty;

  always_comb begin
    err_valid_o = r_valid_q && r_rsp_q.err_single;
    err_o       = '0;
    err_o.code  = ErrEccSingle;
    err_o.unit  = UnitQm;
    err_o.queue = r_rsp_q.entry.owner;
    err_o.node  = r_tag_q.node;
  end

  // ---------------------------------------------------------------------------
  // Executor read path: layout and charges of the successor entry
  // ---------------------------------------------------------------------------
  logic      b_load;
  logic      b_fault;
  err_code_e b_code;
  logic b1_valid_q, b2_valid_q;
  read_id_t b1_id_q, b2_id_q;
  logic b1_fault_q, b2_fault_q;
  err_code_e b1_code_q, b2_code_q;

  assign b_load = r_valid_q && r_tag_q.exec;
  assign b_fault = r_rsp_q.err_double || !r_rsp_q.entry.owner_valid ||
                   (r_rsp_q.entry.owner != r_tag_q.queue);
  assign b_code = r_rsp_q.err_double ? ErrEccDouble : ErrOwner;

  ctm_qm_deq_expand u_b_expand (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (!b_fault),
    .load_i   (b_load),
    .node_i   (r_tag_q.node),
    .base_i   (r_tag_q.base),
    .entry_i  (entry_from_link(r_rsp_q.entry)),
    .advance_i(b1_valid_q),
    .ctx_o    (b_ctx_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= b_load;
      b2_valid_q <= b1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b1_fault_q <= b_fault;
      b1_code_q  <= b_code;
      b1_id_q    <= r_tag_q.id;
    end
    if (b1_valid_q) begin
      b2_fault_q <= b1_fault_q;
      b2_code_q  <= b1_code_q;
      b2_id_q    <= b1_id_q;
    end
  end

  assign b2_valid_o = b2_valid_q;
  assign b2_id_o    = b2_id_q;
  assign b2_fault_o = b2_fault_q;
  assign b2_code_o  = b2_code_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic lnk_rd_stall;

  assign lnk_rd_stall = lnk_rd_valid_o && !lnk_rd_ready_i;

  `CTM_ASSERT(deq_lnk_rd_stable, lnk_rd_stall |=> (lnk_rd_valid_o && $stable(lnk_rd_node_o)))
  `CTM_ASSERT(deq_freq_never_full, head_rd_i |-> !freq_full)
  `CTM_ASSERT(deq_frsp_never_full, (r_valid_q && !r_tag_q.exec) |-> !frsp_full)
  `CTM_ASSERT(deq_ltag_never_full, (lnk_rd_valid_o && lnk_rd_ready_i) |-> !ltag_full)
  `CTM_ASSERT(deq_rsp_expected, lnk_rsp_valid_i |-> !ltag_empty)
  `CTM_ASSERT(deq_exec_reads_bounded, exec_out_q <= 3'd4)
  `CTM_ASSERT(deq_reads_bounded, ltag_count <= ($bits(ltag_count))'(LinkTags))
  `CTM_ASSERT(deq_prefetch_per_op, (freq_count <= xq_count_i) && (frsp_count <= xq_count_i))

endmodule
