// =============================================================================
// tb_rd_rob_order.sv : random run of the reorder buffer ordering harness
// =============================================================================

module tb_rd_rob_order;

  localparam int unsigned NumSlots = 4;
  localparam int unsigned NumChans = 2;
  localparam int unsigned Clocks   = 200000;
  localparam int unsigned Watchdog = Clocks + 10;

  logic                     clk;
  logic                     alloc_req;
  logic [2:0]               alloc_last_beat;
  logic [1:0]               alloc_tag;
  logic                     pick;
  logic [7:0]               magic_data;
  logic [NumChans-1:0]      offer_valid;
  logic [NumChans-1:0][1:0] offer_slot;
  logic [NumChans-1:0][2:0] offer_index;
  logic [NumChans-1:0]      offer_err;
  logic [NumChans-1:0]      offer_data;
  logic                     line_pop;
  int unsigned              lines;
  int unsigned              tracked;
  int unsigned              cycles;

  ctm_rd_rob_order #(
    .NumSlots (NumSlots),
    .NumChans (NumChans)
  ) u_check (
    .clk_i             (clk),
    .alloc_req_i       (alloc_req),
    .alloc_last_beat_i (alloc_last_beat),
    .alloc_tag_i       (alloc_tag),
    .pick_i            (pick),
    .magic_data_i      (magic_data),
    .offer_valid_i     (offer_valid),
    .offer_slot_i      (offer_slot),
    .offer_index_i     (offer_index),
    .offer_err_i       (offer_err),
    .offer_data_i      (offer_data),
    .line_pop_i        (line_pop)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("TEST FAILED rd_rob_order: watchdog");
      $finish;
    end
  end

  initial begin
    clk     = 1'b0;
    lines   = 0;
    tracked = 0;
    cycles  = 0;
    repeat (Clocks) begin
      alloc_req       = ($urandom_range(3) != 0);
      alloc_last_beat = 3'($urandom());
      alloc_tag       = 2'($urandom());
      pick            = ($urandom_range(15) == 0);
      magic_data      = 8'($urandom());
      offer_valid     = NumChans'($urandom());
      for (int chan = 0; chan < NumChans; chan++) begin
        offer_slot[chan]  = 2'($urandom());
        offer_index[chan] = 3'($urandom());
        offer_data[chan]  = 1'($urandom());
        for (int beat = 0; beat < 8; beat++) begin
          if (u_check.open_q[offer_slot[chan]][beat] && $urandom_range(1) == 0) begin
            offer_index[chan] = 3'(beat);
          end
        end
      end
      offer_err = NumChans'(($urandom_range(15) == 0) ? $urandom() : 0);
      line_pop  = ($urandom_range(3) != 0);
      #1 clk = 1'b1;
      if (u_check.line_pop) begin
        lines++;
      end
      if (u_check.tracked_turn && u_check.line_pop && u_check.line_buf_last) begin
        tracked++;
      end
      #1 clk = 1'b0;
    end
    if (lines < Clocks / 10 || tracked == 0) begin
      $display("TEST FAILED rd_rob_order: %0d lines, %0d tracked buffers", lines, tracked);
    end else begin
      $display("TEST PASSED rd_rob_order: %0d lines, %0d tracked buffers", lines, tracked);
    end
    $finish;
  end

endmodule
