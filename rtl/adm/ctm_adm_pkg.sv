// =============================================================================
// ctm_adm_pkg.sv : admission counter widths and stage records
// =============================================================================

package ctm_adm_pkg;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  localparam int unsigned DepthWidth = BufCountWidth;
  localparam int unsigned TotalBuffers = NumNodes * SlotsPerNode;
  localparam int unsigned InitRows = 4096;
  localparam int unsigned ForwardAges = 4;
  localparam int unsigned ScaledWidth = DepthWidth + 8;
  localparam int unsigned AvailWidth = NodeCountWidth + 1;
  localparam int unsigned ProbWidth = 16;
  localparam int unsigned LfsrWidth = 32;
  localparam int unsigned GroupWidth = PortWidth + ClassWidth;
  localparam int unsigned SmallWidth = CellWidth + 4;

  // Clocks from a request to its result
  localparam int unsigned AdmLatency = 7;

  localparam logic [LfsrWidth-1:0] LfsrTaps = 32'h8020_0003;
  localparam logic [NumPipes-1:0][LfsrWidth-1:0] LfsrSeeds = {32'h5A6B_7C8D, 32'h1F2E_3D4C};

  typedef logic [DepthWidth-1:0] depth_t;
  typedef logic [ScaledWidth-1:0] scaled_t;
  typedef logic signed [AvailWidth-1:0] avail_t;
  typedef logic [ProbWidth-1:0] prob_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [SmallWidth-1:0] small_t;

  // Running sums of one queue and ingress port. On the charge side they count
  // buffers charged, and the unreserved and headroom parts of them; on the
  // release side the same parts released. Every field wraps, so only the
  // difference of the two sides is meaningful.
  typedef struct packed {
    depth_t count;
    depth_t unreserved;
    depth_t headroom;
  } part_t;

  typedef struct packed {
    part_t [NumPorts-1:0] port;
    depth_t               total;
  } lane_word_t;

  // One charge of a queue's depth for one ingress port
  typedef struct packed {
    logic         valid;
    queue_t       queue;
    port_t        in_port;
    cells_t       cells;
    charge_kind_e kind;
  } depth_op_t;

  // One release or flush on the release lane of an egress pipe
  typedef struct packed {
    logic   valid;
    logic   flush;
    queue_t queue;
    port_t  in_port;
    cells_t cells;
  } rel_op_t;

  // Parts returned by a release or flush, per ingress port of one queue
  typedef struct packed {
    logic                  valid;
    logic                  flush;
    queue_t                queue;
    depth_t [NumPorts-1:0] headroom;
    depth_t [NumPorts-1:0] shared;
    depth_t                total;
  } rel_ret_t;

  // A request inside the decision pipeline, with the configuration of the
  // clock it was offered in
  typedef struct packed {
    logic                      valid;
    adm_req_t                  req;
    class_cfg_t                cls;
    ecn_cfg_t                  ecn;
    logic [15:0]               headroom;
    logic                      lossless;
    logic                      quarantined;
    logic [NodeCountWidth-1:0] reserve;
  } adm_stage_t;

  // Accepted charge of one lane in an earlier clock
  typedef struct packed {
    logic   accept;
    logic   headroom;
    queue_t queue;
    cells_t cells;
  } adm_hist_t;

  // Outcome of one decision lane
  typedef struct packed {
    logic         accept;
    charge_kind_e kind;
    drop_reason_e reason;
    logic         mark;
    logic         lossless_drop;
  } adm_verdict_t;

  // Check-bit errors of one clock, the queue of a double error first
  typedef struct packed {
    logic   single;
    logic   double;
    queue_t queue;
  } ecc_evt_t;

  function automatic ecc_evt_t ecc_merge(ecc_evt_t first, ecc_evt_t second);
    ecc_evt_t merged;
    merged.single = first.single || second.single;
    merged.double = first.double || second.double;
    if (first.double || (first.single && !second.double)) begin
      merged.queue = first.queue;
    end else begin
      merged.queue = second.queue;
    end
    return merged;
  endfunction

  function automatic group_t ingress_group(queue_t queue, port_t in_port);
    return {in_port, queue_class(queue)};
  endfunction

endpackage
