// =============================================================================
// ctm_qm_link.sv : link memory, sixteen banks with SECDED
// =============================================================================

`include "ctm_assert.svh"

module ctm_qm_link
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Enqueue writes
  input  logic        [EnqLanes-1:0] wr_valid_i,
  input  qm_link_wr_t [EnqLanes-1:0] wr_i,
  output logic                       wr_ready_o,

  // Dequeue reads
  input  logic        [NumPipes-1:0] rd_valid_i,
  input  node_t       [NumPipes-1:0] rd_node_i,
  output logic        [NumPipes-1:0] rd_ready_o,
  output logic        [NumPipes-1:0] rsp_valid_o,
  output qm_lnk_rsp_t [NumPipes-1:0] rsp_o,

  // Free stack access, one port per channel group
  input  logic         [StackPorts-1:0] aux_req_valid_i,
  input  lnk_aux_req_t [StackPorts-1:0] aux_req_i,
  output logic         [StackPorts-1:0] aux_req_ready_o,
  output logic         [StackPorts-1:0] aux_rsp_valid_o,
  output lnk_aux_rsp_t [StackPorts-1:0] aux_rsp_o,

  // Scrub
  input  logic  scrub_req_valid_i,
  input  node_t scrub_req_node_i,
  output logic  scrub_req_ready_o,

  // Errors: scrub, then each free stack port
  output logic     [LinkErrSources-1:0] err_valid_o,
  output err_evt_t [LinkErrSources-1:0] err_o
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned ReqAux = NumPipes;
  localparam int unsigned ReqScrub = NumPipes + StackPorts;
  localparam int unsigned NumReq = ReqScrub + 1;
  localparam int unsigned PushPorts = EnqLanes + 1;
  localparam int unsigned PushMaint = EnqLanes;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned LinkParityWidth = ctm_secded_pkg::parity_width(LinkEntryWidth);
  localparam int unsigned CodeWidth = LinkEntryWidth + LinkParityWidth + 1;

  typedef logic [CodeWidth-1:0] code_t;

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  // Nothing is accepted until the clock after reset ends
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  logic  [NumReq-1:0] req_valid;
  node_t [NumReq-1:0] req_node;
  logic  [NumReq-1:0] req_grant;
  logic               scrub_room;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      req_valid[pipe] = rd_valid_i[pipe];
      req_node[pipe]  = rd_node_i[pipe];
    end
    for (int unsigned port = 0; port < StackPorts; port++) begin
      req_valid[ReqAux+port] = aux_req_valid_i[port] && !aux_req_i[port].write;
      req_node[ReqAux+port]  = aux_req_i[port].node;
    end
    req_valid[ReqScrub] = scrub_req_valid_i && scrub_room;
    req_node[ReqScrub]  = scrub_req_node_i;
    if (!active_q) begin
      req_valid = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic        [NumChannels-1:0]                bank_rd_en;
  logic        [NumChannels-1:0][   NumReq-1:0] bank_grant;
  logic        [NumChannels-1:0]                bank_fwd_hit;
  link_entry_t [NumChannels-1:0]                bank_fwd_entry;
  code_t       [NumChannels-1:0]                bank_code;
  logic        [NumChannels-1:0]                bank_queue_room;
  logic        [NumChannels-1:0][PushPorts-1:0] bank_push;
  logic        [NumChannels-1:0]                bank_room;
  logic        [NumChannels-1:0]                prio_q;

  logic        [ StackPorts-1:0] aux_wr_go;
  logic        [ StackPorts-1:0] aux_bank_room;
  link_entry_t [ StackPorts-1:0] aux_wr_entry;
  logic        [NumChannels-1:0] stack_wr;
  logic                          scrub_wr_go;
  node_t                         scrub_wr_node;
  link_entry_t                   scrub_wr_entry;

  always_comb begin
    for (int unsigned port = 0; port < StackPorts; port++) begin
      aux_wr_entry[port]      = '0;
      aux_wr_entry[port].next = aux_req_i[port].next;
    end
  end

  for (genvar bank = 0; bank < NumChannels; bank++) begin : g_bank
    logic        [   NumReq-1:0] want;
    node_index_t                 rd_index;
    node_index_t [PushPorts-1:0] push_index;
    link_entry_t [PushPorts-1:0] push_entry;

    always_comb begin
      for (int unsigned req = 0; req < NumReq; req++) begin
        want[req] = req_valid[req] && (node_chan(req_node[req]) == chan_t'(bank));
      end
    end

    // Dequeue pipes alternate on a shared bank, then free stack, then scrub.
    // A bank belongs to one stack port, so at most one stack read wants it.
    always_comb begin
      bank_grant[bank] = '0;
      if (want[0] && want[1]) begin
        bank_grant[bank][0] = !prio_q[bank];
        bank_grant[bank][1] = prio_q[bank];
      end else if (want[0]) begin
        bank_grant[bank][0] = 1'b1;
      end else if (want[1]) begin
        bank_grant[bank][1] = 1'b1;
      end else if (want[ReqAux+:StackPorts] != '0) begin
        bank_grant[bank][ReqAux+:StackPorts] = want[ReqAux+:StackPorts];
      end else if (want[ReqScrub]) begin
        bank_grant[bank][ReqScrub] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prio_q[bank] <= 1'b0;
      end else if (want[0] && want[1]) begin
        prio_q[bank] <= !prio_q[bank];
      end
    end

    always_comb begin
      rd_index = '0;
      for (int unsigned req = 0; req < NumReq; req++) begin
        if (bank_grant[bank][req]) begin
          rd_index = node_index(req_node[req]);
        end
      end
    end

    assign bank_rd_en[bank] = |bank_grant[bank];
    assign bank_room[bank]  = active_q && bank_queue_room[bank];

    // Push ports: two enqueue lanes, then free stack or scrub rewrite
    always_comb begin
      for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
        bank_push[bank][lane] = wr_valid_i[lane] && (node_chan(wr_i[lane].node) == chan_t'(bank));
        push_index[lane]      = node_index(wr_i[lane].node);
        push_entry[lane]      = wr_i[lane].entry;
      end
      bank_push[bank][PushMaint] = 1'b0;
      push_index[PushMaint]      = node_index(scrub_wr_node);
      push_entry[PushMaint]      = scrub_wr_entry;
      for (int unsigned port = 0; port < StackPorts; port++) begin
        if (aux_wr_go[port] && (node_chan(aux_req_i[port].node) == chan_t'(bank))) begin
          push_index[PushMaint] = node_index(aux_req_i[port].node);
          push_entry[PushMaint] = aux_wr_entry[port];
        end
      end
      if (stack_wr[bank]) begin
        bank_push[bank][PushMaint] = 1'b1;
      end else if (scrub_wr_go && (node_chan(scrub_wr_node) == chan_t'(bank))) begin
        bank_push[bank][PushMaint] = 1'b1;
        push_index[PushMaint]      = node_index(scrub_wr_node);
        push_entry[PushMaint]      = scrub_wr_entry;
      end
    end

    ctm_qm_link_bank #(
      .PushPorts (PushPorts),
      .QueueDepth(QueueDepth)
    ) u_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(bank_push[bank]),
      .push_index_i(push_index),
      .push_entry_i(push_entry),
      .room_o      (bank_queue_room[bank]),
      .rd_en_i     (bank_rd_en[bank]),
      .rd_index_i  (rd_index),
      .fwd_hit_o   (bank_fwd_hit[bank]),
      .fwd_entry_o (bank_fwd_entry[bank]),
      .rd_code_o   (bank_code[bank])
    );

    `CTM_ASSERT(link_bank_one_read, $onehot0(bank_grant[bank]))
  end

  always_comb begin
    req_grant = '0;
    for (int unsigned bank = 0; bank < NumChannels; bank++) begin
      req_grant |= bank_grant[bank];
    end
  end

  always_comb begin
    stack_wr = '0;
    for (int unsigned port = 0; port < StackPorts; port++) begin
      aux_bank_room[port]   = bank_room[node_chan(aux_req_i[port].node)];
      aux_wr_go[port]       = aux_req_valid_i[port] && aux_req_i[port].write && aux_bank_room[port];
      aux_req_ready_o[port] = aux_req_i[port].write ? aux_bank_room[port] : req_grant[ReqAux+port];
      if (aux_wr_go[port]) begin
        stack_wr[node_chan(aux_req_i[port].node)] = 1'b1;
      end
    end
  end

  assign wr_ready_o        = &bank_room;
  assign rd_ready_o        = req_grant[NumPipes-1:0];
  assign scrub_req_ready_o = req_grant[ReqScrub];

  // ---------------------------------------------------------------------------
  // Read return, fixed latency, one decoder per requester
  // ---------------------------------------------------------------------------
  logic        [NumReq-1:0] s1_valid_q;
  logic        [NumReq-1:0] s2_valid_q;
  logic        [NumReq-1:0] s3_valid_q;
  node_t       [NumReq-1:0] s3_node_q;
  link_entry_t [NumReq-1:0] s3_entry_q;
  logic        [NumReq-1:0] s3_single_q;
  logic        [NumReq-1:0] s3_double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= '0;
      s2_valid_q <= '0;
      s3_valid_q <= '0;
    end else begin
      s1_valid_q <= req_grant;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  for (genvar req = 0; req < NumReq; req++) begin : g_req
    node_t       s1_node_q;
    logic        s1_hit_q;
    link_entry_t s1_entry_q;
    node_t       s2_node_q;
    logic        s2_hit_q;
    link_entry_t s2_entry_q;
    link_entry_t dec_entry;
    logic        dec_single;
    logic        dec_double;

    always_ff @(posedge clk_i) begin
      s1_node_q        <= req_node[req];
      s1_hit_q         <= bank_fwd_hit[node_chan(req_node[req])];
      s1_entry_q       <= bank_fwd_entry[node_chan(req_node[req])];
      s2_node_q        <= s1_node_q;
      s2_hit_q         <= s1_hit_q;
      s2_entry_q       <= s1_entry_q;
      s3_node_q[req]   <= s2_node_q;
      s3_entry_q[req]  <= s2_hit_q ? s2_entry_q : dec_entry;
      s3_single_q[req] <= !s2_hit_q && dec_single;
      s3_double_q[req] <= !s2_hit_q && dec_double;
    end

    ctm_secded_dec #(
      .DataWidth(LinkEntryWidth)
    ) u_dec (
      .code_i      (bank_code[node_chan(s2_node_q)]),
      .data_o      (dec_entry),
      .err_single_o(dec_single),
      .err_double_o(dec_double)
    );
  end

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_rsp
    assign rsp_valid_o[pipe]      = s3_valid_q[pipe];
    assign rsp_o[pipe].entry      = s3_entry_q[pipe];
    assign rsp_o[pipe].err_single = s3_single_q[pipe];
    assign rsp_o[pipe].err_double = s3_double_q[pipe];
  end

  for (genvar port = 0; port < StackPorts; port++) begin : g_aux_rsp
    assign aux_rsp_valid_o[port]      = s3_valid_q[ReqAux+port];
    assign aux_rsp_o[port].next       = s3_entry_q[ReqAux+port].next;
    assign aux_rsp_o[port].err_double = s3_double_q[ReqAux+port];
  end

  // ---------------------------------------------------------------------------
  // Scrub
  // ---------------------------------------------------------------------------
  // A corrected word is written back only if no enqueue or free stack write
  // to the node was queued in or after the clock of its read, so a newer
  // entry is never overwritten.
  localparam int unsigned ScrubOwners = EnqLanes + StackPorts;

  logic  [ScrubOwners-1:0] owner_valid;
  node_t [ScrubOwners-1:0] owner_node;
  logic                    scrub_ret_valid;
  node_t                   scrub_ret_node;
  logic                    fix_valid;
  chan_t                   fix_chan;

  // verilator lint_off UNUSEDSIGNAL
  logic scrub_kept;
  logic fix_parts;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int unsigned lane = 0; lane < EnqLanes; lane++) begin
      owner_valid[lane] = wr_valid_i[lane];
      owner_node[lane]  = wr_i[lane].node;
    end
    for (int unsigned port = 0; port < StackPorts; port++) begin
      owner_valid[EnqLanes+port] = aux_wr_go[port];
      owner_node[EnqLanes+port]  = aux_req_i[port].node;
    end
  end

  ctm_qm_fix_queue #(
    .key_t  (node_t),
    .data_t (link_entry_t),
    .Parts  (1),
    .Writers(ScrubOwners),
    .Latency(3),
    .Depth  (4)
  ) u_fix_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_valid_i  (owner_valid),
    .wr_key_i    (owner_node),
    .wr_parts_i  ('1),
    .rd_room_o   (scrub_room),
    .rd_fire_i   (req_grant[ReqScrub]),
    .rd_key_i    (scrub_req_node_i),
    .ret_valid_o (scrub_ret_valid),
    .ret_key_o   (scrub_ret_node),
    .ret_parts_i (s3_single_q[ReqScrub]),
    .ret_data_i  (s3_entry_q[ReqScrub]),
    .ret_kept_o  (scrub_kept),
    .head_valid_o(fix_valid),
    .head_key_o  (scrub_wr_node),
    .head_data_o (scrub_wr_entry),
    .head_parts_o(fix_parts),
    .head_done_i (scrub_wr_go)
  );

  assign fix_chan    = node_chan(scrub_wr_node);
  assign scrub_wr_go = fix_valid && bank_room[fix_chan] && !stack_wr[fix_chan];

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  for (genvar source = 0; source < LinkErrSources; source++) begin : g_err
    localparam int unsigned Req = (source == 0) ? ReqScrub : ReqAux + source - 1;

    assign err_valid_o[source] = s3_valid_q[Req] && (s3_single_q[Req] || s3_double_q[Req]);
    assign err_o[source].code = s3_double_q[Req] ? ErrEccDouble : ErrEccSingle;
    assign err_o[source].unit = UnitQm;
    assign err_o[source].queue = (!s3_double_q[Req] && s3_entry_q[Req].owner_valid) ?
                                 s3_entry_q[Req].owner : '0;
    assign err_o[source].node = s3_node_q[Req];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // No two stack ports address one bank in a clock, and a stack read never
  // takes a bank that a dequeue read wants
  logic stack_bank_shared;
  logic stack_rd_over_dequeue;

  always_comb begin
    stack_bank_shared     = 1'b0;
    stack_rd_over_dequeue = 1'b0;
    for (int unsigned port = 0; port < StackPorts; port++) begin
      for (int unsigned other = port + 1; other < StackPorts; other++) begin
        stack_bank_shared |= aux_req_valid_i[port] && aux_req_valid_i[other] &&
            (node_chan(aux_req_i[port].node) == node_chan(aux_req_i[other].node));
      end
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        stack_rd_over_dequeue |= req_grant[ReqAux+port] && req_valid[pipe] &&
            (node_chan(req_node[pipe]) == node_chan(aux_req_i[port].node));
      end
    end
  end

  `CTM_ASSERT(link_enq_write_ready, (wr_valid_i != '0) |-> wr_ready_o)
  `CTM_ASSERT(link_rd_hold, (rd_valid_i[0] && !rd_ready_o[0]) |=> rd_valid_i[0])
  `CTM_ASSERT(link_one_grant_per_bank, $onehot0(bank_grant[node_chan(rd_node_i[0])]))
  `CTM_ASSERT(link_stack_one_per_bank, !stack_bank_shared)
  `CTM_ASSERT(link_stack_after_dequeue, !stack_rd_over_dequeue)
  `CTM_COVER(link_stack_ports_same_clock, $countones(aux_req_valid_i & aux_req_ready_o) > 1)
  `CTM_ASSERT(link_scrub_return, scrub_ret_valid == s3_valid_q[ReqScrub])
  `CTM_ASSERT(link_scrub_node, scrub_ret_valid |-> (s3_node_q[ReqScrub] == scrub_ret_node))
  `CTM_COVER(link_scrub_fix, scrub_wr_go)
  `CTM_ASSERT_KNOWN(link_wr_valid_known, wr_valid_i)
  `CTM_ASSERT_KNOWN(link_rd_valid_known, rd_valid_i)
  `CTM_ASSERT_KNOWN(link_aux_valid_known, aux_req_valid_i)

endmodule
