// =============================================================================
// tb_bufm_formal.sv : random run of the bufm conservation harness
// =============================================================================

module tb_bufm_formal;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;

  localparam int unsigned Clocks   = 200000;
  localparam int unsigned Watchdog = Clocks + 10;

  logic                         clk;
  node_t                        magic;
  logic [NumPipes-1:0]          take;
  logic [NumPipes-1:0]          free_valid;
  node_t [NumPipes-1:0]         free_node;
  logic [NumChannels-1:0]       busy;
  logic [StackPorts-1:0]        lnk_ready;
  logic [StackPorts-1:0]        lnk_rsp_go;
  logic [StackPorts-1:0]        lnk_err;
  logic                         audit_start;
  logic [AuditMarks-1:0]        mark_valid;
  node_t [AuditMarks-1:0]       mark_node;
  logic                         audit_sweep;
  logic                         abandon;

  // Without the on-chip stack, so that spills and refills use link memory
  ctm_bufm_formal #(
    .LocalDepth (0)
  ) u_check (
    .clk_i        (clk),
    .magic_i      (magic),
    .take_i       (take),
    .free_valid_i (free_valid),
    .free_node_i  (free_node),
    .busy_i       (busy),
    .lnk_ready_i  (lnk_ready),
    .lnk_rsp_go_i (lnk_rsp_go),
    .lnk_err_i    (lnk_err),
    .audit_start_i      (audit_start),
    .audit_mark_valid_i (mark_valid),
    .audit_mark_node_i  (mark_node),
    .audit_sweep_i      (audit_sweep),
    .abandon_i          (abandon)
  );

  // ---------------------------------------------------------------------------
  // Allocated nodes, freed in random order
  // ---------------------------------------------------------------------------
  node_t       owned[$];
  int unsigned takes;
  int unsigned frees;
  int unsigned cycles;
  int unsigned spills;
  int unsigned refills;
  int unsigned losses;
  int unsigned refused;
  int unsigned reuses;
  int unsigned audits;
  int unsigned returned;
  int unsigned leak_returns;
  int unsigned rebuilds;
  node_t       marks_todo[$];

  always @(posedge clk) begin
    cycles  <= cycles + 1;
    spills  <= spills + $countones(u_check.chan_spill);
    refills <= refills + $countones(u_check.chan_refill_done);
    losses  <= losses + $countones(u_check.chan_loss);
    refused <= refused + $countones(u_check.bad_q[2]);
    reuses  <= reuses + int'(u_check.taken_q && (u_check.tracked_take != '0));
    returned <= returned + $countones(u_check.chan_sweep_push);
    rebuilds <= rebuilds + $countones(u_check.chan_rebuilt);
    leak_returns <= leak_returns + int'(u_check.leaked_q && u_check.tracked_returned);
    if (cycles > Watchdog) begin
      $display("TEST FAILED bufm_formal: watchdog");
      $finish;
    end
  end

  initial begin
    clk        = 1'b0;
    magic      = node_t'($urandom());
    takes      = 0;
    frees      = 0;
    cycles     = 0;
    spills     = 0;
    refills    = 0;
    losses     = 0;
    refused    = 0;
    reuses     = 0;
    audits     = 0;
    returned   = 0;
    leak_returns = 0;
    rebuilds   = 0;
    repeat (Clocks) begin
      take       = NumPipes'($urandom());
      busy       = ($urandom_range(7) == 0) ? NumChannels'($urandom()) : '0;
      for (int port = 0; port < StackPorts; port++) begin
        lnk_ready[port]  = ($urandom_range(3) != 0);
        lnk_rsp_go[port] = ($urandom_range(3) != 0);
        // Stack losses, each rebuilt by the next audit
        lnk_err[port]    = (cycles > Clocks / 4) && ($urandom_range(400) == 0);
      end

      // Audit: start, mark every held node, then sweep
      audit_start = 1'b0;
      audit_sweep = 1'b0;
      mark_valid  = '0;
      mark_node   = '0;
      case (int'(u_check.phase_q))
        0: audit_start = !u_check.audit_busy && ($urandom_range(1999) == 0);
        1: begin
          for (int source = 0; source < AuditMarks; source++) begin
            if (marks_todo.size() > 0 && $urandom_range(3) != 0) begin
              mark_valid[source] = 1'b1;
              mark_node[source]  = marks_todo.pop_front();
            end
          end
          audit_sweep = (marks_todo.size() == 0) && ($urandom_range(15) == 0);
        end
        default: ;
      endcase

      // Now and then the tracked node is dropped by its holder
      abandon = ($urandom_range(499) == 0);
      free_valid = '0;
      free_node  = '0;
      for (int lane = 0; lane < NumPipes; lane++) begin
        if (!u_check.free_ready[lane]) begin
          continue;
        end
        if (owned.size() > 0 && $urandom_range(99) < 30 + owned.size() / 2) begin
          int pick;
          pick             = $urandom_range(owned.size() - 1);
          free_valid[lane] = 1'b1;
          free_node[lane]  = owned[pick];
          owned.delete(pick);
          frees++;
        end else if ($urandom_range(19) == 0) begin
          // Bad free of any node, usually the tracked one
          free_valid[lane] = 1'b1;
          free_node[lane]  = ($urandom_range(1) == 0) ? magic : node_t'($urandom());
          foreach (owned[index]) begin
            if (owned[index] == free_node[lane]) begin
              free_valid[lane] = 1'b0;
            end
          end
        end
      end
      #1 clk = 1'b1;
      for (int slot = 0; slot < NumPipes; slot++) begin
        if (u_check.alloc_take[slot]) begin
          owned.push_back(u_check.alloc_node[slot]);
          takes++;
        end
      end
      if (u_check.leaked_q) begin
        foreach (owned[index]) begin
          if (owned[index] == magic) begin
            owned.delete(index);
            break;
          end
        end
      end
      if (u_check.audit_start) begin
        marks_todo = owned;
        audits++;
      end
      #1 clk = 1'b0;
    end
    $display("bufm_formal: %0d spills, %0d refills, %0d stack losses", spills, refills, losses);
    $display("bufm_formal: %0d audits, %0d nodes returned, %0d rebuilds", audits, returned,
             rebuilds);
    $display("bufm_formal: %0d returns of the leaked tracked node", leak_returns);
    $display("bufm_formal: %0d refused frees of the tracked node, %0d allocations of it again",
             refused, reuses);
    if (takes < Clocks / 4 || spills == 0 || refills == 0 || losses == 0 || refused == 0 ||
        reuses == 0 || audits == 0 || rebuilds == 0 || leak_returns == 0) begin
      $display("TEST FAILED bufm_formal: %0d allocations", takes);
    end else begin
      $display("TEST PASSED bufm_formal: %0d allocations, %0d frees", takes, frees);
    end
    $finish;
  end

endmodule
