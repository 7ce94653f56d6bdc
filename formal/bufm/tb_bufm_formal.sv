// =============================================================================
// tb_bufm_formal.sv : random runs of the bufm conservation harness
// =============================================================================

// One run drives its own harness instance from its own random sequence
module tb_bufm_formal_run
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
#(
  parameter int unsigned Seed   = 1,
  parameter bit          Stray  = 1'b0,
  parameter int unsigned Clocks = 200000
) (
  input  logic clk,
  output logic done,
  output logic passed
);

  // Stray runs lose stacks four times and audit ten times as often
  localparam int unsigned LossOdds  = Stray ? 100 : 400;
  localparam int unsigned AuditOdds = Stray ? 200 : 2000;
  localparam int unsigned StrayOdds = 16;

  // ---------------------------------------------------------------------------
  // Random sequence of this run
  // ---------------------------------------------------------------------------
  logic [63:0] state = 64'h9E37_79B9_7F4A_7C15 * 64'(Seed);

  function automatic int unsigned random_word();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state[63:32];
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return random_word() % limit;
  endfunction

  // ---------------------------------------------------------------------------
  // Harness without the on-chip stack, so spills and refills use link memory
  // ---------------------------------------------------------------------------
  node_t                  magic;
  logic [NumPipes-1:0]    take;
  logic [NumPipes-1:0]    free_valid;
  node_t [NumPipes-1:0]   free_node;
  logic [NumChannels-1:0] busy;
  logic [StackPorts-1:0]  lnk_ready;
  logic [StackPorts-1:0]  lnk_rsp_go;
  logic [StackPorts-1:0]  lnk_err;
  logic                   audit_start;
  logic [AuditMarks-1:0]  mark_valid;
  node_t [AuditMarks-1:0] mark_node;
  logic                   audit_sweep;
  logic                   abandon;

  ctm_bufm_formal #(
    .LocalDepth(0)
  ) u_check (
    .clk_i             (clk),
    .magic_i           (magic),
    .take_i            (take),
    .free_valid_i      (free_valid),
    .free_node_i       (free_node),
    .busy_i            (busy),
    .lnk_ready_i       (lnk_ready),
    .lnk_rsp_go_i      (lnk_rsp_go),
    .lnk_err_i         (lnk_err),
    .audit_start_i     (audit_start),
    .audit_mark_valid_i(mark_valid),
    .audit_mark_node_i (mark_node),
    .audit_sweep_i     (audit_sweep),
    .abandon_i         (abandon)
  );

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  node_t       owned[$];
  node_t       marks_todo[$];
  int unsigned takes = 0;
  int unsigned frees = 0;
  int unsigned audits = 0;
  int unsigned strays = 0;
  int unsigned spills = 0;
  int unsigned refills = 0;
  int unsigned losses = 0;
  int unsigned refused = 0;
  int unsigned reuses = 0;
  int unsigned returned = 0;
  int unsigned rebuilds = 0;
  int unsigned leak_returns = 0;

  // Rebuild steps that read a free node with a mark still queued
  logic [NumChannels-1:0] stray_step;
  int unsigned            stray_steps = 0;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_stray
    assign stray_step[chan] =
        u_check.u_dut.g_chan[chan].u_chan.u_bitmap.d_op_q[1].valid &&
        u_check.u_dut.g_chan[chan].u_chan.u_bitmap.d_op_q[1].rebuild &&
        ((u_check.u_dut.g_chan[chan].u_chan.u_bitmap.d_hold_q &
          ~u_check.u_dut.g_chan[chan].u_chan.u_bitmap.entry_old[1].used) != '0);
  end

  always @(posedge clk) begin
    stray_steps  <= stray_steps + $countones(stray_step);
    spills       <= spills + $countones(u_check.chan_spill);
    refills      <= refills + $countones(u_check.chan_refill_done);
    losses       <= losses + $countones(u_check.chan_loss);
    refused      <= refused + $countones(u_check.bad_q[2]);
    reuses       <= reuses + int'(u_check.taken_q && (u_check.tracked_take != '0));
    returned     <= returned + $countones(u_check.chan_sweep_push);
    rebuilds     <= rebuilds + $countones(u_check.chan_rebuilt);
    leak_returns <= leak_returns + int'(u_check.leaked_q && u_check.tracked_returned);
  end

  function automatic logic is_owned(node_t node);
    foreach (owned[index]) begin
      if (owned[index] == node) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus: inputs after the falling edge, outputs read before the rising one
  // ---------------------------------------------------------------------------
  initial begin
    done   = 1'b0;
    passed = 1'b0;
    magic  = node_t'(random_word());
    for (int unsigned cycle = 0; cycle < Clocks; cycle++) begin
      @(negedge clk);
      take = NumPipes'(random_word());
      busy = (random_below(8) == 0) ? NumChannels'(random_word()) : '0;
      for (int port = 0; port < StackPorts; port++) begin
        lnk_ready[port]  = (random_below(4) != 0);
        lnk_rsp_go[port] = (random_below(4) != 0);
        lnk_err[port]    = (cycle > Clocks / 4) && (random_below(LossOdds) == 0);
      end

      // Audit: start, mark every held node, then sweep
      audit_start = 1'b0;
      audit_sweep = 1'b0;
      mark_valid  = '0;
      mark_node   = '0;
      case (int'(u_check.phase_q))
        0: audit_start = !u_check.audit_busy && (random_below(AuditOdds) == 0);
        1: begin
          for (int source = 0; source < AuditMarks; source++) begin
            if (marks_todo.size() > 0 && random_below(4) != 0) begin
              mark_valid[source] = 1'b1;
              mark_node[source]  = marks_todo.pop_front();
            end
          end
          audit_sweep = (marks_todo.size() == 0) && (random_below(16) == 0);
        end
        default: ;
      endcase

      // Stray marks of nodes no longer held, half of them of the tracked node,
      // as a walk sends them when a dequeue frees the node after the walk
      // read it. They also come during the sweep, so that a rebuild step can
      // meet one queued. Every port marks in the reset clock, which the unit
      // ignores.
      if (Stray && (int'(u_check.phase_q) != 0 || cycle == 0)) begin
        for (int source = 0; source < AuditMarks; source++) begin
          node_t node;
          if (mark_valid[source] || (cycle != 0 && random_below(StrayOdds) != 0)) begin
            continue;
          end
          node = (random_below(2) == 0) ? magic : node_t'(random_word());
          if (!is_owned(node) && !(u_check.leaked_q && node == magic)) begin
            mark_valid[source] = 1'b1;
            mark_node[source]  = node;
            strays++;
          end
        end
      end

      // Now and then the tracked node is dropped by its holder
      abandon    = (random_below(500) == 0);
      free_valid = '0;
      free_node  = '0;
      for (int lane = 0; lane < NumPipes; lane++) begin
        if (!u_check.free_ready[lane]) begin
          continue;
        end
        if (owned.size() > 0 && random_below(100) < 30 + owned.size() / 2) begin
          int unsigned pick;
          pick             = random_below(owned.size());
          free_valid[lane] = 1'b1;
          free_node[lane]  = owned[pick];
          owned.delete(pick);
          frees++;
        end else if (random_below(20) == 0) begin
          // Bad free of any node, usually the tracked one
          free_valid[lane] = 1'b1;
          free_node[lane]  = (random_below(2) == 0) ? magic : node_t'(random_word());
          if (is_owned(free_node[lane])) begin
            free_valid[lane] = 1'b0;
          end
        end
      end

      #1;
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
    end

    @(negedge clk);
    $display("bufm_formal %s seed %0d: %0d allocations, %0d frees, %0d audits, %0d stray marks",
             Stray ? "stray" : "plain", Seed, takes, frees, audits, strays);
    $display("bufm_formal %s seed %0d: %0d spills, %0d refills, %0d stack losses, %0d rebuilds",
             Stray ? "stray" : "plain", Seed, spills, refills, losses, rebuilds);
    $display("bufm_formal %s seed %0d: %0d nodes returned, %0d returns of the leaked tracked node",
             Stray ? "stray" : "plain", Seed, returned, leak_returns);
    $display("bufm_formal %s seed %0d: %0d refused frees of the tracked node, %0d reuses",
             Stray ? "stray" : "plain", Seed, refused, reuses);
    $display("bufm_formal %s seed %0d: %0d rebuild steps over a free node with a queued mark",
             Stray ? "stray" : "plain", Seed, stray_steps);
    passed = (takes >= Clocks / 4) && (spills != 0) && (refills != 0) && (losses != 0) &&
             (refused != 0) && (reuses != 0) && (audits != 0) && (rebuilds != 0) &&
             (leak_returns != 0) && (!Stray || (strays != 0 && stray_steps != 0));
    done = 1'b1;
  end

endmodule

module tb_bufm_formal;

  localparam int unsigned Runs     = 6;
  localparam int unsigned Clocks   = 200000;
  localparam int unsigned Watchdog = Clocks + 100;

  logic            clk = 1'b0;
  logic [Runs-1:0] done;
  logic [Runs-1:0] passed;
  int unsigned     cycles = 0;

  always #2 clk = ~clk;

  // Run 0 is the plain environment, runs 1 to 5 add stray marks with seeds 1 to 5
  for (genvar run = 0; run < Runs; run++) begin : g_run
    tb_bufm_formal_run #(
      .Seed  ((run == 0) ? 1 : run),
      .Stray (run != 0),
      .Clocks(Clocks)
    ) u_run (
      .clk   (clk),
      .done  (done[run]),
      .passed(passed[run])
    );
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("TEST FAILED bufm_formal: watchdog");
      $finish;
    end
  end

  initial begin
    wait (&done);
    if (&passed) begin
      $display("TEST PASSED bufm_formal: %0d runs of %0d clocks", Runs, Clocks);
    end else begin
      $display("TEST FAILED bufm_formal: runs passed %b", passed);
    end
    $finish;
  end

endmodule
