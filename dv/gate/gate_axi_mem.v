// =============================================================================
// gate_axi_mem.v : AXI4 memory model of one channel
// =============================================================================

`timescale 1ps / 1ps

module gate_axi_mem #(
  parameter integer Chan      = 0,
  parameter integer Period    = 2604,
  parameter integer Entries   = 512,
  parameter integer Latency   = 6
) (
  input  wire         clk_i,
  input  wire         rst_ni,
  input  wire         awvalid_i,
  output reg          awready_o,
  input  wire [7:0]   awid_i,
  input  wire [20:0]  awaddr_i,
  input  wire [7:0]   awlen_i,
  input  wire         wvalid_i,
  output reg          wready_o,
  input  wire [255:0] wdata_i,
  input  wire [31:0]  wstrb_i,
  input  wire         wlast_i,
  output reg          bvalid_o,
  input  wire         bready_i,
  output reg  [7:0]   bid_o,
  output reg  [1:0]   bresp_o,
  input  wire         arvalid_i,
  output reg          arready_o,
  input  wire [7:0]   arid_i,
  input  wire [20:0]  araddr_i,
  input  wire [7:0]   arlen_i,
  output reg          rvalid_o,
  input  wire         rready_i,
  output reg  [7:0]   rid_o,
  output reg  [255:0] rdata_o,
  output reg  [1:0]   rresp_o,
  output reg          rlast_o,
  output reg  [31:0]  errors_o,
  output reg  [31:0]  unwritten_o
);

  localparam integer Depth = 16;

  // Stored beats, found by beat address
  reg     [15:0]  beat_addr [0:Entries-1];
  reg     [255:0] beat_data [0:Entries-1];
  integer         beats_used;

  // Bursts in order of their addresses
  reg     [7:0]   aw_id   [0:Depth-1];
  reg     [15:0]  aw_beat [0:Depth-1];
  reg     [8:0]   aw_left [0:Depth-1];
  integer         aw_count;
  reg     [7:0]   b_id    [0:Depth-1];
  integer         b_due   [0:Depth-1];
  integer         b_count;
  reg     [7:0]   ar_id   [0:Depth-1];
  reg     [15:0]  ar_beat [0:Depth-1];
  reg     [8:0]   ar_left [0:Depth-1];
  integer         ar_due  [0:Depth-1];
  integer         ar_count;
  integer         clocks;

  // Handshakes of the coming edge, seen at the falling edge
  reg             aw_take;
  reg             w_take;
  reg             b_take;
  reg             ar_take;
  reg             r_take;
  reg     [7:0]   aw_id_seen;
  reg     [20:0]  aw_addr_seen;
  reg     [7:0]   aw_len_seen;
  reg     [255:0] w_data_seen;
  reg     [31:0]  w_strb_seen;
  reg             w_last_seen;
  reg     [7:0]   ar_id_seen;
  reg     [20:0]  ar_addr_seen;
  reg     [7:0]   ar_len_seen;

  function integer find_beat(input [15:0] addr);
    integer i;
    begin
      find_beat = -1;
      for (i = 0; i < beats_used; i = i + 1)
        if (beat_addr[i] == addr) find_beat = i;
    end
  endfunction

  task fail(input string text);
    begin
      errors_o = errors_o + 1;
      $display("[%0t] memory channel %0d: %0s", $time, Chan, text);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------
  always @(negedge clk_i) begin
    aw_take      = awvalid_i === 1'b1 && awready_o;
    w_take       = wvalid_i === 1'b1 && wready_o;
    b_take       = bvalid_o && bready_i === 1'b1;
    ar_take      = arvalid_i === 1'b1 && arready_o;
    r_take       = rvalid_o && rready_i === 1'b1;
    aw_id_seen   = awid_i;
    aw_addr_seen = awaddr_i;
    aw_len_seen  = awlen_i;
    w_data_seen  = wdata_i;
    w_strb_seen  = wstrb_i;
    w_last_seen  = wlast_i;
    ar_id_seen   = arid_i;
    ar_addr_seen = araddr_i;
    ar_len_seen  = arlen_i;
    if (rst_ni === 1'b1) begin
      if (awvalid_i === 1'b1 && ^{awid_i, awaddr_i, awlen_i} === 1'bx) fail("AW fields unknown");
      if (wvalid_i === 1'b1 && ^{wstrb_i, wlast_i} === 1'bx) fail("W strobes unknown");
      if (arvalid_i === 1'b1 && ^{arid_i, araddr_i, arlen_i} === 1'bx) fail("AR fields unknown");
    end
  end

  // ---------------------------------------------------------------------------
  // Channel state, a quarter period after the rising edge
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin : update
    integer index;
    integer byte_index;
    reg [255:0] word;
    #(Period / 4);
    if (rst_ni !== 1'b1) begin
      beats_used = 0;
      aw_count   = 0;
      b_count    = 0;
      ar_count   = 0;
      clocks     = 0;
      awready_o  = 1'b0;
      wready_o   = 1'b0;
      bvalid_o   = 1'b0;
      arready_o  = 1'b0;
      rvalid_o   = 1'b0;
      rlast_o    = 1'b0;
      bid_o      = 8'd0;
      bresp_o    = 2'd0;
      rid_o      = 8'd0;
      rresp_o    = 2'd0;
      rdata_o    = 256'd0;
    end else begin
      clocks = clocks + 1;

      // Addresses
      if (aw_take) begin
        aw_id[aw_count]   = aw_id_seen;
        aw_beat[aw_count] = aw_addr_seen[20:5];
        aw_left[aw_count] = aw_len_seen + 1;
        aw_count = aw_count + 1;
      end
      if (ar_take) begin
        ar_id[ar_count]   = ar_id_seen;
        ar_beat[ar_count] = ar_addr_seen[20:5];
        ar_left[ar_count] = ar_len_seen + 1;
        ar_due[ar_count]  = clocks + Latency;
        ar_count = ar_count + 1;
      end

      // Write data over a zero word, strobed bytes only
      if (w_take) begin
        if (aw_count == 0) begin
          fail("W beat before its address");
        end else begin
          index = find_beat(aw_beat[0]);
          if (index < 0 && beats_used == Entries) begin
            fail("model full");
          end else begin
            if (index < 0) begin
              index = beats_used;
              beat_addr[index] = aw_beat[0];
              beat_data[index] = 256'd0;
              beats_used = beats_used + 1;
            end
            word = beat_data[index];
            for (byte_index = 0; byte_index < 32; byte_index = byte_index + 1)
              if (w_strb_seen[byte_index]) word[8*byte_index+:8] = w_data_seen[8*byte_index+:8];
            beat_data[index] = word;
          end
          if (w_last_seen !== (aw_left[0] == 1)) fail("WLAST not on the last beat");
          aw_beat[0] = aw_beat[0] + 1;
          aw_left[0] = aw_left[0] - 1;
          if (aw_left[0] == 0) begin
            b_id[b_count]  = aw_id[0];
            b_due[b_count] = clocks + Latency;
            b_count = b_count + 1;
            for (index = 1; index < aw_count; index = index + 1) begin
              aw_id[index-1]   = aw_id[index];
              aw_beat[index-1] = aw_beat[index];
              aw_left[index-1] = aw_left[index];
            end
            aw_count = aw_count - 1;
          end
        end
      end

      // Write responses in order
      if (b_take) begin
        for (index = 1; index < b_count; index = index + 1) begin
          b_id[index-1]  = b_id[index];
          b_due[index-1] = b_due[index];
        end
        b_count  = b_count - 1;
        bvalid_o = 1'b0;
      end
      if (!bvalid_o && b_count != 0 && b_due[0] <= clocks) begin
        bvalid_o = 1'b1;
        bid_o    = b_id[0];
        bresp_o  = 2'b00;
      end

      // Read data in order, one beat per clock
      if (r_take) begin
        ar_beat[0] = ar_beat[0] + 1;
        ar_left[0] = ar_left[0] - 1;
        if (ar_left[0] == 0) begin
          for (index = 1; index < ar_count; index = index + 1) begin
            ar_id[index-1]   = ar_id[index];
            ar_beat[index-1] = ar_beat[index];
            ar_left[index-1] = ar_left[index];
            ar_due[index-1]  = ar_due[index];
          end
          ar_count = ar_count - 1;
        end
        rvalid_o = 1'b0;
      end
      if (!rvalid_o && ar_count != 0 && ar_due[0] <= clocks) begin
        index    = find_beat(ar_beat[0]);
        rvalid_o = 1'b1;
        rid_o    = ar_id[0];
        rresp_o  = 2'b00;
        rdata_o  = (index >= 0) ? beat_data[index] : 256'd0;
        rlast_o  = ar_left[0] == 1;
        if (index < 0) unwritten_o = unwritten_o + 1;
      end

      awready_o = aw_count < Depth - 1;
      wready_o  = aw_count != 0;
      arready_o = ar_count < Depth - 1;
    end
  end

  initial begin
    errors_o    = 0;
    unwritten_o = 0;
  end

endmodule
