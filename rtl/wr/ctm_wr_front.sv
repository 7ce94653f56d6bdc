// =============================================================================
// ctm_wr_front.sv : write plan walker and staging reader per pipe
// =============================================================================

`include "ctm_assert.svh"

module ctm_wr_front
  import ctm_pkg::*;
  import ctm_wr_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         plan_valid_i,
  input  wr_plan_t     plan_i,
  output logic         plan_ready_o,
  output logic         stg_rd_en_o,
  output stg_line_t    stg_rd_line_o,
  input  line_t        stg_rd_data_i,
  input  logic         stg_rd_err_i,
  output logic         stg_done_o,
  output logic         req_valid_o,
  output chan_t        req_chan_o,
  output wr_burst_t    req_o,
  input  logic         grant_i,
  output logic         line_valid_o,
  output chan_t        line_chan_o,
  output wr_line_t     line_o,
  output logic         init_valid_o,
  output wr_rob_init_t init_o,
  output logic         bad_valid_o,
  output commit_tag_t  bad_tag_o
);

  localparam int unsigned HeaderBits = HeaderBytes * 8;
  localparam int unsigned PlanCountWidth = $clog2(PlanFifoDepth + 1);

  // Line in flight through the staging read
  typedef struct packed {
    logic        valid;
    chan_t       chan;
    commit_tag_t tag;
    logic        overlay;
    len_t        length;
    queue_t      queue;
    port_t       in_port;
    logic        ecn;
    beat_idx_t   last_beat;
    logic        burst_last;
  } rd_stage_t;

  // ---------------------------------------------------------------------------
  // Plan FIFO
  // ---------------------------------------------------------------------------
  wr_plan_t                      head;
  logic                          plan_empty;
  logic                          plan_full;
  logic                          plan_pop;
  logic     [PlanCountWidth-1:0] plan_count;

  // No plan is taken while the front end is in reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign plan_ready_o = active_q && !plan_full;

  ctm_fifo #(
    .Depth(PlanFifoDepth),
    .Width($bits(wr_plan_t))
  ) u_plan (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (plan_valid_i && plan_ready_o),
    .push_data_i(plan_i),
    .full_o     (plan_full),
    .pop_i      (plan_pop),
    .pop_data_o (head),
    .empty_o    (plan_empty),
    .count_o    (plan_count)
  );

  // ---------------------------------------------------------------------------
  // Buffer walk
  // ---------------------------------------------------------------------------
  // The second line of an 8-beat buffer follows its first in the next clock
  // without arbitration, because the channel holds the grant for it.
  slot_t  buf_q;
  logic   half_q;
  logic   last_buf;
  beats_t beats;
  logic   two_lines;
  slot_t  slot;
  logic   step;
  logic   buf_end;

  assign last_buf  = ({1'b0, buf_q} == (head.slots - slot_count_t'(1)));
  assign beats     = (last_buf && head.pkt_last) ? head.last_beats : beats_t'(BeatsPerBuffer);
  assign two_lines = (beats > beats_t'(BeatsPerLine));
  assign slot      = head.first_slot + buf_q;

  assign req_valid_o     = !plan_empty && !half_q;
  assign req_chan_o      = node_chan(head.node);
  assign req_o.aw.addr   = buffer_addr(head.node, slot);
  assign req_o.aw.len    = burst_len_t'(beats - beats_t'(1));
  assign req_o.aw.tag    = head.tag;
  assign req_o.two_lines = two_lines;

  assign step     = half_q || (req_valid_o && grant_i);
  assign buf_end  = step && (half_q || !two_lines);
  assign plan_pop = buf_end && last_buf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q  <= '0;
      half_q <= 1'b0;
    end else if (step) begin
      half_q <= !half_q && two_lines;
      if (buf_end) begin
        buf_q <= last_buf ? '0 : buf_q + slot_t'(1);
      end
    end
  end

  // The staging read is issued from a register, so the grant path ends here
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_rd_en_o   <= 1'b0;
      stg_rd_line_o <= '0;
    end else begin
      stg_rd_en_o   <= step;
      stg_rd_line_o <= head.stg_line + stg_line_t'({buf_q, half_q});
    end
  end

  // ---------------------------------------------------------------------------
  // Staging read pipeline and header overlay
  // ---------------------------------------------------------------------------
  rd_stage_t   stage0;
  rd_stage_t   stage1_q;
  rd_stage_t   stage2_q;
  rd_stage_t   stage3_q;
  pkt_header_t header;

  always_comb begin
    stage0.valid      = step;
    stage0.chan       = node_chan(head.node);
    stage0.tag        = head.tag;
    stage0.overlay    = head.pkt_first && (buf_q == '0) && !half_q;
    stage0.length     = head.length;
    stage0.queue      = head.queue;
    stage0.in_port    = head.in_port;
    stage0.ecn        = head.ecn;
    stage0.burst_last = half_q || !two_lines;
    if (half_q) begin
      stage0.last_beat = beat_idx_t'(beats - beats_t'(BeatsPerLine + 1));
    end else if (two_lines) begin
      stage0.last_beat = beat_idx_t'(BeatsPerLine - 1);
    end else begin
      stage0.last_beat = beat_idx_t'(beats - beats_t'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
    end else begin
      stage1_q <= stage0;
      stage2_q <= stage1_q;
      stage3_q <= stage2_q;
    end
  end

  assign header = make_header(stage3_q.length, stage3_q.queue, stage3_q.in_port, stage3_q.ecn);

  assign line_valid_o = stage3_q.valid;
  assign line_chan_o = stage3_q.chan;
  assign line_o.data       = stage3_q.overlay ?
                             {stg_rd_data_i[LineBits-1:HeaderBits], header} : stg_rd_data_i;
  assign line_o.last_beat = stage3_q.last_beat;
  assign line_o.burst_last = stage3_q.burst_last;

  // Uncorrectable staging line, the packet is poisoned at commit
  assign bad_valid_o = stage3_q.valid && stg_rd_err_i;
  assign bad_tag_o   = stage3_q.tag;

  // ---------------------------------------------------------------------------
  // Staging release and ROB registration
  // ---------------------------------------------------------------------------
  // Staging is released a clock after the last read has reached the RAM
  logic init_go;
  logic done_q;

  assign init_go = req_valid_o && grant_i && head.pkt_first && (buf_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q       <= 1'b0;
      stg_done_o   <= 1'b0;
      init_valid_o <= 1'b0;
      init_o       <= '0;
    end else begin
      done_q       <= plan_pop && head.pkt_last;
      stg_done_o   <= done_q;
      init_valid_o <= init_go;
      if (init_go) begin
        init_o.tag   <= head.tag;
        init_o.cells <= pkt_cells(head.length);
        init_o.queue <= head.queue;
        init_o.seq   <= head.seq;
        init_o.node  <= head.node;
        init_o.slot  <= head.first_slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic unused_count;
  assign unused_count = ^plan_count;

  `CTM_ASSERT(front_plan_held, plan_valid_i && !plan_ready_o |=> plan_valid_i && $stable(plan_i))
  logic head_in_node;

  assign head_in_node = (head.slots != '0) &&
                        ({1'b0, head.first_slot} + head.slots <= slot_count_t'(SlotsPerNode));

  `CTM_ASSERT(front_plan_slots, !plan_empty |-> head_in_node)
  `CTM_ASSERT(
      front_plan_beats,
      !plan_empty |-> (head.last_beats != '0) && (head.last_beats <= beats_t'(BeatsPerBuffer)))
  `CTM_ASSERT(front_plan_full_beats,
              !plan_empty && !head.pkt_last |-> (head.last_beats == beats_t'(BeatsPerBuffer)))
  `CTM_ASSERT(front_half_continues, half_q |-> !plan_empty)
  `CTM_ASSERT(front_req_held, req_valid_o && !grant_i |=> req_valid_o && $stable(req_o))
  `CTM_ASSERT(front_no_grant_idle, grant_i |-> req_valid_o)
  `CTM_ASSERT_KNOWN(front_rd_en_known, stg_rd_en_o)
  `CTM_ASSERT_KNOWN(front_line_valid_known, line_valid_o)
  `CTM_ASSERT_KNOWN(front_bad_valid_known, bad_valid_o)

endmodule
