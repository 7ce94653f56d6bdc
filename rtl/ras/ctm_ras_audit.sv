// =============================================================================
// ctm_ras_audit.sv : mark-and-sweep audit sequencer
// =============================================================================

`include "ctm_assert.svh"

module ctm_ras_audit
  import ctm_pkg::*;
  import ctm_qm_pkg::*;
  import ctm_qm_enq_pkg::*;
#(
  parameter int unsigned Marks = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i,

  // Requests
  input  logic        start_i,
  input  logic        periodic_i,
  input  logic [31:0] period_i,
  input  logic        flush_busy_i,
  input  logic        flush_pending_i,
  output logic        busy_o,

  // Enqueue and commit progress for the fences
  input logic [1:0] enq_issued_i,
  input logic [1:0] enq_linked_i,
  input logic [1:0] commits_i,

  // Walks and markers through the dequeue pipes
  output logic         [NumPipes-1:0] ctl_valid_o,
  output qm_ctl_t      [NumPipes-1:0] ctl_o,
  input  logic         [NumPipes-1:0] ctl_ready_i,
  input  logic         [NumPipes-1:0] done_valid_i,
  input  qm_ctl_done_t [NumPipes-1:0] done_i,
  input  logic         [NumPipes-1:0] marker_valid_i,
  input  marker_t      [NumPipes-1:0] marker_i,
  input  logic         [NumPipes-1:0] walk_mark_valid_i,
  input  node_t        [NumPipes-1:0] walk_mark_node_i,
  input  logic         [NumPipes-1:0] rel_mark_valid_i,
  input  node_t        [NumPipes-1:0] rel_mark_node_i,

  // Free-node manager
  output logic                    bufm_start_o,
  output logic        [Marks-1:0] bufm_mark_valid_o,
  output node_t       [Marks-1:0] bufm_mark_node_o,
  output logic                    bufm_sweep_o,
  input  logic                    bufm_busy_i,
  input  logic                    bufm_sweep_done_i,
  input  node_count_t             bufm_returned_i,
  input  logic                    bufm_conflict_valid_i,
  input  node_t                   bufm_conflict_node_i,

  // A queue whose chain reached a free node
  output logic   conflict_valid_o,
  output queue_t conflict_queue_o,

  // Status
  output logic        requested_o,
  output logic        held_o,
  output logic [15:0] count_o,
  output logic [19:0] returned_o
);

  localparam int unsigned PipeIndexWidth = QueueWidth - PipeWidth;
  localparam int unsigned QueuesPerPipe = 1 << PipeIndexWidth;
  localparam int unsigned WalkInFlight = 2;
  localparam int unsigned WalkPace = 4;
  localparam int unsigned HistoryDepth = 16;
  localparam int unsigned FlightWidth = 32;

  typedef logic [PipeIndexWidth-1:0] pipe_index_t;

  typedef enum logic [2:0] {
    AuIdle,
    AuMarker,
    AuFenceLink,
    AuFenceCommit,
    AuWalk,
    AuSweep,
    AuSweepWait
  } audit_state_e;

  typedef struct packed {
    logic   valid;
    node_t  node;
    queue_t queue;
  } history_t;

  audit_state_e state_q;

  // ---------------------------------------------------------------------------
  // Enqueues past their FIFO and linked packets not yet committed
  // ---------------------------------------------------------------------------
  logic [FlightWidth-1:0] linking_q;
  logic [FlightWidth-1:0] uncommitted_q;
  logic [FlightWidth-1:0] fence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linking_q     <= '0;
      uncommitted_q <= '0;
    end else begin
      linking_q     <= linking_q + FlightWidth'(enq_issued_i) - FlightWidth'(enq_linked_i);
      uncommitted_q <= uncommitted_q + FlightWidth'(enq_linked_i) - FlightWidth'(commits_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  logic        requested_q;
  logic [31:0] timer_q;
  logic        begin_audit;
  logic [15:0] count_q;
  logic [19:0] returned_q;

  assign begin_audit = (state_q == AuIdle) && requested_q && init_done_i && !flush_busy_i &&
                       !flush_pending_i && !bufm_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= 1'b0;
      timer_q     <= '0;
    end else begin
      if (state_q != AuIdle) begin
        timer_q <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 32'd1;
      end
      if (begin_audit) begin
        requested_q <= 1'b0;
      end else if ((start_i && (state_q == AuIdle)) ||
                   (periodic_i && (state_q == AuIdle) && (timer_q >= period_i))) begin
        requested_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk issue, per pipe
  // ---------------------------------------------------------------------------
  pipe_index_t [NumPipes-1:0]      walk_index_q;
  logic        [NumPipes-1:0]      walk_issued_all_q;
  logic        [NumPipes-1:0][1:0] walk_flight_q;
  logic        [NumPipes-1:0][1:0] walk_pace_q;
  logic        [NumPipes-1:0]      offer_q;
  logic        [NumPipes-1:0]      marker_sent_q;
  logic        [NumPipes-1:0]      marker_back_q;
  logic        [NumPipes-1:0]      walk_done;
  logic        [NumPipes-1:0]      ctl_take;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      walk_done[pipe]   = done_valid_i[pipe] && (done_i[pipe].kind == CtlWalk);
      ctl_valid_o[pipe] = offer_q[pipe];
      ctl_take[pipe]    = offer_q[pipe] && ctl_ready_i[pipe];
      ctl_o[pipe].kind  = (state_q == AuMarker) ? CtlMarker : CtlWalk;
      ctl_o[pipe].queue = {pipe_t'(pipe), walk_index_q[pipe]};
    end
  end

  // An offer is raised at the pace and held until taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_index_q      <= '0;
      walk_issued_all_q <= '0;
      walk_flight_q     <= '0;
      walk_pace_q       <= '0;
      offer_q           <= '0;
      marker_sent_q     <= '0;
      marker_back_q     <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        walk_flight_q[pipe] <= walk_flight_q[pipe] + 2'(ctl_take[pipe] && (state_q == AuWalk)) -
                               2'(walk_done[pipe]);
        walk_pace_q[pipe] <= walk_pace_q[pipe] + 2'd1;
        if (ctl_take[pipe]) begin
          offer_q[pipe] <= 1'b0;
        end
        if (marker_valid_i[pipe] && marker_i[pipe].audit) begin
          marker_back_q[pipe] <= 1'b1;
        end

        case (state_q)
          AuIdle: begin
            walk_index_q[pipe]      <= '0;
            walk_issued_all_q[pipe] <= 1'b0;
            marker_sent_q[pipe]     <= 1'b0;
            marker_back_q[pipe]     <= 1'b0;
            offer_q[pipe]           <= begin_audit;
          end
          AuMarker: begin
            if (ctl_take[pipe]) begin
              marker_sent_q[pipe] <= 1'b1;
            end
          end
          AuWalk: begin
            if (ctl_take[pipe]) begin
              walk_index_q[pipe] <= walk_index_q[pipe] + pipe_index_t'(1);
              if (walk_index_q[pipe] == pipe_index_t'(QueuesPerPipe - 1)) begin
                walk_issued_all_q[pipe] <= 1'b1;
              end
            end
            if (!offer_q[pipe] && !ctl_take[pipe] && !walk_issued_all_q[pipe] &&
                (walk_pace_q[pipe] == 2'(WalkPace - 1)) &&
                (walk_flight_q[pipe] < 2'(WalkInFlight))) begin
              offer_q[pipe] <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  logic walks_settled;

  assign walks_settled = (&walk_issued_all_q) && (walk_flight_q == '0) && (offer_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= AuIdle;
      fence_q    <= '0;
      count_q    <= '0;
      returned_q <= '0;
    end else begin
      case (state_q)
        AuIdle: begin
          if (begin_audit) begin
            state_q <= AuMarker;
          end
        end

        // Every node released before the start has been freed behind the markers
        AuMarker: begin
          if ((&marker_back_q) && (&marker_sent_q)) begin
            state_q <= AuFenceLink;
            fence_q <= linking_q;
          end
        end

        // Enqueues that took nodes before the start have linked their packets
        AuFenceLink: begin
          if (fence_q <= FlightWidth'(enq_linked_i)) begin
            state_q <= AuFenceCommit;
            fence_q <= uncommitted_q;
          end else begin
            fence_q <= fence_q - FlightWidth'(enq_linked_i);
          end
        end

        // ... and those packets have committed, so the walks reach them
        AuFenceCommit: begin
          if (fence_q <= FlightWidth'(commits_i)) begin
            state_q <= AuWalk;
          end else begin
            fence_q <= fence_q - FlightWidth'(commits_i);
          end
        end

        AuWalk: begin
          if (walks_settled) begin
            state_q <= AuSweep;
          end
        end

        AuSweep: begin
          state_q <= AuSweepWait;
        end

        AuSweepWait: begin
          if (bufm_sweep_done_i) begin
            state_q    <= AuIdle;
            returned_q <= 20'(bufm_returned_i);
            if (count_q != '1) begin
              count_q <= count_q + 16'd1;
            end
          end
        end

        default: begin
          state_q <= AuIdle;
        end
      endcase
    end
  end

  assign busy_o       = (state_q != AuIdle);
  assign bufm_start_o = begin_audit;
  assign bufm_sweep_o = (state_q == AuSweep);
  assign requested_o  = requested_q;
  assign held_o       = requested_q && (flush_busy_i || flush_pending_i);
  assign count_o      = count_q;
  assign returned_o   = returned_q;

  // ---------------------------------------------------------------------------
  // Marks: walks on ports 0 and 1, releases on ports 2 and 3
  // ---------------------------------------------------------------------------
  always_comb begin
    bufm_mark_valid_o = '0;
    bufm_mark_node_o  = '0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      bufm_mark_valid_o[pipe]          = busy_o && walk_mark_valid_i[pipe];
      bufm_mark_node_o[pipe]           = walk_mark_node_i[pipe];
      bufm_mark_valid_o[NumPipes+pipe] = busy_o && rel_mark_valid_i[pipe];
      bufm_mark_node_o[NumPipes+pipe]  = rel_mark_node_i[pipe];
    end
  end

  // ---------------------------------------------------------------------------
  // Conflicts: the queue is the one whose walk marked the node
  // ---------------------------------------------------------------------------
  // Walks of one pipe run one at a time in op order, so a mark belongs to the
  // oldest walk of its pipe still in flight.
  queue_t   [NumPipes-1:0][WalkInFlight-1:0] walk_queue_q;
  logic     [NumPipes-1:0]                   walk_head_q;
  history_t [NumPipes-1:0][HistoryDepth-1:0] history_q;
  logic                                      found;
  queue_t                                    found_queue;
  logic                                      conflict_valid_q;
  queue_t                                    conflict_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_head_q <= '0;
      history_q   <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (walk_done[pipe]) begin
          walk_head_q[pipe] <= !walk_head_q[pipe];
        end
        if (walk_mark_valid_i[pipe]) begin
          for (int unsigned idx = HistoryDepth - 1; idx > 0; idx--) begin
            history_q[pipe][idx] <= history_q[pipe][idx-1];
          end
          history_q[pipe][0].valid <= 1'b1;
          history_q[pipe][0].node  <= walk_mark_node_i[pipe];
          history_q[pipe][0].queue <= walk_queue_q[pipe][walk_head_q[pipe]];
        end
      end
    end
  end

  // Walk queues in issue order, two slots per pipe
  logic [NumPipes-1:0] walk_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_tail_q  <= '0;
      walk_queue_q <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (ctl_take[pipe] && (state_q == AuWalk)) begin
          walk_queue_q[pipe][walk_tail_q[pipe]] <= ctl_o[pipe].queue;
          walk_tail_q[pipe]                     <= !walk_tail_q[pipe];
        end
      end
    end
  end

  always_comb begin
    found       = 1'b0;
    found_queue = '0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      for (int unsigned idx = 0; idx < HistoryDepth; idx++) begin
        if (!found && history_q[pipe][idx].valid &&
            (history_q[pipe][idx].node == bufm_conflict_node_i)) begin
          found       = 1'b1;
          found_queue = history_q[pipe][idx].queue;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conflict_valid_q <= 1'b0;
      conflict_queue_q <= '0;
    end else begin
      conflict_valid_q <= bufm_conflict_valid_i && found;
      conflict_queue_q <= found_queue;
    end
  end

  assign conflict_valid_o = conflict_valid_q;
  assign conflict_queue_o = conflict_queue_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [NumPipes-1:0] ctl_stall;

  assign ctl_stall = ctl_valid_o & ~ctl_ready_i;

  `CTM_ASSERT(audit_no_flush_overlap, busy_o |-> !flush_busy_i)
  `CTM_ASSERT(audit_walks_bounded,
              (walk_flight_q[0] <= 2'(WalkInFlight)) && (walk_flight_q[1] <= 2'(WalkInFlight)))
  `CTM_ASSERT(audit_offer_held0, ctl_stall[0] |=> (ctl_valid_o[0] && $stable(ctl_o[0])))
  `CTM_ASSERT(audit_offer_held1, ctl_stall[1] |=> (ctl_valid_o[1] && $stable(ctl_o[1])))
  `CTM_ASSERT(audit_sweep_done_expected, bufm_sweep_done_i |-> (state_q == AuSweepWait))
  `CTM_COVER(audit_held_by_flush, requested_q && (state_q == AuIdle) && flush_busy_i)
  `CTM_COVER(audit_conflict, conflict_valid_q)

endmodule
