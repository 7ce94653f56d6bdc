// =============================================================================
// tb_ingwr_mem.sv : AXI4 write slave memories for sixteen channels
// =============================================================================

module tb_ingwr_mem
  import ctm_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic   [NumChannels-1:0] aw_valid_i,
  input  axi_a_t [NumChannels-1:0] aw_i,
  output logic   [NumChannels-1:0] aw_ready_o,
  input  logic   [NumChannels-1:0] w_valid_i,
  input  axi_w_t [NumChannels-1:0] w_i,
  output logic   [NumChannels-1:0] w_ready_o,
  output logic   [NumChannels-1:0] b_valid_o,
  output axi_b_t [NumChannels-1:0] b_o,
  input  logic   [NumChannels-1:0] b_ready_i
);

  // ---------------------------------------------------------------------------
  // Knobs and results
  // ---------------------------------------------------------------------------
  int unsigned ready_pct     = 100;
  int unsigned lat_min       = 2;
  int unsigned lat_max       = 6;
  int unsigned err_per_mille = 0;
  int unsigned errors        = 0;
  string       first_error   = "";
  longint      now           = 0;
  longint      beats_total   = 0;
  int unsigned max_outstanding [NumChannels];

  logic [AxiDataWidth-1:0] mem [longint];
  int                      burst_len [longint];
  bit                      burst_err [longint];

  typedef struct packed {
    logic [AxiIdWidth-1:0]  id;
    logic [31:0]            addr;
    logic [AxiLenWidth-1:0] len;
  } aw_rec_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic                    last;
  } w_rec_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [63:0]           due;
    logic                  err;
  } b_rec_t;

  aw_rec_t     aw_q [NumChannels][$];
  w_rec_t      w_q  [NumChannels][$];
  b_rec_t      b_q  [NumChannels][$];
  bit          id_busy [NumChannels][1 << AxiIdWidth];
  int unsigned outstanding [NumChannels];

  function automatic longint key(int chan, longint addr);
    return (longint'(chan) << 40) | addr;
  endfunction

  function automatic void fail(string msg);
    if (errors == 0) begin
      first_error = msg;
    end
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Accessors for the checker
  // ---------------------------------------------------------------------------
  function automatic logic [AxiDataWidth-1:0] read_beat(int chan, longint addr);
    if (!mem.exists(key(chan, addr))) begin
      return 'x;
    end
    return mem[key(chan, addr)];
  endfunction

  function automatic int take_burst_len(int chan, longint addr);
    int len;
    if (!burst_len.exists(key(chan, addr))) begin
      return -1;
    end
    len = burst_len[key(chan, addr)];
    burst_len.delete(key(chan, addr));
    return len;
  endfunction

  function automatic bit take_burst_err(int chan, longint addr);
    bit err;
    err = burst_err.exists(key(chan, addr)) && burst_err[key(chan, addr)];
    burst_err.delete(key(chan, addr));
    return err;
  endfunction

  function automatic void reset_state();
    for (int chan = 0; chan < NumChannels; chan++) begin
      aw_q[chan].delete();
      w_q[chan].delete();
      b_q[chan].delete();
      outstanding[chan] = 0;
      for (int id = 0; id < (1 << AxiIdWidth); id++) begin
        id_busy[chan][id] = 1'b0;
      end
    end
    mem.delete();
    burst_len.delete();
    burst_err.delete();
  endfunction

  function automatic bit idle();
    for (int chan = 0; chan < NumChannels; chan++) begin
      if ((aw_q[chan].size() != 0) || (w_q[chan].size() != 0) || (b_q[chan].size() != 0) ||
          b_valid_o[chan] || (outstanding[chan] != 0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel behaviour
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_o <= '0;
      w_ready_o  <= '0;
      b_valid_o  <= '0;
      b_o        <= '0;
    end else begin
      now++;
      for (int chan = 0; chan < NumChannels; chan++) begin
        bit popped;

        // Address
        if (aw_valid_i[chan] && aw_ready_o[chan]) begin
          aw_rec_t rec;
          rec.id   = aw_i[chan].id;
          rec.addr = 32'(aw_i[chan].addr);
          rec.len  = aw_i[chan].len;
          if (id_busy[chan][rec.id]) begin
            fail($sformatf("chan %0d: AW id %0d reused while outstanding", chan, rec.id));
          end
          if (rec.id[AxiIdWidth-1:4] != '0) begin
            fail($sformatf("chan %0d: AW id %0h has upper bits set", chan, rec.id));
          end
          if (rec.addr[7:0] != 8'h00) begin
            fail($sformatf("chan %0d: AW addr %0h not buffer aligned", chan, rec.addr));
          end
          if (rec.len > 8'd7) begin
            fail($sformatf("chan %0d: AW len %0d above one buffer", chan, rec.len));
          end
          id_busy[chan][rec.id] = 1'b1;
          outstanding[chan]++;
          if (outstanding[chan] > max_outstanding[chan]) begin
            max_outstanding[chan] = outstanding[chan];
          end
          aw_q[chan].push_back(rec);
        end

        // Data
        if (w_valid_i[chan] && w_ready_o[chan]) begin
          w_rec_t rec;
          rec.data = w_i[chan].data;
          rec.last = w_i[chan].last;
          if (w_i[chan].strb != '1) begin
            fail($sformatf("chan %0d: W strobe not all ones", chan));
          end
          w_q[chan].push_back(rec);
          beats_total++;
        end

        // Bursts complete in AW order once all their beats are in
        while ((aw_q[chan].size() != 0) && (w_q[chan].size() > int'(aw_q[chan][0].len))) begin
          aw_rec_t aw;
          b_rec_t  b;
          aw = aw_q[chan].pop_front();
          for (int beat = 0; beat <= int'(aw.len); beat++) begin
            w_rec_t w;
            w = w_q[chan].pop_front();
            if (w.last != (beat == int'(aw.len))) begin
              fail($sformatf("chan %0d: WLAST at beat %0d of a %0d-beat burst at %0h", chan,
                             beat, aw.len + 1, aw.addr));
            end
            mem[key(chan, longint'(aw.addr) + 32 * beat)] = w.data;
          end
          b.id  = aw.id;
          b.due = 64'(now + longint'($urandom_range(lat_max, lat_min)));
          b.err = ($urandom_range(999) < err_per_mille);
          burst_len[key(chan, longint'(aw.addr))] = int'(aw.len);
          burst_err[key(chan, longint'(aw.addr))] = b.err;
          b_q[chan].push_back(b);
        end

        // Responses, in any order across IDs
        popped = b_valid_o[chan] && b_ready_i[chan];
        if (popped) begin
          id_busy[chan][b_o[chan].id] = 1'b0;
          outstanding[chan]--;
        end
        if (!b_valid_o[chan] || popped) begin
          automatic int eligible[$];
          for (int idx = 0; idx < b_q[chan].size(); idx++) begin
            if (longint'(b_q[chan][idx].due) <= now) begin
              eligible.push_back(idx);
            end
          end
          if ((eligible.size() != 0) && ($urandom_range(99) < ready_pct)) begin
            int pick;
            pick = eligible[$urandom_range(eligible.size() - 1)];
            b_valid_o[chan]  <= 1'b1;
            b_o[chan].id     <= b_q[chan][pick].id;
            b_o[chan].resp   <= b_q[chan][pick].err ? AxiRespSlverr : AxiRespOkay;
            b_q[chan].delete(pick);
          end else begin
            b_valid_o[chan] <= 1'b0;
          end
        end

        aw_ready_o[chan] <= ($urandom_range(99) < ready_pct);
        w_ready_o[chan]  <= ($urandom_range(99) < ready_pct);
      end
    end
  end

endmodule
