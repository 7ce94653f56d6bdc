// =============================================================================
// tb_adm.sv : admission unit testbench against a model of the rules
// =============================================================================

`timescale 1ns / 1ps

module tb_adm;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  localparam int unsigned Watchdog     = 100_000;
  localparam int          Latency      = 6;
  localparam int          DepthLag     = 3;
  localparam int          PoolLead     = 3;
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

  ctm_adm dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .req_valid_i      (req_valid),
    .req_i            (req),
    .res_valid_o      (res_valid),
    .res_o            (res),
    .rel_valid_i      (rel_valid),
    .rel_i            (rel),
    .node_ret_valid_i (ret_valid),
    .node_ret_i       (ret),
    .free_nodes_i     (free_nodes),
    .pfc_xoff_o       (pfc_xoff),
    .init_done_o      (init_done),
    .err_valid_o      (err_valid),
    .err_o            (err)
  );

  // ---------------------------------------------------------------------------
  // Model of the admission rules
  // ---------------------------------------------------------------------------
  // Visibility, from the unit's documented timing: a decision for a request
  // offered in clock t sees every earlier decision, the depth releases of
  // clocks up to t-3, and the pool releases, node returns and free-node
  // count of clocks up to t+3.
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
  longint stat_same_queue;

  // Knobs
  int  req_percent;
  int  queue_span;
  int  rel_delay_max;
  int  free_base;
  int  free_swing;
  bit  releasing;

  function automatic void fail(string message);
    errors++;
    if (errors == 1) begin
      first_error = message;
    end
    if (errors <= 10) begin
      $display("[%0d] ERROR %s", clock, message);
    end
  endfunction

  function automatic void model_reset();
    for (int queue = 0; queue < NumQueues; queue++) begin
      charged[queue]        = 0;
      released_depth[queue] = 0;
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
  endfunction

  function automatic void decide(req_rec_t rec, adm_res_t got);
    int          group;
    class_cfg_t  cls;
    longint      depth;
    longint      free_buffers;
    longint      avail;
    longint      need;
    longint      shared;
    longint      level;
    bit          node_ok;
    bit          accept;
    drop_reason_e reason;
    int          nodes;
    cfg_t        cfg_used;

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

    group        = int'(group_index(queue_port(rec.req.queue), queue_class(rec.req.queue)));
    cfg_used     = cfg_log[rec.clock + 1];
    cls          = cfg_used.cls[group];
    nodes        = int'(pkt_node_reserve(rec.req.cells));
    depth        = charged[rec.req.queue] - released_depth[rec.req.queue] + rec.req.cells;
    free_buffers = TotalBuffers - charged_total + released_pool;
    avail        = longint'(free_log[rec.clock + PoolLead]) - (reserved_nodes - returned_nodes);
    need         = nodes + (cfg_used.lossless[queue_class(rec.req.queue)] ? 0 :
                            cfg_used.node_reserve);
    node_ok      = (avail >= need);
    shared       = (free_buffers < 8 * avail) ? free_buffers : 8 * avail;
    if (cls.alpha_log2 >= 0) begin
      level = shared << cls.alpha_log2;
    end else if (shared >= 0) begin
      level = shared >> (-cls.alpha_log2);
    end else begin
      level = -1;
    end
    if (level < cls.reserved_min) begin
      level = cls.reserved_min;
    end
    accept = node_ok && (depth <= level);
    reason = accept ? DropNone : (!node_ok ? DropNodes : DropShared);

    if (got.accept != accept || got.reason != reason) begin
      fail($sformatf("pipe %0d queue %0h cells %0d: accept %0d reason %0d, model %0d %0d (depth %0d level %0d avail %0d need %0d)",
                     rec.pipe, rec.req.queue, rec.req.cells, got.accept, got.reason, accept,
                     reason, depth, level, avail, need));
    end
    if (got.queue != rec.req.queue || got.in_port != rec.req.in_port ||
        got.length != rec.req.length || got.cells != rec.req.cells ||
        got.stg_line != rec.req.stg_line || got.pipe != pipe_t'(rec.pipe) || got.ecn) begin
      fail("result fields differ from the request");
    end
    if (got.nodes != (accept ? node_res_t'(nodes) : '0)) begin
      fail("result node count");
    end

    if (accept) begin
      held_t h;
      resv_t r;
      charged[rec.req.queue] += rec.req.cells;
      charged_total  += rec.req.cells;
      reserved_nodes += nodes;
      h.queue   = rec.req.queue;
      h.in_port = rec.req.in_port;
      h.cells   = rec.req.cells;
      h.due     = clock + 1 + $urandom_range(rel_delay_max);
      held.push_back(h);
      r.nodes = nodes;
      r.due   = clock + 1 + $urandom_range(20);
      resv.push_back(r);
      stat_accept++;
    end else if (reason == DropNodes) begin
      stat_drop_nodes++;
    end else begin
      stat_drop_shared++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle process
  // ---------------------------------------------------------------------------
  queue_t hot [8];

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
    if (!rst_n || !init_done) begin
      req_valid <= '0;
      rel_valid <= '0;
      ret_valid <= '0;
      free_log[clock] = int'(free_nodes);
    end else begin
      logic [NumPipes-1:0] rv;
      adm_req_t [NumPipes-1:0] rq;
      logic [NumPipes-1:0] lv;
      adm_rel_t [NumPipes-1:0] lr;
      logic [NumPipes-1:0] tv;
      node_res_t [NumPipes-1:0] tr;
      node_count_t fn;

      // Results due now, pipe 0 first
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (offered.size() > 0 && offered[0].clock + Latency == clock &&
            offered[0].pipe == pipe) begin
          req_rec_t rec;
          rec = offered.pop_front();
          if (!res_valid[pipe]) begin
            fail($sformatf("no result on pipe %0d", pipe));
          end else begin
            decide(rec, res[pipe]);
          end
        end else if (res_valid[pipe]) begin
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
        if ($urandom_range(99) < req_percent) begin
          req_rec_t rec;
          rv[pipe]          = 1'b1;
          rq[pipe].queue    = pick_queue();
          rq[pipe].in_port  = port_t'($urandom_range(3));
          rq[pipe].length   = len_t'(1 + $urandom_range(MaxPacketBytes - 1));
          if ($urandom_range(99) < 60) begin
            rq[pipe].length = len_t'(1 + $urandom_range(200));
          end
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

      // Releases of accepted packets, one per pipe of the queue
      lv = '0;
      lr = '0;
      if (releasing) begin
        for (int entry = 0; entry < held.size() && entry < 8; entry++) begin
          int pipe;
          pipe = int'(queue_pipe(held[entry].queue));
          if (held[entry].due <= clock && !lv[pipe]) begin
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
            held.delete(entry);
            entry--;
          end
        end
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
    end

    if (err_valid) begin
      fail("counter range event");
    end
    if (pfc_xoff != '0) begin
      fail("XOFF raised");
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
    idle(Latency + 2);
    releasing   = 1'b1;
    while (held.size() > 0 || resv.size() > 0) begin
      @(negedge clk);
    end
    idle(10);
    req_percent = saved;
  endtask

  task automatic random_cfg(int alpha_low, int alpha_high, int min_high);
    cfg_next = cfg;
    for (int group = 0; group < NumGroups; group++) begin
      cfg_next.cls[group].alpha_log2   = 4'($urandom_range(alpha_high - alpha_low) + alpha_low);
      cfg_next.cls[group].reserved_min = 16'($urandom_range(min_high));
      cfg_next.cls[group].weight       = 8'd1;
      cfg_next.cls[group].strict       = 1'b0;
    end
    cfg_next.lossless     = 8'($urandom());
    cfg_next.node_reserve = NodeCountWidth'($urandom_range(100));
    cfg_change            = 1'b1;
  endtask

  task automatic phase(string name, int clocks);
    longint accept_before;
    longint shared_before;
    longint nodes_before;
    accept_before = stat_accept;
    shared_before = stat_drop_shared;
    nodes_before  = stat_drop_nodes;
    idle(clocks);
    drain();
    $display("%s: accepted %0d, shared drops %0d, node drops %0d", name,
             stat_accept - accept_before, stat_drop_shared - shared_before,
             stat_drop_nodes - nodes_before);
  endtask

  initial begin
    clock         = 0;
    errors        = 0;
    req_valid     = '0;
    req           = '0;
    rel_valid     = '0;
    rel           = '0;
    ret_valid     = '0;
    ret           = '0;
    free_nodes    = node_count_t'(NumNodes);
    cfg           = '0;
    cfg.node_reserve = NodeCountWidth'(64);
    cfg_change    = 1'b0;
    req_percent   = 0;
    queue_span    = 4;
    rel_delay_max = 400;
    free_base     = NumNodes - 200;
    free_swing    = 100;
    releasing     = 1'b1;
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

    // Few free nodes: the node reserve and lossless classes decide
    free_base  = 60;
    free_swing = 40;
    random_cfg(-2, 3, 16);
    phase("node credits", 3000);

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
    req_percent = 100;
    free_base   = NumNodes - 200;
    free_swing  = 100;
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

    // Reset in the middle of traffic, then an access right after
    req_percent = 80;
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

    $display("accepted %0d shared drops %0d node drops %0d same-queue pairs %0d",
             stat_accept, stat_drop_shared, stat_drop_nodes, stat_same_queue);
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
