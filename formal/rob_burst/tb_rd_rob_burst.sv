// =============================================================================
// tb_rd_rob_burst.sv : random run of the shared read burst harness
// =============================================================================

module tb_rd_rob_burst;

  import ctm_pkg::*;
  import ctm_rd_pkg::*;

  localparam int unsigned NumChans = NumChannels;
  localparam int unsigned Clocks   = 200000;
  localparam int unsigned Watchdog = Clocks + 10;

  logic                                 clk;
  logic                                 alloc_req;
  logic [BeatIndexWidth-1:0]            alloc_last_beat;
  logic                                 alloc_final;
  logic                                 alloc_join;
  logic [1:0]                           alloc_tag;
  logic [ChanWidth-1:0]                 alloc_chan;
  logic [1:0]                           alloc_index;
  logic [SlotWidth-1:0]                 alloc_buffer;
  logic                                 close;
  logic                                 pick;
  logic [BeatsPerBuffer*BeatBits-1:0]   magic_data;
  logic [NumChans-1:0]                  grant;
  logic [NumChans-1:0]                  ar_ready;
  logic [NumChans-1:0]                  r_valid;
  logic [NumChans-1:0][ReadTagWidth-1:0] r_tag;
  logic [NumChans-1:0]                  r_rogue;
  logic [NumChans-1:0][AxiIdWidth-1:0]  r_id;
  logic [NumChans-1:0][1:0]             r_resp;
  logic [NumChans-1:0][AxiDataWidth-1:0] r_data;
  logic                                 line_pop;

  int unsigned lines;
  int unsigned tracked;
  int unsigned shared;
  int unsigned three;
  int unsigned dropped;
  int unsigned reused;
  int unsigned unknown;
  int unsigned cycles;

  ctm_rd_rob_burst u_check (
    .clk_i            (clk),
    .alloc_req_i      (alloc_req),
    .alloc_last_beat_i(alloc_last_beat),
    .alloc_final_i    (alloc_final),
    .alloc_join_i     (alloc_join),
    .alloc_tag_i      (alloc_tag),
    .alloc_chan_i     (alloc_chan),
    .alloc_index_i    (alloc_index),
    .alloc_buffer_i   (alloc_buffer),
    .close_i          (close),
    .pick_i           (pick),
    .magic_data_i     (magic_data),
    .grant_i          (grant),
    .ar_ready_i       (ar_ready),
    .r_valid_i        (r_valid),
    .r_tag_i          (r_tag),
    .r_rogue_i        (r_rogue),
    .r_id_i           (r_id),
    .r_resp_i         (r_resp),
    .r_data_i         (r_data),
    .line_pop_i       (line_pop)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("TEST FAILED rd_rob_burst: watchdog");
      $finish;
    end
  end

  initial begin
    clk     = 1'b0;
    lines   = 0;
    tracked = 0;
    shared  = 0;
    three   = 0;
    dropped = 0;
    reused  = 0;
    unknown = 0;
    cycles  = 0;
    repeat (Clocks) begin
      // Allocation, mostly one-buffer records that join
      alloc_req       = ($urandom_range(3) != 0);
      alloc_last_beat = BeatIndexWidth'($urandom());
      alloc_final     = ($urandom_range(3) != 0);
      alloc_join      = ($urandom_range(3) != 0);
      alloc_tag       = 2'($urandom());
      alloc_chan      = ChanWidth'($urandom());
      alloc_index     = 2'($urandom());
      alloc_buffer    = SlotWidth'($urandom_range(7));
      close           = ($urandom_range(2) == 0);
      pick            = ($urandom_range(15) == 0);
      magic_data      = $bits(magic_data)'($urandom());

      // Memory, beats of outstanding bursts interleaved by tag
      for (int chan = 0; chan < NumChans; chan++) begin
        grant[chan]    = ($urandom_range(1) == 0);
        ar_ready[chan] = ($urandom_range(2) != 0);
        r_valid[chan]  = ($urandom_range(3) != 0);
        r_tag[chan]    = ReadTagWidth'($urandom());
        if (!u_check.out_q[chan][r_tag[chan]]) begin
          r_tag[chan] = ~r_tag[chan];
        end
        r_rogue[chan] = ($urandom_range(63) == 0);
        r_id[chan]    = AxiIdWidth'($urandom());
        if ($urandom_range(1) == 0) begin
          r_id[chan] = AxiIdWidth'(r_id[chan][ReadTagWidth-1:0]);
        end
        r_resp[chan] = ($urandom_range(15) == 0) ? 2'($urandom()) : AxiRespOkay;
        r_data[chan] = AxiDataWidth'($urandom());
      end
      line_pop = ($urandom_range(3) != 0);

      #1 clk = 1'b1;
      if (u_check.line_pop) begin
        lines++;
      end
      if (u_check.tracked_turn && u_check.line_pop && u_check.line_buf_last) begin
        tracked++;
      end
      for (int chan = 0; chan < NumChans; chan++) begin
        if (u_check.ar_take[chan] && (u_check.ar_burst_q[chan].records > 1)) begin
          shared++;
        end
        if (u_check.ar_take[chan] && (u_check.ar_burst_q[chan].records == 3)) begin
          three++;
        end
        if (u_check.r_take[chan] && u_check.legit[chan] && !u_check.r_kept[chan]) begin
          dropped++;
        end
        if (u_check.r_take[chan] && u_check.rogue[chan]) begin
          unknown++;
        end
      end
      if (u_check.cover_reuse) begin
        reused++;
      end
      #1 clk = 1'b0;
    end
    if (lines < Clocks / 20 || tracked == 0 || three == 0 || dropped == 0 || reused == 0 ||
        unknown == 0) begin
      $display("TEST FAILED rd_rob_burst: %0d lines, %0d tracked buffers, %0d shared bursts",
               lines, tracked, shared);
    end else begin
      $display("TEST PASSED rd_rob_burst: %0d lines, %0d tracked buffers, %0d shared bursts",
               lines, tracked, shared);
    end
    $display("rd_rob_burst: %0d of three packets, %0d beats dropped, %0d reused slots owed beats,",
             three, dropped, reused);
    $display("rd_rob_burst: %0d unknown IDs", unknown);
    $finish;
  end

endmodule
