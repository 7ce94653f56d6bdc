// =============================================================================
// ctm_tb_axi_check.sv : buffer ownership and burst checks on one channel
// =============================================================================

module ctm_tb_axi_check
  import ctm_pkg::*;
  import ctm_cfg_pkg::*;
  import ctm_tb_pkg::*;
#(
  parameter int unsigned Chan = 0
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     awvalid_i,
  input  logic                     awready_i,
  input  logic [AxiIdWidth-1:0]    awid_i,
  input  logic [ChanAddrWidth-1:0] awaddr_i,
  input  logic [AxiLenWidth-1:0]   awlen_i,
  input  logic [2:0]               awsize_i,
  input  logic [1:0]               awburst_i,
  input  logic                     wvalid_i,
  input  logic                     wready_i,
  input  logic [AxiDataWidth-1:0]  wdata_i,
  input  logic [AxiStrbWidth-1:0]  wstrb_i,
  input  logic                     wlast_i,
  input  logic                     bvalid_i,
  input  logic                     bready_i,
  input  logic [AxiIdWidth-1:0]    bid_i,
  input  logic [1:0]               bresp_i,
  input  logic                     arvalid_i,
  input  logic                     arready_i,
  input  logic [AxiIdWidth-1:0]    arid_i,
  input  logic [ChanAddrWidth-1:0] araddr_i,
  input  logic [AxiLenWidth-1:0]   arlen_i,
  input  logic [2:0]               arsize_i,
  input  logic [1:0]               arburst_i,
  input  logic                     rvalid_i,
  input  logic                     rready_i,
  input  logic [AxiIdWidth-1:0]    rid_i,
  input  logic [1:0]               rresp_i,
  input  logic                     rlast_i
);

`ifdef TOP_S
  localparam int unsigned MaxReadBurstPackets = 1;
`else
  localparam int unsigned MaxReadBurstPackets = 3;
