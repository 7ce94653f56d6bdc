// =============================================================================
// tb_ras.sv : quarantine, flush and audit sequencing testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_ras;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;

  localparam int Watchdog      = 400_000;
  localparam int QueuesPerPort = NumQueues / NumPorts;
  localparam int QueuesPerPipe = NumQueues / NumPipes;
  localparam int SettleMin     = 8;
  localparam int LogDepth      = 32;
  localparam int WaitDepth     = 16;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  cfg_t                          cfg;
  logic [NumErrSources-1:0]      err_valid;
  err_evt_t [NumErrSources-1:0]  err;
  logic                          evt_valid;
  err_evt_t                      evt;
  ras_req_t                      req;
  ras_status_t                   status;
  logic                          cause_valid;
  qm_cause_t                     cause;
  logic                          cause_ready;
  logic [NumPipes-1:0]           ctl_valid;
  qm_ctl_t [NumPipes-1:0]        ctl;
  logic [NumPipes-1:0]           ctl_ready;
  logic [NumPipes-1:0]           done_valid;
  qm_ctl_done_t [NumPipes-1:0]   done;
  logic                          enq_ready;
  logic [EnqFifoCountWidth-1:0]  enq_waiting;
  logic [1:0]                    enq_issued;
  logic [1:0]                    enq_linked;
  logic [1:0]                    commits;
  logic [NumPipes-1:0]           walk_mark_valid;
  node_t [NumPipes-1:0]          walk_mark_node;
  logic [NumPipes-1:0]           rel_mark_valid;
  node_t [NumPipes-1:0]          rel_mark_node;
  logic [NumPipes-1:0]           marker_valid;
  marker_t [NumPipes-1:0]        marker;
  quar_t                         quar;
  flush_ret_t                    flush_ret;
  logic                          flush_ret_ready;
  logic                          audit_start;
  logic [AuditMarkPorts-1:0]     audit_mark_valid;
  node_t [AuditMarkPorts-1:0]    audit_mark_node;
  logic                          audit_sweep;
  logic                          audit_busy;
  logic                          audit_sweep_done;
  node_count_t                   audit_returned;
  logic                          conflict_valid;
  node_t                         conflict_node;
  logic                          scrub_valid;
  node_t                         scrub_node;
  logic [7:0]                    log_count;
  logic                          log_pop = 1'b0;
  logic [NumErrSources-1:0]      tb_err_valid = '0;
  err_evt_t [NumErrSources-1:0]  tb_err;
  err_evt_t                      log_head;
  logic [31:0]                   irq_status;
  logic [31:0]                   ecc_corrected;
  logic                          irq;

  ctm_ras u_ras (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .cfg_i                  (cfg),
    .init_done_i            (1'b1),
    .err_valid_i            (err_valid),
    .err_i                  (err),
    .err_lost_i             ('0),
    .evt_valid_o            (evt_valid),
    .evt_o                  (evt),
    .req_i                  (req),
    .status_o               (status),
    .cause_valid_i          (cause_valid),
    .cause_i                (cause),
    .cause_ready_o          (cause_ready),
    .ctl_valid_o            (ctl_valid),
    .ctl_o                  (ctl),
    .ctl_ready_i            (ctl_ready),
    .ctl_done_valid_i       (done_valid),
    .ctl_done_i             (done),
    .enq_ready_i            (enq_ready),
    .enq_waiting_i          (enq_waiting),
    .enq_issued_i           (enq_issued),
    .enq_linked_i           (enq_linked),
    .commits_i              (commits),
    .walk_mark_valid_i      (walk_mark_valid),
    .walk_mark_node_i       (walk_mark_node),
    .rel_mark_valid_i       (rel_mark_valid),
    .rel_mark_node_i        (rel_mark_node),
    .marker_valid_i         (marker_valid),
    .marker_i               (marker),
    .quar_o                 (quar),
    .flush_ret_o            (flush_ret),
    .flush_ret_ready_i      (flush_ret_ready),
    .audit_start_o          (audit_start),
    .audit_mark_valid_o     (audit_mark_valid),
    .audit_mark_node_o      (audit_mark_node),
    .audit_sweep_o          (audit_sweep),
    .audit_busy_i           (audit_busy),
    .audit_sweep_done_i     (audit_sweep_done),
    .audit_returned_i       (audit_returned),
    .audit_conflict_valid_i (conflict_valid),
    .audit_conflict_node_i  (conflict_node),
    .scrub_peek_valid_o     (),
    .scrub_peek_node_o      (),
    .scrub_peek_ready_i     (1'b0),
    .scrub_peek_rsp_valid_i (1'b0),
    .scrub_peek_used_i      ('0),
    .scrub_peek_error_i     (1'b0),
    .unwritten_valid_i      ('0),
    .unwritten_node_i       ('0),
    .scrub_req_valid_o      (scrub_valid),
    .scrub_req_node_o       (scrub_node),
    .scrub_req_ready_i      (1'b1),
    .scrub_head_valid_o     (),
    .scrub_head_index_o     (),
    .scrub_head_ready_i     ('1),
    .scrub_tail_valid_o     (),
    .scrub_tail_queue_o     (),
    .scrub_tail_lane_o      (),
    .scrub_tail_ready_i     (1'b1),
    .log_count_o            (log_count),
    .log_head_o             (log_head),
    .log_pop_i              (log_pop),
    .irq_status_o           (irq_status),
    .irq_clear_i            ('0),
    .irq_enable_i           ('0),
    .ecc_corrected_o        (ecc_corrected),
    .irq_o                  (irq)
  );

  // Scrub walkers on their own
  logic scrub_done;
  int   scrub_errors;

  tb_ras_scrub u_scrub_bench (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .done_o   (scrub_done),
    .errors_o (scrub_errors)
  );

  // Register file on the same status, for the APB phase
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  cfg_t        csr_cfg;
  ras_req_t    csr_req;

  ctm_csr u_csr (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .prdata_o        (prdata),
    .pready_o        (pready),
    .pslverr_o       (pslverr),
    .cfg_o           (csr_cfg),
    .init_done_i     (1'b1),
    .free_nodes_i    ('0),
    .tab_req_valid_o (),
    .tab_req_o       (),
    .tab_req_ready_i (1'b1),
    .tab_rsp_valid_i (1'b0),
    .tab_rsp_i       ('0),
    .log_count_i     (log_count),
    .log_head_i      (log_head),
    .log_pop_o       (),
    .irq_status_i    (irq_status),
    .irq_clear_o     (),
    .irq_enable_o    (),
    .ecc_corrected_i (ecc_corrected),
    .ras_req_o       (csr_req),
    .ras_status_i    (status)
  );

  // Own events go to the log as the core connects them, beside the events
  // of the log phase on the other sources
  always_comb begin
    err_valid           = tb_err_valid;
    err                 = tb_err;
    err_valid[UnitRas]  = evt_valid;
    err[UnitRas]        = evt;
  end

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int    errors = 0;
  string first_error = "";
  int    cycle = 0;

  function automatic void fail(string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    if (errors <= 10) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  function automatic int rnd(int limit);
    return (limit <= 0) ? 0 : int'($urandom_range(0, limit - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Enqueue path model: packets wait, are issued in order, link, then commit
  // ---------------------------------------------------------------------------
  int  enq_pct;
  int  fifo_ids [$];
  int  fifo_push_cycle [$];
  int  link_due [$];
  int  link_ids [$];
  int  commit_due [$];
  int  commit_ids [$];
  int  next_id;
  int  popped_total;
  int  linked_total;
  int  committed_total;
  int  push_cycle_of [int];
  int  commit_latency;

  task automatic drive_enqueue();
    int pops;
    int links;
    int cms;
    if (rnd(100) < enq_pct) begin
      fifo_ids.push_back(next_id);
      push_cycle_of[next_id] = cycle;
      next_id++;
    end
    enq_ready   = (fifo_ids.size() < 24);
    enq_waiting = EnqFifoCountWidth'(fifo_ids.size());
    pops = 0;
    while ((pops < 2) && (fifo_ids.size() > 0) && (rnd(100) < 60)) begin
      link_ids.push_back(fifo_ids.pop_front());
      link_due.push_back(cycle + 4 + rnd(8));
      pops++;
    end
    enq_issued = 2'(pops);
    popped_total += pops;
    links = 0;
    while ((links < 2) && (link_due.size() > 0) && (link_due[0] <= cycle)) begin
      void'(link_due.pop_front());
      commit_ids.push_back(link_ids.pop_front());
      commit_due.push_back(cycle + 10 + rnd(commit_latency));
      links++;
    end
    enq_linked = 2'(links);
    linked_total += links;
    cms = 0;
    while ((cms < 2) && (commit_due.size() > 0) && (commit_due[0] <= cycle)) begin
      void'(commit_due.pop_front());
      void'(commit_ids.pop_front());
      cms++;
    end
    commits = 2'(cms);
    committed_total += cms;
  endtask

  // Earliest entry still ahead of its tail read
  function automatic int oldest_waiting_push();
    return (fifo_ids.size() == 0) ? cycle + 1 : push_cycle_of[fifo_ids[0]];
  endfunction

  // ---------------------------------------------------------------------------
  // Dequeue and egress model
  // ---------------------------------------------------------------------------
  typedef struct {
    qm_ctl_t op;
    int      due;
  } pend_op_t;

  pend_op_t op_fly [NumPipes][$];
  int       marker_due [NumPipes][$];
  queue_t   marker_queue [NumPipes][$];
  bit       marker_audit [NumPipes][$];
  int       ctl_ready_pct;
  int       settle_at [queue_t];
  bit       brk_of [queue_t];
  bit       quar_deq [queue_t];
  int       walk_count [queue_t];
  int       walks_total;
  int       walk_marks_sent;
  int       walk_node_next;
  int       walk_node_queue [int];
  int       conflict_node_pick;

  // ---------------------------------------------------------------------------
  // Admission and free-node model
  // ---------------------------------------------------------------------------
  bit       quar_adm [queue_t];
  int       quar_adm_cycle [queue_t];
  int       flush_ret_count [queue_t];
  int       flush_ret_ready_pct;
  int       sweep_due;
  bit       sweep_pending;
  int       sweep_returned;
  bit       bufm_active;
  int       marks_forwarded;

  // ---------------------------------------------------------------------------
  // Expectations
  // ---------------------------------------------------------------------------
  queue_t   quar_order [$];
  bit       flush_open [queue_t];
  int       flush_issues [queue_t];
  int       flush_done_cycle [queue_t];
  bit       marker_seen [queue_t];
  bit       audit_running;
  int       audit_start_cycle;
  int       audit_popped_at_start;
  int       audit_markers_back;
  bit       audit_walk_started;
  int       audit_walk_dones;
  int       audits_done;
  int       flushes_while_audit;
  int       quar_events;
  int       refused_events;
  int       flushing_count;
  qm_cause_t cause_q [$];
  int       held_seen;
  int       retries;
  queue_t   flush_order [$];

  // Ops held back by the pipes: all of them until a clock, or the first op
  // of one kind, which then gets a cause for its own queue
  int       ctl_hold_until;
  bit       offer_cause_armed;
  qm_ctl_kind_e offer_cause_kind;
  queue_t   offer_cause_queue;
  bit       offer_cause_sent;
  logic [NumPipes-1:0] offer_held_q;
  qm_ctl_t [NumPipes-1:0] offer_prev_q;
  int       offers_kept;

  // Table model: six entries, then a wait list in quarantine order
  queue_t   model_table [$];
  queue_t   model_wait [$];
  queue_t   model_order [$];
  int       model_refused;

  // ---------------------------------------------------------------------------
  // Drive, at the falling edge
  // ---------------------------------------------------------------------------
  task automatic drive();
    drive_enqueue();
    if (offer_cause_armed) begin
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (ctl_valid[pipe] && (ctl[pipe].kind == offer_cause_kind) && offer_cause_armed) begin
          qm_cause_t item;
          item.queue         = ctl[pipe].queue;
          item.code          = ErrEccDouble;
          offer_cause_queue  = ctl[pipe].queue;
          offer_cause_armed  = 1'b0;
          offer_cause_sent   = 1'b1;
          ctl_hold_until     = cycle + 8;
          settle_at[item.queue] = 0;
          cause_q.push_front(item);
          model_cause(item.queue);
        end
      end
    end
    cause_valid = (cause_q.size() != 0);
    cause       = cause_valid ? cause_q[0] : '0;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      ctl_ready[pipe]      = (rnd(100) < ctl_ready_pct) && (cycle >= ctl_hold_until) &&
                             !(offer_cause_armed && ctl_valid[pipe] &&
                               (ctl[pipe].kind == offer_cause_kind));
      done_valid[pipe]     = 1'b0;
      done[pipe]           = '0;
      marker_valid[pipe]   = 1'b0;
      marker[pipe]         = '0;
      walk_mark_valid[pipe] = 1'b0;
      walk_mark_node[pipe]  = '0;
      rel_mark_valid[pipe]  = (rnd(100) < 20);
      rel_mark_node[pipe]   = node_t'(rnd(NumNodes));

      // Ops answer in order; a walk marks a few nodes first
      if ((op_fly[pipe].size() > 0) && (op_fly[pipe][0].due <= cycle)) begin
        pend_op_t head;
        head = op_fly[pipe][0];
        if ((head.op.kind == CtlWalk) && (rnd(3) != 0)) begin
          walk_mark_valid[pipe] = 1'b1;
          walk_mark_node[pipe]  = node_t'(walk_node_next);
          walk_node_queue[walk_node_next] = int'(head.op.queue);
          walk_node_next = (walk_node_next + 1) % NumNodes;
          walk_marks_sent++;
        end else begin
          void'(op_fly[pipe].pop_front());
          done_valid[pipe]    = 1'b1;
          done[pipe].kind     = head.op.kind;
          done[pipe].queue    = head.op.queue;
          done[pipe].complete = 1'b1;
          done[pipe].brk      = 1'b0;
          if (head.op.kind == CtlFlush) begin
            done[pipe].complete = (cycle >= settle_at[head.op.queue]);
            done[pipe].brk      = done[pipe].complete && brk_of[head.op.queue];
            if (done[pipe].complete) begin
              marker_due[pipe].push_back(cycle + 5 + rnd(40));
              marker_queue[pipe].push_back(head.op.queue);
              marker_audit[pipe].push_back(1'b0);
            end
          end else if (head.op.kind == CtlMarker) begin
            marker_due[pipe].push_back(cycle + 5 + rnd(60));
            marker_queue[pipe].push_back(head.op.queue);
            marker_audit[pipe].push_back(1'b1);
          end
        end
      end

      if ((marker_due[pipe].size() > 0) && (marker_due[pipe][0] <= cycle)) begin
        void'(marker_due[pipe].pop_front());
        marker_valid[pipe]       = 1'b1;
        marker[pipe].queue       = marker_queue[pipe].pop_front();
        marker[pipe].audit       = marker_audit[pipe].pop_front();
      end
    end

    flush_ret_ready  = (rnd(100) < flush_ret_ready_pct);
    audit_sweep_done = 1'b0;
    audit_returned   = node_count_t'(sweep_returned);
    if (sweep_pending && (sweep_due <= cycle)) begin
      sweep_pending    = 1'b0;
      bufm_active      = 1'b0;
      audit_sweep_done = 1'b1;
    end
    audit_busy = bufm_active;

    conflict_valid = 1'b0;
    conflict_node  = '0;
    if (conflict_node_pick >= 0) begin
      conflict_valid     = 1'b1;
      conflict_node      = node_t'(conflict_node_pick);
      conflict_node_pick = -1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sample, at the rising edge
  // ---------------------------------------------------------------------------
  task automatic sample();
    if (cause_valid && cause_ready) begin
      void'(cause_q.pop_front());
    end

    // Quarantine events in the log
    if (evt_valid) begin
      if ((evt.code != ErrQuarantine) || (evt.unit != UnitRas)) begin
        fail($sformatf("event code %0d unit %0d", evt.code, evt.unit));
      end
      if (evt.node == '1) refused_events++;
      else quar_events++;
    end

    // An op shown to a pipe and not taken stays, unchanged, until taken
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (offer_held_q[pipe]) begin
        if (!ctl_valid[pipe] || (ctl[pipe] != offer_prev_q[pipe])) begin
          fail($sformatf("op %0d for %0h withdrawn from pipe %0d before it was taken",
                         offer_prev_q[pipe].kind, offer_prev_q[pipe].queue, pipe));
        end else begin
          offers_kept++;
        end
      end
      offer_held_q[pipe] = ctl_valid[pipe] && !ctl_ready[pipe];
      offer_prev_q[pipe] = ctl[pipe];
    end

    // Admission messages; a queue already dropped keeps the clock of its first quarantine
    if (quar.valid) begin
      if (quar.set) begin
        if (!quar_adm.exists(quar.queue) || !quar_adm[quar.queue]) begin
          quar_adm_cycle[quar.queue] = cycle;
        end
        quar_adm[quar.queue] = 1'b1;
      end else begin
        if (!quar_adm.exists(quar.queue) || !quar_adm[quar.queue]) begin
          fail($sformatf("quarantine of %0h cleared at admission but not set", quar.queue));
        end
        quar_adm[quar.queue] = 1'b0;
      end
    end
    if (flush_ret.valid && flush_ret_ready && flush_open.exists(flush_ret.queue) &&
        flush_open[flush_ret.queue]) begin
      flush_open[flush_ret.queue] = 1'b0;
      flushing_count--;
    end
    if (flush_ret.valid && flush_ret_ready) begin
      if (!marker_seen.exists(flush_ret.queue) || !marker_seen[flush_ret.queue]) begin
        fail($sformatf("charge of %0h returned before its flush marker left egress",
                       flush_ret.queue));
      end
      marker_seen[flush_ret.queue] = 1'b0;
      flush_ret_count[flush_ret.queue] = flush_ret_count.exists(flush_ret.queue) ?
                                         flush_ret_count[flush_ret.queue] + 1 : 1;
    end

    // Ops taken by the dequeue
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      if (ctl_valid[pipe] && ctl_ready[pipe]) begin
        pend_op_t entry;
        queue_t   queue;
        queue = ctl[pipe].queue;
        if (queue_pipe(queue) != pipe_t'(pipe)) begin
          fail($sformatf("op for %0h on pipe %0d", queue, pipe));
        end
        entry.op  = ctl[pipe];
        entry.due = cycle + 3 + rnd(15);
        op_fly[pipe].push_back(entry);
        case (ctl[pipe].kind)
          CtlQuar: begin
            quar_deq[queue] = 1'b1;
          end
          CtlRelease: begin
            quar_deq[queue] = 1'b0;
          end
          CtlFlush: begin
            check_flush_issue(queue);
          end
          CtlWalk: begin
            if (!audit_running) fail("walk outside an audit");
            if (audit_markers_back != NumPipes) fail("walk before both audit markers were back");
            if (!audit_walk_started) begin
              audit_walk_started = 1'b1;
              if (committed_total < audit_popped_at_start) begin
                fail($sformatf("walks started with %0d of %0d earlier enqueues committed",
                               committed_total, audit_popped_at_start));
              end
            end
            walk_count[queue] = walk_count.exists(queue) ? walk_count[queue] + 1 : 1;
            walks_total++;
          end
          CtlMarker: begin
            if (!audit_running) fail("audit marker outside an audit");
          end
          default: fail("op of no kind");
        endcase
      end
      if (done_valid[pipe] && (done[pipe].kind == CtlWalk)) begin
        audit_walk_dones++;
      end
      if (done_valid[pipe] && (done[pipe].kind == CtlFlush)) begin
        if (!done[pipe].complete) begin
          retries++;
        end else begin
          flush_done_cycle[done[pipe].queue] = cycle;
          if (status.port_flush_busy == '0) flush_order.push_back(done[pipe].queue);
        end
      end
      if (marker_valid[pipe] && marker[pipe].audit) begin
        audit_markers_back++;
      end else if (marker_valid[pipe]) begin
        marker_seen[marker[pipe].queue] = 1'b1;
      end
    end

    // Free-node manager side of the audit
    if (audit_start) begin
      if (audit_running || (flushing_count != 0)) begin
        fail("audit started during a flush or another audit");
      end
      audit_running         = 1'b1;
      audit_start_cycle     = cycle;
      audit_popped_at_start = popped_total;
      audit_markers_back    = 0;
      audit_walk_started    = 1'b0;
      audit_walk_dones      = 0;
      walk_count.delete();
      walks_total           = 0;
      bufm_active           = 1'b1;
    end
    for (int port = 0; port < AuditMarkPorts; port++) begin
      if (audit_mark_valid[port]) begin
        marks_forwarded++;
        if (!audit_running) fail("mark outside an audit");
      end
    end
    if (audit_sweep) begin
      if (!audit_running || (walks_total != NumQueues) || (audit_walk_dones != NumQueues)) begin
        fail($sformatf("sweep after %0d walks issued and %0d done", walks_total,
                       audit_walk_dones));
      end
      foreach (walk_count[queue]) begin
        if (walk_count[queue] != 1) fail($sformatf("queue %0h walked %0d times", queue,
                                                  walk_count[queue]));
      end
      sweep_pending  = 1'b1;
      sweep_due      = cycle + 20 + rnd(50);
      sweep_returned = rnd(500);
    end
    if (audit_sweep_done) begin
      audit_running = 1'b0;
      audits_done++;
    end
    if (status.audit_held) held_seen++;
  endtask

  // A flush op: its queue quarantined at admission, every packet admitted
  // before that already past its tail read, no audit running, one at a time
  function automatic void check_flush_issue(queue_t queue);
    if (!quar_adm.exists(queue) || !quar_adm[queue]) begin
      fail($sformatf("flush of %0h before its quarantine at admission", queue));
      return;
    end
    if (oldest_waiting_push() <= quar_adm_cycle[queue] + SettleMin) begin
      fail($sformatf("flush of %0h while an enqueue from before its quarantine waits", queue));
    end
    if (audit_running) begin
      flushes_while_audit++;
      fail($sformatf("flush of %0h during an audit", queue));
    end
    flush_issues[queue] = flush_issues.exists(queue) ? flush_issues[queue] + 1 : 1;
    if (!flush_open.exists(queue) || !flush_open[queue]) begin
      flush_open[queue] = 1'b1;
      flushing_count++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  task automatic step();
    @(negedge clk);
    req.audit_start   = 1'b0;
    req.port_flush    = '0;
    req.release_valid = 1'b0;
    drive();
    @(posedge clk);
    cycle++;
    sample();
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  task automatic send_cause(queue_t queue, err_code_e code);
    qm_cause_t item;
    item.queue = queue;
    item.code  = code;
    cause_q.push_back(item);
    while (cause_q.size() != 0) step();
  endtask

  function automatic quar_entry_t entry_of(queue_t queue);
    foreach (status.quar_entry[idx]) begin
      if (status.quar_entry[idx].valid && (status.quar_entry[idx].queue == queue)) begin
        return status.quar_entry[idx];
      end
    end
    return '0;
  endfunction

  task automatic wait_flushed(queue_t queue, int limit);
    int start;
    start = cycle;
    while (!entry_of(queue).flushed && (cycle - start < limit)) step();
    if (!entry_of(queue).flushed) fail($sformatf("%0h not flushed after %0d clocks", queue,
                                                 limit));
  endtask

  task automatic release_queue(queue_t queue);
    @(negedge clk);
    req.release_valid = 1'b1;
    req.release_queue = queue;
    drive();
    @(posedge clk);
    cycle++;
    sample();
    steps(20);
  endtask

  task automatic request_audit();
    @(negedge clk);
    req.audit_start = 1'b1;
    drive();
    @(posedge clk);
    cycle++;
    sample();
  endtask

  task automatic wait_audit(int limit);
    int start;
    start = cycle;
    while ((status.audit_busy || status.audit_requested) && (cycle - start < limit)) step();
    if (status.audit_busy || status.audit_requested) fail("audit did not finish");
  endtask

  function automatic queue_t q_of(int port, int index);
    return {port_t'(port), (QueueWidth - PortWidth)'(index)};
  endfunction

  // A queue enters the flush order when it takes an entry
  function automatic void model_cause(queue_t queue);
    if ((model_table.size() < QuarEntries) && (model_wait.size() == 0)) begin
      model_table.push_back(queue);
      model_order.push_back(queue);
    end else begin
      model_refused++;
      if (model_wait.size() < WaitDepth) model_wait.push_back(queue);
    end
  endfunction

  function automatic void model_release(queue_t queue);
    foreach (model_table[idx]) begin
      if (model_table[idx] == queue) begin
        model_table.delete(idx);
        break;
      end
    end
    if (model_wait.size() != 0) begin
      model_table.push_back(model_wait[0]);
      model_order.push_back(model_wait.pop_front());
    end
  endfunction

  function automatic bit in_group(queue_t queue, queue_t group[$]);
    foreach (group[idx]) begin
      if (group[idx] == queue) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Faults on several queues, sent back to back
  task automatic send_causes(queue_t queues[$], err_code_e code);
    foreach (queues[idx]) begin
      qm_cause_t item;
      item.queue = queues[idx];
      item.code  = code;
      cause_q.push_back(item);
      model_cause(queues[idx]);
    end
    while (cause_q.size() != 0) step();
  endtask

  // Flush completions in the model's order, one flush and one charge return each
  task automatic check_flush_order(string name);
    if (flush_order.size() != model_order.size()) begin
      fail($sformatf("%s: %0d flushes completed, model %0d", name, flush_order.size(),
                     model_order.size()));
    end
    foreach (model_order[idx]) begin
      if ((idx < flush_order.size()) && (flush_order[idx] != model_order[idx])) begin
        fail($sformatf("%s: flush %0d of %0h, model %0h", name, idx, flush_order[idx],
                       model_order[idx]));
      end
      if (!flush_issues.exists(model_order[idx]) || (flush_issues[model_order[idx]] != 1) ||
          !flush_ret_count.exists(model_order[idx]) || (flush_ret_count[model_order[idx]] != 1)) begin
        fail($sformatf("%s: %0h flushed by %0d ops with %0d charge returns", name,
                       model_order[idx], flush_issues[model_order[idx]],
                       flush_ret_count[model_order[idx]]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB access; the request pulses of the access clock are returned
  // ---------------------------------------------------------------------------
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output ras_req_t pulse);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    #0.1;
    rdata = prdata;
    pulse = csr_req;
    if (!pready || pslverr) fail($sformatf("APB access to %03h: ready %0d slverr %0d", addr,
                                           pready, pslverr));
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check_read(logic [11:0] addr, logic [31:0] expected, string name);
    logic [31:0] value;
    ras_req_t    pulse;
    apb(1'b0, addr, '0, value, pulse);
    if (value != expected) fail($sformatf("%s reads %08h, expected %08h", name, value, expected));
  endtask

  task automatic register_phase();
    logic [31:0] value;
    ras_req_t    pulse;
    check_read(RegQuarStatus, {status.quar_refused, 13'd0, status.quar_used}, "QuarStatus");
    for (int idx = 0; idx < QuarEntries; idx++) begin
      quar_entry_t entry;
      entry = status.quar_entry[idx];
      check_read(RegQuarEntry + 12'(4 * idx), {entry.valid, entry.flushed, entry.brk, 1'b0,
                 entry.code, 8'd0, 16'(entry.queue)}, $sformatf("QuarEntry%0d", idx));
    end
    check_read(RegAuditStatus, {status.audit_count, 14'd0, status.audit_held, status.audit_busy},
               "AuditStatus");
    check_read(RegAuditRet, 32'(status.audit_returned), "AuditRet");
    check_read(RegLostEvents, {status.lost_unit, status.lost_log}, "LostEvents");
    check_read(RegEccUncorr, status.ecc_uncorrected, "EccUncorr");
    check_read(RegScrubPasses, status.scrub_passes, "ScrubPasses");
    check_read(RegPortFlush, 32'(status.port_flush_busy), "PortFlush");

    apb(1'b1, RegAuditPeriod, 32'h0001_2345, value, pulse);
    check_read(RegAuditPeriod, 32'h0001_2345, "AuditPeriod");
    apb(1'b1, RegAuditCtrl, 32'h2, value, pulse);
    if (pulse.audit_start) fail("AuditCtrl bit 1 alone started an audit");
    if (!csr_req.audit_periodic || (csr_req.audit_period != 32'h0001_2345)) begin
      fail("periodic audit setting not passed on");
    end
    check_read(RegAuditCtrl, {30'd0, 1'b1, status.audit_requested}, "AuditCtrl");
    apb(1'b1, RegAuditCtrl, 32'h1, value, pulse);
    if (!pulse.audit_start || csr_req.audit_periodic) fail("AuditCtrl write of 1");
    apb(1'b1, RegPortFlush, 32'hA, value, pulse);
    if (pulse.port_flush != 4'b1010) fail("PortFlush write pulse");
    apb(1'b1, RegQuarRelease, 32'(q_of(1, 33)), value, pulse);
    if (!pulse.release_valid || (pulse.release_queue != q_of(1, 33))) fail("QuarRelease pulse");
    apb(1'b0, RegQuarRelease, '0, value, pulse);
    if ((value != '0) || pulse.release_valid) fail("QuarRelease read");
  endtask

  // ---------------------------------------------------------------------------
  // Error log: unit order within a clock, entries dropped when full
  // ---------------------------------------------------------------------------
  // The model sees each clock's events one edge after they are driven, as the
  // log does, and the free entries of the log before that edge's pop.
  task automatic log_phase();
    err_evt_t    expect_log[$];
    err_evt_t    pending[$];
    err_evt_t    evt_now;
    int          dropped;
    int          singles;
    int          pops;
    int          lost_before;
    logic [31:0] corr_before;
    int          load;

    while (log_count != 0) begin
      @(negedge clk);
      log_pop = 1'b1;
      drive();
      @(posedge clk);
      cycle++;
      sample();
    end
    @(negedge clk);
    log_pop     = 1'b0;
    lost_before = status.lost_log;
    corr_before = ecc_corrected;
    dropped     = 0;
    singles     = 0;
    pops        = 0;

    for (int clock = 0; clock < 6000; clock++) begin
      int space;
      @(negedge clk);
      if (log_count != 8'(expect_log.size())) begin
        fail($sformatf("log holds %0d entries, model %0d", log_count, expect_log.size()));
      end
      if ((expect_log.size() != 0) && (log_head != expect_log[0])) begin
        fail($sformatf("log head %h, model %h", log_head, expect_log[0]));
      end

      // Bursts that overflow, then a trickle that drains
      load    = ((clock / 500) % 2 == 0) ? 40 : 4;
      log_pop = ($urandom_range(0, 99) < 50);
      tb_err_valid = '0;
      for (int source = 0; source < NumErrSources; source++) begin
        tb_err[source]       = '0;
        tb_err[source].code  = err_code_e'($urandom_range(1, 15));
        tb_err[source].unit  = err_unit_e'(source);
        tb_err[source].queue = queue_t'($urandom);
        tb_err[source].node  = node_t'($urandom);
        if ((source != UnitRas) && ($urandom_range(0, 99) < load)) begin
          tb_err_valid[source] = 1'b1;
        end
      end
      drive();

      // Effect of the coming edge
      space = LogDepth - expect_log.size();
      if (log_pop && (expect_log.size() != 0)) begin
        void'(expect_log.pop_front());
        pops++;
      end
      foreach (pending[idx]) begin
        if (idx < space) expect_log.push_back(pending[idx]);
        else dropped++;
      end
      pending.delete();
      #0;
      for (int source = 0; source < NumErrSources; source++) begin
        if (err_valid[source]) begin
          evt_now = err[source];
          pending.push_back(evt_now);
          singles += (evt_now.code == ErrEccSingle);
        end
      end
      @(posedge clk);
      cycle++;
      sample();
    end

    @(negedge clk);
    tb_err_valid = '0;
    log_pop      = 1'b0;
    drive();
    steps(4);
    if (32'(status.lost_log) - 32'(lost_before) != 32'(dropped)) begin
      fail($sformatf("LostEvents log count rose by %0d, model dropped %0d",
                     status.lost_log - lost_before, dropped));
    end
    if (ecc_corrected - corr_before != 32'(singles)) begin
      fail($sformatf("EccCorr rose by %0d, model %0d", ecc_corrected - corr_before, singles));
    end
    $display("log: %0d entries popped, %0d dropped when full, %0d single-bit events", pops,
             dropped, singles);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    queue_t qa;
    queue_t qb;
    queue_t qc;
    int     returns;
    int     audits_before;

    cfg                 = '0;
    req                 = '0;
    psel                = 1'b0;
    penable             = 1'b0;
    pwrite              = 1'b0;
    paddr               = '0;
    pwdata              = '0;
    cause_valid         = 1'b0;
    cause               = '0;
    enq_pct             = 60;
    ctl_ready_pct       = 70;
    flush_ret_ready_pct = 60;
    commit_latency      = 200;
    conflict_node_pick  = -1;
    ctl_hold_until      = 0;
    offer_cause_armed   = 1'b0;
    offer_cause_sent    = 1'b0;
    offer_held_q        = '0;
    offers_kept         = 0;
    next_id             = 0;
    walk_node_next      = 0;
    sweep_pending       = 1'b0;
    bufm_active         = 1'b0;
    audit_running       = 1'b0;
    flushing_count      = 0;
    enq_ready           = 1'b1;
    enq_waiting         = '0;
    enq_issued          = '0;
    enq_linked          = '0;
    commits             = '0;
    ctl_ready           = '0;
    done_valid          = '0;
    done                = '0;
    marker_valid        = '0;
    marker              = '0;
    walk_mark_valid     = '0;
    walk_mark_node      = '0;
    rel_mark_valid      = '0;
    rel_mark_node       = '0;
    flush_ret_ready     = 1'b1;
    audit_busy          = 1'b0;
    audit_sweep_done    = 1'b0;
    audit_returned      = '0;
    conflict_valid      = 1'b0;
    conflict_node       = '0;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    steps(20);

    // Quarantine on each cause: drop at admission, stop at the dequeue, logged
    qa = q_of(1, 5);
    qb = q_of(2, 9);
    qc = q_of(3, 17);
    settle_at[qa] = 0;
    settle_at[qb] = cycle + 600;
    settle_at[qc] = 0;
    brk_of[qa]    = 1'b0;
    brk_of[qb]    = 1'b1;
    brk_of[qc]    = 1'b0;
    send_cause(qa, ErrEccDouble);
    send_cause(qb, ErrOwner);
    send_cause(qa, ErrCountRange);
    send_cause(qc, ErrNodeRange);
    steps(40);
    if (!quar_adm[qa] || !quar_adm[qb] || !quar_adm[qc] || !quar_deq[qa] || !quar_deq[qb] ||
        !quar_deq[qc]) begin
      fail("a quarantine did not reach admission and the dequeue");
    end
    if ((entry_of(qa).code != ErrEccDouble) || (entry_of(qb).code != ErrOwner) ||
        (entry_of(qc).code != ErrNodeRange) || (status.quar_used != 3) || (quar_events != 3)) begin
      fail($sformatf("table holds %0d entries after 3 queues, %0d events", status.quar_used,
                     quar_events));
    end

    // Flushes in quarantine order, qb retried until its commits are in
    wait_flushed(qa, 3000);
    wait_flushed(qb, 5000);
    wait_flushed(qc, 3000);
    if ((flush_done_cycle[qa] > flush_done_cycle[qb]) ||
        (flush_done_cycle[qb] > flush_done_cycle[qc])) begin
      fail("flushes out of quarantine order");
    end
    if ((retries == 0) || (flush_issues[qb] < 2)) begin
      fail($sformatf("no retry of the flush with commits outstanding (%0d issues)",
                     flush_issues[qb]));
    end
    if (!entry_of(qb).brk || entry_of(qa).brk) fail("break flags of the entries");
    steps(50);
    if ((flush_ret_count[qa] != 1) || (flush_ret_count[qb] != 1) ||
        (flush_ret_count[qc] != 1)) begin
      fail("one charge return per flushed queue");
    end

    // Release: ignored before the flush, effective after
    release_queue(qa);
    if (entry_of(qa).valid || quar_adm[qa] || quar_deq[qa]) fail("release of a flushed queue");
    settle_at[qa] = cycle + 100000;
    send_cause(qa, ErrEccDouble);
    steps(30);
    release_queue(qa);
    if (!entry_of(qa).valid || !quar_adm[qa]) fail("release before the flush took effect");
    settle_at[qa] = cycle;
    wait_flushed(qa, 3000);
    release_queue(qa);
    release_queue(qb);
    release_queue(qc);
    if (status.quar_used != 0) fail("entries left after releases");

    // Seven faults at once: six take entries, the seventh waits quarantined
    // and takes the entry that the first release frees
    begin
      queue_t    group[$];
      queue_t    single[$];
      queue_t    seventh;
      int        quar_before;
      int        refused_before;
      longint    release_at;
      quar_entry_t entry;

      for (int k = 0; k < QuarEntries; k++) group.push_back(q_of(k % NumPorts, 40 + k));
      seventh = q_of(0, 60);
      foreach (group[idx]) settle_at[group[idx]] = 0;
      settle_at[seventh] = 0;
      model_table.delete();
      model_wait.delete();
      model_order.delete();
      model_refused = 0;
      flush_order.delete();
      flush_issues.delete();
      flush_ret_count.delete();
      quar_before    = quar_events;
      refused_before = refused_events;
      send_causes(group, ErrEccDouble);
      single.push_back(seventh);
      send_causes(single, ErrOwner);
      steps(30);
      if ((status.quar_refused != 16'(model_refused)) || (refused_events - refused_before != 1) ||
          !quar_adm[seventh] || !quar_deq[seventh] || entry_of(seventh).valid) begin
        fail($sformatf("refused %0d, refused events %0d, model %0d", status.quar_refused,
                       refused_events - refused_before, model_refused));
      end
      foreach (group[idx]) wait_flushed(group[idx], 4000);
      steps(500);
      if (entry_of(seventh).valid || flush_done_cycle.exists(seventh)) begin
        fail("the waiting queue took an entry while the table was full");
      end
      if (status.port_flush_busy != '0) fail("port flush during the wait list phase");

      // The third entry is released, and the seventh queue takes it
      release_at = cycle;
      release_queue(group[2]);
      model_release(group[2]);
      entry = entry_of(seventh);
      if (!entry.valid || entry.flushed || entry.brk || (entry.code != ErrOwner)) begin
        fail($sformatf("waiting queue entry %p after the release", entry));
      end
      wait_flushed(seventh, 4000);
      steps(50);
      if (flush_done_cycle[seventh] < release_at) fail("waiting queue flushed before the release");
      if ((quar_events - quar_before != QuarEntries) || (refused_events - refused_before != 1)) begin
        fail($sformatf("%0d quarantine and %0d refused events for seven queues",
                       quar_events - quar_before, refused_events - refused_before));
      end
      if (status.port_flush_busy != '0) fail("port flush during the wait list phase");
      check_flush_order("seven queues");
      foreach (group[idx]) if (idx != 2) release_queue(group[idx]);
      release_queue(seventh);
      if (status.quar_used != 0) fail("entries left after the wait list phase");
      $display("wait list: %0d flushes in model order, seventh taken %0d clocks after the release",
               flush_order.size(), flush_done_cycle[seventh] - release_at);
    end

    // A full wait list: the next refused queue has no place and only a port
    // flush flushes it. The port flush skips the waiting queues of its port.
    begin
      queue_t    table_group[$];
      queue_t    wait_group[$];
      queue_t    single[$];
      queue_t    overflow;
      int        refused_before;
      int        port_returns;

      for (int k = 0; k < QuarEntries; k++) table_group.push_back(q_of(k % NumPorts, 100 + k));
      for (int k = 0; k < WaitDepth; k++) wait_group.push_back(q_of(k % NumPorts, 120 + k));
      overflow = q_of(3, 200);
      foreach (table_group[idx]) settle_at[table_group[idx]] = cycle + 100000;
      foreach (wait_group[idx]) settle_at[wait_group[idx]] = 0;
      settle_at[overflow] = 0;
      model_table.delete();
      model_wait.delete();
      model_order.delete();
      model_refused = 0;
      flush_order.delete();
      flush_issues.delete();
      flush_ret_count.delete();
      refused_before = int'(status.quar_refused);
      send_causes(table_group, ErrEccDouble);
      send_causes(wait_group, ErrOwner);
      single.push_back(overflow);
      send_causes(single, ErrOwner);
      steps(40);
      if ((int'(status.quar_refused) - refused_before != model_refused) || (model_refused != 17) ||
          !quar_adm[overflow] || !quar_deq[overflow]) begin
        fail($sformatf("full wait list: refused rose by %0d, model %0d",
                       int'(status.quar_refused) - refused_before, model_refused));
      end
      foreach (table_group[idx]) settle_at[table_group[idx]] = cycle;
      foreach (table_group[idx]) wait_flushed(table_group[idx], 6000);

      // Port 3 holds the overflow queue and four waiting queues
      @(negedge clk);
      req.port_flush = 4'b1000;
      drive();
      @(posedge clk);
      cycle++;
      sample();
      steps(2);
      while ((status.port_flush_busy != '0) && (cycle < Watchdog - 1000)) step();
      steps(20);
      if (quar_adm[overflow] || quar_deq[overflow] || !flush_ret_count.exists(overflow)) begin
        fail("the queue without a place was not flushed by the port flush");
      end
      port_returns = 0;
      foreach (flush_ret_count[queue]) port_returns += flush_ret_count[queue];
      foreach (wait_group[idx]) begin
        if (!quar_adm[wait_group[idx]] || !quar_deq[wait_group[idx]] ||
            flush_ret_count.exists(wait_group[idx])) begin
          fail($sformatf("waiting queue %0h touched by the port flush", wait_group[idx]));
        end
      end
      flush_ret_count.delete();
      flush_issues.delete();
      foreach (table_group[idx]) begin
        flush_ret_count[table_group[idx]] = 1;
        flush_issues[table_group[idx]] = 1;
      end

      // Releases let the waiting queues in one at a time, in their order
      while (model_table.size() != 0) begin
        queue_t oldest;
        oldest = model_table[0];
        wait_flushed(oldest, 6000);
        release_queue(oldest);
        model_release(oldest);
      end
      steps(50);
      if (status.quar_used != 0) fail("entries left after the full wait list phase");
      check_flush_order("full wait list");
      $display("full wait list: %0d flushes in model order, port flush returned %0d charges",
               flush_order.size(), port_returns);
    end

    // DR-10, audit asked for during a flush: held until the flush is done
    settle_at[q_of(1, 70)] = cycle + 800;
    send_cause(q_of(1, 70), ErrEccDouble);
    steps(40);
    request_audit();
    steps(100);
    if (!status.audit_held || audit_running) fail("audit not held behind the flush");
    wait_flushed(q_of(1, 70), 4000);
    wait_audit(40000);
    if ((audits_done != 1) || (status.audit_count != 1) ||
        (status.audit_returned != 20'(sweep_returned))) begin
      fail($sformatf("audits %0d, count %0d", audits_done, status.audit_count));
    end

    // DR-10, quarantine during an audit: immediate, flushed after the sweep
    request_audit();
    while (!audit_walk_started) step();
    settle_at[q_of(2, 80)] = 0;
    send_cause(q_of(2, 80), ErrOwner);
    steps(30);
    if (!quar_adm[q_of(2, 80)] || !quar_deq[q_of(2, 80)]) fail("quarantine waited for the audit");
    if (entry_of(q_of(2, 80)).flushed || !audit_running) fail("flush during the audit");
    wait_audit(40000);
    wait_flushed(q_of(2, 80), 4000);
    if (flush_done_cycle[q_of(2, 80)] < audit_start_cycle) fail("flush result before the audit");

    // A conflict on a walked node quarantines the queue that walked it
    request_audit();
    while (walk_marks_sent == 0 || !audit_walk_started) step();
    begin
      int node;
      int owner;
      node  = (walk_node_next + NumNodes - 1) % NumNodes;
      owner = walk_node_queue[node];
      conflict_node_pick = node;
      settle_at[queue_t'(owner)] = 0;
      steps(20);
      if (!entry_of(queue_t'(owner)).valid || (entry_of(queue_t'(owner)).code != ErrDoubleFree)) begin
        fail($sformatf("conflict on node %0d did not quarantine %0h", node, owner));
      end
      wait_audit(40000);
      wait_flushed(queue_t'(owner), 4000);
      release_queue(queue_t'(owner));
    end
    release_queue(q_of(1, 70));
    release_queue(q_of(2, 80));

    // Port flush of port 2: every queue but the held one flushed and released
    settle_at[q_of(2, 3)] = cycle + 300;
    send_cause(q_of(2, 3), ErrEccDouble);
    wait_flushed(q_of(2, 3), 4000);
    steps(100);
    for (int k = 0; k < QueuesPerPort; k++) begin
      if (q_of(2, k) != q_of(2, 3)) settle_at[q_of(2, k)] = (k % 7 == 0) ? cycle + 300 : 0;
      brk_of[q_of(2, k)] = (k % 11 == 0);
    end
    flush_ret_count.delete();
    @(negedge clk);
    req.port_flush = 4'b0100;
    drive();
    @(posedge clk);
    cycle++;
    sample();
    steps(2);
    while ((status.port_flush_busy != '0) && (cycle < Watchdog - 1000)) step();
    steps(20);
    returns = 0;
    for (int k = 0; k < QueuesPerPort; k++) begin
      queue_t queue;
      queue = q_of(2, k);
      if (queue == q_of(2, 3)) begin
        if (!quar_adm[queue] || !quar_deq[queue] || flush_ret_count.exists(queue)) begin
          fail("the held queue was touched by the port flush");
        end
      end else begin
        returns += flush_ret_count.exists(queue) ? 1 : 0;
        if (quar_adm[queue]) fail($sformatf("%0h still dropped after the port flush", queue));
        if (!flush_ret_count.exists(queue) || (flush_ret_count[queue] == 0)) begin
          fail($sformatf("%0h charge not returned by the port flush", queue));
        end
      end
    end
    $display("port flush: %0d queues returned, %0d retried flush results", returns, retries);
    release_queue(q_of(2, 3));
    if (status.quar_used != 0) fail("entries left before the held offers");

    // A cause for the queue whose port flush op the pipe holds back: the op
    // stays offered. First a flush op and a release op of port 1 while
    // entries are free, then a flush op of port 3 with the table full.
    begin
      queue_t flush_queue;
      queue_t release_queue_held;
      queue_t table_group[$];
      int     refused_before;
      int     kept_before;

      model_table.delete();
      model_wait.delete();
      model_order.delete();
      kept_before = offers_kept;
      for (int k = 0; k < QueuesPerPort; k++) begin
        settle_at[q_of(1, k)] = 0;
        brk_of[q_of(1, k)]    = 1'b0;
        settle_at[q_of(3, k)] = 0;
        brk_of[q_of(3, k)]    = 1'b0;
      end
      offer_cause_kind  = CtlFlush;
      offer_cause_armed = 1'b1;
      offer_cause_sent  = 1'b0;
      @(negedge clk);
      req.port_flush = 4'b0010;
      drive();
      @(posedge clk);
      cycle++;
      sample();
      while (!offer_cause_sent && (cycle < Watchdog - 1000)) step();
      flush_queue = offer_cause_queue;
      offer_cause_kind  = CtlRelease;
      offer_cause_armed = 1'b1;
      offer_cause_sent  = 1'b0;
      while (!offer_cause_sent && (cycle < Watchdog - 1000)) step();
      release_queue_held = offer_cause_queue;
      while ((status.port_flush_busy != '0) && (cycle < Watchdog - 1000)) step();
      steps(20);
      if (!entry_of(flush_queue).valid || !entry_of(release_queue_held).valid ||
          !quar_adm[flush_queue] || !quar_deq[flush_queue] || !quar_adm[release_queue_held] ||
          !quar_deq[release_queue_held]) begin
        fail($sformatf("queues %0h and %0h lost their quarantine to the port flush", flush_queue,
                       release_queue_held));
      end
      for (int k = 0; k < QueuesPerPort; k++) begin
        if ((q_of(1, k) != flush_queue) && (q_of(1, k) != release_queue_held) &&
            (quar_adm[q_of(1, k)] || quar_deq[q_of(1, k)])) begin
          fail($sformatf("%0h still quarantined after the port flush", q_of(1, k)));
        end
      end
      wait_flushed(flush_queue, 4000);
      wait_flushed(release_queue_held, 4000);
      release_queue(flush_queue);
      release_queue(release_queue_held);
      model_table.delete();
      if (status.quar_used != 0) fail("entries left after the held port 1 offers");

      // The table full, so the cause waits for an entry
      for (int k = 0; k < QuarEntries; k++) table_group.push_back(q_of(0, 90 + k));
      foreach (table_group[idx]) settle_at[table_group[idx]] = 0;
      send_causes(table_group, ErrEccDouble);
      foreach (table_group[idx]) wait_flushed(table_group[idx], 4000);
      refused_before    = refused_events;
      offer_cause_kind  = CtlFlush;
      offer_cause_armed = 1'b1;
      offer_cause_sent  = 1'b0;
      @(negedge clk);
      req.port_flush = 4'b1000;
      drive();
      @(posedge clk);
      cycle++;
      sample();
      steps(2);
      while ((status.port_flush_busy != '0) && (cycle < Watchdog - 1000)) step();
      steps(20);
      flush_queue = offer_cause_queue;
      if (!offer_cause_sent || (refused_events != refused_before + 1) ||
          entry_of(flush_queue).valid || !quar_adm[flush_queue] || !quar_deq[flush_queue]) begin
        fail($sformatf("port 3 flush: waiting queue %0h, %0d refused events", flush_queue,
                       refused_events - refused_before));
      end
      while (model_table.size() != 0) begin
        queue_t oldest;
        oldest = model_table[0];
        wait_flushed(oldest, 6000);
        release_queue(oldest);
        model_release(oldest);
      end
      if ((status.quar_used != 0) || quar_adm[flush_queue]) begin
        fail("the waiting queue was not flushed and released in turn");
      end
      $display("held offers: %0d clocks of ops kept, causes on %0h, %0h and %0h",
               offers_kept - kept_before, release_queue_held, flush_queue, table_group[0]);
    end

    // Audit conflicts in the clock after a QuarRelease write and while the
    // action queue is full are kept until quarantine takes them
    begin
      int     node;
      queue_t owner;
      queue_t group[$];
      int     lost_before;

      model_table.delete();
      model_wait.delete();
      model_order.delete();
      lost_before = int'(status.lost_unit);
      request_audit();
      while (walk_marks_sent < 8 || !audit_walk_started) step();
      node  = (walk_node_next + NumNodes - 1) % NumNodes;
      owner = queue_t'(walk_node_queue[node]);
      settle_at[owner] = 0;
      @(negedge clk);
      req.release_valid  = 1'b1;
      req.release_queue  = q_of(3, 250);
      conflict_node_pick = node;
      drive();
      @(posedge clk);
      cycle++;
      sample();
      model_cause(owner);
      steps(20);
      if (!entry_of(owner).valid || (entry_of(owner).code != ErrDoubleFree)) begin
        fail($sformatf("conflict of %0h after a release write was not kept", owner));
      end

      // Eight new queues fill the action queue while the pipes take no op
      ctl_hold_until = Watchdog;
      for (int k = 0; k < 8; k++) begin
        group.push_back(q_of(3, 160 + k));
        settle_at[q_of(3, 160 + k)] = 0;
      end
      send_causes(group, ErrOwner);
      steps(4);
      if (!u_ras.u_quar.act_full) fail("action queue not full");
      for (int back = 2; back < 16; back++) begin
        int     pick;
        queue_t queue;
        pick  = (walk_node_next + NumNodes - back) % NumNodes;
        queue = queue_t'(walk_node_queue[pick]);
        if ((queue != owner) && !entry_of(queue).valid && !in_group(queue, group)) begin
          node  = pick;
          owner = queue;
          break;
        end
      end
      if (entry_of(owner).valid) fail("no walked queue left for the second conflict");
      settle_at[owner]   = 0;
      conflict_node_pick = node;
      steps(30);
      model_cause(owner);
      ctl_hold_until = 0;
      steps(40);
      if (!quar_adm[owner] || !quar_deq[owner]) begin
        fail($sformatf("conflict of %0h with the action queue full was not kept", owner));
      end
      if (int'(status.lost_unit) != lost_before) begin
        fail($sformatf("LostEvents rose by %0d", int'(status.lost_unit) - lost_before));
      end
      wait_audit(40000);
      while (model_table.size() != 0) begin
        queue_t oldest;
        oldest = model_table[0];
        wait_flushed(oldest, 6000);
        release_queue(oldest);
        model_release(oldest);
      end
      steps(50);
      if (status.quar_used != 0) fail("entries left after the conflict phase");
      $display("held conflicts: second on %0h, %0d quarantines refused", owner, model_refused);
    end

    // Periodic audits
    audits_before = audits_done;
    @(negedge clk);
    req.audit_periodic = 1'b1;
    req.audit_period   = 32'd2000;
    steps(30000);
    req.audit_periodic = 1'b0;
    wait_audit(40000);
    if (audits_done - audits_before < 3) fail($sformatf("%0d periodic audits",
                                                         audits_done - audits_before));

    register_phase();
    log_phase();
    wait (scrub_done);

    $display("quarantine events %0d, refused %0d, flush retries %0d, audits %0d, held clocks %0d, marks %0d",
             quar_events, refused_events, retries, audits_done, held_seen, marks_forwarded);
    errors += scrub_errors;
    if (errors == 0) begin
      $display("TEST PASSED ras");
    end else begin
      $display("TEST FAILED ras: %s", first_error);
    end
    $finish;
  end

  initial begin
    wait (cycle >= Watchdog);
    $display("TEST FAILED ras: watchdog");
    $finish;
  end

endmodule

