// =============================================================================
// ctm_tb_loop.sv : behavioral store-and-forward loopback for bench self-test
// =============================================================================

module ctm_tb_loop
  import ctm_pkg::*;
  import ctm_cfg_pkg::*;
(
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  output logic                                        partner_rst_no,

  // Ingress pipes
  input  logic [NumPipes-1:0]                         s_axis_tvalid_i,
  output logic [NumPipes-1:0]                         s_axis_tready_o,
  input  logic [NumPipes-1:0][LineBits-1:0]           s_axis_tdata_i,
  input  logic [NumPipes-1:0][TkeepWidth-1:0]         s_axis_tkeep_i,
  input  logic [NumPipes-1:0]                         s_axis_tlast_i,
  input  logic [NumPipes-1:0][TuserInWidth-1:0]       s_axis_tuser_i,

  // Egress pipes
  output logic [NumPipes-1:0]                         m_axis_tvalid_o,
  input  logic [NumPipes-1:0]                         m_axis_tready_i,
  output logic [NumPipes-1:0][LineBits-1:0]           m_axis_tdata_o,
  output logic [NumPipes-1:0][TkeepWidth-1:0]         m_axis_tkeep_o,
  output logic [NumPipes-1:0]                         m_axis_tlast_o,
  output logic [NumPipes-1:0][PortWidth-1:0]          m_axis_tdest_o,
  output logic [NumPipes-1:0][TuserOutWidth-1:0]      m_axis_tuser_o,
  input  logic [NumPorts-1:0]                         port_credit_i,

  // Memory channels
  output logic [NumChannels-1:0]                      m_axi_awvalid_o,
  input  logic [NumChannels-1:0]                      m_axi_awready_i,
  output logic [NumChannels-1:0][AxiIdWidth-1:0]      m_axi_awid_o,
  output logic [NumChannels-1:0][ChanAddrWidth-1:0]   m_axi_awaddr_o,
  output logic [NumChannels-1:0][AxiLenWidth-1:0]     m_axi_awlen_o,
  output logic [NumChannels-1:0][2:0]                 m_axi_awsize_o,
  output logic [NumChannels-1:0][1:0]                 m_axi_awburst_o,
  output logic [NumChannels-1:0]                      m_axi_wvalid_o,
  input  logic [NumChannels-1:0]                      m_axi_wready_i,
  output logic [NumChannels-1:0][AxiDataWidth-1:0]    m_axi_wdata_o,
  output logic [NumChannels-1:0][AxiStrbWidth-1:0]    m_axi_wstrb_o,
  output logic [NumChannels-1:0]                      m_axi_wlast_o,
  input  logic [NumChannels-1:0]                      m_axi_bvalid_i,
  output logic [NumChannels-1:0]                      m_axi_bready_o,
  input  logic [NumChannels-1:0][AxiIdWidth-1:0]      m_axi_bid_i,
  input  logic [NumChannels-1:0][1:0]                 m_axi_bresp_i,
  output logic [NumChannels-1:0]                      m_axi_arvalid_o,
  input  logic [NumChannels-1:0]                      m_axi_arready_i,
  output logic [NumChannels-1:0][AxiIdWidth-1:0]      m_axi_arid_o,
  output logic [NumChannels-1:0][ChanAddrWidth-1:0]   m_axi_araddr_o,
  output logic [NumChannels-1:0][AxiLenWidth-1:0]     m_axi_arlen_o,
  output logic [NumChannels-1:0][2:0]                 m_axi_arsize_o,
  output logic [NumChannels-1:0][1:0]                 m_axi_arburst_o,
  input  logic [NumChannels-1:0]                      m_axi_rvalid_i,
  output logic [NumChannels-1:0]                      m_axi_rready_o,
  input  logic [NumChannels-1:0][AxiIdWidth-1:0]      m_axi_rid_i,
  input  logic [NumChannels-1:0][AxiDataWidth-1:0]    m_axi_rdata_i,
  input  logic [NumChannels-1:0][1:0]                 m_axi_rresp_i,
  input  logic [NumChannels-1:0]                      m_axi_rlast_i,

  // Priority flow control
  output logic [NumGroups-1:0]                        pfc_xoff_o,
  input  logic [NumGroups-1:0]                        pfc_pause_i,

  // Control
  input  logic                                        psel_i,
  input  logic                                        penable_i,
  input  logic                                        pwrite_i,
  input  logic [ApbAddrWidth-1:0]                     paddr_i,
  input  logic [31:0]                                 pwdata_i,
  output logic [31:0]                                 prdata_o,
  output logic                                        pready_o,
  output logic                                        pslverr_o,
  output logic                                        irq_o
);

  localparam int unsigned InitClocks    = 200;
  localparam int unsigned ReadWindow    = 96;
  localparam int unsigned PacketsAhead  = 24;
  localparam int unsigned StagePackets  = 64;

  // ---------------------------------------------------------------------------
  // Packet record
  // ---------------------------------------------------------------------------
  class loop_pkt;
    int unsigned serial;
    int unsigned queue;
    int unsigned in_port;
    int unsigned length;
    int unsigned cells;
    logic [AxiDataWidth-1:0] image[$];
    int unsigned chans[$];
    int unsigned addrs[$];
    int unsigned nodes[$];
    int unsigned pending_b;
    int unsigned issued;
    int unsigned returned;
    bit          err;
    logic [AxiDataWidth-1:0] back[$];
  endclass

  typedef struct {
    int unsigned id;
    int unsigned addr;
    int unsigned len;
  } areq_t;

  typedef struct {
    logic [AxiDataWidth-1:0] data;
    logic                    last;
  } wbeat_t;

  // Deliberate faults for checking the bench itself
  localparam int unsigned FaultSerial = 20;
  int unsigned  fault;
  int unsigned  serial;
  int unsigned  last_chan;
  int unsigned  last_index;

  initial if (!$value$plusargs("loop_fault=%d", fault)) fault = 0;

  int unsigned  init_count;
  logic         init_done;
  int unsigned  free_nodes;
  int unsigned  fresh[NumChannels];
  int unsigned  freed[NumChannels][$];
  int unsigned  alloc_chan;
  line_t        rx_lines[NumPipes][$];
  logic [TkeepWidth-1:0] rx_keep[NumPipes][$];
  logic [TuserInWidth-1:0] rx_user[NumPipes];
  loop_pkt      commit_q[$];
  loop_pkt      port_q[NumPorts][$];
  loop_pkt      read_q[NumPipes][$];
  int unsigned  turn[NumPipes];
  int unsigned  in_flight[NumPipes];
  int unsigned  free_slots[NumPipes][$];
  areq_t        aw_q[NumChannels][$];
  wbeat_t       w_q[NumChannels][$];
  areq_t        ar_q[NumChannels][$];
  int unsigned  wr_id[NumChannels];
  loop_pkt      wr_owner[NumChannels][int unsigned][$];
  loop_pkt      rd_owner[NumChannels][int unsigned];
  int unsigned  rd_buffer[NumChannels][int unsigned];
  int unsigned  rd_beat[NumChannels][int unsigned];
  loop_pkt      tx_pkt[NumPipes];
  int unsigned  tx_line[NumPipes];
  logic [31:0]  err_log0[$];
  logic [31:0]  err_log1[$];
  logic [31:0]  irq_status;
  logic [31:0]  irq_enable;
  logic [31:0]  regs[int unsigned];

  function automatic void log_error(int unsigned code, int unsigned unit, int unsigned queue,
                                    int unsigned node);
    if (err_log0.size() < 32) begin
      err_log0.push_back({4'(code), 4'(unit), 8'h00, 16'(queue)});
      err_log1.push_back(node);
    end
    irq_status[code] = 1'b1;
  endfunction

  function automatic int unsigned alloc_node(output int unsigned chan);
    int unsigned index;
    chan       = alloc_chan;
    alloc_chan = (alloc_chan + 1) % NumChannels;
    if (freed[chan].size() != 0) index = freed[chan].pop_front();
    else begin
      index = fresh[chan];
      fresh[chan]++;
    end
    free_nodes--;
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Packet end: check, build the stored image, plan the writes
  // ---------------------------------------------------------------------------
  function automatic void end_packet(int unsigned pipe);
    loop_pkt     pkt;
    bit          bad;
    int unsigned length;
    int unsigned total;
    int unsigned chan;
    int unsigned index;
    int unsigned slot;
    int unsigned count;
    logic [7:0]  stored[$];
    logic [127:0] header;
    logic [7:0]  byte4;
    areq_t       aw;
    wbeat_t      wb;
    logic [AxiDataWidth-1:0] beat;

    bad    = rx_user[pipe][TuserInWidth-2];
    length = 0;
    for (int l = 0; l < rx_lines[pipe].size(); l++) begin
      for (int b = 0; b < LineBytes; b++) begin
        if (rx_keep[pipe][l][b]) begin
          if (b != 0 && !rx_keep[pipe][l][b-1]) bad = 1;
          length++;
        end else if (l + 1 != rx_lines[pipe].size()) begin
          bad = 1;
        end
      end
    end
    if (length == 0 || length > MaxPacketBytes) bad = 1;
    if (bad) begin
      log_error(ErrPktFormat, pipe, rx_user[pipe][QueueWidth-1:0], 0);
      return;
    end

    pkt         = new();
    serial++;
    pkt.serial  = serial;
    pkt.queue   = rx_user[pipe][QueueWidth-1:0];
    pkt.in_port = rx_user[pipe][QueueWidth+:PortWidth];
    pkt.length  = length;
    pkt.cells   = (length + HeaderBytes + BufferBytes - 1) / BufferBytes;
    byte4       = {6'd0, 2'(pkt.in_port)};
    header      = {64'd0, 16'hC7A5 ^ 16'(length) ^ 16'(pkt.queue) ^ {8'h00, byte4}, 8'h00, byte4,
                   16'(pkt.queue), 16'(length)};
    for (int b = 0; b < HeaderBytes; b++) stored.push_back(header[8*b+:8]);
    for (int k = 0; k < length; k++) stored.push_back(rx_lines[pipe][k/LineBytes][8*(k%LineBytes)+:8]);
    total = (stored.size() + BeatBytes - 1) / BeatBytes;
    for (int t = 0; t < total; t++) begin
      beat = '0;
      for (int b = 0; b < BeatBytes; b++)
        if (t * BeatBytes + b < stored.size()) beat[8*b+:8] = stored[t*BeatBytes+b];
      pkt.image.push_back(beat);
    end

    // Buffers in fresh nodes, one burst each
    for (int c = 0; c < pkt.cells; c++) begin
      slot = c % SlotsPerNode;
      if (slot == 0) begin
        if (fault == 4 && pkt.serial == FaultSerial) begin
          chan  = last_chan;
          index = last_index;
        end else begin
          index = alloc_node(chan);
          pkt.nodes.push_back(chan * NodesPerChan + index);
        end
        last_chan  = chan;
        last_index = index;
      end
      count   = (c + 1 < pkt.cells) ? BeatsPerBuffer : total - c * BeatsPerBuffer;
      if (fault == 3 && pkt.serial == FaultSerial && c + 1 == pkt.cells && count < 8) begin
        count++;
        pkt.image.push_back('0);
      end
      aw.id   = wr_id[chan];
      aw.addr = index * 2048 + slot * 256;
      aw.len  = count - 1;
      wr_id[chan] = (wr_id[chan] + 1) % WriteOutstanding;
      aw_q[chan].push_back(aw);
      wr_owner[chan][aw.id].push_back(pkt);
      for (int b = 0; b < count; b++) begin
        wb.data = pkt.image[c*BeatsPerBuffer+b];
        wb.last = (b + 1 == count);
        w_q[chan].push_back(wb);
      end
      pkt.chans.push_back(chan);
      pkt.addrs.push_back(aw.addr);
      pkt.pending_b++;
    end
    commit_q.push_back(pkt);
  endfunction

  // Egress line from the read-back image with the header stripped
  function automatic void egress_line(loop_pkt pkt, int unsigned index, output line_t data,
                                      output logic [TkeepWidth-1:0] keep, output logic last);
    int unsigned k;
    data = '0;
    keep = '0;
    for (int b = 0; b < LineBytes; b++) begin
      k = index * LineBytes + b;
      if (k < pkt.length) begin
        data[8*b+:8] = pkt.back[(k+HeaderBytes)/BeatBytes][8*((k+HeaderBytes)%BeatBytes)+:8];
        keep[b] = 1'b1;
      end
    end
    last = ((index + 1) * LineBytes >= pkt.length);
    if (fault == 1 && pkt.serial == FaultSerial && index == 0) data[43] = !data[43];
  endfunction

  // ---------------------------------------------------------------------------
  // Main process
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    line_t                 line;
    logic [TkeepWidth-1:0] keep;
    logic                  last;
    loop_pkt               pkt;
    areq_t                 req;
    int unsigned           port;
    int unsigned           id;
    int unsigned           beat;

    if (!rst_ni) begin
      init_count = 0;
      serial     = 0;
      init_done  = 1'b0;
      free_nodes = NumNodes;
      alloc_chan = 0;
      commit_q.delete();
      err_log0.delete();
      err_log1.delete();
      regs.delete();
      irq_status = '0;
      irq_enable = '0;
      for (int c = 0; c < NumChannels; c++) begin
        fresh[c] = 0;
        wr_id[c] = 0;
        freed[c].delete();
        aw_q[c].delete();
        w_q[c].delete();
        ar_q[c].delete();
        wr_owner[c].delete();
        rd_owner[c].delete();
        rd_buffer[c].delete();
        rd_beat[c].delete();
      end
      for (int p = 0; p < NumPipes; p++) begin
        rx_lines[p].delete();
        rx_keep[p].delete();
        read_q[p].delete();
        tx_pkt[p]    = null;
        in_flight[p] = 0;
        free_slots[p].delete();
        for (int i = 0; i < 128; i++) free_slots[p].push_back(i);
        turn[p]      = 0;
      end
      for (int p = 0; p < NumPorts; p++) port_q[p].delete();
      partner_rst_no  <= 1'b0;
      s_axis_tready_o <= '0;
      m_axis_tvalid_o <= '0;
      m_axi_awvalid_o <= '0;
      m_axi_wvalid_o  <= '0;
      m_axi_arvalid_o <= '0;
      m_axi_bready_o  <= '0;
      m_axi_rready_o  <= '0;
      pready_o        <= 1'b0;
      pslverr_o       <= 1'b0;
      prdata_o        <= '0;
      irq_o           <= 1'b0;
      pfc_xoff_o      <= '0;
    end else begin
      if (!init_done) begin
        init_count++;
        init_done = (init_count == InitClocks);
      end
      partner_rst_no <= init_done;

      // Ingress
      for (int p = 0; p < NumPipes; p++) begin
        if (s_axis_tvalid_i[p] && s_axis_tready_o[p]) begin
          if (rx_lines[p].size() == 0) rx_user[p] = s_axis_tuser_i[p];
          else rx_user[p][TuserInWidth-2] = s_axis_tuser_i[p][TuserInWidth-2];
          rx_lines[p].push_back(s_axis_tdata_i[p]);
          rx_keep[p].push_back(s_axis_tkeep_i[p]);
          if (s_axis_tlast_i[p]) begin
            end_packet(p);
            rx_lines[p].delete();
            rx_keep[p].delete();
          end
        end
        s_axis_tready_o[p] <= init_done && commit_q.size() < StagePackets;
      end

      // Write channels
      for (int c = 0; c < NumChannels; c++) begin
        if (m_axi_awvalid_o[c] && m_axi_awready_i[c]) void'(aw_q[c].pop_front());
        if (m_axi_wvalid_o[c] && m_axi_wready_i[c]) void'(w_q[c].pop_front());
        m_axi_awvalid_o[c] <= aw_q[c].size() != 0;
        if (aw_q[c].size() != 0) begin
          m_axi_awid_o[c]   <= AxiIdWidth'(aw_q[c][0].id);
          m_axi_awaddr_o[c] <= ChanAddrWidth'(aw_q[c][0].addr);
          m_axi_awlen_o[c]  <= AxiLenWidth'(aw_q[c][0].len);
        end
        m_axi_awsize_o[c]  <= AxiSize32;
        m_axi_awburst_o[c] <= AxiBurstIncr;
        m_axi_wvalid_o[c]  <= w_q[c].size() != 0;
        if (w_q[c].size() != 0) begin
          m_axi_wdata_o[c] <= w_q[c][0].data;
          m_axi_wlast_o[c] <= w_q[c][0].last;
        end
        m_axi_wstrb_o[c]  <= '1;
        m_axi_bready_o[c] <= 1'b1;
        if (m_axi_bvalid_i[c] && m_axi_bready_o[c]) begin
          pkt = wr_owner[c][m_axi_bid_i[c]].pop_front();
          pkt.pending_b--;
          if (m_axi_bresp_i[c] != AxiRespOkay) begin
            pkt.err = 1'b1;
            log_error(ErrWriteResp, UnitWr, pkt.queue, 0);
          end
        end
      end

      // In-order commit
      while (commit_q.size() != 0 && commit_q[0].pending_b == 0) begin
        pkt = commit_q.pop_front();
        if (!(fault == 2 && pkt.serial == FaultSerial))
          port_q[pkt.queue >> (QueueWidth - PortWidth)].push_back(pkt);
      end

      // Reads
      for (int c = 0; c < NumChannels; c++) begin
        if (m_axi_arvalid_o[c] && m_axi_arready_i[c]) void'(ar_q[c].pop_front());
        m_axi_arvalid_o[c] <= ar_q[c].size() != 0;
        if (ar_q[c].size() != 0) begin
          m_axi_arid_o[c]   <= AxiIdWidth'(ar_q[c][0].id);
          m_axi_araddr_o[c] <= ChanAddrWidth'(ar_q[c][0].addr);
          m_axi_arlen_o[c]  <= AxiLenWidth'(ar_q[c][0].len);
        end
        m_axi_arsize_o[c]  <= AxiSize32;
        m_axi_arburst_o[c] <= AxiBurstIncr;
        m_axi_rready_o[c]  <= 1'b1;
        if (m_axi_rvalid_i[c] && m_axi_rready_o[c]) begin
          id   = m_axi_rid_i[c];
          pkt  = rd_owner[c][id];
          beat = rd_buffer[c][id] * BeatsPerBuffer + rd_beat[c][id];
          pkt.back[beat] = m_axi_rdata_i[c];
          rd_beat[c][id]++;
          if (m_axi_rresp_i[c] != AxiRespOkay && !pkt.err) begin
            pkt.err = 1'b1;
            log_error(ErrReadResp, UnitRd0 + (id >> 7), pkt.queue, 0);
          end
          if (m_axi_rlast_i[c]) begin
            pkt.returned++;
            in_flight[id>>7]--;
            free_slots[id>>7].push_back(id % 128);
            rd_owner[c].delete(id);
          end
        end
      end

      for (int p = 0; p < NumPipes; p++) begin
        // Take packets of the pipe's ports in turn
        for (int k = 0; k < 2 && read_q[p].size() < PacketsAhead; k++) begin
          port = 2 * p + turn[p];
          turn[p] = 1 - turn[p];
          if (port_q[port].size() != 0 && !pfc_pause_i[port*NumClasses+
                                                      ((port_q[port][0].queue >> QueueIndexWidth) % NumClasses)]) begin
            pkt = port_q[port].pop_front();
            pkt.back = pkt.image;
            read_q[p].push_back(pkt);
          end
        end

        // Issue reads in packet order
        foreach (read_q[p][i]) begin
          pkt = read_q[p][i];
          while (pkt.issued < pkt.cells && in_flight[p] < ReadWindow) begin
            req.id   = (p << 7) | free_slots[p].pop_front();
            req.addr = pkt.addrs[pkt.issued];
            req.len  = ((pkt.issued + 1 < pkt.cells) ? BeatsPerBuffer :
                        pkt.image.size() - pkt.issued * BeatsPerBuffer) - 1;
            ar_q[pkt.chans[pkt.issued]].push_back(req);
            rd_owner[pkt.chans[pkt.issued]][req.id]  = pkt;
            rd_buffer[pkt.chans[pkt.issued]][req.id] = pkt.issued;
            rd_beat[pkt.chans[pkt.issued]][req.id]   = 0;
            pkt.issued++;
            in_flight[p]++;
          end
        end

        // Egress beats
        if (m_axis_tvalid_o[p] && m_axis_tready_i[p]) begin
          if (m_axis_tlast_o[p]) begin
            foreach (tx_pkt[p].nodes[n]) begin
              freed[tx_pkt[p].nodes[n] / NodesPerChan].push_back(tx_pkt[p].nodes[n] % NodesPerChan);
              free_nodes++;
            end
            tx_pkt[p] = null;
          end else begin
            tx_line[p]++;
          end
        end
        if (tx_pkt[p] == null && read_q[p].size() != 0 &&
            read_q[p][0].returned == read_q[p][0].cells) begin
          tx_pkt[p]  = read_q[p].pop_front();
          tx_line[p] = 0;
        end
        if (tx_pkt[p] != null) begin
          egress_line(tx_pkt[p], tx_line[p], line, keep, last);
          m_axis_tvalid_o[p] <= 1'b1;
          m_axis_tdata_o[p]  <= line;
          m_axis_tkeep_o[p]  <= keep;
          m_axis_tlast_o[p]  <= last;
          m_axis_tdest_o[p]  <= PortWidth'(tx_pkt[p].queue >> (QueueWidth - PortWidth));
          m_axis_tuser_o[p]  <= {last && tx_pkt[p].err, 1'b0, QueueWidth'(tx_pkt[p].queue)};
        end else begin
          m_axis_tvalid_o[p] <= 1'b0;
        end
      end

      // Registers, answered in the access phase without wait states
      pready_o  <= psel_i && !penable_i;
      pslverr_o <= 1'b0;
      if (psel_i && !penable_i && !pwrite_i) begin
        case (paddr_i)
          RegId:        prdata_o <= BlockId;
          RegStatus:    prdata_o <= {31'd0, init_done};
          RegIrqStatus: prdata_o <= irq_status;
          RegIrqEnable: prdata_o <= irq_enable;
          RegErrCount:  prdata_o <= err_log0.size();
          RegErrLog0:   prdata_o <= err_log0.size() != 0 ? err_log0[0] : '0;
          RegErrLog1:   prdata_o <= err_log1.size() != 0 ? err_log1[0] : '0;
          RegFreeNodes: prdata_o <= free_nodes;
          default:      prdata_o <= regs.exists(paddr_i) ? regs[paddr_i] : '0;
        endcase
      end
      if (psel_i && penable_i && pready_o && pwrite_i) begin
        case (paddr_i)
          RegIrqStatus: irq_status &= ~pwdata_i;
          RegIrqEnable: irq_enable = pwdata_i;
          RegErrPop: begin
            if (err_log0.size() != 0) begin
              void'(err_log0.pop_front());
              void'(err_log1.pop_front());
            end
          end
          default: regs[paddr_i] = pwdata_i;
        endcase
      end
      irq_o <= (irq_status & irq_enable) != 0;
    end
  end

endmodule
