// =============================================================================
// tb_evt_queue_case.sv : one event queue against its model
// =============================================================================

`timescale 1ns / 1ps

module tb_evt_queue_case #(
  parameter int unsigned Pushes     = 2,
  parameter int unsigned Pops       = 1,
  parameter int unsigned Depth      = 4,
  parameter int unsigned StallShare = 30,
  parameter int unsigned Clocks     = 20_000
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   errors_o,
  output int   pushed_o,
  output int   popped_o,
  output int   lost_o,
  output int   lost_clocks_o,
  output int   bursts_o
);

  import ctm_pkg::*;

  localparam int unsigned LostWidth = $clog2(Pushes + 1);

  typedef enum int {
    PhaseSparse,
    PhaseBurst,
    PhaseFlood
  } phase_e;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic     [Pushes-1:0]    push_valid;
  err_evt_t [Pushes-1:0]    push_evt;
  logic     [Pops-1:0]      pop_valid;
  err_evt_t [Pops-1:0]      pop_evt;
  logic     [Pops-1:0]      pop_ready;
  logic     [LostWidth-1:0] lost;

  ctm_evt_queue #(
    .Pushes (Pushes),
    .Pops   (Pops),
    .Depth  (Depth)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (push_valid),
    .push_evt_i   (push_evt),
    .pop_valid_o  (pop_valid),
    .pop_evt_o    (pop_evt),
    .pop_ready_i  (pop_ready),
    .lost_o       (lost)
  );

  // ---------------------------------------------------------------------------
  // Model and checks
  // ---------------------------------------------------------------------------
  err_evt_t model[$];
  int       expect_lost;
  int       serial;
  int       errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= 5) begin
      $display("[%0t P%0d/%0d D%0d] ERROR %s", $time, Pushes, Pops, Depth, message);
    end
  endfunction

  function automatic err_evt_t new_event(int unsigned source);
    err_evt_t evt;
    evt       = '0;
    evt.code  = err_code_e'($urandom_range(15));
    evt.unit  = err_unit_e'(source % NumErrSources);
    evt.queue = queue_t'(serial);
    evt.node  = node_t'($urandom);
    serial++;
    return evt;
  endfunction

  // Every output is checked at the falling edge, then the next inputs are
  // driven and the model takes the step the DUT will take at the rising edge.
  // Entry k of the queue is shown on output k
  task automatic check_outputs();
    for (int unsigned entry = 0; entry < Pops; entry++) begin
      if (pop_valid[entry] !== (model.size() > entry)) begin
        fail($sformatf("pop_valid[%0d] %0b with %0d in the model", entry, pop_valid[entry],
                       model.size()));
      end else if (pop_valid[entry] && (pop_evt[entry] !== model[entry])) begin
        fail($sformatf("entry %0d %h, model %h", entry, pop_evt[entry], model[entry]));
      end
    end
    if (int'(lost) != expect_lost) begin
      fail($sformatf("lost %0d, model %0d", lost, expect_lost));
    end
  endtask

  task automatic model_step();
    int space;
    for (int unsigned entry = 0; entry < Pops; entry++) begin
      if (pop_ready[entry] && (model.size() != 0)) begin
        void'(model.pop_front());
        popped_o++;
      end
    end
    space       = int'(Depth) - model.size();
    expect_lost = 0;
    for (int unsigned source = 0; source < Pushes; source++) begin
      if (push_valid[source]) begin
        pushed_o++;
        if (space > 0) begin
          model.push_back(push_evt[source]);
          space--;
        end else begin
          expect_lost++;
        end
      end
    end
    lost_o += expect_lost;
    if (expect_lost != 0) begin
      lost_clocks_o++;
    end
  endtask

  task automatic drive(int unsigned share, int unsigned ready_share);
    for (int unsigned source = 0; source < Pushes; source++) begin
      push_valid[source] = ($urandom_range(99) < share);
      push_evt[source]   = push_valid[source] ? new_event(source) : err_evt_t'($urandom);
    end
    // Pops are taken from the head, so the ready bits form a prefix
    pop_ready = '0;
    if ($urandom_range(99) < ready_share) begin
      int unsigned count;
      count = $urandom_range(Pops, 1);
      for (int unsigned entry = 0; entry < count; entry++) begin
        pop_ready[entry] = 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    phase_e      phase;
    int unsigned left;
    int unsigned share;
    int unsigned gap;

    done_o        = 1'b0;
    errors        = 0;
    serial        = 0;
    expect_lost   = 0;
    pushed_o      = 0;
    popped_o      = 0;
    lost_o        = 0;
    lost_clocks_o = 0;
    bursts_o      = 0;
    push_valid    = '0;
    push_evt      = '0;
    pop_ready     = '0;
    phase         = PhaseSparse;
    left          = 0;
    share         = 10;

    wait (rst_ni);
    for (int unsigned clock = 0; clock < Clocks; clock++) begin
      @(negedge clk_i);
      check_outputs();

      if (left == 0) begin
        phase = ($urandom_range(9) < 2) ? PhaseFlood :
                ($urandom_range(1) == 1) ? PhaseBurst : PhaseSparse;
        left  = $urandom_range(200, 20);
        share = $urandom_range(120 / Pushes, 2);
        gap   = $urandom_range(Pushes - 1);
      end
      left--;

      case (phase)
        PhaseSparse: drive(share, 100 - StallShare);

        // Fill with the output stalled to Depth - gap, then push from every source
        PhaseBurst: begin
          if (model.size() + gap < Depth) begin
            drive(share, 0);
          end else begin
            drive(100, $urandom_range(1));
            bursts_o++;
            left = 0;
          end
        end

        default: drive(100, 100 - StallShare);
      endcase

      model_step();
    end

    // Drain
    for (int unsigned clock = 0; clock < Depth + 2; clock++) begin
      @(negedge clk_i);
      check_outputs();
      push_valid = '0;
      pop_ready  = '1;
      model_step();
    end
    @(negedge clk_i);
    check_outputs();
    if (pushed_o != popped_o + lost_o) begin
      fail($sformatf("pushed %0d, popped %0d, lost %0d", pushed_o, popped_o, lost_o));
    end
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
