// =============================================================================
// ctm_qm_pkg.sv : queue manager internal transactions
// =============================================================================

package ctm_qm_pkg;

  import ctm_pkg::*;

  localparam int unsigned QmInflight = 12;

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

endpackage
