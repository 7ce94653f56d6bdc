// =============================================================================
// ctm_sch_pkg.sv : scheduler internal types
// =============================================================================

package ctm_sch_pkg;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned PortsPerPipe = NumPorts / NumPipes;
  localparam int unsigned PipeClasses = PortsPerPipe * NumClasses;
  localparam int unsigned PipeClassWidth = 1 + ClassWidth;
  localparam int unsigned PortQueueWidth = ClassWidth + QueueIndexWidth;
  localparam int unsigned PortQueues = 1 << PortQueueWidth;
  localparam int unsigned ListCountWidth = QueueIndexWidth + 1;
  localparam int unsigned InflightDepth = 32;
  localparam int unsigned InflightWidth = 5;
  localparam int unsigned InflightCntWidth = InflightWidth + 1;
  localparam int unsigned OpFifoDepth = 8;
  localparam int unsigned CancelDepth = 4;
  localparam int unsigned ReserveWidth = 16;
  localparam int unsigned BalanceWidth = 24;
  localparam int unsigned CreditBytes = 64;
  localparam int unsigned ClassDefWidth = 24;
  localparam int unsigned ClassUnitShift = 10;
  localparam int unsigned ClassBalanceCap = 32768;
  localparam int unsigned DefaultQuantum = 2048;
  localparam int unsigned OpWireBytes = WireOverhead * MaxPktsPerOp;

  // Pause cap: 32 KiB less 64 bytes for the normalization error of charges,
  // and the largest charge of one packet (37 buffers of 256 bytes)
  localparam int unsigned PauseCap = 32704;
  localparam int unsigned MaxCharge = 9472;
  localparam int unsigned RoomWidth = 16;
  localparam int unsigned ReleaseDepth = 256;
  localparam int unsigned ReleaseCountWidth = 9;
  localparam int unsigned DoneWidth = 10;

  // Token counts: 16 fraction bits, enough integer bits for every operation
  // in flight to overdraw a bucket
  localparam int unsigned TokenFrac = 16;
  localparam int unsigned TokenWidth = 1 + 26 + TokenFrac;
  localparam int unsigned WireWidth = OpChargeWidth + 2;
  localparam int unsigned PipeBuckets = PipeClasses + PortsPerPipe;

  // Shaper reservation: handed deficit plus 32 packets of overhead, at most
  // 32,704 + 32 * 255 bytes
  localparam int unsigned ShapeReserveWidth = 16;

  // Selections of a shaper that may wait for their reservations at once: one
  // below 2^19 rate units (8 bytes per clock), two below 2^20, three above
  localparam int unsigned ShapeMidShift = 19;
  localparam int unsigned ShapeFastShift = 20;
  localparam int unsigned ShapeWindow = 4;

  // Reservations in flight of one class, 32 services of at most 40,864 bytes
  localparam int unsigned ShapeReservedWidth = 21;

  // ---------------------------------------------------------------------------
  // Scalar types
  // ---------------------------------------------------------------------------
  typedef logic [PipeClassWidth-1:0] sch_class_t;
  typedef logic [QueueIndexWidth-1:0] sch_index_t;
  typedef logic [PortQueueWidth-1:0] sch_port_queue_t;
  typedef logic [ListCountWidth-1:0] sch_list_count_t;
  typedef logic [InflightCntWidth-1:0] sch_inflight_count_t;
  typedef logic [ReserveWidth-1:0] sch_reserve_t;
  typedef logic signed [BalanceWidth-1:0] sch_balance_t;
  typedef logic [ClassDefWidth-1:0] sch_class_def_t;
  typedef logic [1:0] sch_round_t;
  typedef logic [RoomWidth-1:0] sch_room_t;
  typedef logic signed [TokenWidth-1:0] sch_token_t;
  typedef logic [WireWidth-1:0] sch_wire_t;
  typedef logic [ShapeReserveWidth-1:0] sch_shape_reserve_t;
  typedef logic [ShapeReservedWidth-1:0] sch_shape_reserved_t;
  typedef logic [1:0] sch_shape_limit_t;

  // ---------------------------------------------------------------------------
  // Configuration registered by the scheduler
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]                 weight;
    logic                       strict;
    logic [ShapeRateWidth-1:0]  rate;
    logic [ShapeBurstWidth-1:0] burst;
  } sch_class_cfg_t;

  typedef struct packed {
    logic [15:0]                credit;
    logic [ShapeRateWidth-1:0]  rate;
    logic [ShapeBurstWidth-1:0] burst;
  } sch_port_cfg_t;

  typedef struct packed {
    logic [ShapeRateWidth-1:0]  rate;
    logic [ShapeBurstWidth-1:0] burst;
  } sch_shape_cfg_t;

  // How the deficit is formed when a list element is issued
  typedef enum logic [1:0] {
    ModeContinue = 2'd0,
    ModeNewRound = 2'd1
  } sch_mode_e;

  // Outcome of a dequeue response
  typedef enum logic [1:0] {
    OutStay   = 2'd0,
    OutBack   = 2'd1,
    OutRejoin = 2'd2,
    OutLeave  = 2'd3
  } sch_outcome_e;

  // ---------------------------------------------------------------------------
  // Active list element and in-flight operation
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sch_round_t tag;
    sch_mode_e  mode;
    logic       epoch;
  } sch_meta_t;

  typedef struct packed {
    logic       port;
    class_t     cls;
    sch_index_t index;
  } sch_pipe_queue_t;

  typedef struct packed {
    sch_meta_t  meta;
    sch_index_t index;
  } sch_elem_t;

  typedef struct packed {
    sch_pipe_queue_t    queue;
    deficit_t           deficit;
    deficit_t           base;
    sch_reserve_t       reserve;
    sch_room_t          handed;
    logic               capped;
    sch_shape_reserve_t shape;
    logic               shape_class;
    logic               shape_port;
    sch_round_t         tag;
    logic               epoch;
  } sch_inflight_t;

  // An answered operation in the response list stage
  typedef struct packed {
    sch_pipe_queue_t    queue;
    deficit_t           dq;
    logic               epoch;
    sch_round_t         tag;
    op_charge_t         charge;
    op_pkts_t           packets;
    sch_room_t          handed;
    sch_reserve_t       reserve;
    sch_reserve_t       consumed;
    sch_shape_reserve_t shape;
    logic               shape_class;
    logic               shape_port;
  } sch_answer_t;

  // A service held back at issue, on its way back to the front of list B
  typedef struct packed {
    sch_class_t cls;
    sch_elem_t  elem;
  } sch_cancel_t;

  // A response's list B push that waits behind the held-back services
  typedef struct packed {
    sch_class_t cls;
    sch_elem_t  elem;
    logic       front;
  } sch_defer_t;

  // SECDED outcome of one read
  typedef struct packed {
    logic single;
    logic double;
  } sch_ecc_t;

  // An answered operation waiting for the correction of its last packet
  typedef struct packed {
    sch_class_t cls;
    op_pkts_t   packets;
    sch_room_t  charge;
  } sch_release_t;

endpackage
