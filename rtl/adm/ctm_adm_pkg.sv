// =============================================================================
// ctm_adm_pkg.sv : admission counter widths and stage records
// =============================================================================

package ctm_adm_pkg;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  localparam int unsigned DepthWidth     = BufCountWidth;
  localparam int unsigned TotalBuffers   = NumNodes * SlotsPerNode;
  localparam int unsigned InitRows       = 4096;
  localparam int unsigned ForwardAges    = 4;
  localparam int unsigned ScaledWidth    = DepthWidth + 8;
  localparam int unsigned AvailWidth     = NodeCountWidth + 1;

  typedef logic [DepthWidth-1:0]         depth_t;
  typedef logic [ScaledWidth-1:0]        scaled_t;
  typedef logic signed [AvailWidth-1:0]  avail_t;

  // One charge or release of a queue's depth for one ingress port
  typedef struct packed {
    logic   valid;
    queue_t queue;
    port_t  in_port;
    cells_t cells;
  } depth_op_t;

  // A request inside the decision pipeline, with the configuration of the
  // clock it was offered in
  typedef struct packed {
    logic                      valid;
    adm_req_t                  req;
    class_cfg_t                cls;
    logic                      lossless;
    logic [NodeCountWidth-1:0] reserve;
  } adm_stage_t;

  // Accepted charge of one lane in an earlier clock
  typedef struct packed {
    logic   accept;
    queue_t queue;
    cells_t cells;
  } adm_hist_t;

endpackage
