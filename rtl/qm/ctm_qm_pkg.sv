// =============================================================================
// ctm_qm_pkg.sv : queue manager internal transactions
// =============================================================================

package ctm_qm_pkg;

  import ctm_pkg::*;

  localparam int unsigned QmInflight = 12;
  localparam int unsigned DeqCauses = 4;

  // Link entry without successor and owner: the tail node's copy and the
  // dequeue's cached head entry
  typedef struct packed {
    logic [SlotsPerNode-1:0]      ami;
    slot_count_t                  fill;
    logic [CumBytesWidth-1:0]     cum_bytes;
    logic [CumCellsWidth-1:0]     cum_cells;
    logic [SlotsPerNode-1:0][2:0] last_beats;
    port_t [SlotsPerNode-1:0]     in_port;
  } qm_body_t;

  typedef struct packed {
    queue_t     queue;
    pkt_count_t seq;
    logic       fresh;
    node_t      first_node;
  } qm_lnk_cnt_t;

  typedef struct packed {
    logic   valid;
    queue_t queue;
  } qm_inflight_t;

  typedef struct packed {
    queue_t     queue;
    logic [1:0] epoch;
  } qm_drain_t;

  typedef struct packed {
    link_entry_t entry;
    logic        err_single;
    logic        err_double;
  } qm_lnk_rsp_t;

  // Containment ops, taken by the dequeue of the queue's pipe in op order
  typedef enum logic [2:0] {
    CtlNone    = 3'd0,
    CtlQuar    = 3'd1,
    CtlFlush   = 3'd2,
    CtlRelease = 3'd3,
    CtlMarker  = 3'd4,
    CtlWalk    = 3'd5
  } qm_ctl_kind_e;

  typedef struct packed {
    qm_ctl_kind_e kind;
    queue_t       queue;
  } qm_ctl_t;

  // complete: the flush or walk reached the tail and the queue is empty
  // (flush) or fully marked (walk); brk: it stopped at a bad entry
  typedef struct packed {
    qm_ctl_kind_e kind;
    queue_t       queue;
    logic         complete;
    logic         brk;
  } qm_ctl_done_t;

  // A fault found on a queue's own state
  typedef struct packed {
    queue_t    queue;
    err_code_e code;
  } qm_cause_t;

endpackage