`endif

  typedef struct {
    longint unsigned buffer;
    int unsigned     beats;
  } addr_t;

  typedef struct {
    logic [AxiDataWidth-1:0] first;
    int unsigned             beats;
  } wburst_t;

  // Outstanding buffers: 1 write, 2 read
  int unsigned     busy[longint unsigned];
  int unsigned     stored_beats[longint unsigned];
  addr_t           aw_wait[$];
  wburst_t         w_done[$];
  addr_t           b_wait[int unsigned][$];
  addr_t           r_wait[int unsigned][$];
  int unsigned     r_beats[int unsigned];
  int unsigned     w_beats;
  logic [AxiDataWidth-1:0] w_first;
  longint unsigned writes;
  longint unsigned reads;
  int unsigned     strays_seen = 0;

  function automatic string kind_name(int unsigned kind);
    if (kind == 1) return "write";
    return "read";
  endfunction

  // ---------------------------------------------------------------------------
  // Expected beats of a written buffer, from its header or payload words
  // ---------------------------------------------------------------------------
  function automatic void check_write(addr_t a, wburst_t w);
    logic [15:0] length;
    logic [15:0] queue;
    logic [7:0]  byte4;
    logic [15:0] check;
    int unsigned id;
    int unsigned index;
    int unsigned offset;
    int unsigned expect_beats;
    int unsigned buffer;
    bit          header;
    string       where;

    where  = $sformatf("channel %0d buffer 0x%0h", Chan, a.buffer);
    length = w.first[15:0];
    queue  = w.first[31:16];
    byte4  = w.first[39:32];
    check  = w.first[63:48];
    header = w.first[127:64] == '0 && w.first[47:40] == '0 &&
             check == (16'hC7A5 ^ length ^ queue ^ {8'h00, byte4});
    id     = 0;
    buffer = 0;
    expect_beats = 0;

    if (header) begin
      expect_beats = beats_of(length, 0);
      if (byte4[6:2] != '0) model.fail($sformatf("%s: header byte 4 is 0x%02h", where, byte4));
      if (length >= 8 && word_decode(w.first[191:128], id, index) && index == 0) begin
        if (!model.by_id.exists(id)) begin
          model.fail($sformatf("%s: header of unknown packet %0d", where, id));
          id = 0;
        end else if (model.by_id[id].length != length || model.by_id[id].queue != queue ||
                     model.by_id[id].in_port != byte4[1:0]) begin
          model.fail($sformatf("%s: header len %0d queue 0x%04h byte4 0x%02h for %s", where,
                               length, queue, byte4, model.by_id[id].describe()));
        end else begin
          model.note_header_ecn(model.by_id[id], byte4[7], where);
        end
      end else begin
        id = 0;
      end
    end else if (word_decode(w.first[63:0], id, index) && model.by_id.exists(id)) begin
      offset = 8 * index + HeaderBytes;
      buffer = offset / BufferBytes;
      if (offset % BufferBytes != 0)
        model.fail($sformatf("%s: buffer starts at byte %0d of %s", where, offset - HeaderBytes,
                             model.by_id[id].describe()));
      expect_beats = beats_of(model.by_id[id].length, buffer);
    end else begin
      // Under eight bytes of packet: a one-beat tail buffer
      id = 0;
      expect_beats = 1;
    end

    if (w.beats != expect_beats)
      model.fail($sformatf("%s: write burst of %0d beats, buffer holds %0d", where, w.beats,
                           expect_beats));
    if (w.beats != a.beats)
      model.fail($sformatf("%s: %0d data beats for awlen %0d", where, w.beats, a.beats - 1));
    stored_beats[a.buffer] = a.beats;
    model.note_write(Chan, a.buffer, id, buffer, a.buffer >> SlotWidth);
  endfunction

  // ---------------------------------------------------------------------------
  // Channel monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    addr_t a;
    wburst_t w;
    if (!rst_ni) begin
      busy.delete();
      aw_wait.delete();
      w_done.delete();
      b_wait.delete();
      r_wait.delete();
      r_beats.delete();
      w_beats = 0;
    end else begin
      if (awvalid_i && awready_i) begin
        a.buffer = awaddr_i >> 8;
        a.beats  = awlen_i + 1;
        if (awaddr_i[7:0] != 0 || awsize_i != AxiSize32 || awburst_i != AxiBurstIncr ||
            awlen_i > 7)
          model.fail($sformatf("channel %0d: bad AW addr 0x%0h len %0d size %0d burst %0d",
                               Chan, awaddr_i, awlen_i, awsize_i, awburst_i));
        if (awid_i >= WriteOutstanding)
          model.fail($sformatf("channel %0d: write ID %0d outside 0 to 15", Chan, awid_i));
        if (busy.exists(a.buffer))
          model.fail($sformatf("channel %0d: write to buffer 0x%0h while a %s is outstanding",
                               Chan, a.buffer, kind_name(busy[a.buffer])));
        busy[a.buffer] = 1;
        aw_wait.push_back(a);
        b_wait[awid_i].push_back(a);
        writes++;
      end

      if (wvalid_i && wready_i) begin
        if (wstrb_i != '1) model.fail($sformatf("channel %0d: partial write strobe", Chan));
        if (w_beats == 0) w_first = wdata_i;
        w_beats++;
        if (wlast_i) begin
          w.first = w_first;
          w.beats = w_beats;
          w_done.push_back(w);
          w_beats = 0;
        end else if (w_beats > 8) begin
          model.fail($sformatf("channel %0d: write burst past eight beats", Chan));
        end
      end
      while (aw_wait.size() != 0 && w_done.size() != 0)
        check_write(aw_wait.pop_front(), w_done.pop_front());

      if (bvalid_i && bready_i) begin
        if (!b_wait.exists(bid_i) || b_wait[bid_i].size() == 0) begin
          model.fail($sformatf("channel %0d: B for id %0d with no write", Chan, bid_i));
        end else begin
          a = b_wait[bid_i].pop_front();
          busy.delete(a.buffer);
        end
      end

      // A read burst covers consecutive buffers of one node, each read whole
      // except the last, which is read to its stored length. In build D it may
      // span up to three one-buffer packets of one queue in consecutive buffers.
      if (arvalid_i && arready_i) begin
        int unsigned packets;
        int unsigned first_queue;
        int unsigned prev_id;
        int unsigned prev_index;
        bit          prev_last;
        bit          long_packet;
        a.buffer = araddr_i >> 8;
        a.beats  = arlen_i + 1;
        if (araddr_i[7:0] != 0 || arsize_i != AxiSize32 || arburst_i != AxiBurstIncr ||
            (a.buffer % SlotsPerNode) * BeatsPerBuffer + a.beats > SlotsPerNode * BeatsPerBuffer)
          model.fail($sformatf("channel %0d: bad AR addr 0x%0h len %0d size %0d burst %0d",
                               Chan, araddr_i, arlen_i, arsize_i, arburst_i));
        packets     = 0;
        first_queue = 0;
        prev_id     = 0;
        prev_index  = 0;
        prev_last   = 0;
        long_packet = 0;
        for (int unsigned part = 0; part * BeatsPerBuffer < a.beats; part++) begin
          longint unsigned buffer;
          int unsigned     beats;
          int unsigned     id;
          int unsigned     index;
          bit              known;
          buffer = a.buffer + part;
          beats  = (a.beats - part * BeatsPerBuffer > BeatsPerBuffer) ? BeatsPerBuffer :
                   a.beats - part * BeatsPerBuffer;
          known  = model.owner_of(Chan, buffer, id, index) && model.by_id.exists(id);
          if (busy.exists(buffer))
            model.fail($sformatf("channel %0d: read of buffer 0x%0h while a %s is outstanding",
                                 Chan, buffer, kind_name(busy[buffer])));
          else if (!stored_beats.exists(buffer))
            model.fail($sformatf("channel %0d: read of buffer 0x%0h never written", Chan,
                                 buffer));
          else if (beats < BeatsPerBuffer && stored_beats[buffer] != beats)
            model.fail($sformatf("channel %0d: read burst gives buffer 0x%0h %0d beats, it holds %0d",
                                 Chan, buffer, beats, stored_beats[buffer]));

          // Packets of the burst: a new one only where the previous buffer ended one
          if (part == 0 || prev_last) begin
            if (part != 0 && !(known && index == 0))
              model.fail($sformatf("channel %0d: read burst at buffer 0x%0h runs past a packet end into buffer 0x%0h",
                                   Chan, a.buffer, buffer));
            packets++;
            if (known && packets == 1) first_queue = model.by_id[id].queue;
            if (known && model.by_id[id].queue != first_queue)
              model.fail($sformatf("channel %0d: read burst at buffer 0x%0h spans queues 0x%0h and 0x%0h",
                                   Chan, a.buffer, first_queue, model.by_id[id].queue));
          end else if (known && !(id == prev_id && index == prev_index + 1)) begin
            model.fail($sformatf("channel %0d: read burst at buffer 0x%0h joins buffer 0x%0h of another packet mid-packet",
                                 Chan, a.buffer, buffer));
          end

          // A buffer under eight bytes of packet carries no identity and ends its packet
          prev_last  = !known || index + 1 == cells_of(model.by_id[id].length);
          if (known && cells_of(model.by_id[id].length) > 1) long_packet = 1;
          prev_id    = id;
          prev_index = index;
          if (!prev_last && beats < BeatsPerBuffer)
            model.fail($sformatf("channel %0d: read burst ends inside packet %0d at buffer 0x%0h",
                                 Chan, id, buffer));
          busy[buffer] = 2;
        end
        if (packets > MaxReadBurstPackets || packets > 1 && long_packet)
          model.fail($sformatf("channel %0d: read burst at buffer 0x%0h covers %0d packets%s",
                               Chan, a.buffer, packets, long_packet ? ", one over several buffers" : ""));
        r_wait[arid_i].push_back(a);
        reads++;
      end

      if (rvalid_i && rready_i) begin
        if (!r_wait.exists(rid_i) || r_wait[rid_i].size() == 0) begin
          // The memory model sends a stray beat only when told to
          if (model.stray_sent[Chan] > strays_seen && rlast_i) strays_seen++;
          else model.fail($sformatf("channel %0d: R for id %0d with no read", Chan, rid_i));
        end else begin
          if (!r_beats.exists(rid_i)) r_beats[rid_i] = 0;
          r_beats[rid_i]++;
          a = r_wait[rid_i][0];
          if (rlast_i != (r_beats[rid_i] == a.beats))
            model.fail($sformatf("channel %0d: rlast on beat %0d of %0d", Chan, r_beats[rid_i],
                                 a.beats));
          if (rlast_i) begin
            void'(r_wait[rid_i].pop_front());
            r_beats[rid_i] = 0;
            for (int unsigned part = 0; part * BeatsPerBuffer < a.beats; part++)
              busy.delete(a.buffer + part);
          end
        end
      end
    end
  end

endmodule
