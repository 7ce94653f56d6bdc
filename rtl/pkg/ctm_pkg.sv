// =============================================================================
// ctm_pkg.sv : shared types, transactions and register map
// =============================================================================

package ctm_pkg;

  import ctm_cfg_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned NumPipes = 2;
  localparam int unsigned NumPorts = 4;
  localparam int unsigned NumClasses = 8;
  localparam int unsigned NumGroups = NumPorts * NumClasses;
  localparam int unsigned NumChannels = 16;
  localparam int unsigned PipeWidth = 1;
  localparam int unsigned PortWidth = 2;
  localparam int unsigned ClassWidth = 3;
  localparam int unsigned ChanWidth = 4;
  localparam int unsigned QueueWidth = PortWidth + ClassWidth + QueueIndexWidth;
  localparam int unsigned NumQueues = 1 << QueueWidth;
  localparam int unsigned PipeQueueWidth = QueueWidth - 1;
  localparam int unsigned NodeWidth = ChanWidth + NodeIndexWidth;
  localparam int unsigned NodesPerChan = 1 << NodeIndexWidth;
  localparam int unsigned NumNodes = 1 << NodeWidth;
  localparam int unsigned NodeCountWidth = NodeWidth + 1;

  localparam int unsigned SlotsPerNode = 8;
  localparam int unsigned SlotWidth = 3;
  localparam int unsigned BufferBytes = 256;
  localparam int unsigned BeatBits = 256;
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned BeatsPerBuffer = 8;
  localparam int unsigned LineBits = 1024;
  localparam int unsigned LineBytes = 128;
  localparam int unsigned BeatsPerLine = 4;
  localparam int unsigned HeaderBytes = 16;
  localparam int unsigned WireOverhead = 20;
  localparam int unsigned ShapeRateWidth = 22;
  localparam int unsigned ShapeBurstWidth = 20;

  localparam int unsigned MaxPacketBytes = 9216;
  localparam int unsigned LenWidth = 14;
  localparam int unsigned MaxCells = 37;
  localparam int unsigned CellWidth = 6;
  localparam int unsigned MaxNodesPerPkt = 6;
  localparam int unsigned NodeResWidth = 3;

  localparam int unsigned BufCountWidth = NodeWidth + SlotWidth + 1;
  localparam int unsigned PktCountWidth = NodeWidth + SlotWidth + 1;
  localparam int unsigned CumBytesWidth = 17;
  localparam int unsigned CumCellsWidth = 9;
  localparam int unsigned ChargeWidth = 16;
  localparam int unsigned OpChargeWidth = 20;
  localparam int unsigned DeficitWidth = 20;
  localparam int unsigned QuantumWidth = 18;
  localparam int unsigned CorrWidth = 16;
  localparam int unsigned MaxPktsPerOp = 32;
  localparam int unsigned OpPktsWidth = 6;

  // ---------------------------------------------------------------------------
  // Staging, write and read paths
  // ---------------------------------------------------------------------------
  localparam int unsigned StageLines = 512;
  localparam int unsigned StageLineWidth = 9;
  localparam int unsigned StageReadLatency = 2;
  localparam int unsigned CommitTags = 512;
  localparam int unsigned CommitTagWidth = 9;
  localparam int unsigned WriteOutstanding = 16;
  localparam int unsigned ReadsInFlight = 256;
  localparam int unsigned ReorderSlots = 512;
  localparam int unsigned ReorderSlotWidth = 9;
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = 32;
  localparam int unsigned AxiLenWidth = 8;
  localparam logic [2:0] AxiSize32 = 3'd5;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam int unsigned PoisonCodeWidth = 13;
  localparam int unsigned PoisonWrLanes = 3;

  // ---------------------------------------------------------------------------
  // Stream sideband
  // ---------------------------------------------------------------------------
  localparam int unsigned TuserInWidth = QueueWidth + PortWidth + 2;
  localparam int unsigned TuserOutWidth = QueueWidth + 2;
  localparam int unsigned TkeepWidth = LineBytes;

  // ---------------------------------------------------------------------------
  // Scalar types
  // ---------------------------------------------------------------------------
  typedef logic [QueueWidth-1:0] queue_t;
  typedef logic [NodeWidth-1:0] node_t;
  typedef logic [NodeIndexWidth-1:0] node_index_t;
  typedef logic [PortWidth-1:0] port_t;
  typedef logic [ClassWidth-1:0] class_t;
  typedef logic [ChanWidth-1:0] chan_t;
  typedef logic [PipeWidth-1:0] pipe_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [3:0] slot_count_t;
  typedef logic [3:0] beats_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [CellWidth-1:0] cells_t;
  typedef logic [NodeResWidth-1:0] node_res_t;
  typedef logic [NodeCountWidth-1:0] node_count_t;
  typedef logic [BufCountWidth-1:0] buf_count_t;
  typedef logic [PktCountWidth-1:0] pkt_count_t;
  typedef logic [StageLineWidth-1:0] stg_line_t;
  typedef logic [CommitTagWidth-1:0] commit_tag_t;
  typedef logic [ChargeWidth-1:0] charge_t;
  typedef logic [OpChargeWidth-1:0] op_charge_t;
  typedef logic [OpPktsWidth-1:0] op_pkts_t;
  typedef logic [DeficitWidth-1:0] deficit_t;
  typedef logic [QuantumWidth-1:0] quantum_t;
  typedef logic [ChanAddrWidth-1:0] chan_addr_t;
  typedef logic [AxiIdWidth-1:0] axi_id_t;
  typedef logic [LineBits-1:0] line_t;

  // ---------------------------------------------------------------------------
  // Queue identifier fields
  // ---------------------------------------------------------------------------
  function automatic port_t queue_port(queue_t queue);
    return queue[QueueWidth-1-:PortWidth];
  endfunction

  function automatic class_t queue_class(queue_t queue);
    return queue[QueueIndexWidth+:ClassWidth];
  endfunction

  function automatic pipe_t queue_pipe(queue_t queue);
    return queue[QueueWidth-1];
  endfunction

  function automatic logic [4:0] group_index(port_t port, class_t cls);
    return {port, cls};
  endfunction

  function automatic chan_t node_chan(node_t node);
    return node[NodeWidth-1-:ChanWidth];
  endfunction

  function automatic node_index_t node_index(node_t node);
    return node[NodeIndexWidth-1:0];
  endfunction

  function automatic chan_addr_t buffer_addr(node_t node, slot_t slot);
    return chan_addr_t'({node_index(node), slot, 8'h00});
  endfunction

  // Buffers for a packet of the given length, header included
  function automatic cells_t pkt_cells(len_t length);
    logic [LenWidth:0] stored;
    stored = {1'b0, length} + (LenWidth + 1)'(HeaderBytes + BufferBytes - 1);
    return cells_t'(stored >> 8);
  endfunction

  // Beats of the last buffer, 1 to 8
  function automatic beats_t pkt_last_beats(len_t length);
    logic [LenWidth:0] stored;
    logic [       7:0] tail;
    stored = {1'b0, length} + (LenWidth + 1)'(HeaderBytes);
    tail   = stored[7:0] - 8'd1;
    return beats_t'({1'b0, tail[7:5]} + 4'd1);
  endfunction

  // Worst-case nodes for a packet: one more than its buffers over eight
  function automatic node_res_t pkt_node_reserve(cells_t cells);
    logic [CellWidth:0] rounded;
    rounded = {1'b0, cells} + (CellWidth + 1)'(SlotsPerNode - 1);
    return node_res_t'(rounded >> SlotWidth) + node_res_t'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Packet header in memory, bytes 0 to 15 of the first buffer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [63:0] zero;
    logic [15:0] check;
    logic [7:0]  pad;
    logic        ecn;
    logic [4:0]  rsvd;
    port_t       in_port;
    logic [15:0] queue;
    logic [15:0] length;
  } pkt_header_t;

  function automatic logic [15:0] header_check(len_t length, queue_t queue, port_t in_port,
                                               logic ecn);
    return 16'hC7A5 ^ 16'(length) ^ {16'(queue)} ^ {8'h00, ecn, 5'd0, in_port};
  endfunction

  function automatic pkt_header_t make_header(len_t length, queue_t queue, port_t in_port,
                                              logic ecn);
    pkt_header_t header;
    header         = '0;
    header.length  = 16'(length);
    header.queue   = 16'(queue);
    header.in_port = in_port;
    header.ecn     = ecn;
    header.check   = header_check(length, queue, in_port, ecn);
    return header;
  endfunction

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    DropNone       = 3'd0,
    DropShared     = 3'd1,
    DropHeadroom   = 3'd2,
    DropNodes      = 3'd3,
    DropQuarantine = 3'd4,
    DropFlush      = 3'd5
  } drop_reason_e;

  // Part of a queue's charge that an admitted packet is counted in
  typedef enum logic [1:0] {
    ChargeReserve  = 2'd0,
    ChargeShared   = 2'd1,
    ChargeHeadroom = 2'd2
  } charge_kind_e;

  // ctm_ing to ctm_adm, once per good packet at EOP
  typedef struct packed {
    logic      ect;
    queue_t    queue;
    port_t     in_port;
    len_t      length;
    cells_t    cells;
    stg_line_t stg_line;
  } adm_req_t;

  // ctm_adm to ctm_ing (own pipe) and to ctm_qm enqueue, in EOP order
  typedef struct packed {
    logic         accept;
    logic         ecn;
    drop_reason_e reason;
    pipe_t        pipe;
    queue_t       queue;
    port_t        in_port;
    len_t         length;
    cells_t       cells;
    node_res_t    nodes;
    stg_line_t    stg_line;
  } adm_res_t;

  // ctm_egr to ctm_adm after a packet's last beat
  typedef struct packed {
    queue_t queue;
    port_t  in_port;
    cells_t cells;
  } adm_rel_t;

  // Quarantine set or clear of one queue, from recovery
  typedef struct packed {
    logic   valid;
    queue_t queue;
    logic   set;
  } quar_t;

  // Return of a flushed queue's whole charge, from recovery
  typedef struct packed {
    logic   valid;
    queue_t queue;
  } flush_ret_t;

  // One admission outcome for the per-queue counters, per decision lane
  typedef struct packed {
    logic   valid;
    queue_t queue;
    len_t   length;
    logic   admitted;
    logic   dropped;
    logic   marked;
  } cnt_evt_t;

  // Admission status registers
  typedef struct packed {
    logic [31:0]          loss_drops;
    logic [31:0]          quar_drops;
    logic [31:0]          ecn_marks;
    logic [NumGroups-1:0] xoff;
  } adm_stat_t;

  // ---------------------------------------------------------------------------
  // Link memory entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    node_t                        next;
    logic                         owner_valid;
    queue_t                       owner;
    logic [SlotsPerNode-1:0]      ami;
    slot_count_t                  fill;
    logic [CumBytesWidth-1:0]     cum_bytes;
    logic [CumCellsWidth-1:0]     cum_cells;
    logic [SlotsPerNode-1:0][2:0] last_beats;
    port_t [SlotsPerNode-1:0]     in_port;
  } link_entry_t;

  localparam int unsigned LinkEntryWidth = $bits(link_entry_t);

  // ctm_bufm free-stack access to link memory (next field only). Stack port
  // p serves the channels whose number modulo StackPorts is p.
  localparam int unsigned StackPorts = 2;

  typedef struct packed {
    logic  write;
    node_t node;
    node_t next;
  } lnk_aux_req_t;

  typedef struct packed {
    node_t next;
    logic  err_double;
  } lnk_aux_rsp_t;

  // ---------------------------------------------------------------------------
  // Write path
  // ---------------------------------------------------------------------------
  // ctm_qm to ctm_wr, one record per node touched by a packet, per ingress pipe
  typedef struct packed {
    node_t       node;
    slot_t       first_slot;
    slot_count_t slots;
    beats_t      last_beats;
    stg_line_t   stg_line;
    logic        pkt_first;
    logic        pkt_last;
    commit_tag_t tag;
    queue_t      queue;
    port_t       in_port;
    len_t        length;
    logic        ecn;
    pkt_count_t  seq;
  } wr_plan_t;

  // ctm_wr to ctm_qm, in EOP order, seq is the linked count after the packet
  typedef struct packed {
    queue_t     queue;
    pkt_count_t seq;
  } commit_t;

  // ctm_wr to every copy of the poison bits: one node's eight slot bits,
  // SECDED coded. Lanes 0 and 1 clear newly taken nodes, lane 2 sets a bit.
  typedef logic [PoisonCodeWidth-1:0] poison_code_t;

  typedef struct packed {
    logic         valid;
    node_t        node;
    poison_code_t code;
  } poison_wr_t;

  // ---------------------------------------------------------------------------
  // Dequeue path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    queue_t   queue;
    deficit_t deficit;
  } deq_op_t;

  typedef struct packed {
    queue_t     queue;
    op_pkts_t   packets;
    op_charge_t charge;
    logic       empty;
    logic       fit_stop;
    charge_t    head_charge;
  } deq_rsp_t;

  // A marker carries only its queue; pkt_first set marks an audit marker,
  // clear a flush marker. Egress reports it once every earlier record has left.
  typedef enum logic [1:0] {
    SegData    = 2'd0,
    SegRelease = 2'd1,
    SegAbort   = 2'd2,
    SegMarker  = 2'd3
  } seg_kind_e;

  // ctm_qm to ctm_rd to ctm_egr, per egress pipe, in dequeue order
  typedef struct packed {
    seg_kind_e   kind;
    node_t       node;
    slot_t       first_slot;
    slot_count_t slots;
    beats_t      last_beats;
    logic        pkt_first;
    logic        pkt_last;
    logic        free_node;
    queue_t      queue;
    port_t       in_port;
    cells_t      cells;
    charge_t     charge;
  } seg_t;

  // ctm_rd to ctm_egr, one 1,024-bit line of a buffer, in packet order
  typedef struct packed {
    line_t data;
    logic  err;
    logic  buf_last;
  } rd_line_t;

  // ctm_egr to ctm_sch, exact length minus charge
  typedef struct packed {
    queue_t                      queue;
    logic signed [CorrWidth-1:0] delta;
  } deficit_cor_t;

  // ---------------------------------------------------------------------------
  // AXI4 channel payloads (size is always 32 bytes, burst always INCR)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    axi_id_t                id;
    chan_addr_t             addr;
    logic [AxiLenWidth-1:0] len;
  } axi_a_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t                 id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ErrNone       = 4'd0,
    ErrEccSingle  = 4'd1,
    ErrEccDouble  = 4'd2,
    ErrDoubleFree = 4'd3,
    ErrNodeRange  = 4'd4,
    ErrOwner      = 4'd5,
    ErrWriteResp  = 4'd6,
    ErrReadResp   = 4'd7,
    ErrHeader     = 4'd8,
    ErrStackLost  = 4'd10,
    ErrCountRange = 4'd11,
    ErrPktFormat  = 4'd12,
    ErrLossless   = 4'd13,
    ErrUnknownId  = 4'd14,
    ErrQuarantine = 4'd15
  } err_code_e;

  typedef enum logic [3:0] {
    UnitIng0 = 4'd0,
    UnitIng1 = 4'd1,
    UnitAdm  = 4'd2,
    UnitBufm = 4'd3,
    UnitQm   = 4'd4,
    UnitWr   = 4'd5,
    UnitRd0  = 4'd6,
    UnitRd1  = 4'd7,
    UnitEgr0 = 4'd8,
    UnitEgr1 = 4'd9,
    UnitSch  = 4'd10,
    UnitRas  = 4'd11,
    UnitCsr  = 4'd12,
    UnitSram = 4'd13
  } err_unit_e;

  localparam int unsigned NumErrSources = 14;

  typedef struct packed {
    err_code_e code;
    err_unit_e unit;
    queue_t    queue;
    node_t     node;
  } err_evt_t;

  // Events a unit lost at its own full event queue in one clock
  localparam int unsigned EvtLostWidth = 7;

  typedef logic [EvtLostWidth-1:0] evt_lost_t;

  // ---------------------------------------------------------------------------
  // Containment
  // ---------------------------------------------------------------------------
  localparam int unsigned QuarEntries = 6;
  localparam int unsigned AuditMarkPorts = 4;
  localparam int unsigned QuarEntryWidth = 3;

  // ctm_egr to ctm_ras: a marker record has left the pipe
  typedef struct packed {
    queue_t queue;
    logic   audit;
  } marker_t;

  // ctm_csr to ctm_ras: one-clock requests and the audit period
  typedef struct packed {
    logic                audit_periodic;
    logic [31:0]         audit_period;
    logic                audit_start;
    logic [NumPorts-1:0] port_flush;
    logic                release_valid;
    queue_t              release_queue;
  } ras_req_t;

  typedef struct packed {
    logic      valid;
    logic      flushed;
    logic      brk;
    err_code_e code;
    queue_t    queue;
  } quar_entry_t;

  // ctm_ras to ctm_csr
  typedef struct packed {
    logic                          audit_requested;
    logic                          audit_busy;
    logic                          audit_held;
    logic [15:0]                   audit_count;
    logic [19:0]                   audit_returned;
    logic [NumPorts-1:0]           port_flush_busy;
    logic [QuarEntryWidth-1:0]     quar_used;
    logic [15:0]                   quar_refused;
    logic [15:0]                   lost_log;
    logic [15:0]                   lost_unit;
    quar_entry_t [QuarEntries-1:0] quar_entry;
    logic [31:0]                   ecc_uncorrected;
    logic [31:0]                   scrub_passes;
  } ras_status_t;

  // ---------------------------------------------------------------------------
  // Configuration from ctm_csr
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [15:0]       reserved_min;
    logic [7:0]        weight;
    logic              strict;
    logic signed [3:0] alpha_log2;
  } class_cfg_t;

  typedef struct packed {
    logic        enable;
    logic [3:0]  ramp_log2;
    logic [15:0] min_thresh;
  } ecn_cfg_t;

  typedef struct packed {
    class_cfg_t [NumGroups-1:0]                cls;
    logic [NumClasses-1:0]                     lossless;
    logic [NumPorts-1:0][15:0]                 port_credit;
    logic [NodeCountWidth-1:0]                 node_reserve;
    logic [NumGroups-1:0][15:0]                headroom;
    logic [NumGroups-1:0][15:0]                xoff_thresh;
    logic [NumGroups-1:0][15:0]                xon_thresh;
    logic [NodeCountWidth-1:0]                 node_watermark;
    ecn_cfg_t [NumGroups-1:0]                  ecn;
    logic                                      scrub_enable;
    logic [15:0]                               scrub_interval;
    logic [7:0]                                wire_overhead;
    logic [NumGroups-1:0][ShapeRateWidth-1:0]  shape_rate;
    logic [NumGroups-1:0][ShapeBurstWidth-1:0] shape_burst;
    logic [NumPorts-1:0][ShapeRateWidth-1:0]   port_rate;
    logic [NumPorts-1:0][ShapeBurstWidth-1:0]  port_burst;
  } cfg_t;

  // Indirect access to per-queue tables
  typedef enum logic [3:0] {
    TabQuantum      = 4'd0,
    TabCntEnqPkts   = 4'd8,
    TabCntEnqBytes  = 4'd9,
    TabCntDropPkts  = 4'd10,
    TabCntDropBytes = 4'd11,
    TabCntEcnPkts   = 4'd12
  } tab_id_e;

  // Per-queue counter widths; bit 3 of a table identifier selects the counters
  localparam int unsigned CntPktWidth = 44;
  localparam int unsigned CntByteWidth = 52;

  typedef struct packed {
    logic        write;
    tab_id_e     table_id;
    logic [15:0] index;
    logic [31:0] wdata;
  } tab_req_t;

  // ---------------------------------------------------------------------------
  // Register map (byte addresses)
  // ---------------------------------------------------------------------------
  localparam int unsigned ApbAddrWidth = 12;

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegCommit = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegErrCount = 12'h018;
  localparam logic [11:0] RegErrLog0 = 12'h020;
  localparam logic [11:0] RegErrLog1 = 12'h024;
  localparam logic [11:0] RegErrPop = 12'h028;
  localparam logic [11:0] RegEccCorrected = 12'h030;
  localparam logic [11:0] RegFreeNodes = 12'h034;
  localparam logic [11:0] RegScrub = 12'h038;
  localparam logic [11:0] RegLossless = 12'h03C;
  localparam logic [11:0] RegNodeReserve = 12'h040;
  localparam logic [11:0] RegNodeWater = 12'h044;
  localparam logic [11:0] RegWireOverhead = 12'h048;
  localparam logic [11:0] RegReadBurst = 12'h04C;
  localparam logic [11:0] RegTabCtrl = 12'h050;
  localparam logic [11:0] RegTabWdata = 12'h054;
  localparam logic [11:0] RegTabRdata = 12'h058;
  localparam logic [11:0] RegTabRdataHi = 12'h05C;
  localparam logic [11:0] RegPortCredit = 12'h060;
  localparam logic [11:0] RegClassCfg = 12'h100;
  localparam logic [11:0] RegClassMin = 12'h180;
  localparam logic [11:0] RegHeadroom = 12'h200;
  localparam logic [11:0] RegXoff = 12'h280;
  localparam logic [11:0] RegXon = 12'h300;
  localparam logic [11:0] RegShapeRate = 12'h480;
  localparam logic [11:0] RegPortRate = 12'h580;
  localparam logic [11:0] RegShapeEnd = 12'h5A0;
  localparam logic [11:0] RegStackLost = 12'h440;
  localparam logic [11:0] RegRebuilds = 12'h444;
  localparam logic [11:0] RegEcnCfg = 12'h380;
  localparam logic [11:0] RegLossDrops = 12'h600;
  localparam logic [11:0] RegQuarDrops = 12'h604;
  localparam logic [11:0] RegEcnMarks = 12'h608;
  localparam logic [11:0] RegXoffStatus = 12'h60C;
  localparam logic [11:0] RegAuditCtrl = 12'h400;
  localparam logic [11:0] RegAuditPeriod = 12'h404;
  localparam logic [11:0] RegAuditStatus = 12'h408;
  localparam logic [11:0] RegAuditRet = 12'h40C;
  localparam logic [11:0] RegPortFlush = 12'h410;
  localparam logic [11:0] RegQuarStatus = 12'h414;
  localparam logic [11:0] RegQuarRelease = 12'h418;
  localparam logic [11:0] RegLostEvents = 12'h41C;
  localparam logic [11:0] RegQuarEntry = 12'h420;
  localparam logic [11:0] RegEccUncorr = 12'h438;
  localparam logic [11:0] RegScrubPasses = 12'h43C;

  localparam logic [31:0] BlockId = 32'h4354_4D01;

endpackage
