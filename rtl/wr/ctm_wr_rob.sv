// =============================================================================
// ctm_wr_rob.sv : commit reorder buffer in EOP order
// =============================================================================

`include "ctm_assert.svh"

module ctm_wr_rob
  import ctm_pkg::*;
  import ctm_wr_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic         [ NumPipes-1:0] init_valid_i,
  input  wr_rob_init_t [ NumPipes-1:0] init_i,
  input  logic         [ NumPipes-1:0] bad_valid_i,
  input  commit_tag_t  [ NumPipes-1:0] bad_tag_i,
  input  logic         [RespLanes-1:0] rsp_valid_i,
  input  wr_bresp_t    [RespLanes-1:0] rsp_i,
  output logic         [ NumPipes-1:0] commit_valid_o,
  output commit_t      [ NumPipes-1:0] commit_o,
  input  logic                         commit_ready_i,
  output logic                         set_valid_o,
  output node_t                        set_node_o,
  output slot_t                        set_slot_o,
  input  logic                         set_done_i,
  output logic                         err_valid_o,
  output err_evt_t                     err_o
);

  localparam int unsigned CommitLanes = NumPipes;
  localparam int unsigned BankDepth = CommitTags / 2;
  localparam int unsigned BankAddrWidth = CommitTagWidth - 1;

  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  typedef struct packed {
    queue_t     queue;
    pkt_count_t seq;
    node_t      node;
    slot_t      slot;
  } rob_info_t;

  // ---------------------------------------------------------------------------
  // Per-tag state
  // ---------------------------------------------------------------------------
  // Every tag has a count of bursts still unanswered, set from the packet's
  // cell count when its first burst is granted. The counts are flops because
  // two responses and two registrations land on arbitrary tags every clock.
  // A staging line with a double error poisons the packet like a failed
  // write, but only a failed write is logged here, because ingress has
  // already logged the check-bit error.
  logic   [CommitTags-1:0] armed_q;
  cells_t [CommitTags-1:0] remain_q;
  logic   [CommitTags-1:0] poison_q;
  logic   [CommitTags-1:0] resp_err_q;
  pipe_t  [CommitTags-1:0] owner_q;
  logic   [CommitTags-1:0] done;

  logic [  NumPipes-1:0][CommitTags-1:0] init_hit;
  logic [ RespLanes-1:0][CommitTags-1:0] rsp_hit;
  logic [  NumPipes-1:0][CommitTags-1:0] bad_hit;
  logic [CommitTags-1:0]                 rsp_err_hit;
  logic [CommitTags-1:0]                 retire_hit;

  commit_tag_t retire_q;
  commit_tag_t tag0;
  commit_tag_t tag1;
  logic        go0;
  logic        go1;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      init_hit[pipe]                   = '0;
      init_hit[pipe][init_i[pipe].tag] = init_valid_i[pipe];
      bad_hit[pipe]                    = '0;
      bad_hit[pipe][bad_tag_i[pipe]]   = bad_valid_i[pipe];
    end
    rsp_err_hit = '0;
    for (int unsigned lane = 0; lane < RespLanes; lane++) begin
      rsp_hit[lane] = '0;
      rsp_hit[lane][rsp_i[lane].tag] = rsp_valid_i[lane];
      rsp_err_hit = rsp_err_hit | (rsp_hit[lane] & {CommitTags{rsp_i[lane].err}});
    end
    retire_hit       = '0;
    retire_hit[tag0] = go0;
    retire_hit[tag1] = go1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= '0;
      remain_q   <= '0;
      poison_q   <= '0;
      resp_err_q <= '0;
      owner_q    <= '0;
    end else begin
      for (int unsigned tag = 0; tag < CommitTags; tag++) begin
        if (init_hit[0][tag] || init_hit[1][tag]) begin
          armed_q[tag]    <= 1'b1;
          remain_q[tag]   <= init_hit[1][tag] ? init_i[1].cells : init_i[0].cells;
          poison_q[tag]   <= 1'b0;
          resp_err_q[tag] <= 1'b0;
          owner_q[tag]    <= pipe_t'(init_hit[1][tag]);
        end else begin
          if (retire_hit[tag]) begin
            armed_q[tag] <= 1'b0;
          end
          remain_q[tag] <= remain_q[tag] - cells_t'(rsp_hit[0][tag]) - cells_t'(rsp_hit[1][tag]);
          poison_q[tag] <= poison_q[tag] || rsp_err_hit[tag] || bad_hit[0][tag] || bad_hit[1][tag];
          resp_err_q[tag] <= resp_err_q[tag] || rsp_err_hit[tag];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned tag = 0; tag < CommitTags; tag++) begin
      done[tag] = armed_q[tag] && (remain_q[tag] == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Retire, two tags per clock
  // ---------------------------------------------------------------------------
  // A poisoned packet retires only as tag0 and only once its slot bit is
  // written, so the bit is in place before the packet can be dequeued.
  // Nothing retires without commit room; the room covers the two clocks from
  // here to commit_o.
  logic set_read;
  logic set_read_q;
  logic set_valid_q;
  logic marked_q;

  assign tag0 = retire_q;
  assign tag1 = retire_q + commit_tag_t'(1);
  assign go0  = done[tag0] && commit_ready_i && (!poison_q[tag0] || marked_q);
  assign go1  = go0 && done[tag1] && !poison_q[tag1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= '0;
    end else begin
      retire_q <= retire_q + commit_tag_t'(go0) + commit_tag_t'(go1);
    end
  end

  // ---------------------------------------------------------------------------
  // Packet information, banked by pipe and tag parity
  // ---------------------------------------------------------------------------
  // Lane 0 and lane 1 always hold tags of opposite parity, so each bank is
  // read once per clock.
  bank_addr_t                     even_addr;
  bank_addr_t                     odd_addr;
  rob_info_t  [NumPipes-1:0][1:0] bank_rd;

  assign even_addr = tag0[0] ? tag1[CommitTagWidth-1:1] : tag0[CommitTagWidth-1:1];
  assign odd_addr  = tag0[0] ? tag0[CommitTagWidth-1:1] : tag1[CommitTagWidth-1:1];

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      rob_info_t  wr_info;
      logic       wr_en;
      bank_addr_t rd_addr;

      assign wr_en         = init_valid_i[pipe] && (init_i[pipe].tag[0] == 1'(parity));
      assign wr_info.queue = init_i[pipe].queue;
      assign wr_info.seq   = init_i[pipe].seq;
      assign wr_info.node  = init_i[pipe].node;
      assign wr_info.slot  = init_i[pipe].slot;
      assign rd_addr       = (parity == 0) ? even_addr : odd_addr;

      ctm_ram_1r1w #(
        .Depth(BankDepth),
        .Width($bits(rob_info_t))
      ) u_info (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(init_i[pipe].tag[CommitTagWidth-1:1]),
        .wr_data_i(wr_info),
        .rd_en_i  (go0 || set_read),
        .rd_addr_i(rd_addr),
        .rd_data_o(bank_rd[pipe][parity])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Slot bit of a poisoned tag0
  // ---------------------------------------------------------------------------
  // The packet's first buffer is read from the information banks while tag0
  // waits, which leaves their read port free because go0 is low.
  node_t set_node;
  slot_t set_slot;

  assign set_read = done[tag0] && poison_q[tag0] && !set_read_q && !set_valid_q && !marked_q;
  assign set_node = bank_rd[owner_q[tag0]][tag0[0]].node;
  assign set_slot = bank_rd[owner_q[tag0]][tag0[0]].slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_read_q  <= 1'b0;
      set_valid_q <= 1'b0;
      marked_q    <= 1'b0;
    end else begin
      set_read_q <= set_read;
      if (set_read_q) begin
        set_valid_q <= 1'b1;
      end else if (set_done_i) begin
        set_valid_q <= 1'b0;
      end
      if (set_done_i) begin
        marked_q <= 1'b1;
      end else if (go0) begin
        marked_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_read_q) begin
      set_node_o <= set_node;
      set_slot_o <= set_slot;
    end
  end

  assign set_valid_o = set_valid_q;

  // ---------------------------------------------------------------------------
  // Commit and error outputs
  // ---------------------------------------------------------------------------
  logic      [CommitLanes-1:0] lane_valid_q;
  pipe_t     [CommitLanes-1:0] lane_owner_q;
  logic      [CommitLanes-1:0] lane_parity_q;
  logic      [CommitLanes-1:0] lane_poison_q;
  logic      [CommitLanes-1:0] lane_resp_err_q;
  rob_info_t [CommitLanes-1:0] lane_info;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q    <= '0;
      lane_owner_q    <= '0;
      lane_parity_q   <= '0;
      lane_poison_q   <= '0;
      lane_resp_err_q <= '0;
    end else begin
      lane_valid_q    <= {go1, go0};
      lane_owner_q    <= {owner_q[tag1], owner_q[tag0]};
      lane_parity_q   <= {tag1[0], tag0[0]};
      lane_poison_q   <= {go1 && poison_q[tag1], go0 && poison_q[tag0]};
      lane_resp_err_q <= {go1 && resp_err_q[tag1], go0 && resp_err_q[tag0]};
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < CommitLanes; lane++) begin
      lane_info[lane] = bank_rd[lane_owner_q[lane]][lane_parity_q[lane]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_o <= '0;
      commit_o       <= '0;
      err_valid_o    <= 1'b0;
      err_o          <= '0;
    end else begin
      commit_valid_o <= lane_valid_q;
      for (int unsigned lane = 0; lane < CommitLanes; lane++) begin
        if (lane_valid_q[lane]) begin
          commit_o[lane].queue <= lane_info[lane].queue;
          commit_o[lane].seq   <= lane_info[lane].seq;
        end
      end
      err_valid_o <= lane_resp_err_q[0];
      if (lane_poison_q[0]) begin
        err_o.code  <= ErrWriteResp;
        err_o.unit  <= UnitWr;
        err_o.queue <= lane_info[0].queue;
        err_o.node  <= lane_info[0].node;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CTM_ASSERT(rob_init_free_tag, init_valid_i[0] |-> !armed_q[init_i[0].tag])
  `CTM_ASSERT(rob_init_free_tag1, init_valid_i[1] |-> !armed_q[init_i[1].tag])
  `CTM_ASSERT(rob_init_distinct, &init_valid_i |-> (init_i[0].tag != init_i[1].tag))
  `CTM_ASSERT(rob_init_cells, init_valid_i[0] |-> (init_i[0].cells != '0))
  `CTM_ASSERT(rob_init_cells1, init_valid_i[1] |-> (init_i[1].cells != '0))
  `CTM_ASSERT(rob_rsp_armed,
              rsp_valid_i[0] |-> armed_q[rsp_i[0].tag] && (remain_q[rsp_i[0].tag] != '0))
  `CTM_ASSERT(rob_rsp_armed1,
              rsp_valid_i[1] |-> armed_q[rsp_i[1].tag] && (remain_q[rsp_i[1].tag] != '0))
  `CTM_ASSERT(
      rob_rsp_no_underflow,
      &rsp_valid_i && (rsp_i[0].tag == rsp_i[1].tag) |-> (remain_q[rsp_i[0].tag] >= cells_t'(2)))
  `CTM_ASSERT(rob_rsp_not_init,
              rsp_valid_i[0] && init_valid_i[0] |-> (rsp_i[0].tag != init_i[0].tag))
  `CTM_ASSERT(rob_poison_lane0, !lane_poison_q[1])
  `CTM_ASSERT(rob_poison_marked, go0 && poison_q[tag0] |-> marked_q)
  `CTM_ASSERT(rob_set_one_tag, set_read |-> !go0)
  `CTM_ASSERT(rob_set_done_valid, set_done_i |-> set_valid_q)
  `CTM_ASSERT(rob_set_stable, set_valid_q && !set_done_i |=> set_valid_q && $stable
                              ({set_node_o, set_slot_o}))
  `CTM_ASSERT(rob_resp_err_poisons, (lane_resp_err_q & ~lane_poison_q) == '0)
  `CTM_ASSERT(rob_bad_armed,
              bad_valid_i[0] |-> armed_q[bad_tag_i[0]] && (remain_q[bad_tag_i[0]] != '0))
  `CTM_ASSERT(rob_bad_armed1,
              bad_valid_i[1] |-> armed_q[bad_tag_i[1]] && (remain_q[bad_tag_i[1]] != '0))
  `CTM_ASSERT(rob_lanes_in_order, commit_valid_o[1] |-> commit_valid_o[0])
  `CTM_ASSERT_KNOWN(rob_commit_known, commit_valid_o)
  `CTM_ASSERT_KNOWN(rob_set_known, set_valid_o)

  `CTM_COVER(rob_cover_two_commits, go1)
  `CTM_COVER(rob_cover_commit_held, done[tag0] && !commit_ready_i)
  `CTM_COVER(rob_cover_poison_split, go0 && done[tag1] && poison_q[tag1])
  `CTM_COVER(rob_cover_poison_held, done[tag0] && poison_q[tag0] && !marked_q && commit_ready_i)
  `CTM_COVER(rob_cover_same_tag_rsp, &rsp_valid_i && (rsp_i[0].tag == rsp_i[1].tag))

endmodule
