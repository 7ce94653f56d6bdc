// =============================================================================
// ctm_bufm_events.sv : error event merge of the free-node manager
// =============================================================================

`include "ctm_assert.svh"

module ctm_bufm_events
  import ctm_cfg_pkg::*;
  import ctm_pkg::*;
  import ctm_bufm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Channel faults
  input bitmap_res_t [NumChannels-1:0][NumPipes-1:0] free_res_i,
  input logic        [NumChannels-1:0]               check_fail_i,
  input err_code_e   [NumChannels-1:0]               check_fail_code_i,
  input node_index_t [NumChannels-1:0]               check_fail_index_i,
  input logic        [NumChannels-1:0]               loss_i,
  input node_index_t [NumChannels-1:0]               loss_index_i,
  input logic        [NumChannels-1:0]               ecc_valid_i,
  input err_code_e   [NumChannels-1:0]               ecc_code_i,
  input node_index_t [NumChannels-1:0]               ecc_index_i,

  // Event queue output
  output logic      err_valid_o,
  output err_evt_t  err_o,
  output evt_lost_t err_lost_o
);

  localparam int unsigned EventDepth = 8;
  localparam int unsigned EventSources = 5;
  localparam int unsigned EventLostWidth = $clog2(EventSources + 1);

  // ---------------------------------------------------------------------------
  // Error events: lane 0, lane 1, failed check, lost stack, bitmap ECC
  // ---------------------------------------------------------------------------
  logic      [  EventSources-1:0]                  evt_valid;
  err_evt_t  [  EventSources-1:0]                  evt;
  logic      [  EventSources-1:0][NumChannels-1:0] evt_chan;
  logic      [  EventSources-1:0][NumChannels-1:0] evt_chan_q;
  evt_lost_t                                       merge_lost;
  logic      [EventLostWidth-1:0]                  evq_lost;

  always_comb begin
    evt_valid = '0;
    evt_chan  = '0;
    for (int unsigned source = 0; source < EventSources; source++) begin
      evt[source]      = '0;
      evt[source].unit = UnitBufm;
    end

    for (int unsigned chan = 0; chan < NumChannels; chan++) begin
      for (int unsigned lane = 0; lane < NumPipes; lane++) begin
        if (free_res_i[chan][lane].valid && !free_res_i[chan][lane].ok) begin
          evt_valid[lane]      = 1'b1;
          evt_chan[lane][chan] = 1'b1;
          evt[lane].code       = free_res_i[chan][lane].code;
          evt[lane].node       = {chan_t'(chan), free_res_i[chan][lane].index};
        end
      end
    end

    for (int chan = NumChannels - 1; chan >= 0; chan--) begin
      if (check_fail_i[chan]) begin
        evt_valid[2] = 1'b1;
        evt[2].code  = check_fail_code_i[chan];
        evt[2].node  = {chan_t'(chan), check_fail_index_i[chan]};
      end
      if (loss_i[chan]) begin
        evt_valid[3] = 1'b1;
        evt[3].code  = ErrStackLost;
        evt[3].node  = {chan_t'(chan), loss_index_i[chan]};
      end
      if (ecc_valid_i[chan]) begin
        evt_valid[4] = 1'b1;
        evt[4].code  = ecc_code_i[chan];
        evt[4].node  = {chan_t'(chan), ecc_index_i[chan]};
      end
    end
    evt_chan[2] = check_fail_i;
    evt_chan[3] = loss_i;
    evt_chan[4] = ecc_valid_i;
  end

  // Each source logs one channel per clock, and the events of the other
  // channels in that clock are counted as lost. The channel flags are
  // registered and counted in the next clock, so the count stays off the
  // path through the bitmap results.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_chan_q <= '0;
    end else begin
      evt_chan_q <= evt_chan;
    end
  end

  always_comb begin
    merge_lost = '0;
    for (int unsigned source = 0; source < EventSources; source++) begin
      if (evt_chan_q[source] != '0) begin
        merge_lost = merge_lost + evt_lost_t'($countones(evt_chan_q[source]) - 1);
      end
    end
  end

  ctm_evt_queue #(
    .Pushes(EventSources),
    .Depth (EventDepth)
  ) u_evt_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(evt_valid),
    .push_evt_i  (evt),
    .pop_valid_o (err_valid_o),
    .pop_evt_o   (err_o),
    .pop_ready_i (1'b1),
    .lost_o      (evq_lost)
  );

  assign err_lost_o = merge_lost + evt_lost_t'(evq_lost);

  `CTM_ASSERT_KNOWN(bufm_err_valid_known, err_valid_o)
  `CTM_COVER(bufm_event_merged, merge_lost != '0)

endmodule
