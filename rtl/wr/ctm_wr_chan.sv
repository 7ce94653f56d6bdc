// =============================================================================
// ctm_wr_chan.sv : write channel back end, AW and W FIFOs, IDs
// =============================================================================

`include "ctm_assert.svh"

module ctm_wr_chan
  import ctm_pkg::*;
  import ctm_wr_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic      [NumPipes-1:0] req_valid_i,
  input  wr_burst_t [NumPipes-1:0] req_i,
  output logic      [NumPipes-1:0] grant_o,
  input  logic      [NumPipes-1:0] line_valid_i,
  input  wr_line_t  [NumPipes-1:0] line_i,
  output logic                     aw_valid_o,
  output axi_a_t                   aw_o,
  input  logic                     aw_ready_i,
  output logic                     w_valid_o,
  output axi_w_t                   w_o,
  input  logic                     w_ready_i,
  input  logic                     b_valid_i,
  input  axi_b_t                   b_i,
  output logic                     b_ready_o,
  output logic                     rsp_valid_o,
  output wr_bresp_t                rsp_o,
  input  logic                     rsp_pop_i,
  output logic                     busy_o
);

  localparam int unsigned NumIds = 1 << WriteIdWidth;
  localparam int unsigned IdCountWidth = WriteIdWidth + 1;
  localparam int unsigned AwCountWidth = $clog2(AwFifoDepth + 1);
  localparam int unsigned BCountWidth = $clog2(BRespDepth + 1);

  typedef logic [WCountWidth-1:0] w_count_t;

  // ---------------------------------------------------------------------------
  // Burst grant
  // ---------------------------------------------------------------------------
  // The pipes alternate when both ask. The winner is chosen before the space
  // check, so a two-line burst cannot be starved by one-line bursts.
  logic     lock_q;
  pipe_t    priority_q;
  pipe_t    winner;
  w_count_t need;
  w_count_t credit_q;
  w_count_t credit_d;
  logic     aw_full;
  logic     grant_any;
  logic     w_load;

  assign winner    = (&req_valid_i) ? priority_q : pipe_t'(req_valid_i[1]);
  assign need      = req_i[winner].two_lines ? w_count_t'(2) : w_count_t'(1);
  assign grant_any = (|req_valid_i) && !lock_q && !aw_full && (credit_q >= need);

  always_comb begin
    grant_o         = '0;
    grant_o[winner] = grant_any;
  end

  assign credit_d = credit_q - (grant_any ? need : w_count_t'(0)) + w_count_t'(w_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q     <= 1'b0;
      priority_q <= '0;
      credit_q   <= w_count_t'(WFifoLines);
    end else begin
      lock_q   <= grant_any && req_i[winner].two_lines;
      credit_q <= credit_d;
      if (grant_any) begin
        priority_q <= ~winner;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AW FIFO and write IDs
  // ---------------------------------------------------------------------------
  wr_aw_t                         aw_head;
  logic                           aw_empty;
  logic                           aw_pop;
  logic        [AwCountWidth-1:0] aw_count;
  logic                           aw_valid_q;
  axi_a_t                         aw_q;
  logic        [      NumIds-1:0] id_busy_q;
  commit_tag_t [      NumIds-1:0] id_tag_q;
  logic        [IdCountWidth-1:0] outstanding_q;
  write_id_t                      free_id;
  logic                           free_any;
  logic                           b_fire;
  write_id_t                      b_id;

  ctm_fifo #(
    .Depth(AwFifoDepth),
    .Width($bits(wr_aw_t))
  ) u_aw_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (grant_any),
    .push_data_i(req_i[winner].aw),
    .full_o     (aw_full),
    .pop_i      (aw_pop),
    .pop_data_o (aw_head),
    .empty_o    (aw_empty),
    .count_o    (aw_count)
  );

  // Lowest free ID
  always_comb begin
    free_id  = '0;
    free_any = 1'b0;
    for (int id = NumIds - 1; id >= 0; id--) begin
      if (!id_busy_q[id]) begin
        free_id  = write_id_t'(id);
        free_any = 1'b1;
      end
    end
  end

  assign aw_pop = (!aw_valid_q || aw_ready_i) && !aw_empty && free_any;
  assign b_fire = b_valid_i && b_ready_o;
  assign b_id   = b_i.id[WriteIdWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q    <= 1'b0;
      aw_q          <= '0;
      id_busy_q     <= '0;
      id_tag_q      <= '0;
      outstanding_q <= '0;
    end else begin
      if (aw_pop) begin
        aw_valid_q        <= 1'b1;
        aw_q.id           <= axi_id_t'(free_id);
        aw_q.addr         <= aw_head.addr;
        aw_q.len          <= AxiLenWidth'(aw_head.len);
        id_tag_q[free_id] <= aw_head.tag;
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
      for (int id = 0; id < NumIds; id++) begin
        if (aw_pop && (free_id == write_id_t'(id))) begin
          id_busy_q[id] <= 1'b1;
        end else if (b_fire && (b_id == write_id_t'(id))) begin
          id_busy_q[id] <= 1'b0;
        end
      end
      outstanding_q <= outstanding_q + IdCountWidth'(aw_pop) - IdCountWidth'(b_fire);
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o       = aw_q;

  // ---------------------------------------------------------------------------
  // W FIFO, a line per clock in, a beat per clock out
  // ---------------------------------------------------------------------------
  logic                       line_in;
  wr_line_t                   line_sel;
  logic      [ WPtrWidth-1:0] w_wr_ptr_q;
  logic      [ WPtrWidth-1:0] w_rd_ptr_q;
  w_count_t                   lines_q;
  beat_idx_t [WFifoLines-1:0] meta_last_beat_q;
  logic      [WFifoLines-1:0] meta_burst_last_q;
  line_t                      w_rd_data;
  logic                       out_valid_q;
  beat_idx_t                  out_beat_q;
  beat_idx_t                  out_last_beat_q;
  logic                       out_burst_last_q;
  logic                       w_fire;
  logic                       line_end;

  assign line_in  = |line_valid_i;
  assign line_sel = line_valid_i[1] ? line_i[1] : line_i[0];
  assign w_fire   = out_valid_q && w_ready_i;
  assign line_end = w_fire && (out_beat_q == out_last_beat_q);
  assign w_load   = (!out_valid_q || line_end) && (lines_q != '0);

  ctm_ram_1r1w #(
    .Depth(WFifoLines),
    .Width(LineBits)
  ) u_w_ram (
    .clk_i    (clk_i),
    .wr_en_i  (line_in),
    .wr_addr_i(w_wr_ptr_q),
    .wr_data_i(line_sel.data),
    .rd_en_i  (w_load),
    .rd_addr_i(w_rd_ptr_q),
    .rd_data_o(w_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_wr_ptr_q        <= '0;
      w_rd_ptr_q        <= '0;
      lines_q           <= '0;
      meta_last_beat_q  <= '0;
      meta_burst_last_q <= '0;
      out_valid_q       <= 1'b0;
      out_beat_q        <= '0;
      out_last_beat_q   <= '0;
      out_burst_last_q  <= 1'b0;
    end else begin
      if (line_in) begin
        meta_last_beat_q[w_wr_ptr_q]  <= line_sel.last_beat;
        meta_burst_last_q[w_wr_ptr_q] <= line_sel.burst_last;
        w_wr_ptr_q                    <= w_wr_ptr_q + WPtrWidth'(1);
      end
      lines_q <= lines_q + w_count_t'(line_in) - w_count_t'(w_load);
      if (w_load) begin
        w_rd_ptr_q       <= w_rd_ptr_q + WPtrWidth'(1);
        out_valid_q      <= 1'b1;
        out_beat_q       <= '0;
        out_last_beat_q  <= meta_last_beat_q[w_rd_ptr_q];
        out_burst_last_q <= meta_burst_last_q[w_rd_ptr_q];
      end else if (line_end) begin
        out_valid_q <= 1'b0;
      end else if (w_fire) begin
        out_beat_q <= out_beat_q + beat_idx_t'(1);
      end
    end
  end

  assign w_valid_o = out_valid_q;
  assign w_o.data  = w_rd_data[AxiDataWidth*out_beat_q+:AxiDataWidth];
  assign w_o.strb  = '1;
  assign w_o.last  = out_burst_last_q && (out_beat_q == out_last_beat_q);

  // ---------------------------------------------------------------------------
  // B capture
  // ---------------------------------------------------------------------------
  wr_bresp_t                   b_push;
  logic                        b_known;
  logic                        b_full;
  logic                        b_empty;
  logic      [BCountWidth-1:0] b_count;

  // No response is taken while the channel is in reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign b_ready_o = active_q && !b_full;

  // A response for an ID that is not outstanding is dropped, not counted
  assign b_known    = id_busy_q[b_id];
  assign b_push.tag = id_tag_q[b_id];
  assign b_push.err = (b_i.resp != AxiRespOkay);

  ctm_fifo #(
    .Depth(BRespDepth),
    .Width($bits(wr_bresp_t))
  ) u_b_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (b_fire && b_known),
    .push_data_i(b_push),
    .full_o     (b_full),
    .pop_i      (rsp_pop_i),
    .pop_data_o (rsp_o),
    .empty_o    (b_empty),
    .count_o    (b_count)
  );

  assign rsp_valid_o = !b_empty;

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= 1'b0;
    end else begin
      busy_o <= (credit_d < w_count_t'(BusyFreeLines)) ||
                (outstanding_q >= IdCountWidth'(BusyOutstanding)) ||
                (aw_count >= AwCountWidth'(BusyAwCount));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic unused_b;
  assign unused_b = ^{b_i.id[AxiIdWidth-1:WriteIdWidth], b_count};

  `CTM_ASSERT(chan_grant_onehot, $onehot0(grant_o))
  `CTM_ASSERT(chan_grant_requested, (grant_o & ~req_valid_i) == '0)
  `CTM_ASSERT(chan_no_grant_locked, lock_q |-> (grant_o == '0))
  `CTM_ASSERT(chan_one_line_writer, $onehot0(line_valid_i))
  `CTM_ASSERT(chan_burst_lines_adjacent, line_in && !line_sel.burst_last |=> line_in)
  `CTM_ASSERT(chan_credit_range, credit_q <= w_count_t'(WFifoLines))
  `CTM_ASSERT(chan_lines_range, lines_q <= w_count_t'(WFifoLines))
  `CTM_ASSERT(chan_space_reserved,
              ({1'b0, credit_q} + {1'b0, lines_q}) <= (WCountWidth + 1)'(WFifoLines))
  `CTM_ASSERT(chan_aw_held, aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(aw_o))
  `CTM_ASSERT(chan_w_held, w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_o))
  `CTM_ASSERT(chan_w_no_bubble, w_fire && !w_o.last |=> w_valid_o)
  `CTM_ASSERT(chan_b_known_id, b_fire |-> b_known)
  `CTM_ASSERT(chan_b_id_upper_zero, b_fire |-> (b_i.id[AxiIdWidth-1:WriteIdWidth] == '0))
  `CTM_ASSERT(chan_outstanding_limit, outstanding_q <= IdCountWidth'(WriteOutstanding))
  `CTM_ASSERT(chan_rsp_pop_valid, rsp_pop_i |-> rsp_valid_o)
  `CTM_ASSERT_KNOWN(chan_aw_valid_known, aw_valid_o)
  `CTM_ASSERT_KNOWN(chan_w_valid_known, w_valid_o)
  `CTM_ASSERT_KNOWN(chan_b_ready_known, b_ready_o)

  `CTM_COVER(chan_cover_both_pipes, &req_valid_i)
  `CTM_COVER(chan_cover_lock, lock_q && (|req_valid_i))
  `CTM_COVER(chan_cover_credit_stall, (|req_valid_i) && !lock_q && (credit_q < need))
  `CTM_COVER(chan_cover_ids_exhausted, !aw_empty && !free_any)
  `CTM_COVER(chan_cover_w_before_aw, w_valid_o && !aw_valid_o && !free_any)

endmodule
