// =============================================================================
// tb_adm.sv : admission unit testbench against a model of the rules
// =============================================================================

`timescale 1ns / 1ps

module tb_adm;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  localparam int unsigned Watchdog     = 100_000;
  localparam int          Latency      = 7;
  localparam int          DepthLag     = 3;
  localparam int          PoolLead     = 3;
  localparam int          ChargeLag    = 9;
  localparam int          GroupLead    = 1;
  localparam int          FlushLead    = 0;
  localparam int          QuarLead     = 5;
  localparam int          ChargeShow   = 8;
  localparam int          ReleaseShow  = 5;
  localparam int          AvailLag     = 3;
  localparam int          TotalBuffers = NumNodes * SlotsPerNode;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  cfg_t                       cfg;
  logic        [NumPipes-1:0] req_valid;
  adm_req_t    [NumPipes-1:0] req;
  logic        [NumPipes-1:0] res_valid;
  adm_res_t    [NumPipes-1:0] res;
  logic        [NumPipes-1:0] rel_valid;
  adm_rel_t    [NumPipes-1:0] rel;
  logic        [NumPipes-1:0] ret_valid;
  node_res_t   [NumPipes-1:0] ret;
  node_count_t                free_nodes;
  logic        [NumGroups-1:0] pfc_xoff;
  logic                       init_done;
  logic                       err_valid;
  err_evt_t                   err;
  quar_t                      quar;
  flush_ret_t                 flush;
  logic                       flush_ready;
  cnt_evt_t    [NumPipes-1:0] cnt_evt;
  adm_stat_t                  stat;

  ctm_adm dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .cfg_i             (cfg),
    .req_valid_i       (req_valid),
    .req_i             (req),
    .res_valid_o       (res_valid),
    .res_o             (res),
    .rel_valid_i       (rel_valid),
    .rel_i             (rel),
    .node_ret_valid_i  (ret_valid),
    .node_ret_i        (ret),
    .free_nodes_i      (free_nodes),
    .quar_i            (quar),
    .flush_ret_i       (flush),
    .flush_ret_ready_o (flush_ready),
    .pfc_xoff_o        (pfc_xoff),
    .cnt_evt_o         (cnt_evt),
    .stat_o            (stat),
    .init_done_o       (init_done),
    .err_valid_o       (err_valid),
    .err_o             (err)
  );

  // ---------------------------------------------------------------------------
  // Model of the admission rules
  // ---------------------------------------------------------------------------
  // Visibility, from the unit's documented timing: a decision for a request
  // offered in clock t sees every earlier decision, the depth releases of
  // clocks up to t-3, the group releases of clocks up to t, the pool releases,
  // node returns and free-node count of clocks up to t+3, the pool return of a
  // flush of clocks up to t, and quarantine changes of clocks up to t+4. A
  // release in clock t splits against the charges of requests offered up to
  // clock t-8.
  int     clock;
  int     errors;
  string  first_error;

  int     charged [NumQueues];
  int     released_depth [NumQueues];
  longint charged_total;
  longint released_pool;
  longint reserved_nodes;
  longint returned_nodes;

  typedef struct {
    int       clock;
    int       pipe;
    adm_req_t req;
  } req_rec_t;
  req_rec_t offered [$];

  typedef struct {
    int     clock;
    queue_t queue;
    int     cells;
  } rel_rec_t;
  rel_rec_t depth_log [$];
  rel_rec_t pool_log [$];

  typedef struct {
    int clock;
    int nodes;
  } ret_rec_t;
  ret_rec_t ret_log [$];

  int free_log [int];

  // Parts of one queue and ingress port, as running sums
  typedef struct {
    int count;
    int unreserved;
    int headroom;
  } parts_t;
  parts_t part_charged [int];
  parts_t part_released [int];

  typedef struct {
    int           clock;
    int           key;
    int           cells;
    charge_kind_e kind;
  } charge_rec_t;
  charge_rec_t charge_log [$];

  // Group usage seen by decisions, and group changes still to be seen
  int head_used [NumGroups];
  int shared_used [NumGroups];
  typedef struct {
    int clock;
    int group;
    int headroom;
    int shared;
  } group_rec_t;
  group_rec_t group_log [$];

  // Group usage seen by the XOFF state, clock by clock
  int  xoff_head [NumGroups];
  int  xoff_shared [NumGroups];
  bit  xoff_model [NumGroups];
  bit  xoff_check;
  bit  avail_quiet;
  group_rec_t xoff_log [$];

  // Quarantine changes
  typedef struct {
    int     clock;
    queue_t queue;
    bit     set;
  } quar_rec_t;
  quar_rec_t quar_log [$];
  bit        quar_state [queue_t];

  // Configuration in force at each clock's rising edge; a request offered in
  // clock t is decided with the configuration of clock t+1's edge, which
  // carries every write made up to clock t
  cfg_t cfg_log [int];
  cfg_t cfg_next;
  bit   cfg_change;

  // Accepted packets waiting to be released and reservations to return
  typedef struct {
    queue_t queue;
    port_t  in_port;
    int     cells;
    int     due;
  } held_t;
  held_t held [$];
  typedef struct {
    int nodes;
    int due;
  } resv_t;
  resv_t resv [$];

  longint stat_accept;
  longint stat_drop_shared;
  longint stat_drop_nodes;
  longint stat_drop_headroom;
  longint stat_headroom;
  longint stat_same_queue;
  longint stat_same_group;
  longint stat_head_pair;
  int     last_clock;
  int     last_group;
  bit     last_headroom;
  longint stat_loss_drops;
  longint stat_quar_drops;
  longint stat_marks;
  longint stat_lossless_err;

  // ECN statistics of decisions between the thresholds
  real    ecn_expected;
  real    ecn_variance;
  longint ecn_between;
  longint ecn_between_marks;
  longint ecn_never;
  longint ecn_always;

  // Check-bit errors seen
  bit     ecc_expect;
  int     ecc_single_seen;
  int     ecc_double_seen;
  queue_t ecc_queue_seen;

  // Knobs
  int  req_percent;
  int  queue_span;
  int  rel_delay_max;
  int  free_base;
  int  free_swing;
  bit  releasing;
  int  port_span;
  int  ect_percent;
  bit  hold_queue_valid;
  queue_t hold_queue;

  function automatic void fail(string message);
    errors++;
    if (errors == 1) begin
      first_error = message;
    end
    if (errors <= 10) begin
      $display("[%0d] ERROR %s", clock, message);
    end
  endfunction

  function automatic int part_key(queue_t queue, port_t in_port);
    return int'(queue) * NumPorts + int'(in_port);
  endfunction

  function automatic void model_reset();
    for (int queue = 0; queue < NumQueues; queue++) begin
      charged[queue]        = 0;
      released_depth[queue] = 0;
    end
    for (int group = 0; group < NumGroups; group++) begin
      head_used[group]   = 0;
      shared_used[group] = 0;
      xoff_head[group]   = 0;
      xoff_shared[group] = 0;
      xoff_model[group]  = 0;
    end
    charged_total  = 0;
    released_pool  = 0;
    reserved_nodes = 0;
    returned_nodes = 0;
    offered.delete();
    depth_log.delete();
    pool_log.delete();
    ret_log.delete();
    free_log.delete();
    held.delete();
    resv.delete();
    part_charged.delete();
    part_released.delete();
    charge_log.delete();
    group_log.delete();
    xoff_log.delete();
    quar_log.delete();
    quar_state.delete();
    stat_loss_drops   = 0;
    stat_quar_drops   = 0;
    stat_marks        = 0;
    stat_lossless_err = 0;
  endfunction

  // Charges that a release in the given clock can see
  function automatic void fold_charges(int now);
    while (charge_log.size() > 0 && charge_log[0].clock <= now - ChargeLag) begin
      charge_rec_t rec;
      parts_t      parts;
      rec   = charge_log.pop_front();
      parts = part_charged.exists(rec.key) ? part_charged[rec.key] : '{0, 0, 0};
      parts.count += rec.cells;
      if (rec.kind != ChargeReserve) parts.unreserved += rec.cells;
      if (rec.kind == ChargeHeadroom) parts.headroom += rec.cells;
      part_charged[rec.key] = parts;
    end
  endfunction

  function automatic void group_change(int now, int show, int group, int headroom, int shared);
    group_rec_t rec;
    rec.clock    = now;
    rec.group    = group;
    rec.headroom = headroom;
    rec.shared   = shared;
    group_log.push_back(rec);
    rec.clock    = now + show;
    xoff_log.push_back(rec);
  endfunction

  // Split of a release over headroom, shared and reserve, in that order
  function automatic void model_release(int now, queue_t queue, port_t in_port, int cells);
    int     key;
    parts_t charged_parts;
    parts_t released_parts;
    int     take_headroom;
    int     take_unreserved;
    fold_charges(now);
    key            = part_key(queue, in_port);
    charged_parts  = part_charged.exists(key) ? part_charged[key] : '{0, 0, 0};
    released_parts = part_released.exists(key) ? part_released[key] : '{0, 0, 0};
    take_headroom   = charged_parts.headroom - released_parts.headroom;
    take_unreserved = charged_parts.unreserved - released_parts.unreserved;
    if (take_headroom > cells) take_headroom = cells;
    if (take_unreserved > cells) take_unreserved = cells;
    if (charged_parts.count - released_parts.count < cells) begin
      fail($sformatf("model: release of %0d cells from queue %0h port %0d holding %0d", cells,
                     queue, in_port, charged_parts.count - released_parts.count));
    end
    released_parts.count      += cells;
    released_parts.unreserved += take_unreserved;
    released_parts.headroom   += take_headroom;
    part_released[key] = released_parts;
    group_change(now, ReleaseShow, int'(group_index(in_port, queue_class(queue))), -take_headroom,
                 -(take_unreserved - take_headroom));
  endfunction

  // A flush returns every part of every ingress port
  function automatic void model_flush(int now, queue_t queue);
    rel_rec_t log;
    int       total;
    fold_charges(now);
    total = 0;
    for (int port = 0; port < NumPorts; port++) begin
      int     key;
      parts_t charged_parts;
      parts_t released_parts;
      key            = part_key(queue, port_t'(port));
      charged_parts  = part_charged.exists(key) ? part_charged[key] : '{0, 0, 0};
      released_parts = part_released.exists(key) ? part_released[key] : '{0, 0, 0};
      total += charged_parts.count - released_parts.count;
      group_change(now, ReleaseShow, int'(group_index(port_t'(port), queue_class(queue))),
                   -(charged_parts.headroom - released_parts.headroom),
                   -((charged_parts.unreserved - released_parts.unreserved) -
                     (charged_parts.headroom - released_parts.headroom)));
      part_released[key] = charged_parts;
    end
    log.clock = now;
    log.queue = queue;
    log.cells = total;
    depth_log.push_back(log);
    log.clock = now + PoolLead - FlushLead;
    pool_log.push_back(log);
    for (int entry = 0; entry < held.size(); entry++) begin
      if (held[entry].queue == queue) begin
        held.delete(entry);
        entry--;
      end
    end
  endfunction

  function automatic bit quarantined(queue_t queue, int now);
    while (quar_log.size() > 0 && quar_log[0].clock <= now + QuarLead) begin
      quar_state[quar_log[0].queue] = quar_log[0].set;
      void'(quar_log.pop_front());
    end
    return quar_state.exists(queue) ? quar_state[queue] : 1'b0;
  endfunction

  function automatic void decide(req_rec_t rec, adm_res_t got, cnt_evt_t evt);
    int           egress;
    int           ingress;
    class_cfg_t   cls;
    ecn_cfg_t     ecn;
    longint       depth;
    longint       free_buffers;
    longint       avail;
    longint       need;
    longint       shared;
    bit           lossless;
    bit           quar;
    bit           node_ok;
    bit           min_ok;
    bit           shared_ok;
    bit           head_ok;
    bit           accept;
    bit           loss_drop;
    charge_kind_e kind;
    drop_reason_e reason;
    int           nodes;
    cfg_t         cfg_used;

    while (depth_log.size() > 0 && depth_log[0].clock <= rec.clock - DepthLag) begin
      released_depth[depth_log[0].queue] += depth_log[0].cells;
      void'(depth_log.pop_front());
    end
    while (pool_log.size() > 0 && pool_log[0].clock <= rec.clock + PoolLead) begin
      released_pool += pool_log[0].cells;
      void'(pool_log.pop_front());
    end
    while (ret_log.size() > 0 && ret_log[0].clock <= rec.clock + PoolLead) begin
      returned_nodes += ret_log[0].nodes;
      void'(ret_log.pop_front());
    end
    while (group_log.size() > 0 && group_log[0].clock <= rec.clock + GroupLead) begin
      head_used[group_log[0].group]   += group_log[0].headroom;
      shared_used[group_log[0].group] += group_log[0].shared;
      void'(group_log.pop_front());
    end

    egress       = int'(group_index(queue_port(rec.req.queue), queue_class(rec.req.queue)));
    ingress      = int'(group_index(rec.req.in_port, queue_class(rec.req.queue)));
    cfg_used     = cfg_log[rec.clock + 1];
    cls          = cfg_used.cls[egress];
    ecn          = cfg_used.ecn[egress];
    lossless     = cfg_used.lossless[queue_class(rec.req.queue)];
    nodes        = int'(pkt_node_reserve(rec.req.cells));
    depth        = charged[rec.req.queue] - released_depth[rec.req.queue] + rec.req.cells;
    free_buffers = TotalBuffers - charged_total + released_pool;
    avail        = longint'(free_log[rec.clock + PoolLead]) - (reserved_nodes - returned_nodes);
    need         = nodes + (lossless ? 0 : cfg_used.node_reserve);
    node_ok      = (avail >= need);
    shared       = (free_buffers < 8 * avail) ? free_buffers : 8 * avail;
    min_ok       = (depth <= cls.reserved_min);
    if (shared < 0) begin
      shared_ok = 1'b0;
    end else if (cls.alpha_log2 >= 0) begin
      shared_ok = (depth <= (shared << cls.alpha_log2));
    end else begin
      shared_ok = ((depth << (-cls.alpha_log2)) <= shared);
    end
    head_ok = (head_used[ingress] + rec.req.cells <= cfg_used.headroom[ingress]);
    quar    = quarantined(rec.req.queue, rec.clock);

    accept    = 1'b0;
    loss_drop = 1'b0;
    kind      = ChargeReserve;
    if (quar) begin
      reason = DropQuarantine;
    end else if (!node_ok) begin
      reason    = DropNodes;
      loss_drop = lossless;
    end else if (min_ok) begin
      accept = 1'b1;
    end else if (shared_ok) begin
      accept = 1'b1;
      kind   = ChargeShared;
    end else if (lossless && head_ok) begin
      accept = 1'b1;
      kind   = ChargeHeadroom;
    end else if (lossless) begin
      reason    = DropHeadroom;
      loss_drop = 1'b1;
    end else begin
      reason = DropShared;
    end
    if (accept) reason = DropNone;

    if (got.accept != accept || got.reason != reason) begin
      fail($sformatf("pipe %0d queue %0h port %0d cells %0d: accept %0d reason %0d, model %0d %0d (depth %0d avail %0d need %0d head %0d/%0d)",
                     rec.pipe, rec.req.queue, rec.req.in_port, rec.req.cells, got.accept,
                     got.reason, accept, reason, depth, avail, need, head_used[ingress],
                     cfg_used.headroom[ingress]));
    end
    if (got.queue != rec.req.queue || got.in_port != rec.req.in_port ||
        got.length != rec.req.length || got.cells != rec.req.cells ||
        got.stg_line != rec.req.stg_line || got.pipe != pipe_t'(rec.pipe)) begin
      fail("result fields differ from the request");
    end
    if (got.nodes != (accept ? node_res_t'(nodes) : '0)) begin
      fail("result node count");
    end

    // ECN by depth, checked exactly outside the ramp and by rate inside it
    if (got.ecn && !(accept && rec.req.ect && ecn.enable)) begin
      fail($sformatf("queue %0h: mark on a packet that may not be marked", rec.req.queue));
    end else if (accept && rec.req.ect && ecn.enable) begin
      longint excess;
      longint span;
      excess = depth - longint'(ecn.min_thresh);
      span   = longint'(1) << ecn.ramp_log2;
      if (excess <= 0) begin
        ecn_never++;
        if (got.ecn) fail($sformatf("queue %0h: mark at depth %0d, minimum %0d",
                                    rec.req.queue, depth, ecn.min_thresh));
      end else if (excess >= span) begin
        ecn_always++;
        if (!got.ecn) fail($sformatf("queue %0h: no mark at depth %0d, maximum %0d",
                                     rec.req.queue, depth, ecn.min_thresh + span));
      end else begin
        real prob;
        prob = real'(excess) / real'(span);
        ecn_between++;
        ecn_expected += prob;
        ecn_variance += prob * (1.0 - prob);
        if (got.ecn) ecn_between_marks++;
      end
    end

    if (!evt.valid || evt.queue != rec.req.queue || evt.length != rec.req.length ||
        evt.admitted != accept || evt.dropped != !accept || evt.marked != got.ecn) begin
      fail($sformatf("queue %0h: counter event differs from the result", rec.req.queue));
    end

    // Lane 1 behind a headroom charge of lane 0 on its group in the same clock
    if (rec.pipe == 1 && last_clock == rec.clock && last_group == ingress && last_headroom &&
        lossless && !quar && node_ok && !min_ok && !shared_ok) begin
      stat_head_pair++;
    end
    last_clock    = rec.clock;
    last_group    = ingress;
    last_headroom = accept && (kind == ChargeHeadroom);

    if (got.ecn) stat_marks++;
    if (loss_drop) stat_loss_drops++;
    if (reason == DropQuarantine) stat_quar_drops++;

    if (accept) begin
      held_t       h;
      resv_t       r;
      charge_rec_t c;
      group_rec_t  g;
      charged[rec.req.queue] += rec.req.cells;
      charged_total  += rec.req.cells;
      reserved_nodes += nodes;
      c.clock = rec.clock;
      c.key   = part_key(rec.req.queue, rec.req.in_port);
      c.cells = rec.req.cells;
      c.kind  = kind;
      charge_log.push_back(c);
      g.clock    = rec.clock + ChargeShow;
      g.group    = ingress;
      g.headroom = (kind == ChargeHeadroom) ? rec.req.cells : 0;
      g.shared   = (kind == ChargeShared) ? rec.req.cells : 0;
      xoff_log.push_back(g);
      head_used[ingress]   += g.headroom;
      shared_used[ingress] += g.shared;
      h.queue   = rec.req.queue;
      h.in_port = rec.req.in_port;
      h.cells   = rec.req.cells;
      h.due     = clock + 12 + $urandom_range(rel_delay_max);
      held.push_back(h);
      r.nodes = nodes;
      r.due   = clock + 1 + $urandom_range(20);
      resv.push_back(r);
      stat_accept++;
      if (kind == ChargeHeadroom) stat_headroom++;
    end else if (reason == DropNodes) begin
      stat_drop_nodes++;
    end else if (reason == DropHeadroom) begin
      stat_drop_headroom++;
    end else if (reason == DropShared) begin
      stat_drop_shared++;
    end
  endfunction

  // XOFF state of the next clock from the usage of this one
  function automatic void xoff_step(cfg_t now_cfg);
    for (int entry = 0; entry < xoff_log.size(); entry++) begin
      if (xoff_log[entry].clock <= clock) begin
        xoff_head[xoff_log[entry].group]   += xoff_log[entry].headroom;
        xoff_shared[xoff_log[entry].group] += xoff_log[entry].shared;
        xoff_log.delete(entry);
        entry--;
      end
    end
    if (xoff_check) begin
      for (int group = 0; group < NumGroups; group++) begin
        if (pfc_xoff[group] != xoff_model[group]) begin
          fail($sformatf("group %0d: XOFF %0d, model %0d (headroom %0d shared %0d)", group,
                         pfc_xoff[group], xoff_model[group], xoff_head[group],
                         xoff_shared[group]));
        end
      end
    end
    for (int group = 0; group < NumGroups; group++) begin
      bit set;
      bit clear;
      bit low;
      // With no traffic and no reservations held, the unreserved free nodes
      // are the free-node count
      low   = avail_quiet && free_log.exists(clock - AvailLag) &&
              (free_log[clock - AvailLag] < int'(now_cfg.node_watermark));
      set   = (xoff_head[group] > 0) || (xoff_shared[group] > now_cfg.xoff_thresh[group]) || low;
      clear = (xoff_head[group] == 0) && (xoff_shared[group] < now_cfg.xon_thresh[group]) && !low;
      if (!now_cfg.lossless[group % NumClasses]) xoff_model[group] = 1'b0;
      else if (set) xoff_model[group] = 1'b1;
      else if (clear) xoff_model[group] = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle process
  // ---------------------------------------------------------------------------
  queue_t hot [8];

  // Directed requests, taken before random ones
  typedef struct {
    queue_t queue;
    port_t  in_port;
    int     length;
  } script_t;
  script_t script [$];

  // Recovery requests waiting to be driven
  bit     quar_pending;
  quar_t  quar_want;
  bit     flush_pending;
  queue_t flush_want;
  bit     flush_driven;

  function automatic queue_t pick_queue();
    if ($urandom_range(99) < 70) begin
      return hot[$urandom_range(queue_span - 1)];
    end
    return queue_t'($urandom());
  endfunction

  always @(negedge clk) begin
    clock++;
    if (cfg_change) begin
      cfg        = cfg_next;
      cfg_change = 1'b0;
    end
    cfg_log[clock] = cfg;
    if (clock > Watchdog) begin
      $display("TEST FAILED adm: watchdog at clock %0d", clock);
      $finish;
    end
    if (flush_driven && !flush_ready) begin
      fail("flush not taken in a clock without a release on its pipe");
    end
    flush_driven = 1'b0;
    if (!rst_n || !init_done) begin
      req_valid <= '0;
      rel_valid <= '0;
      ret_valid <= '0;
      quar      <= '0;
      flush     <= '0;
      free_log[clock] = int'(free_nodes);
    end else begin
      logic [NumPipes-1:0] rv;
      adm_req_t [NumPipes-1:0] rq;
      logic [NumPipes-1:0] lv;
      adm_rel_t [NumPipes-1:0] lr;
      logic [NumPipes-1:0] tv;
      node_res_t [NumPipes-1:0] tr;
      node_count_t fn;
      quar_t q;
      flush_ret_t f;

      // Results due now, pipe 0 first
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (offered.size() > 0 && offered[0].clock + Latency == clock &&
            offered[0].pipe == pipe) begin
          req_rec_t rec;
          rec = offered.pop_front();
          if (!res_valid[pipe]) begin
            fail($sformatf("no result on pipe %0d", pipe));
          end else begin
            decide(rec, res[pipe], cnt_evt[pipe]);
          end
        end else if (res_valid[pipe] || cnt_evt[pipe].valid) begin
          fail($sformatf("unexpected result on pipe %0d", pipe));
        end
      end
      if (offered.size() > 0 && offered[0].clock + Latency < clock) begin
        fail("result missing");
        void'(offered.pop_front());
      end

      // Requests
      rv = '0;
      rq = '0;
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (script.size() > 0 || $urandom_range(99) < req_percent) begin
          req_rec_t rec;
          rv[pipe]          = 1'b1;
          rq[pipe].queue    = pick_queue();
          rq[pipe].in_port  = port_t'($urandom_range(port_span - 1));
          rq[pipe].length   = len_t'(1 + $urandom_range(MaxPacketBytes - 1));
          if ($urandom_range(99) < 60) begin
            rq[pipe].length = len_t'(1 + $urandom_range(200));
          end
          if (script.size() > 0) begin
            script_t item;
            item = script.pop_front();
            rq[pipe].queue   = item.queue;
            rq[pipe].in_port = item.in_port;
            rq[pipe].length  = len_t'(item.length);
          end
          rq[pipe].ect      = ($urandom_range(99) < ect_percent);
          rq[pipe].cells    = pkt_cells(rq[pipe].length);
          rq[pipe].stg_line = stg_line_t'($urandom());
          rec.clock = clock;
          rec.pipe  = pipe;
          rec.req   = rq[pipe];
          offered.push_back(rec);
        end
      end
      if (&rv && rq[0].queue == rq[1].queue) begin
        stat_same_queue++;
      end
      if (&rv && group_index(rq[0].in_port, queue_class(rq[0].queue)) ==
                 group_index(rq[1].in_port, queue_class(rq[1].queue))) begin
        stat_same_group++;
      end

      // Releases of accepted packets, one per pipe of the queue
      lv = '0;
      lr = '0;
      if (releasing) begin
        for (int entry = 0; entry < held.size() && entry < 8; entry++) begin
          int pipe;
          pipe = int'(queue_pipe(held[entry].queue));
          if (held[entry].due <= clock && !lv[pipe] &&
              !(hold_queue_valid && held[entry].queue == hold_queue)) begin
            rel_rec_t log;
            lv[pipe]         = 1'b1;
            lr[pipe].queue   = held[entry].queue;
            lr[pipe].in_port = held[entry].in_port;
            lr[pipe].cells   = cells_t'(held[entry].cells);
            log.clock = clock;
            log.queue = held[entry].queue;
            log.cells = held[entry].cells;
            depth_log.push_back(log);
            pool_log.push_back(log);
            model_release(clock, held[entry].queue, held[entry].in_port, held[entry].cells);
            held.delete(entry);
            entry--;
          end
        end
      end

      // Quarantine and flush
      q = '0;
      f = '0;
      if (quar_pending) begin
        quar_rec_t log;
        q            = quar_want;
        q.valid      = 1'b1;
        log.clock    = clock;
        log.queue    = quar_want.queue;
        log.set      = quar_want.set;
        quar_log.push_back(log);
        quar_pending = 1'b0;
      end
      if (flush_pending && !lv[queue_pipe(flush_want)]) begin
        f.valid       = 1'b1;
        f.queue       = flush_want;
        flush_pending = 1'b0;
        flush_driven  = 1'b1;
        model_flush(clock, flush_want);
      end

      // Reservations returned
      tv = '0;
      tr = '0;
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (resv.size() > 0 && resv[0].due <= clock) begin
          ret_rec_t log;
          tv[pipe]  = 1'b1;
          tr[pipe]  = node_res_t'(resv[0].nodes);
          log.clock = clock;
          log.nodes = resv[0].nodes;
          ret_log.push_back(log);
          void'(resv.pop_front());
        end
      end

      fn = node_count_t'(free_base + $urandom_range(free_swing));
      free_log[clock] = int'(fn);

      req_valid  <= rv;
      req        <= rq;
      rel_valid  <= lv;
      rel        <= lr;
      ret_valid  <= tv;
      ret        <= tr;
      free_nodes <= fn;
      quar       <= q;
      flush      <= f;

      xoff_step(cfg);
    end

    if (err_valid) begin
      if (err.code == ErrLossless && err.unit == UnitAdm) begin
        stat_lossless_err++;
      end else if (ecc_expect && err.unit == UnitAdm &&
                   (err.code == ErrEccSingle || err.code == ErrEccDouble)) begin
        if (err.code == ErrEccSingle) ecc_single_seen++;
        else ecc_double_seen++;
        ecc_queue_seen = err.queue;
      end else begin
        fail($sformatf("error event code %0d", err.code));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic idle(int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic drain();
    int saved;
    saved       = req_percent;
    req_percent = 0;
    while (script.size() > 0) begin
      @(negedge clk);
    end
    idle(Latency + 2);
    releasing   = 1'b1;
    while (held.size() > 0 || resv.size() > 0) begin
      @(negedge clk);
    end
    idle(20);
    req_percent = saved;
  endtask

  // Counters of the unit against the model, after a drain
  task automatic check_status(string name);
    if (longint'(stat.loss_drops) != stat_loss_drops ||
        longint'(stat.quar_drops) != stat_quar_drops ||
        longint'(stat.ecn_marks) != stat_marks) begin
      fail($sformatf("%s: drops %0d/%0d, quarantine drops %0d/%0d, marks %0d/%0d", name,
                     stat.loss_drops, stat_loss_drops, stat.quar_drops, stat_quar_drops,
                     stat.ecn_marks, stat_marks));
    end
    if (stat.xoff != pfc_xoff) begin
      fail("XOFF status differs from pfc_xoff_o");
    end
    if (stat_lossless_err > stat_loss_drops) begin
      fail("more lossless error events than lossless drops");
    end
  endtask

  task automatic random_cfg(int alpha_low, int alpha_high, int min_high);
    cfg_next = cfg;
    for (int group = 0; group < NumGroups; group++) begin
      cfg_next.cls[group].alpha_log2   = 4'($urandom_range(alpha_high - alpha_low) + alpha_low);
      cfg_next.cls[group].reserved_min = 16'($urandom_range(min_high));
      cfg_next.cls[group].weight       = 8'd1;
      cfg_next.cls[group].strict       = 1'b0;
      cfg_next.headroom[group]         = 16'($urandom_range(80));
      cfg_next.xoff_thresh[group]      = 16'($urandom_range(200));
      cfg_next.xon_thresh[group]       = 16'($urandom_range(cfg_next.xoff_thresh[group]));
      cfg_next.ecn[group].enable       = $urandom_range(1);
      cfg_next.ecn[group].min_thresh   = 16'($urandom_range(40));
      cfg_next.ecn[group].ramp_log2    = 4'($urandom_range(8));
    end
    cfg_next.lossless     = 8'($urandom());
    cfg_next.node_reserve = NodeCountWidth'($urandom_range(100));
    cfg_change            = 1'b1;
  endtask

  // Lossless mask cleared for a few clocks, which clears every XOFF state
  task automatic clear_xoff();
    cfg_next          = cfg;
    cfg_next.lossless = '0;
    cfg_change        = 1'b1;
    idle(4);
  endtask

  task automatic phase(string name, int clocks);
    longint accept_before;
    longint shared_before;
    longint nodes_before;
    longint headroom_before;
    longint head_drop_before;
    accept_before    = stat_accept;
    shared_before    = stat_drop_shared;
    nodes_before     = stat_drop_nodes;
    headroom_before  = stat_headroom;
    head_drop_before = stat_drop_headroom;
    idle(clocks);
    drain();
    check_status(name);
    $display("%s: accepted %0d (headroom %0d), shared drops %0d, node drops %0d, headroom drops %0d",
             name, stat_accept - accept_before, stat_headroom - headroom_before,
             stat_drop_shared - shared_before, stat_drop_nodes - nodes_before,
             stat_drop_headroom - head_drop_before);
  endtask

  // Bit flips in the admission RAMs of build S: a queue's word sits in bank
  // queue[1:0], row queue[13:2]. Equal bit numbers flip one bit.
  task automatic flip_owner(queue_t queue, int lane, int unsigned bit_a, int unsigned bit_b);
    int           row;
    logic [511:0] mask;
    row  = int'(queue) >> 2;
    mask = '0;
    mask[bit_a] = 1'b1;
    mask[bit_b] = 1'b1;
    if (lane == 0) begin
      case (queue[1:0])
        2'd0:    dut.g_lane[0].u_charge.u_owner.g_bank[0].u_ram.mem_q[row] ^= mask;
        2'd1:    dut.g_lane[0].u_charge.u_owner.g_bank[1].u_ram.mem_q[row] ^= mask;
        2'd2:    dut.g_lane[0].u_charge.u_owner.g_bank[2].u_ram.mem_q[row] ^= mask;
        default: dut.g_lane[0].u_charge.u_owner.g_bank[3].u_ram.mem_q[row] ^= mask;
      endcase
    end else begin
      case (queue[1:0])
        2'd0:    dut.g_lane[0].u_charge.g_reader[0].u_total.g_bank[0].u_ram.mem_q[row] ^= mask;
        2'd1:    dut.g_lane[0].u_charge.g_reader[0].u_total.g_bank[1].u_ram.mem_q[row] ^= mask;
        2'd2:    dut.g_lane[0].u_charge.g_reader[0].u_total.g_bank[2].u_ram.mem_q[row] ^= mask;
        default: dut.g_lane[0].u_charge.g_reader[0].u_total.g_bank[3].u_ram.mem_q[row] ^= mask;
      endcase
    end
  endtask

  function automatic queue_t make_queue(int port, int cls, int index);
    return queue_t'((port << (QueueWidth - PortWidth)) | (cls << QueueIndexWidth) | index);
  endfunction

  task automatic send(queue_t queue, int in_port, int count, int length);
    for (int packet = 0; packet < count; packet++) begin
      script.push_back('{queue, port_t'(in_port), length});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Decision pipeline phases
  // ---------------------------------------------------------------------------
  localparam int FlushDistance = 8;
  localparam int XoffBound     = 15;

  // Settings shared by the pipeline phases: no lossless class, no marking,
  // every queue limited by its reserved minimum and alpha of 1/256
  task automatic pipe_cfg(int reserved_min);
    cfg_next = cfg;
    for (int group = 0; group < NumGroups; group++) begin
      cfg_next.cls[group].alpha_log2   = -4'sd8;
      cfg_next.cls[group].reserved_min = 16'(reserved_min);
      cfg_next.headroom[group]         = 16'd0;
      cfg_next.xoff_thresh[group]      = 16'd200;
      cfg_next.xon_thresh[group]       = 16'd100;
      cfg_next.ecn[group].enable       = 1'b0;
    end
    cfg_next.lossless       = '0;
    cfg_next.node_reserve   = NodeCountWidth'(64);
    cfg_next.node_watermark = '0;
    cfg_change              = 1'b1;
    idle(4);
  endtask

  // Both pipes send to one queue in every clock, so each decision has every
  // forwarded charge on its own queue. An ECN step of one buffer (ramp_log2
  // 0) checks the depth of every decision near it exactly, and the step and
  // the reserved minimum move per burst so that the crossing falls on either
  // lane behind a full pipeline.
  task automatic pipe_depth_step();
    int     bursts_crossed;
    longint never_before;
    longint always_before;
    longint shared_before;
    bursts_crossed = 0;
    shared_before  = stat_drop_shared;
    ect_percent    = 100;
    free_base      = NumNodes - 200;
    free_swing     = 100;
    for (int burst = 0; burst < 24; burst++) begin
      queue_t queue;
      int     length;
      int     step;
      queue = make_queue(burst % NumPorts, burst % NumClasses, 100 + burst);
      case (burst % 3)
        0:       begin length = 100;            step = 18 + burst;                end
        1:       begin length = MaxPacketBytes; step = 37 * (16 + burst / 3) - 1; end
        default: begin length = 0;              step = 200 + 7 * burst;           end
      endcase
      pipe_cfg(37 * 24);
      cfg_next = cfg;
      cfg_next.ecn[group_index(queue_port(queue), queue_class(queue))].enable     = 1'b1;
      cfg_next.ecn[group_index(queue_port(queue), queue_class(queue))].min_thresh = 16'(step);
      cfg_next.ecn[group_index(queue_port(queue), queue_class(queue))].ramp_log2  = 4'd0;
      cfg_change = 1'b1;
      idle(4);
      hold_queue       = queue;
      hold_queue_valid = 1'b1;
      never_before     = ecn_never;
      always_before    = ecn_always;
      for (int packet = 0; packet < 48; packet++) begin
        send(queue, 2 * (packet % 2), 1,
             (length == 0) ? 1 + $urandom_range(MaxPacketBytes - 1) : length);
      end
      while (script.size() > 0) @(negedge clk);
      idle(Latency + 2);
      if (ecn_never > never_before && ecn_always > always_before) begin
        bursts_crossed++;
      end
      hold_queue_valid = 1'b0;
      drain();
    end
    check_status("depth step");
    $display("depth step: %0d of 24 bursts crossed the ECN step, %0d shared drops past the minimum",
             bursts_crossed, stat_drop_shared - shared_before);
    if (bursts_crossed != 24 || stat_drop_shared == shared_before) begin
      fail("depth step: too few bursts crossed the step or the reserved minimum");
    end
  endtask

  // Both pipes charge the headroom of one ingress group in every clock. The
  // headroom grows by one buffer per burst, so the last packet that fits
  // falls on either lane behind headroom charges of both earlier clocks.
  task automatic pipe_headroom_step();
    int     bursts_split;
    longint head_before;
    longint drop_before;
    bursts_split = 0;
    free_base    = 200;
    free_swing   = 0;
    for (int burst = 0; burst < 16; burst++) begin
      int     group;
      queue_t queue;
      queue = make_queue(burst % NumPorts, 4, 200 + burst);
      group = int'(group_index(1, 4));
      pipe_cfg(0);
      cfg_next = cfg;
      cfg_next.lossless        = 8'h10;
      cfg_next.headroom[group] = 16'(16 + burst);
      cfg_change = 1'b1;
      idle(4);
      hold_queue       = queue;
      hold_queue_valid = 1'b1;
      head_before      = stat_headroom;
      drop_before      = stat_drop_headroom;
      send(queue, 1, 40, 100);
      while (script.size() > 0) @(negedge clk);
      idle(Latency + 4);
      if (!pfc_xoff[group]) begin
        fail($sformatf("headroom step: group %0d not paused with its headroom spent", group));
      end
      if (stat_headroom > head_before && stat_drop_headroom > drop_before) begin
        bursts_split++;
      end
      hold_queue_valid = 1'b0;
      drain();
      if (pfc_xoff[group]) begin
        fail($sformatf("headroom step: group %0d still paused after the drain", group));
      end
    end
    check_status("headroom step");
    $display("headroom step: %0d of 16 bursts filled the headroom and dropped past it",
             bursts_split);
    if (bursts_split != 16) begin
      fail("headroom step: a burst did not reach the end of its headroom");
    end
  endtask

  // Quarantine set and cleared every few clocks while both pipes send to the
  // queue, so that a change meets requests of the queue at every stage
  task automatic pipe_quarantine_toggle();
    queue_t queue;
    longint quar_before;
    longint accept_before;
    int     toggles;
    bit     state;
    queue         = make_queue(2, 1, 77);
    quar_before   = stat_quar_drops;
    accept_before = stat_accept;
    toggles       = 0;
    state         = 1'b0;
    free_base     = NumNodes - 200;
    free_swing    = 100;
    rel_delay_max = 100;
    pipe_cfg(16'hFFFF);
    send(queue, 0, 600, 100);
    while (script.size() > 0) begin
      idle(2 + $urandom_range(4));
      state           = !state;
      quar_want.queue = queue;
      quar_want.set   = state;
      quar_pending    = 1'b1;
      toggles++;
    end
    idle(2);
    quar_want.set = 1'b0;
    quar_pending  = 1'b1;
    idle(4);
    drain();
    check_status("quarantine toggle");
    $display("quarantine toggle: %0d changes, %0d dropped as quarantined, %0d admitted", toggles,
             stat_quar_drops - quar_before, stat_accept - accept_before);
    if (toggles < 50 || stat_quar_drops == quar_before || stat_accept == accept_before) begin
      fail("quarantine toggle: too few changes, drops or admissions");
    end
  endtask

  // A lossless queue charged to its reserve, the shared pool and headroom by
  // both pipes is quarantined, and flushed the shortest allowed distance
  // later while its packets keep arriving. The flush must return every
  // buffer ever charged to the queue.
  task automatic pipe_flush_distance();
    queue_t queue;
    int     group;
    int     start;
    int     distance;
    longint returned;
    queue = make_queue(0, 6, 12);
    group = int'(group_index(3, 6));
    free_base  = 200;
    free_swing = 0;
    pipe_cfg(2);
    cfg_next = cfg;
    cfg_next.lossless        = 8'h40;
    cfg_next.headroom[group] = 16'd500;
    cfg_change = 1'b1;
    idle(4);
    hold_queue       = queue;
    hold_queue_valid = 1'b1;
    send(queue, 3, 80, 300);
    idle(20);
    if (xoff_head[group] == 0 || xoff_shared[group] == 0) begin
      fail("flush distance: the queue holds no headroom or no shared part");
    end

    quar_want.queue = queue;
    quar_want.set   = 1'b1;
    quar_pending    = 1'b1;
    do @(posedge clk); while (quar_pending);
    start = clock;
    while (clock < start + FlushDistance - 1) @(posedge clk);
    flush_want    = queue;
    flush_pending = 1'b1;
    do @(posedge clk); while (flush_pending);
    distance = clock - start;
    while (script.size() > 0) @(negedge clk);
    idle(Latency + 20);

    returned = released_depth[queue];
    foreach (depth_log[entry]) begin
      if (depth_log[entry].queue == queue) returned += depth_log[entry].cells;
    end
    $display("flush distance: flush %0d clocks after the quarantine, %0d of %0d buffers returned, group %0d headroom %0d shared %0d",
             distance, returned, charged[queue], group, xoff_head[group], xoff_shared[group]);
    if (distance != FlushDistance) begin
      fail($sformatf("flush distance: flush driven %0d clocks after the quarantine", distance));
    end
    if (returned != charged[queue] || xoff_head[group] != 0 || xoff_shared[group] != 0 ||
        pfc_xoff[group]) begin
      fail("flush distance: the flush left part of the queue's charge");
    end

    quar_want.set = 1'b0;
    quar_pending  = 1'b1;
    idle(4);
    hold_queue_valid = 1'b0;
    drain();
    check_status("flush distance");
  endtask

  // One packet into headroom and its release, timed against the interface
  // bound of 16 clocks from the last beat. The request and the release each
  // follow their last beat by at least one clock, so the unit has 15.
  task automatic pipe_xoff_timing();
    queue_t queue;
    int     group;
    realtime request_at;
    realtime result_at;
    realtime rise_at;
    realtime release_at;
    realtime fall_at;
    int     result_clocks;
    int     rise_clocks;
    int     fall_clocks;
    queue      = make_queue(1, 2, 33);
    group      = int'(group_index(3, 2));
    free_base  = 200;
    free_swing = 0;
    pipe_cfg(0);
    cfg_next = cfg;
    cfg_next.lossless        = 8'h04;
    cfg_next.headroom[group] = 16'd50;
    cfg_change = 1'b1;
    idle(4);
    if (pfc_xoff[group]) begin
      fail("XOFF timing: group paused before the test");
    end
    hold_queue       = queue;
    hold_queue_valid = 1'b1;
    request_at = -1;
    result_at  = -1;
    rise_at    = -1;
    send(queue, 3, 1, MaxPacketBytes);

    // Sampled half a clock after each rising edge, when the requests of the
    // clock before and the unit's new state are both stable
    repeat (40) begin
      @(posedge clk);
      #0.5;
      if (request_at < 0 && req_valid[0] && req[0].queue == queue) request_at = $realtime;
      if (request_at >= 0 && result_at < 0 && res_valid[0]) result_at = $realtime;
      if (request_at >= 0 && rise_at < 0 && pfc_xoff[group]) rise_at = $realtime;
    end
    if (result_at < 0 || rise_at < 0 || stat_headroom == 0) begin
      fail("XOFF timing: the packet was not charged to headroom or XOFF never rose");
      hold_queue_valid = 1'b0;
      drain();
      return;
    end
    result_clocks = int'((result_at - request_at) / 2.0) + 1;
    rise_clocks   = int'((rise_at - request_at) / 2.0) + 1;

    release_at       = -1;
    fall_at          = -1;
    hold_queue_valid = 1'b0;
    repeat (600) begin
      @(posedge clk);
      #0.5;
      if (release_at < 0 && rel_valid[0] && rel[0].queue == queue) release_at = $realtime;
      if (release_at >= 0 && fall_at < 0 && !pfc_xoff[group]) fall_at = $realtime;
    end
    if (release_at < 0 || fall_at < 0) begin
      fail("XOFF timing: no release or XOFF never fell");
      drain();
      return;
    end
    fall_clocks = int'((fall_at - release_at) / 2.0) + 1;
    $display("XOFF timing: result %0d clocks after the request, XOFF set %0d clocks after it and cleared %0d clocks after the release",
             result_clocks, rise_clocks, fall_clocks);
    if (result_clocks != Latency) begin
      fail($sformatf("XOFF timing: result after %0d clocks", result_clocks));
    end
    if (rise_clocks > XoffBound || fall_clocks > XoffBound) begin
      fail($sformatf("XOFF timing: set after %0d and cleared after %0d clocks, bound %0d",
                     rise_clocks, fall_clocks, XoffBound));
    end
    drain();
    check_status("XOFF timing");
  endtask

  initial begin
    queue_t first;
    queue_t second;
    int     group;
    real    sigma;

    clock         = 0;
    errors        = 0;
    req_valid     = '0;
    req           = '0;
    rel_valid     = '0;
    rel           = '0;
    ret_valid     = '0;
    ret           = '0;
    free_nodes    = node_count_t'(NumNodes);
    quar          = '0;
    flush         = '0;
    cfg           = '0;
    cfg.node_reserve = NodeCountWidth'(64);
    cfg_change    = 1'b0;
    req_percent   = 0;
    queue_span    = 4;
    port_span     = 4;
    ect_percent   = 50;
    rel_delay_max = 400;
    free_base     = NumNodes - 200;
    free_swing    = 100;
    releasing     = 1'b1;
    xoff_check    = 1'b1;
    avail_quiet   = 1'b0;
    ecc_expect    = 1'b0;
    hold_queue_valid = 1'b0;
    quar_pending  = 1'b0;
    flush_pending = 1'b0;
    flush_driven  = 1'b0;
    ecn_expected  = 0.0;
    ecn_variance  = 0.0;
    for (int entry = 0; entry < 8; entry++) begin
      hot[entry] = queue_t'($urandom());
    end
    // Two hot queues of each pipe, one shared by both
    hot[1] = hot[0];
    model_reset();
    random_cfg(-8, 7, 64);
    idle(3);
    cfg_log.delete();
    rst_n = 1'b1;
    while (!init_done) begin
      @(negedge clk);
    end
    $display("init: %0d clocks", clock);

    // Deep queues against a small alpha
    req_percent = 90;
    random_cfg(-8, -4, 32);
    phase("shared threshold", 3000);

    // Few free nodes: the node reserve and lossless classes decide. The
    // XOFF model leaves out the node watermark, so XOFF is not compared.
    xoff_check = 1'b0;
    free_base  = 60;
    free_swing = 40;
    random_cfg(-2, 3, 16);
    phase("node credits", 3000);
    clear_xoff();
    xoff_check = 1'b1;

    // Mixed settings, slow releases
    free_base     = NumNodes / 2;
    free_swing    = 500;
    rel_delay_max = 2000;
    queue_span    = 8;
    random_cfg(-8, 7, 200);
    fork
      begin
        repeat (12) begin
          idle(300 + $urandom_range(20));
          random_cfg(-6, 4, 120);
        end
      end
    join_none
    phase("mixed, settings written during traffic", 4000);

    // Reserved minimum toggled every few clocks under full load: each packet
    // must be decided with the setting of the clock it was offered in
    req_percent   = 100;
    free_base     = NumNodes - 200;
    free_swing    = 100;
    rel_delay_max = 400;
    queue_span    = 4;
    random_cfg(-8, -8, 0);
    fork
      begin
        for (int step = 0; step < 200; step++) begin
          idle(1 + $urandom_range(3));
          cfg_next = cfg;
          for (int group = 0; group < NumGroups; group++) begin
            cfg_next.cls[group].reserved_min = step[0] ? 16'hFFFF : 16'd0;
          end
          cfg_change = 1'b1;
        end
      end
    join_none
    phase("settings toggled under load", 600);

    // One lossless ingress group from both pipes: the shared pool refuses,
    // headroom takes the packets until it is spent, XOFF follows usage
    req_percent = 0;
    idle(10);
    cfg_next = cfg;
    for (int group = 0; group < NumGroups; group++) begin
      cfg_next.cls[group].alpha_log2   = -4'sd8;
      cfg_next.cls[group].reserved_min = 16'd2;
      cfg_next.headroom[group]         = 16'd40;
      cfg_next.xoff_thresh[group]      = 16'd6;
      cfg_next.xon_thresh[group]       = 16'd3;
    end
    cfg_next.lossless = 8'h28;
    cfg_change        = 1'b1;
    idle(4);
    hot[0] = make_queue(0, 3, 5);
    hot[1] = make_queue(2, 3, 9);
    hot[2] = make_queue(3, 5, 1);
    hot[3] = make_queue(1, 3, 7);
    queue_span    = 4;
    port_span     = 1;
    req_percent   = 100;
    rel_delay_max = 300;
    free_base     = 200;
    free_swing    = 0;
    phase("one lossless group from both pipes", 2000);
    $display("headroom: %0d lane 1 decisions behind a headroom charge of lane 0 on one group",
             stat_head_pair);
    if (stat_same_group == 0 || stat_headroom == 0 || stat_drop_headroom == 0 ||
        stat_head_pair == 0) begin
      fail("headroom phase did not charge, spend and drop headroom on one group");
    end

    // Release order: two queues share ingress group {2, 3}. The first is held
    // in its reserved minimum, the second in headroom. Releasing the first
    // must not free the second's headroom.
    req_percent = 0;
    port_span   = 4;
    first       = make_queue(0, 3, 1);
    second      = make_queue(1, 3, 2);
    group       = int'(group_index(2, queue_class(first)));
    cfg_next    = cfg;
    cfg_next.cls[group_index(0, 3)].reserved_min = 16'd1000;
    cfg_next.cls[group_index(1, 3)].reserved_min = 16'd0;
    cfg_next.headroom[group]    = 16'd200;
    cfg_next.xoff_thresh[group] = 16'd100;
    cfg_next.xon_thresh[group]  = 16'd50;
    cfg_change       = 1'b1;
    free_base        = 60;
    idle(4);
    hold_queue       = second;
    hold_queue_valid = 1'b1;
    rel_delay_max    = 50;
    send(first, 2, 12, 700);
    send(second, 2, 12, 700);
    while (script.size() > 0) @(negedge clk);
    idle(40);
    if (!pfc_xoff[group] || xoff_head[group] == 0) begin
      fail("release order: no headroom charged to the shared group");
    end
    send(first, 2, 8, 300);
    while (script.size() > 0) @(negedge clk);
    idle(400);
    $display("release order: group %0d headroom %0d shared %0d after the reserved queue drained, XOFF %0d",
             group, xoff_head[group], xoff_shared[group], pfc_xoff[group]);
    if (!pfc_xoff[group] || xoff_head[group] == 0) begin
      fail("release order: headroom of the held queue was freed by the other queue");
    end
    hold_queue_valid = 1'b0;
    drain();
    if (pfc_xoff[group]) begin
      fail("release order: XOFF still set after both queues drained");
    end
    check_status("release order");

    // ECN ramp on deep queues of every class
    free_base     = NumNodes - 200;
    free_swing    = 100;
    rel_delay_max = 200;
    ect_percent   = 70;
    cfg_next      = cfg;
    for (int group = 0; group < NumGroups; group++) begin
      cfg_next.cls[group].reserved_min = 16'd400;
      cfg_next.ecn[group].enable       = 1'b1;
      cfg_next.ecn[group].min_thresh   = 16'd16;
      cfg_next.ecn[group].ramp_log2    = 4'd8;
    end
    cfg_change = 1'b1;
    idle(4);
    for (int entry = 0; entry < 8; entry++) begin
      hot[entry] = queue_t'($urandom());
    end
    ecn_expected      = 0.0;
    ecn_variance      = 0.0;
    ecn_between       = 0;
    ecn_between_marks = 0;
    ecn_never         = 0;
    ecn_always        = 0;
    req_percent       = 60;
    phase("ECN ramp", 6000);
    sigma = $sqrt(ecn_variance);
    $display("ECN: %0d below the minimum, %0d above the maximum, %0d on the ramp with %0d marks against %0.1f expected (sigma %0.1f)",
             ecn_never, ecn_always, ecn_between, ecn_between_marks, ecn_expected, sigma);
    if (ecn_never == 0 || ecn_always == 0 || ecn_between < 1000) begin
      fail("ECN phase did not cover every part of the ramp");
    end
    if (real'(ecn_between_marks) > ecn_expected + 4.0 * sigma + 1.0 ||
        real'(ecn_between_marks) < ecn_expected - 4.0 * sigma - 1.0) begin
      fail("ECN mark rate on the ramp outside four standard deviations");
    end

    // Quarantine and flush of a lossless queue holding headroom
    req_percent = 0;
    idle(10);
    first    = make_queue(1, 5, 3);
    group    = int'(group_index(1, queue_class(first)));
    cfg_next = cfg;
    for (int group = 0; group < NumGroups; group++) begin
      cfg_next.ecn[group].enable = 1'b0;
    end
    cfg_next.lossless = 8'h20;
    cfg_next.cls[group_index(1, 5)].reserved_min = 16'd4;
    cfg_next.cls[group_index(1, 5)].alpha_log2   = -4'sd8;
    cfg_next.headroom[group]    = 16'd300;
    cfg_next.xoff_thresh[group] = 16'd20;
    cfg_next.xon_thresh[group]  = 16'd10;
    cfg_change       = 1'b1;
    free_base        = 100;
    free_swing       = 0;
    idle(4);
    hold_queue       = first;
    hold_queue_valid = 1'b1;
    send(first, 1, 30, 500);
    while (script.size() > 0) @(negedge clk);
    idle(20);
    if (!pfc_xoff[group]) begin
      fail("quarantine: the flushed queue's group is not paused");
    end
    quar_want.queue = first;
    quar_want.set   = 1'b1;
    quar_pending    = 1'b1;
    send(first, 1, 10, 100);
    while (script.size() > 0) @(negedge clk);
    idle(30);
    flush_want    = first;
    flush_pending = 1'b1;
    idle(30);
    if (pfc_xoff[group] || xoff_head[group] != 0 || xoff_shared[group] != 0) begin
      fail("flush: group usage or XOFF left after the flush");
    end
    quar_want.queue = first;
    quar_want.set   = 1'b0;
    quar_pending    = 1'b1;
    idle(2);
    send(first, 1, 6, 100);
    while (script.size() > 0) @(negedge clk);
    hold_queue_valid = 1'b0;
    drain();
    check_status("quarantine and flush");
    if (stat_quar_drops == 0) begin
      fail("no packet dropped as quarantined");
    end
    $display("quarantine and flush: %0d dropped as quarantined", stat_quar_drops);

    // Check bits: a single flip in a charge word under traffic changes no
    // decision and is logged as code 1; a double flip in a decision copy of a
    // quarantined queue is logged as code 2 with that queue
    ecc_expect      = 1'b1;
    ecc_single_seen = 0;
    ecc_double_seen = 0;
    first           = make_queue(2, 4, 17);
    send(first, 0, 4, 300);
    while (script.size() > 0) @(negedge clk);
    idle(30);
    flip_owner(first, 0, 5, 5);
    send(first, 0, 4, 300);
    while (script.size() > 0) @(negedge clk);
    idle(30);
    if (ecc_single_seen == 0 || ecc_queue_seen != first) begin
      fail($sformatf("check bits: %0d single-bit events, queue %0h", ecc_single_seen,
                     ecc_queue_seen));
    end
    second          = make_queue(3, 2, 40);
    quar_want.queue = second;
    quar_want.set   = 1'b1;
    quar_pending    = 1'b1;
    idle(10);
    flip_owner(second, 1, 2, 9);
    send(second, 1, 1, 100);
    while (script.size() > 0) @(negedge clk);
    idle(30);
    if (ecc_double_seen == 0 || ecc_queue_seen != second) begin
      fail($sformatf("check bits: %0d double-bit events, queue %0h", ecc_double_seen,
                     ecc_queue_seen));
    end
    flip_owner(second, 1, 2, 9);
    quar_want.set = 1'b0;
    quar_pending  = 1'b1;
    idle(10);
    drain();
    ecc_expect = 1'b0;
    check_status("check bits");
    $display("check bits: %0d single-bit and %0d double-bit events", ecc_single_seen,
             ecc_double_seen);

    // Node watermark: below it every lossless group is paused, whatever its
    // usage, and above it XON follows the usage rule again. The block is
    // quiet, so the free-node count is the unreserved count.
    free_base   = 500;
    free_swing  = 0;
    idle(20);
    avail_quiet = 1'b1;
    cfg_next    = cfg;
    for (int group = 0; group < NumGroups; group++) begin
      cfg_next.xoff_thresh[group] = 16'd100;
      cfg_next.xon_thresh[group]  = 16'd50;
    end
    cfg_next.lossless       = 8'h81;
    cfg_next.node_watermark = NodeCountWidth'(600);
    cfg_change              = 1'b1;
    idle(10);
    for (int group = 0; group < NumGroups; group++) begin
      if (pfc_xoff[group] != (group % NumClasses == 0 || group % NumClasses == 7)) begin
        fail($sformatf("watermark: group %0d XOFF %0d below the watermark", group,
                       pfc_xoff[group]));
      end
    end
    free_base = 650;
    idle(10);
    if (pfc_xoff != '0) begin
      fail("watermark: XOFF still set above the watermark");
    end
    free_base = 599;
    idle(10);
    if (pfc_xoff == '0) begin
      fail("watermark: no XOFF one node below the watermark");
    end
    cfg_next = cfg;
    cfg_next.node_watermark = '0;
    cfg_change              = 1'b1;
    idle(10);
    avail_quiet = 1'b0;
    $display("node watermark: XOFF of lossless groups below it, clear above it");

    // Reset in the middle of traffic, then an access right after
    req_percent = 80;
    queue_span  = 4;
    random_cfg(-6, 2, 48);
    idle(500);
    rst_n = 1'b0;
    idle(2);
    model_reset();
    #0.2;
    rst_n = 1'b1;
    while (!init_done) begin
      @(negedge clk);
    end
    free_base     = 200;
    free_swing    = 200;
    rel_delay_max = 300;
    random_cfg(-6, 2, 48);
    phase("after reset", 3000);

    // Decision pipeline: one queue or group from both pipes in every clock,
    // quarantine and flush timing, XOFF against the interface bound
    req_percent = 0;
    drain();
    pipe_depth_step();
    pipe_headroom_step();
    pipe_quarantine_toggle();
    pipe_flush_distance();
    pipe_xoff_timing();

    $display("accepted %0d (headroom %0d), shared drops %0d, node drops %0d, headroom drops %0d, same-queue pairs %0d, same-group pairs %0d",
             stat_accept, stat_headroom, stat_drop_shared, stat_drop_nodes, stat_drop_headroom,
             stat_same_queue, stat_same_group);
    if (stat_drop_shared == 0 || stat_drop_nodes == 0 || stat_same_queue == 0) begin
      fail("a decision kind was never exercised");
    end
    if (errors == 0) begin
      $display("TEST PASSED adm");
    end else begin
      $display("TEST FAILED adm: %s", first_error);
    end
    $finish;
  end

endmodule
