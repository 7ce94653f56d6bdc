// =============================================================================
// tb_bufm_formal.sv : random run of the bufm conservation harness
// =============================================================================

module tb_bufm_formal;

  import ctm_cfg_pkg::*;
  import ctm_pkg::*;

  localparam int unsigned Clocks   = 200000;
  localparam int unsigned Watchdog = Clocks + 10;

  logic                         clk;
  node_t                        magic;
  logic [NumPipes-1:0]          take;
  logic [NumPipes-1:0]          free_valid;
  node_t [NumPipes-1:0]         free_node;
  logic [NumChannels-1:0]       busy;
  logic                         lnk_ready;
  logic                         lnk_rsp_go;
  logic                         lnk_err;

  ctm_bufm_formal u_check (
    .clk_i        (clk),
    .magic_i      (magic),
    .take_i       (take),
    .free_valid_i (free_valid),
    .free_node_i  (free_node),
    .busy_i       (busy),
    .lnk_ready_i  (lnk_ready),
    .lnk_rsp_go_i (lnk_rsp_go),
    .lnk_err_i    (lnk_err)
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

  always @(posedge clk) begin
    cycles  <= cycles + 1;
    spills  <= spills + $countones(u_check.chan_spill);
    refills <= refills + $countones(u_check.chan_refill_done);
    losses  <= losses + $countones(u_check.chan_loss);
    refused <= refused + $countones(u_check.bad_q[2]);
    reuses  <= reuses + int'(u_check.taken_q && (u_check.tracked_take != '0));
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
    repeat (Clocks) begin
      take       = NumPipes'($urandom());
      busy       = ($urandom_range(7) == 0) ? NumChannels'($urandom()) : '0;
      lnk_ready  = ($urandom_range(3) != 0);
      lnk_rsp_go = ($urandom_range(3) != 0);
      // A stack loss retires its channel for good, so losses come late
      lnk_err    = (cycles > Clocks * 3 / 4) && ($urandom_range(2000) == 0);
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
      #1 clk = 1'b0;
    end
    $display("bufm_formal: %0d spills, %0d refills, %0d stack losses", spills, refills, losses);
    $display("bufm_formal: %0d refused frees of the tracked node, %0d allocations of it again",
             refused, reuses);
    if (takes < Clocks / 4 || spills == 0 || refills == 0 || losses == 0 || refused == 0 ||
        reuses == 0) begin
      $display("TEST FAILED bufm_formal: %0d allocations", takes);
    end else begin
      $display("TEST PASSED bufm_formal: %0d allocations, %0d frees", takes, frees);
    end
    $finish;
  end

endmodule
