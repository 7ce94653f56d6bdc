// =============================================================================
// ctm_tb_axi_mem.sv : AXI4 memory model for one channel
// =============================================================================

module ctm_tb_axi_mem
  import ctm_pkg::*;
  import ctm_cfg_pkg::*;
  import ctm_tb_pkg::*;
#(
  parameter int unsigned Chan = 0
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     awvalid_i,
  output logic                     awready_o,
  input  logic [AxiIdWidth-1:0]    awid_i,
  input  logic [ChanAddrWidth-1:0] awaddr_i,
  input  logic [AxiLenWidth-1:0]   awlen_i,
  input  logic                     wvalid_i,
  output logic                     wready_o,
  input  logic [AxiDataWidth-1:0]  wdata_i,
  input  logic                     wlast_i,
  output logic                     bvalid_o,
  input  logic                     bready_i,
  output logic [AxiIdWidth-1:0]    bid_o,
  output logic [1:0]               bresp_o,
  input  logic                     arvalid_i,
  output logic                     arready_o,
  input  logic [AxiIdWidth-1:0]    arid_i,
  input  logic [ChanAddrWidth-1:0] araddr_i,
  input  logic [AxiLenWidth-1:0]   arlen_i,
  output logic                     rvalid_o,
  input  logic                     rready_i,
  output logic [AxiIdWidth-1:0]    rid_o,
  output logic [AxiDataWidth-1:0]  rdata_o,
  output logic [1:0]               rresp_o,
  output logic                     rlast_o
);

  // Bandwidth in quarter beats: 3 per clock against 4 per beat gives 75%
  localparam int unsigned TokenGain = 3;
  localparam int unsigned TokenCost = 4;
  localparam int          StrayRead = -2;

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     done;
    longint          ready_at;
    logic [1:0]      resp;
    bit              whole;
  } burst_t;

  logic [AxiDataWidth-1:0] mem [longint unsigned];
  burst_t      writes[$];
  burst_t      responses[$];
  burst_t      reads[$];
  int unsigned outstanding;
  int          tokens;
  bit          read_first;
  int          current_read;
  longint      last_ready[int unsigned];

  function automatic longint ready_time(int unsigned id, int unsigned latency,
                                        int unsigned jitter);
    longint at;
    at = model.now + latency + (jitter != 0 ? $urandom % jitter : 0);
    if (last_ready.exists(id) && last_ready[id] >= at) at = last_ready[id] + 1;
    last_ready[id] = at;
    return at;
  endfunction

  function automatic bit stalled();
    if (Chan < model.stalled_chans) return 1;
    return model.mem_stall_pct != 0 && ($urandom % 100) < model.mem_stall_pct;
  endfunction

  // A read burst may start when no older burst of its ID is unfinished
  function automatic int pick_read();
    int candidates[$];
    for (int i = 0; i < reads.size(); i++) begin
      bit older;
      older = 0;
      for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older = 1;
      if (!older && reads[i].ready_at <= model.now) begin
        if (!model.interleave) return i;
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom % candidates.size()];
  endfunction

  function automatic int pick_response();
    for (int i = 0; i < responses.size(); i++) begin
      bit older;
      older = 0;
      for (int j = 0; j < i; j++) if (responses[j].id == responses[i].id) older = 1;
      if (!older && responses[i].ready_at <= model.now) return i;
    end
    return -1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    burst_t burst;
    int     index;
    bit     want_write;
    int unsigned owner;
    int unsigned owner_index;

    if (!rst_ni) begin
      writes.delete();
      responses.delete();
      reads.delete();
      last_ready.delete();
      outstanding  = 0;
      tokens       = 0;
      current_read = -1;
      awready_o   <= 1'b0;
      wready_o    <= 1'b0;
      bvalid_o    <= 1'b0;
      arready_o   <= 1'b0;
      rvalid_o    <= 1'b0;
      rlast_o     <= 1'b0;
    end else begin
      // A W slot is paid for when wready rises. One that carried no beat is
      // refunded ahead of the cap, so the bucket never holds more than its depth.
      tokens += TokenGain;
      if (wready_o && !wvalid_i) tokens += TokenCost;
      if (tokens > model.mem_bucket * TokenCost) tokens = model.mem_bucket * TokenCost;

      // Stray beat on the ID of the AR that is held back
      if (model.stray_state[Chan] == StrayHold && arvalid_i && !arready_o) begin
        model.stray_id[Chan]    = arid_i;
        model.stray_state[Chan] = StrayBeat;
      end

      // Address channels
      if (awvalid_i && awready_o) begin
        burst.id       = awid_i;
        burst.addr     = awaddr_i;
        burst.beats    = awlen_i + 1;
        burst.done     = 0;
        burst.ready_at = 0;
        burst.resp     = AxiRespOkay;
        burst.whole    = 0;
        writes.push_back(burst);
        outstanding++;
      end
      if (arvalid_i && arready_o) begin
        burst.id       = arid_i;
        burst.addr     = araddr_i;
        burst.beats    = arlen_i + 1;
        burst.done     = 0;
        burst.ready_at = ready_time(arid_i, model.rd_latency, model.ooo_jitter);
        burst.resp     = AxiRespOkay;
        // An error armed for one beat goes on the first, which carries bytes of
        // the burst's first packet whatever else the burst covers. One armed for
        // the whole burst waits for a burst over several buffers and errors all.
        burst.whole = 0;
        if (model.slverr_arm == 1 && model.owner_of(Chan, araddr_i >> 8, owner, owner_index)) begin
          burst.resp = AxiRespSlverr;
          model.slverr_arm = 0;
          model.slverr_count++;
          model.on_read_error(Chan, araddr_i >> 8);
        end else if (model.slverr_arm == 2 && arlen_i >= BeatsPerBuffer &&
                     model.owner_of(Chan, araddr_i >> 8, owner, owner_index)) begin
          burst.resp  = AxiRespSlverr;
          burst.whole = 1;
          model.slverr_arm = 0;
          model.slverr_count++;
          for (int unsigned part = 0; part * BeatsPerBuffer <= arlen_i; part++)
            if (model.owner_of(Chan, (araddr_i >> 8) + part, owner, owner_index))
              model.on_read_error(Chan, (araddr_i >> 8) + part);
        end
        reads.push_back(burst);
        outstanding++;
      end

      // Write data
      if (wvalid_i && wready_o) begin
        mem[(writes[0].addr >> 5) + writes[0].done] = wdata_i;
        writes[0].done++;
        if (writes[0].done == writes[0].beats) begin
          burst          = writes.pop_front();
          burst.ready_at = ready_time(burst.id | 32'h1000, model.wr_latency, model.wr_jitter);
          burst.resp     = model.write_resp(Chan, mem[burst.addr >> 5]);
          responses.push_back(burst);
        end
      end

      // Write responses
      if (bvalid_o && bready_i) begin
        outstanding--;
        bvalid_o <= 1'b0;
      end
      if (!bvalid_o || bready_i) begin
        index = pick_response();
        if (index >= 0) begin
          bvalid_o <= 1'b1;
          bid_o    <= AxiIdWidth'(responses[index].id);
          bresp_o  <= responses[index].resp;
          responses.delete(index);
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      // Read data
      if (rvalid_o && rready_i) begin
        if (current_read == StrayRead) begin
          model.stray_state[Chan] = StrayDone;
        end else begin
          reads[current_read].done++;
          if (reads[current_read].done == reads[current_read].beats) begin
            reads.delete(current_read);
            outstanding--;
          end
        end
        current_read = -1;
      end
      want_write = writes.size() != 0 && writes[0].done < writes[0].beats && !stalled();
      if (current_read == -1 && model.stray_state[Chan] == StrayBeat) begin
        current_read = StrayRead;
        model.stray_state[Chan] = StrayOnBus;
        model.stray_sent[Chan]++;
        rvalid_o <= 1'b1;
        rid_o    <= AxiIdWidth'(model.stray_id[Chan]);
        rdata_o  <= {8{$urandom}};
        rresp_o  <= AxiRespOkay;
        rlast_o  <= 1'b1;
      end else if (current_read == -1) begin
        index = pick_read();
        if (index >= 0 && tokens >= TokenCost &&
            (model.mem_share == ShareReadFirst || !want_write || tokens >= 2 * TokenCost ||
             (model.mem_share == ShareAlternate && read_first))) begin
          tokens -= TokenCost;
          current_read = index;
          rvalid_o <= 1'b1;
          rid_o    <= AxiIdWidth'(reads[index].id);
          rdata_o  <= mem.exists((reads[index].addr >> 5) + reads[index].done) ?
                      mem[(reads[index].addr >> 5) + reads[index].done] : '0;
          rresp_o  <= (reads[index].done == 0 || reads[index].whole) ? reads[index].resp :
                      AxiRespOkay;
          rlast_o  <= (reads[index].done + 1 == reads[index].beats);
        end else begin
          rvalid_o <= 1'b0;
          rlast_o  <= 1'b0;
        end
        read_first = !read_first;
      end

      // Write data slot for the next clock
      if (want_write && tokens >= TokenCost) begin
        tokens -= TokenCost;
        wready_o <= 1'b1;
      end else begin
        wready_o <= 1'b0;
      end

      // Both address channels are offered only while both could be taken
      if (outstanding + 2 <= model.max_outstanding) begin
        awready_o <= !stalled();
        arready_o <= !stalled();
      end else begin
        awready_o <= outstanding < model.max_outstanding && read_first && !stalled();
        arready_o <= outstanding < model.max_outstanding && !read_first && !stalled();
      end
      if (model.stray_state[Chan] inside {StrayHold, StrayBeat, StrayOnBus}) arready_o <= 1'b0;
    end
  end

endmodule
