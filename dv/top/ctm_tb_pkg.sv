// =============================================================================
// ctm_tb_pkg.sv : top-level packets, reference model and scoreboard
// =============================================================================

package ctm_tb_pkg;

  import ctm_pkg::*;
  import ctm_cfg_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam real         ClockNs           = 2.604;
  localparam real         PortBytesPerClock = 100.0 * ClockNs / 8.0;
  localparam int unsigned TotalNodes        = NumNodes;
  localparam int unsigned TotalBuffers      = NumNodes * SlotsPerNode;
  localparam int unsigned WordMagic         = 8'hD7;
  localparam int unsigned ReleaseLag        = 64;
  localparam int unsigned NodeMargin        = 48;
  localparam int unsigned ErrLogDepth       = 32;
  localparam int unsigned XoffBudget        = 32 * 1024;
  localparam int unsigned StrandedPerQueue  = 2 * (SlotsPerNode - 1);

  localparam int unsigned XoffReset         = 16'hFFFF;
  localparam int unsigned XonReset          = 16'hFFFF;
  localparam int unsigned NodeWaterReset    = 0;
  localparam int unsigned NodeRuleSlack     = 384;

  typedef enum int {
    ErrKindNone,
    ErrKindFlag,
    ErrKindKeepHole,
    ErrKindKeepTail,
    ErrKindEmpty,
    ErrKindLong
  } err_kind_e;

  typedef enum int {
    VerdictAdmit,
    VerdictMaybe,
    VerdictDrop
  } verdict_e;

  // Order in which R and W beats of a memory channel take its bandwidth
  typedef enum int {
    ShareAlternate,
    ShareReadFirst,
    ShareWriteFirst
  } mem_share_e;

  // Stray read beat of a memory channel, on the ID of an AR held back
  typedef enum int {
    StrayIdle,
    StrayHold,
    StrayBeat,
    StrayOnBus,
    StrayDone
  } stray_e;

  // ---------------------------------------------------------------------------
  // Packet content and storage arithmetic
  // ---------------------------------------------------------------------------
  // Every 8-byte word of a packet carries its packet and word number, so a
  // buffer seen on a memory channel can be traced back to its packet.
  function automatic logic [63:0] pkt_word(int unsigned id, int unsigned index);
    logic [31:0] mix;
    mix = (id * 32'h9E37_79B1) ^ (index * 32'h85EB_CA77) ^ 32'h5BD1_E995;
    mix = mix ^ (mix >> 15);
    mix = mix * 32'h2C1B_3C6D;
    return {8'(WordMagic), id[19:0], index[11:0], mix[23:0]};
  endfunction

  function automatic bit word_decode(logic [63:0] word, output int unsigned id,
                                     output int unsigned index);
    id    = word[55:36];
    index = word[35:24];
    return word == pkt_word(id, index);
  endfunction

  function automatic int unsigned cells_of(int unsigned length);
    return (length + HeaderBytes + BufferBytes - 1) / BufferBytes;
  endfunction

  function automatic int unsigned nodes_of(int unsigned length);
    return (cells_of(length) + SlotsPerNode - 1) / SlotsPerNode + 1;
  endfunction

  function automatic int unsigned beats_of(int unsigned length, int unsigned buffer);
    int unsigned stored;
    int unsigned rest;
    stored = length + HeaderBytes;
    if (buffer + 1 < cells_of(length)) return BeatsPerBuffer;
    rest = stored % BufferBytes;
    if (rest == 0) return BeatsPerBuffer;
    return (rest + BeatBytes - 1) / BeatBytes;
  endfunction

  function automatic int unsigned lines_of(int unsigned length);
    if (length == 0) return 1;
    return (length + LineBytes - 1) / LineBytes;
  endfunction

  function automatic logic [LineBytes-1:0] tail_keep(int unsigned count);
    logic [LineBytes-1:0] keep;
    keep = '0;
    for (int i = 0; i < LineBytes; i++) keep[i] = (i < count);
    return keep;
  endfunction

  function automatic int unsigned scale_alpha(longint unsigned value, int alpha_log2);
    longint unsigned scaled;
    if (alpha_log2 >= 0) scaled = value << alpha_log2;
    else scaled = value >> (-alpha_log2);
    if (scaled > 32'hFFFF_FFFF) scaled = 32'hFFFF_FFFF;
    return int'(scaled);
  endfunction

`include "ctm_tb_lossless.svh"

  // ---------------------------------------------------------------------------
  // Packet
  // ---------------------------------------------------------------------------
  class tb_pkt;
    int unsigned id;
    int unsigned length;
    int unsigned queue;
    int unsigned in_port;
    int unsigned pipe;
    int unsigned cells;
    err_kind_e   err_kind;
    longint      due;
    longint      eop_cycle;
    longint      left_cycle;
    verdict_e    verdict;
    bit          expect_err;
    bit          write_fail;
    bit          ect;
    bit          left;
    bit          in_block;
    int unsigned chan_mask;
    longint unsigned node_keys[$];
    int unsigned written;
    longint unsigned buf_node[int unsigned];
    int unsigned buf_slot[int unsigned];
    bit          xoff_mid;
    bit          dropped;
    bit          unplaced;
    int unsigned row_mask;
    longint      head_left;
    int          ecn_expect;
    int          ecn_stored;
    longint      ecn_threshold;

    function new(int unsigned id, int unsigned length, int unsigned queue,
                 int unsigned in_port, err_kind_e err_kind);
      this.id       = id;
      this.length   = length;
      this.queue    = queue;
      this.in_port  = in_port;
      this.err_kind = err_kind;
      this.cells    = cells_of(length);
      this.ecn_stored = -1;
      this.ecn_expect = 3;
    endfunction

    function bit lossless_in(int unsigned mask);
      return (mask >> cls()) & 1;
    endfunction

    function int unsigned port();
      return queue >> (QueueWidth - PortWidth);
    endfunction

    function int unsigned group();
      return queue >> QueueIndexWidth;
    endfunction

    function int unsigned cls();
      return (queue >> QueueIndexWidth) % NumClasses;
    endfunction

    // PFC group {in_port, class} of pfc_xoff_o
    function int unsigned ingress_group();
      return in_port * NumClasses + cls();
    endfunction

    function int unsigned num_lines();
      return lines_of(length);
    endfunction

    // One ingress line with its keep and error bit
    function void line(int unsigned index, output line_t data, output logic [LineBytes-1:0] keep,
                       output logic last, output logic err);
      int unsigned base;
      int unsigned count;
      data = '0;
      base = index * LineBytes;
      last = (index + 1 == num_lines());
      count = (length > base) ? length - base : 0;
      if (count > LineBytes) count = LineBytes;
      for (int w = 0; w < LineBytes / 8; w++) data[64*w+:64] = pkt_word(id, base / 8 + w);
      keep = tail_keep(count);
      err  = 1'b0;
      case (err_kind)
        ErrKindFlag:     err = last;
        ErrKindKeepHole: if (index == 0) keep[37] = 1'b0;
        ErrKindKeepTail: if (last) keep[0] = 1'b0;
        ErrKindEmpty:    keep = '0;
        default: ;
      endcase
    endfunction

    function string describe();
      return $sformatf("pkt %0d (len %0d queue 0x%04h in_port %0d pipe %0d eop %0d)", id, length,
                       queue, in_port, pipe, eop_cycle);
    endfunction
  endclass

  class tb_list;
    tb_pkt items[$];
  endclass

  // Packet as seen at an egress pipe
  class tb_rx;
    int unsigned      pipe;
    int unsigned      tdest;
    int unsigned      queue;
    bit               ecn;
    bit               err;
    int unsigned      length;
    longint           first_cycle;
    longint           last_cycle;
    line_t            lines[$];
    logic [LineBytes-1:0] last_keep;
  endclass

  // Ingress generator settings of one port
  class tb_gen;
    bit          enable;
    real         load;
    int unsigned sizes[$];
    int unsigned queues[$];
    int unsigned count;
    int unsigned made;
    longint      stop_cycle;
    real         next_due;
    bit          xoff_held;
    longint      window_bytes;
    longint      window_pkts;
  endclass

  typedef class tb_contain;

  // ---------------------------------------------------------------------------
  // Reference model and scoreboard
  // ---------------------------------------------------------------------------
  class tb_model;
    longint          now;
    int unsigned     next_id;
    tb_pkt           by_id[int unsigned];
    tb_list          expect_q[int unsigned];
    tb_pkt           txq[NumPorts][$];
    tb_gen           gen[NumPorts];

    // Register mirror
    int              alpha_log2[NumGroups];
    int unsigned     class_min[NumGroups];
    int unsigned     node_reserve;
    int unsigned     lossless;

    // Occupancy bounds for admission
    longint          depth_hi[int unsigned];
    longint          depth_lo[int unsigned];
    longint          used_hi;
    longint          used_lo;
    longint          nodes_hi;
    tb_pkt           lagging[$];
    tb_pkt           eop_pending[$];

    // Node use of queues filled from slot 0 with nothing leaving
    bit              quiet_nodes;
    bit              packed_nodes;
    longint          nodes_q_hi;
    longint          nodes_q_lo;
    longint          unplaced_nodes;
    tb_lossless      ll;
    logic [63:0]     shadow_writes[$];
    int unsigned     lossless_drops;
    int unsigned     xoff_fails;

    // Environment settings
    int unsigned     sink_stall_pct;
    bit              sink_hold[NumPipes];
    bit              credit_enable;
    int unsigned     credit_delay;
    bit              credit_paced[NumPorts];
    int unsigned     rd_latency;
    int unsigned     wr_latency;
    int unsigned     max_outstanding;
    int unsigned     ooo_jitter;
    int unsigned     wr_jitter;
    int unsigned     mem_bucket;
    mem_share_e      mem_share;
    bit              interleave;
    int unsigned     mem_stall_pct;
    int unsigned     stalled_chans;
    int unsigned     slverr_arm;
    int unsigned     slverr_count;
    int unsigned     slverr_packets;
    int unsigned     write_err_bursts;
    int unsigned     write_err_packets;
    int unsigned     order_breaks;
    string           first_order_break;
    int unsigned     mac_drain[NumPorts];
    longint          mac_limit[NumPorts];
    stray_e          stray_state[NumChannels];
    int unsigned     stray_id[NumChannels];
    int unsigned     stray_sent[NumChannels];
    bit              pfc_react;
    logic [NumGroups-1:0] pause;
    bit              exact;
    longint          last_reserve;
    longint          pause_since[NumGroups];

    // Buffer owners seen on the write channels, {chan, buffer} to {id, index}
    longint unsigned buf_owner[longint unsigned];

    // Linked chains per queue, for the stranded bound
    longint          queue_stranded[int unsigned];
    bit              queue_dirty[int unsigned];
    longint          stranded_total;
    longint          stranded_worst;
    longint          stranded_worst_at;
    int unsigned     stranded_worst_queues;
    int unsigned     layout_fails;

    // PFC as the sources saw it
    int unsigned     xoff_rises[NumGroups];
    longint          xoff_bytes[NumGroups];
    longint          xoff_bytes_worst[NumGroups];
    int unsigned     xoff_mid_pkts;

    // Results
    int unsigned     fail_count;
    string           first_fail;
    int unsigned     sent;
    int unsigned     accepted;
    int unsigned     maybe;
    int unsigned     bad_sent;
    int unsigned     received;
    int unsigned     dropped;
    int unsigned     err_eops;
    int unsigned     lost_by_reset;
    int unsigned     expected_errors[$];
    longint          meas_start;
    longint          meas_stop;
    longint          port_bytes[NumPorts];
    longint          port_pkts[NumPorts];
    longint          in_bytes[NumPorts];
    longint          in_pkts[NumPorts];

    // Queues under quarantine or flush
    tb_contain       contain;

    // Queues whose decisions the scenario checks itself
    bit              scenario_calls[int unsigned];

    function new();
      next_id         = 1;
      node_reserve    = 64;
      lossless        = 0;
      rd_latency      = 300;
      wr_latency      = 20;
      max_outstanding = 16;
      ooo_jitter      = 32;
      wr_jitter       = 32;
      mem_bucket      = 4;
      mem_share       = ShareAlternate;
      interleave      = 1;
      meas_stop       = -1;
      credit_delay    = 8;
      pause           = '0;
      pfc_react       = 1;
      ll              = new();
      for (int g = 0; g < NumGroups; g++) begin
        alpha_log2[g] = 0;
        class_min[g]  = 16;
      end
      for (int p = 0; p < NumPorts; p++) begin
        gen[p]            = new();
        gen[p].load       = 1.0;
        gen[p].stop_cycle = -1;
      end
      contain = new();
    endfunction

    function void fail(string message);
      if (fail_count < 12) $display("[%0d] ERROR %s", now, message);
      if (fail_count == 0) first_fail = message;
      fail_count++;
    endfunction

    function void set_pause(logic [NumGroups-1:0] value);
      for (int g = 0; g < NumGroups; g++)
        if (value[g] && !pause[g]) pause_since[g] = now;
      pause = value;
    endfunction

    // Register writes that the model mirrors
    // The admission and XOFF registers are shadowed: a write waits in its
    // shadow copy until Commit bit 0 is written, and a commit applies every
    // waiting write at once.
    function bit shadowed(logic [11:0] addr);
      return (addr >= RegClassCfg && addr < RegEcnCfg + 4 * NumGroups) ||
             addr == RegLossless || addr == RegNodeReserve || addr == RegNodeWater;
    endfunction

    function void apb_written(logic [11:0] addr, logic [31:0] data);
      if (shadowed(addr)) begin
        shadow_writes.push_back({20'h0, addr, data});
      end else if (addr == RegCommit && data[0]) begin
        foreach (shadow_writes[i]) apply_config(shadow_writes[i][43:32], shadow_writes[i][31:0]);
        shadow_writes.delete();
        ll.cfg_changed_at = now;
      end
    endfunction

    function void apply_config(logic [11:0] addr, logic [31:0] data);
      int unsigned g;
      g = (addr & 12'h07F) >> 2;
      if (addr >= RegClassCfg && addr < RegClassMin) begin
        alpha_log2[g] = int'($signed(data[3:0]));
      end else if (addr >= RegClassMin && addr < RegHeadroom) begin
        class_min[g] = data[15:0];
      end else if (addr == RegNodeReserve) begin
        node_reserve = data;
      end else if (addr == RegLossless) begin
        lossless = data[7:0];
        ll.cfg_changed_at = now;
      end else if (addr == RegNodeWater) begin
        ll.node_water = data;
        ll.cfg_changed_at = now;
      end else if (addr >= RegHeadroom && addr < RegXoff) begin
        ll.headroom[g] = data[15:0];
      end else if (addr >= RegXoff && addr < RegXon) begin
        ll.xoff_level[g] = data[15:0];
        ll.cfg_changed_at = now;
      end else if (addr >= RegXon && addr < RegXon + 4 * NumGroups) begin
        ll.xon_level[g] = data[15:0];
        ll.cfg_changed_at = now;
      end else if (addr >= RegEcnCfg && addr < RegEcnCfg + 4 * NumGroups) begin
        ll.ecn_min[g]    = data[15:0];
        ll.ecn_ramp[g]   = data[19:16];
        ll.ecn_enable[g] = data[31];
      end
    endfunction

    // -------------------------------------------------------------------------
    // Packet creation
    // -------------------------------------------------------------------------
    function tb_pkt make(int unsigned length, int unsigned queue, int unsigned in_port,
                         err_kind_e err_kind = ErrKindNone);
      tb_pkt pkt;
      pkt = new(next_id, length, queue, in_port, err_kind);
      by_id[next_id] = pkt;
      next_id++;
      return pkt;
    endfunction

    function void push(tb_pkt pkt, longint due = 0);
      pkt.due = due;
      txq[pkt.in_port].push_back(pkt);
    endfunction

    function void send(int unsigned length, int unsigned queue, int unsigned in_port,
                       err_kind_e err_kind = ErrKindNone, longint due = 0);
      push(make(length, queue, in_port, err_kind), due);
    endfunction

    // Refill a port's transmit queue from its generator
    // The schedule runs at the port's load whatever the pipe does, so a port
    // held behind the other port's frames or by tready keeps every packet that
    // fell due and sends its backlog as the pipe allows. While a class of the
    // port is held by XOFF the schedule restarts at the present clock instead,
    // because the link partner sends nothing of a paused class and would not
    // burst it after XON.
    function void generate_for(int unsigned port);
      tb_gen  g;
      tb_pkt  pkt;
      int unsigned length;
      int unsigned queue;
      g = gen[port];
      if (g.xoff_held && g.next_due < real'(now)) g.next_due = real'(now);
      while (g.enable && (txq[port].size() < 4 || (!g.xoff_held && longint'(g.next_due) <= now)) &&
             (g.count == 0 || g.made < g.count) &&
             (g.stop_cycle < 0 || longint'(g.next_due) < g.stop_cycle)) begin
        length = g.sizes[$urandom % g.sizes.size()];
        queue  = g.queues[$urandom % g.queues.size()];
        pkt    = make(length, queue, port);
        push(pkt, longint'(g.next_due));
        if (pkt.due >= meas_start && (meas_stop < 0 || pkt.due < meas_stop)) begin
          g.window_bytes += length + WireOverhead;
          g.window_pkts++;
        end
        g.next_due += real'(length + WireOverhead) / (PortBytesPerClock * g.load);
        g.made++;
      end
    endfunction

    // Wire rate of the packets that fell due in the measurement window
    function real offered_rate(int unsigned port, longint clocks);
      return real'(gen[port].window_bytes) * 8.0 / (real'(clocks) * ClockNs);
    endfunction

    function bit generators_done();
      for (int p = 0; p < NumPorts; p++) begin
        if (txq[p].size() != 0) return 0;
        if (gen[p].enable && (gen[p].count == 0 || gen[p].made < gen[p].count) &&
            (gen[p].stop_cycle < 0 || longint'(gen[p].next_due) < gen[p].stop_cycle))
          return 0;
      end
      return 1;
    endfunction

    // -------------------------------------------------------------------------
    // Admission bounds
    // -------------------------------------------------------------------------
    // The block releases a packet's charge at or shortly after its last
    // egress beat, and places nodes at a time the ports do not show, so the
    // model keeps an upper and a lower bound and calls only clear cases.
    function void move_depth(int unsigned queue, longint delta, bit upper);
      longint prior;
      if (upper) begin
        prior = depth_hi[queue];
        depth_hi[queue] += delta;
        nodes_q_hi += (depth_hi[queue] + SlotsPerNode - 1) / SlotsPerNode -
                      (prior + SlotsPerNode - 1) / SlotsPerNode;
      end else begin
        prior = depth_lo[queue];
        depth_lo[queue] += delta;
        nodes_q_lo += (depth_lo[queue] + SlotsPerNode - 1) / SlotsPerNode -
                      (prior + SlotsPerNode - 1) / SlotsPerNode;
      end
    endfunction

    // With quiet_nodes set every queue holds exactly the nodes of its depth,
    // and an admitted packet not yet wholly written may still hold its
    // reservation instead.
    function void avail_bounds(output longint avail_lo, output longint avail_hi);
      if (quiet_nodes) begin
        avail_lo = TotalNodes - nodes_q_hi - unplaced_nodes;
        avail_hi = TotalNodes - nodes_q_lo;
        return;
      end
      avail_lo = TotalNodes - nodes_hi - NodeMargin;
      if (packed_nodes) avail_lo = packed_avail_lo(avail_lo);
      avail_hi = TotalNodes - (used_lo + SlotsPerNode - 1) / SlotsPerNode;
      if (avail_lo < 0) avail_lo = 0;
    endfunction

    // With packed_nodes set, a queue holds at most the nodes of its depth plus
    // the 14 stranded buffers of its head and tail nodes, and packets not yet
    // placed hold their reservation. Deep queues of small packets would
    // otherwise count nodes(P) = 2 for every buffer.
    function longint packed_avail_lo(longint avail_lo);
      longint queues;
      longint bound;
      queues = 0;
      foreach (depth_hi[q]) if (depth_hi[q] > 0) queues++;
      bound = TotalNodes - nodes_q_hi - queues * ((StrandedPerQueue + SlotsPerNode - 1) / SlotsPerNode) -
              unplaced_nodes - NodeMargin;
      return (bound > avail_lo) ? bound : avail_lo;
    endfunction

    // Every test of the admission table as certain, impossible or either,
    // and the rows the decision can take from them
    function verdict_e decide(tb_pkt pkt);
      int unsigned g;
      int unsigned h;
      bit          is_lossless;
      longint      free_lo;
      longint      free_hi;
      longint      avail_lo;
      longint      avail_hi;
      longint      limit_lo;
      longint      limit_hi;
      longint      need;
      longint      dhi;
      longint      dlo;
      tri_e        node_ok;
      tri_e        min_ok;
      tri_e        shared_ok;
      tri_e        head_ok;
      if (scenario_calls.exists(pkt.queue)) return VerdictMaybe;
      g           = pkt.group();
      h           = pkt.ingress_group();
      is_lossless = pkt.lossless_in(lossless);
      need        = nodes_of(pkt.length) + (is_lossless ? 0 : node_reserve);
      dhi = depth_hi.exists(pkt.queue) ? depth_hi[pkt.queue] : 0;
      dlo = depth_lo.exists(pkt.queue) ? depth_lo[pkt.queue] : 0;
      pkt.ecn_expect = ll.ecn_expect(g, pkt.ect, dlo, dhi, pkt.cells, pkt.ecn_threshold);
      if (exact && !is_lossless) begin
        pkt.row_mask = 1 << RowShared;
        return decide_exact(pkt, need);
      end
      free_lo  = TotalBuffers - used_hi;
      free_hi  = TotalBuffers - used_lo;
      avail_bounds(avail_lo, avail_hi);
      limit_lo = scale_alpha((free_lo < 8 * avail_lo) ? free_lo : 8 * avail_lo, alpha_log2[g]);
      limit_hi = scale_alpha((free_hi < 8 * avail_hi) ? free_hi : 8 * avail_hi, alpha_log2[g]);
      node_ok   = tb_lossless::tri_of(avail_lo >= need, avail_hi >= need);
      min_ok    = tb_lossless::tri_of(dhi + pkt.cells <= class_min[g], dlo + pkt.cells <= class_min[g]);
      shared_ok = tb_lossless::tri_of(dhi + pkt.cells <= limit_lo, dlo + pkt.cells <= limit_hi);
      head_ok   = ll.head_ok(h, pkt.cells);
      pkt.head_left = longint'(ll.headroom[h]) - ll.head_hi(h) - pkt.cells;
      pkt.row_mask  = ll.rows(is_lossless, node_ok, min_ok, shared_ok, head_ok);
      if ((pkt.row_mask & ~RowMaskAdmit) == 0) return VerdictAdmit;
      if ((pkt.row_mask & RowMaskAdmit) == 0) return VerdictDrop;
      return VerdictMaybe;
    endfunction

    // With the block quiet between packets, every queue filled from slot 0
    // and nothing leaving, node use is exact. The previous packet may still
    // hold its node reserve, so both cases must agree.
    function verdict_e decide_exact(tb_pkt pkt, longint need);
      longint nodes;
      longint avail;
      longint shared;
      longint limit;
      longint depth;
      bit     admit[2];
      int unsigned g;
      g     = pkt.group();
      nodes = 0;
      foreach (depth_hi[q]) nodes += (depth_hi[q] + SlotsPerNode - 1) / SlotsPerNode;
      depth = depth_hi.exists(pkt.queue) ? depth_hi[pkt.queue] : 0;
      for (int r = 0; r < 2; r++) begin
        avail  = TotalNodes - nodes - (r ? last_reserve : 0);
        shared = TotalBuffers - used_hi;
        if (8 * avail < shared) shared = 8 * avail;
        limit  = scale_alpha(shared, alpha_log2[g]);
        if (limit < class_min[g]) limit = class_min[g];
        admit[r] = depth + pkt.cells <= limit && avail >= need;
      end
      last_reserve = nodes_of(pkt.length);
      if (admit[0] != admit[1]) return VerdictMaybe;
      return admit[0] ? VerdictAdmit : VerdictDrop;
    endfunction

    function void charge(tb_pkt pkt);
      if (!depth_hi.exists(pkt.queue)) depth_hi[pkt.queue] = 0;
      if (!depth_lo.exists(pkt.queue)) depth_lo[pkt.queue] = 0;
      move_depth(pkt.queue, pkt.cells, 1);
      used_hi  += pkt.cells;
      nodes_hi += nodes_of(pkt.length);
      if (pkt.verdict == VerdictAdmit) begin
        move_depth(pkt.queue, pkt.cells, 0);
        used_lo += pkt.cells;
      end
      pkt.in_block = 1;
      queue_dirty[pkt.queue] = 1;
      if (!placed(pkt)) begin
        pkt.unplaced    = 1;
        unplaced_nodes += nodes_of(pkt.length);
      end
      ll.charge(pkt.queue, pkt.in_port, pkt.ingress_group(), pkt.cells,
                pkt.row_mask & RowMaskAdmit);
    endfunction

    // A lossless packet known to be dropped is logged with code 13. With the
    // node reserve rule met and the source obeying XOFF, the specification
    // leaves headroom as the only cause, so a drop with headroom unspent fails
    // even where the model could not call the node test.
    function void note_drop(tb_pkt pkt);
      pkt.dropped = 1;
      if (pkt.lossless_in(lossless)) begin
        lossless_drops++;
        expected_errors.push_back(ErrLossless);
        if (pfc_react && node_rule_met() && pkt.head_left >= 0)
          fail($sformatf("%s dropped with %0d headroom buffers of group %0d left after it",
                         pkt.describe(), pkt.head_left, pkt.ingress_group()));
      end
    endfunction

    function bit node_rule_met();
      longint sum;
      sum = 0;
      for (int h = 0; h < NumGroups; h++)
        if ((lossless >> (h % NumClasses)) & 1) sum += ll.headroom[h];
      return node_reserve >= sum + NodeRuleSlack && ll.node_water >= node_reserve;
    endfunction

    // -------------------------------------------------------------------------
    // Source side of PFC
    // -------------------------------------------------------------------------
    function void on_xoff_seen(int unsigned g, tb_pkt in_progress);
      xoff_rises[g]++;
      xoff_bytes[g] = 0;
      if (in_progress != null) begin
        in_progress.xoff_mid = 1;
        xoff_mid_pkts++;
      end
    endfunction

    function void after_xoff_bytes(int unsigned g, int unsigned bytes);
      xoff_bytes[g] += bytes;
      if (xoff_bytes[g] > xoff_bytes_worst[g]) xoff_bytes_worst[g] = xoff_bytes[g];
      if (xoff_bytes[g] > XoffBudget && pfc_react)
        fail($sformatf("source of group %0d sent %0d bytes after XOFF, budget %0d", g,
                       xoff_bytes[g], XoffBudget));
    endfunction

    // -------------------------------------------------------------------------
    // Stranded buffers
    // -------------------------------------------------------------------------
    // The linked part of a queue is its newest chain: the packets still held,
    // in admission order, from the last one that started a fresh node while
    // its predecessor's node had room. Such a start means the queue drained
    // in the block, so every earlier packet is in flight. Held nodes are
    // counted from the write channels for packets wholly written, which makes
    // the figure a lower bound of the block's own.
    function bit placed(tb_pkt pkt);
      return pkt.written != 0 && pkt.written == pkt.cells && pkt.buf_slot.num() == pkt.cells;
    endfunction

    function bit continues(tb_pkt older, tb_pkt newer);
      int unsigned tail;
      tail = older.cells - 1;
      if (older.buf_slot[tail] == SlotsPerNode - 1) return newer.buf_slot[0] == 0;
      return newer.buf_node[0] == older.buf_node[tail] &&
             newer.buf_slot[0] == older.buf_slot[tail] + 1;
    endfunction

    // Consecutive slots within a packet, and slot 0 of another node past slot 7
    function void check_layout(tb_pkt pkt);
      for (int unsigned i = 1; i < pkt.cells; i++) begin
        if (pkt.buf_slot[i-1] == SlotsPerNode - 1 ? pkt.buf_slot[i] != 0 ||
            pkt.buf_node[i] == pkt.buf_node[i-1] :
            pkt.buf_slot[i] != pkt.buf_slot[i-1] + 1 || pkt.buf_node[i] != pkt.buf_node[i-1]) begin
          layout_fails++;
          fail($sformatf("%s: buffer %0d at slot %0d of node 0x%0h after slot %0d of node 0x%0h",
                         pkt.describe(), i, pkt.buf_slot[i], pkt.buf_node[i],
                         pkt.buf_slot[i-1], pkt.buf_node[i-1]));
          return;
        end
      end
    endfunction

    function void restrand(int unsigned q);
      tb_pkt  pkt;
      tb_pkt  prev;
      bit     gap;
      longint nodes;
      longint buffers;
      if (queue_stranded.exists(q)) begin
        stranded_total -= queue_stranded[q];
        queue_stranded.delete(q);
      end
      if (!expect_q.exists(q)) return;
      prev    = null;
      gap     = 0;
      nodes   = 0;
      buffers = 0;
      foreach (expect_q[q].items[i]) begin
        pkt = expect_q[q].items[i];
        if (!placed(pkt)) begin
          gap = 1;
          continue;
        end
        if (prev == null || (gap ? pkt.buf_slot[0] == 0 &&
                             pkt.buf_node[0] != prev.buf_node[prev.cells-1] &&
                             prev.buf_slot[prev.cells-1] != SlotsPerNode - 1 :
                             !continues(prev, pkt))) begin
          if (prev != null && !gap && (pkt.buf_slot[0] != 0 ||
                                       pkt.buf_node[0] == prev.buf_node[prev.cells-1])) begin
            layout_fails++;
            fail($sformatf("%s starts at slot %0d of node 0x%0h after %s ended at slot %0d of node 0x%0h",
                           pkt.describe(), pkt.buf_slot[0], pkt.buf_node[0], prev.describe(),
                           prev.buf_slot[prev.cells-1], prev.buf_node[prev.cells-1]));
          end
          nodes   = 1;
          buffers = 0;
        end else if (gap) begin
          // Packets not yet written fill the slots between, as far as known
          if (pkt.buf_node[0] == prev.buf_node[prev.cells-1]) begin
            buffers += pkt.buf_slot[0] - prev.buf_slot[prev.cells-1] - 1;
          end else begin
            nodes++;
            buffers += SlotsPerNode - 1 - prev.buf_slot[prev.cells-1] + pkt.buf_slot[0];
          end
        end else if (pkt.buf_node[0] != prev.buf_node[prev.cells-1]) begin
          nodes++;
        end
        for (int unsigned b = 1; b < pkt.cells; b++)
          if (pkt.buf_node[b] != pkt.buf_node[b-1]) nodes++;
        buffers += pkt.cells;
        prev = pkt;
        gap  = 0;
      end
      if (buffers != 0) begin
        queue_stranded[q] = nodes * SlotsPerNode - buffers;
        stranded_total   += queue_stranded[q];
      end
    endfunction

    function void dump_queue(int unsigned q);
      string line;
      $display("[%0d] queue 0x%04h holds %0d packets, %0d stranded", now, q,
               expect_q[q].items.size(), queue_stranded[q]);
      foreach (expect_q[q].items[i]) begin
        tb_pkt pkt;
        pkt  = expect_q[q].items[i];
        line = $sformatf("  %s written %0d:", pkt.describe(), pkt.written);
        foreach (pkt.buf_slot[b]) line = {line, $sformatf(" %0h.%0d", pkt.buf_node[b], pkt.buf_slot[b])};
        $display("%s", line);
      end
    endfunction

    function void check_stranded();
      longint bound;
      foreach (queue_dirty[q]) restrand(q);
      queue_dirty.delete();
      bound = longint'(StrandedPerQueue) * queue_stranded.size();
      if (stranded_total > stranded_worst) begin
        stranded_worst        = stranded_total;
        stranded_worst_at     = now;
        stranded_worst_queues = queue_stranded.size();
      end
      if (stranded_total > bound && fail_count == 0) begin
        foreach (queue_stranded[q]) if (queue_stranded[q] > StrandedPerQueue) dump_queue(q);
      end
      if (stranded_total > bound)
        fail($sformatf("%0d stranded buffers in linked nodes, bound %0d for %0d non-empty queues",
                       stranded_total, bound, queue_stranded.size()));
    endfunction

    function void uncharge_lo(tb_pkt pkt);
      if (pkt.verdict == VerdictAdmit) begin
        move_depth(pkt.queue, -longint'(pkt.cells), 0);
        used_lo -= pkt.cells;
      end
      if (!pkt.dropped) begin
        ll.release_side(pkt.queue, pkt.in_port, pkt.ingress_group(), pkt.cells, 0);
        ll.release_side(pkt.queue, pkt.in_port, pkt.ingress_group(), pkt.cells, 1);
        ll.note_release(now, pkt.ingress_group(), pkt.cells);
      end
    endfunction

    function void uncharge_hi(tb_pkt pkt);
      move_depth(pkt.queue, -longint'(pkt.cells), 1);
      if (pkt.unplaced) begin
        pkt.unplaced    = 0;
        unplaced_nodes -= nodes_of(pkt.length);
      end
      used_hi  -= pkt.cells;
      nodes_hi -= nodes_of(pkt.length);
      pkt.in_block = 0;
      if (pkt.dropped)
        ll.unwind(pkt.queue, pkt.in_port, pkt.ingress_group(), pkt.cells,
                  pkt.row_mask & RowMaskAdmit);
    endfunction

    // pfc_xoff_o as sampled at a rising edge
    function void observe_xoff(logic [NumGroups-1:0] xoff);
      longint avail_lo;
      longint avail_hi;
      string  message;
      avail_bounds(avail_lo, avail_hi);
      ll.check_xoff(now, xoff, lossless, avail_lo, avail_hi, xoff_fails, message);
      if (message != "") fail(message);
    endfunction

    // Called once per clock
    function void tick(longint cycle);
      now = cycle;
      while (lagging.size() != 0 && lagging[0].left_cycle + ReleaseLag <= now) begin
        uncharge_hi(lagging.pop_front());
      end
      ll.expire(now);
      for (int pipe = 0; pipe < NumPipes; pipe++)
        foreach (eop_pending[i]) if (eop_pending[i].pipe == pipe) admit(eop_pending[i]);
      eop_pending.delete();
      check_stranded();
    endfunction

    // -------------------------------------------------------------------------
    // Ingress: last beat of a packet accepted
    // -------------------------------------------------------------------------
    // Decisions wait for the clock's end, so that pipe 0's packet of the same
    // clock is decided first whichever source reports first.
    function void on_eop(tb_pkt pkt, int unsigned pipe);
      pkt.pipe      = pipe;
      pkt.eop_cycle = now;
      eop_pending.push_back(pkt);
    endfunction

    function void admit(tb_pkt pkt);
      tb_list      list;
      int          pos;
      int unsigned pipe;
      pipe = pkt.pipe;
      sent++;
      if (pkt.err_kind != ErrKindNone) begin
        bad_sent++;
        expected_errors.push_back(ErrPktFormat);
        return;
      end
      if (now >= meas_start && (meas_stop < 0 || now < meas_stop)) begin
        in_bytes[pkt.in_port] += pkt.length;
        in_pkts[pkt.in_port]++;
      end
      pkt.verdict = decide(pkt);
      if (pkt.verdict == VerdictDrop) begin
        dropped++;
        note_drop(pkt);
        return;
      end
      if (pkt.verdict == VerdictMaybe) maybe++;
      accepted++;
      charge(pkt);
      if (!expect_q.exists(pkt.queue)) expect_q[pkt.queue] = new();
      list = expect_q[pkt.queue];
      list.items.push_back(pkt);

      // Same-clock ends: pipe 0 is first
      pos = list.items.size() - 1;
      while (pos > 0 && list.items[pos-1].eop_cycle == pkt.eop_cycle &&
             list.items[pos-1].pipe > pipe) begin
        list.items[pos]   = list.items[pos-1];
        list.items[pos-1] = pkt;
        pos--;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Egress: a whole packet taken from a pipe
    // -------------------------------------------------------------------------
    function void on_packet(tb_rx rx);
      tb_list      list;
      tb_pkt       pkt;
      int unsigned seen_id;
      int unsigned seen_index;
      bit          known;
      string       where;

      where = $sformatf("egress pipe %0d queue 0x%04h len %0d", rx.pipe, rx.queue, rx.length);
      known = word_decode(rx.lines[0][63:0], seen_id, seen_index) && seen_index == 0;
      if (rx.tdest != (rx.queue >> (QueueWidth - PortWidth)))
        fail($sformatf("%s: tdest %0d is not the queue's port", where, rx.tdest));
      if ((rx.tdest >> 1) != rx.pipe)
        fail($sformatf("%s: port %0d on the wrong pipe", where, rx.tdest));
      if (contain.holds(rx.queue)) begin
        contain.on_packet(this, rx, where);
        return;
      end
      if (pause[rx.queue >> QueueIndexWidth] &&
          expect_q.exists(rx.queue) && expect_q[rx.queue].items.size() != 0 &&
          expect_q[rx.queue].items[0].eop_cycle > pause_since[rx.queue >> QueueIndexWidth])
        fail($sformatf("%s: class served while its pfc_pause_i bit is high", where));
      if (!expect_q.exists(rx.queue) || expect_q[rx.queue].items.size() == 0) begin
        fail($sformatf("%s: no packet expected on this queue (data names pkt %0d)", where,
                       known ? seen_id : 0));
        return;
      end
      list = expect_q[rx.queue];

      // Skip packets the model could not call and the block dropped
      while (list.items.size() > 1 && list.items[0].verdict == VerdictMaybe && known &&
             seen_id != list.items[0].id) begin
        pkt = list.items.pop_front();
        dropped++;
        accepted--;
        note_drop(pkt);
        retire(pkt);
      end

      // An admitted lossless packet that is missing was dropped with headroom unspent
      if (known && seen_id != list.items[0].id && list.items[0].verdict == VerdictAdmit &&
          list.items[0].lossless_in(lossless))
        fail($sformatf("%s: %s is missing, a lossless drop with %0d headroom buffers of group %0d left after it",
                       where, list.items[0].describe(), list.items[0].head_left,
                       list.items[0].ingress_group()));

      // A later packet of the queue overtook the one whose last beat came first
      if (known && seen_id != list.items[0].id) begin
        int found;
        found = -1;
        foreach (list.items[i]) if (found < 0 && list.items[i].id == seen_id) found = i;
        if (found > 0) begin
          string message;
          message = $sformatf("%s at clock %0d: %s left before %s, whose last beat was taken first",
                              where, rx.last_cycle, list.items[found].describe(),
                              list.items[0].describe());
          if (order_breaks == 0) first_order_break = message;
          order_breaks++;
          fail(message);
          pkt = list.items[found];
          list.items.delete(found);
          received++;
          if (rx.err) err_eops++;
          retire(pkt);
          return;
        end
      end

      pkt = list.items.pop_front();
      received++;
      check_ecn(rx, pkt, where);
      if (rx.err) err_eops++;
      if (rx.err != pkt.expect_err)
        fail($sformatf("%s: error bit %0d, expected %0d for %s", where, rx.err, pkt.expect_err,
                       pkt.describe()));
      if (rx.length != pkt.length) begin
        fail($sformatf("%s: length differs from %s%s", where, pkt.describe(),
                       known ? $sformatf(" (data names pkt %0d)", seen_id) : ""));
      end else if (!rx.err) begin
        check_content(rx, pkt, where);
      end
      if (rx.first_cycle >= meas_start && (meas_stop < 0 || rx.last_cycle < meas_stop)) begin
        port_bytes[rx.tdest] += rx.length;
        port_pkts[rx.tdest]++;
      end
      retire(pkt);
    endfunction

    // ECN mark of a stored header: a sure call must hold already at the write
    function void note_header_ecn(tb_pkt pkt, bit mark, string where);
      pkt.ecn_stored = mark;
      if ((pkt.ecn_expect == 0 && mark) || (pkt.ecn_expect == 1 && !mark))
        fail($sformatf("%s: header ECN mark %0d for %s, %0d expected", where, mark,
                       pkt.describe(), pkt.ecn_expect));
    endfunction

    // ECN bit of the egress TUSER against the admission rule and the stored header
    function void check_ecn(tb_rx rx, tb_pkt pkt, string where);
      ecn_probe_t probe;
      if (pkt.ecn_stored >= 0 && rx.ecn != pkt.ecn_stored)
        fail($sformatf("%s: ECN bit %0d, the stored header of %s holds %0d", where, rx.ecn,
                       pkt.describe(), pkt.ecn_stored));
      case (pkt.ecn_expect)
        0: begin
          if (rx.ecn) fail($sformatf("%s: %s marked below the ECN minimum or not enabled", where,
                                     pkt.describe()));
          if (pkt.ect && ll.ecn_enable[pkt.group()]) ll.ecn_below++;
        end
        1: begin
          if (!rx.ecn) fail($sformatf("%s: %s not marked at or above the ECN ramp's top", where,
                                      pkt.describe()));
          ll.ecn_above++;
        end
        2: begin
          probe = '{id: pkt.id, pipe: pkt.pipe, eop_cycle: pkt.eop_cycle,
                    threshold: pkt.ecn_threshold, marked: rx.ecn, seen: 1};
          ll.probes.push_back(probe);
          ll.ecn_ramp_pkts++;
          ll.ecn_expected += real'(pkt.ecn_threshold) / 65536.0;
          if (rx.ecn) ll.ecn_marked++;
        end
        default: ;
      endcase
    endfunction

    function void check_content(tb_rx rx, tb_pkt pkt, string where);
      int unsigned bytes;
      logic [63:0] want;
      logic [63:0] got;
      logic [63:0] mask;
      for (int unsigned l = 0; l < rx.lines.size(); l++) begin
        for (int unsigned w = 0; w < LineBytes / 8; w++) begin
          int unsigned base;
          base = l * LineBytes + w * 8;
          if (base >= pkt.length) break;
          bytes = pkt.length - base;
          mask  = (bytes >= 8) ? '1 : ((64'd1 << (8 * bytes)) - 1);
          want  = pkt_word(pkt.id, base / 8) & mask;
          got   = rx.lines[l][64*w+:64] & mask;
          if (want != got) begin
            fail($sformatf("%s: %s byte %0d is %016h, expected %016h", where, pkt.describe(),
                           base, got, want));
            return;
          end
        end
      end
    endfunction

    function void retire(tb_pkt pkt);
      pkt.left = 1;
      queue_dirty[pkt.queue] = 1;
      uncharge_lo(pkt);
      pkt.left_cycle = now;
      lagging.push_back(pkt);
    endfunction

    // Packets the block holds that the model still expects
    function int unsigned outstanding(bit admit_only = 1);
      int unsigned count;
      count = 0;
      foreach (expect_q[q]) begin
        if (contain.holds(q)) continue;
        foreach (expect_q[q].items[i]) begin
          if (!admit_only || expect_q[q].items[i].verdict == VerdictAdmit) count++;
        end
      end
      return count;
    endfunction

    // Unsent expectations at the end are drops if the model allowed them
    function void finish_queues();
      foreach (expect_q[q]) begin
        if (contain.holds(q)) begin
          contain.discard_rest(this, q);
          continue;
        end
        while (expect_q[q].items.size() != 0) begin
          tb_pkt pkt;
          pkt = expect_q[q].items.pop_front();
          if (pkt.verdict == VerdictAdmit) begin
            fail($sformatf("%s never left the block", pkt.describe()));
          end else begin
            dropped++;
            accepted--;
            note_drop(pkt);
          end
          retire(pkt);
        end
      end
    endfunction

    // A reset loses every packet the block holds
    function void on_reset();
      foreach (expect_q[q]) begin
        while (expect_q[q].items.size() != 0) begin
          tb_pkt pkt;
          pkt = expect_q[q].items.pop_front();
          lost_by_reset++;
          accepted--;
          uncharge_lo(pkt);
          uncharge_hi(pkt);
        end
      end
      while (lagging.size() != 0) uncharge_hi(lagging.pop_front());
      eop_pending.delete();
      ll.clear();
      nodes_q_hi     = 0;
      nodes_q_lo     = 0;
      unplaced_nodes = 0;
      buf_owner.delete();
      expected_errors.delete();
      queue_stranded.delete();
      queue_dirty.delete();
      stranded_total = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Memory channel bookkeeping
    // -------------------------------------------------------------------------
    function void note_write(int unsigned chan, longint unsigned buffer, int unsigned id,
                             int unsigned index, longint unsigned node);
      longint unsigned key;
      longint unsigned node_key;
      key = (longint'(chan) << 40) | buffer;
      buf_owner[key] = (longint'(id) << 16) | index;
      if (by_id.exists(id)) begin
        tb_pkt pkt;
        bit    seen;
        pkt      = by_id[id];
        node_key = (longint'(chan) << 40) | node;
        pkt.chan_mask |= (1 << chan);
        pkt.written++;
        pkt.buf_node[index] = node_key;
        pkt.buf_slot[index] = buffer % SlotsPerNode;
        seen = 0;
        foreach (pkt.node_keys[i]) if (pkt.node_keys[i] == node_key) seen = 1;
        if (!seen) pkt.node_keys.push_back(node_key);
        if (placed(pkt) && pkt.unplaced) begin
          pkt.unplaced    = 0;
          unplaced_nodes -= nodes_of(pkt.length);
        end
        if (placed(pkt)) begin
          if ($test$plusargs("layout_trace")) begin
            string line;
            line = $sformatf("[%0d] placed %s:", now, pkt.describe());
            foreach (pkt.buf_slot[b]) line = {line, $sformatf(" %0h.%0d", pkt.buf_node[b], pkt.buf_slot[b])};
            $display("%s", line);
          end
          check_layout(pkt);
          queue_dirty[pkt.queue] = 1;
        end
      end
    endfunction

    function bit owner_of(int unsigned chan, longint unsigned buffer, output int unsigned id,
                          output int unsigned index);
      longint unsigned key;
      key = (longint'(chan) << 40) | buffer;
      if (!buf_owner.exists(key)) return 0;
      id    = buf_owner[key] >> 16;
      index = buf_owner[key] & 16'hFFFF;
      return id != 0;
    endfunction

    // A read returned an error response: the owning packet leaves with error EOP
    function void on_read_error(int unsigned chan, longint unsigned buffer);
      int unsigned id;
      int unsigned index;
      if (owner_of(chan, buffer, id, index) && by_id.exists(id)) begin
        if (!by_id[id].expect_err) begin
          by_id[id].expect_err = 1;
          expected_errors.push_back(ErrReadResp);
          slverr_packets++;
        end
        $display("[%0d] read error injected on channel %0d buffer 0x%0h, %s buffer %0d", now,
                 chan, buffer, by_id[id].describe(), index);
      end else begin
        fail($sformatf("read error injected on channel %0d buffer 0x%0h with no known owner",
                       chan, buffer));
      end
    endfunction

    // Response to a write burst, from the packet its first beat belongs to. A
    // burst of a packet marked write_fail gets SLVERR or DECERR, and the packet
    // is then expected with error EOP and one code 6 entry.
    function logic [1:0] write_resp(int unsigned chan, logic [AxiDataWidth-1:0] first);
      logic [15:0] check;
      int unsigned id;
      int unsigned index;
      bit          known;
      tb_pkt       pkt;

      check = 16'hC7A5 ^ first[15:0] ^ first[31:16] ^ {8'h00, first[39:32]};
      if (first[127:64] == '0 && first[47:40] == '0 && first[63:48] == check)
        known = first[15:0] >= 8 && word_decode(first[191:128], id, index) && index == 0;
      else
        known = word_decode(first[63:0], id, index);
      if (!known || !by_id.exists(id) || !by_id[id].write_fail) return AxiRespOkay;

      pkt = by_id[id];
      write_err_bursts++;
      if (!pkt.expect_err) begin
        pkt.expect_err = 1;
        expected_errors.push_back(ErrWriteResp);
        write_err_packets++;
      end
      return (write_err_bursts % 2 == 0) ? AxiRespSlverr : AxiRespDecerr;
    endfunction

    // -------------------------------------------------------------------------
    // Reports
    // -------------------------------------------------------------------------
    function void report_rates(longint clocks);
      real data_gbps;
      real wire_gbps;
      real offered;
      for (int p = 0; p < NumPorts; p++) begin
        data_gbps = real'(port_bytes[p]) * 8.0 / (real'(clocks) * ClockNs);
        wire_gbps = real'(port_bytes[p] + WireOverhead * port_pkts[p]) * 8.0 /
                    (real'(clocks) * ClockNs);
        offered   = real'(in_bytes[p] + WireOverhead * in_pkts[p]) * 8.0 /
                    (real'(clocks) * ClockNs);
        $display("port %0d: %0d packets, %0d bytes in %0d clocks: %6.2f Gb/s data, %6.2f Gb/s wire (sent in %6.2f Gb/s wire)",
                 p, port_pkts[p], port_bytes[p], clocks, data_gbps, wire_gbps, offered);
        if (gen[p].enable)
          $display("port %0d: generator offered %0d packets due in the window, %6.2f Gb/s wire",
                   p, gen[p].window_pkts, offered_rate(p, clocks));
      end
    endfunction

    function real wire_rate(int unsigned port, longint clocks);
      return real'(port_bytes[port] + WireOverhead * port_pkts[port]) * 8.0 /
             (real'(clocks) * ClockNs);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Quarantined and flushed queues
  // ---------------------------------------------------------------------------
  // A queue held here may lose any of its admitted packets to a flush, but the
  // packets that leave keep their order. Where its chain can break, one
  // packet may end in an error EOP, and nothing of the queue follows it.
  class tb_contain;
    bit          held[int unsigned];
    bit          may_break[int unsigned];
    bit          none_leave[int unsigned];
    bit          broken[int unsigned];
    int unsigned flushed;
    int unsigned left;
    int unsigned err_eops;

    function bit holds(int unsigned queue);
      return held.exists(queue);
    endfunction

    function void hold(int unsigned queue, bit can_break = 0, bit nothing_leaves = 0);
      held[queue]       = 1;
      may_break[queue]  = can_break;
      none_leave[queue] = nothing_leaves;
    endfunction

    function void on_packet(tb_model model, tb_rx rx, string where);
      tb_list      list;
      tb_pkt       pkt;
      int unsigned seen_id;
      int unsigned seen_index;

      if (none_leave[rx.queue]) begin
        model.fail($sformatf("%s: a packet of a flushed queue left", where));
        return;
      end
      if (broken.exists(rx.queue)) begin
        model.fail($sformatf("%s: a packet left after its queue's error EOP", where));
        return;
      end
      if (!word_decode(rx.lines[0][63:0], seen_id, seen_index) || seen_index != 0) begin
        model.fail($sformatf("%s: packet of a held queue not identified", where));
        return;
      end
      if (!model.expect_q.exists(rx.queue)) begin
        model.fail($sformatf("%s: no packet expected on this queue", where));
        return;
      end
      list = model.expect_q[rx.queue];
      while (list.items.size() != 0 && list.items[0].id != seen_id) begin
        flushed++;
        model.retire(list.items.pop_front());
      end
      if (list.items.size() == 0) begin
        model.fail($sformatf("%s: pkt %0d is not expected, or out of order", where, seen_id));
        return;
      end

      pkt = list.items.pop_front();
      model.received++;
      left++;
      if (rx.err) begin
        model.err_eops++;
        err_eops++;
        broken[rx.queue] = 1;
        if (!may_break[rx.queue])
          model.fail($sformatf("%s: error EOP on %s", where, pkt.describe()));
      end else if (rx.length != pkt.length) begin
        model.fail($sformatf("%s: length differs from %s", where, pkt.describe()));
      end else begin
        model.check_content(rx, pkt, where);
      end
      model.retire(pkt);
    endfunction

    // The flush has completed: what has not left never will
    function void discard_rest(tb_model model, int unsigned queue);
      if (!model.expect_q.exists(queue)) return;
      while (model.expect_q[queue].items.size() != 0) begin
        flushed++;
        model.retire(model.expect_q[queue].items.pop_front());
      end
    endfunction

    // Released: later packets are admitted by the normal rules
    function void release_queue(tb_model model, int unsigned queue);
      discard_rest(model, queue);
      held.delete(queue);
      may_break.delete(queue);
      none_leave.delete(queue);
      broken.delete(queue);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scheduler expectations
  // ---------------------------------------------------------------------------
  // Shaper rate field for a rate in Gb/s, in 2^-16 bytes per clock
  function automatic int unsigned shaper_field(real gbps);
    return $rtoi(gbps * 21333.33 + 0.5);
  endfunction

  // Wire bytes a backlogged shaper passes in a number of clocks
  function automatic real shaper_bytes(int unsigned field, longint clocks);
    return real'(field) * real'(clocks) / 65536.0;
  endfunction

  // Share of each weight in a weighted round, weight 0 counting as 1
  function automatic real weight_share(int unsigned weights[$], int unsigned index);
    real total;
    total = 0.0;
    foreach (weights[i]) total += (weights[i] == 0) ? 1.0 : real'(weights[i]);
    return ((weights[index] == 0) ? 1.0 : real'(weights[index])) / total;
  endfunction

  // ---------------------------------------------------------------------------
  // DWRR deficits with normalized charges
  // ---------------------------------------------------------------------------
  // Deficits are kept as bounds because the rounding of the average bytes per
  // buffer is not specified. Each charge is taken to within one byte per
  // buffer, and a fit is called only when both bounds agree. The average
  // counts packet bytes without the 16-byte header.
  class tb_dwrr;
    longint      charge_lo[int unsigned];
    longint      charge_hi[int unsigned];
    longint      def_lo[int unsigned];
    longint      def_hi[int unsigned];
    int unsigned quantum[int unsigned];
    string       trace[$];

    function void set_quantum(int unsigned queue, int unsigned bytes);
      quantum[queue] = (bytes == 0) ? 2048 : bytes;
      if (!def_lo.exists(queue)) begin
        def_lo[queue] = 0;
        def_hi[queue] = 0;
      end
    endfunction

    // Packets of a queue that starts empty, in queue order. The first takes
    // slot 0 of a new node, and the rest follow in consecutive slots.
    function void place(tb_pkt pkts[$]);
      int unsigned    slot;
      int unsigned    node;
      int unsigned    start[$];
      longint         bytes[int unsigned];
      longint         cells[int unsigned];
      real            average;
      slot = 0;
      node = 0;
      foreach (pkts[i]) begin
        start.push_back(node);
        if (!bytes.exists(node)) begin
          bytes[node] = 0;
          cells[node] = 0;
        end
        bytes[node] += pkts[i].length;
        cells[node] += pkts[i].cells;
        slot += pkts[i].cells;
        node += slot / SlotsPerNode;
        slot  = slot % SlotsPerNode;
      end
      foreach (pkts[i]) begin
        average = real'(bytes[start[i]]) / real'(cells[start[i]]);
        charge_lo[pkts[i].id] = longint'($floor((average - 1.0) * pkts[i].cells));
        charge_hi[pkts[i].id] = longint'($ceil((average + 1.0) * pkts[i].cells));
      end
    endfunction

    function void add_quantum(int unsigned queue);
      def_lo[queue] += quantum[queue];
      def_hi[queue] += quantum[queue];
    endfunction

    // One service from the head of pkts. Returns the packets removed, or -1
    // when the bounds do not decide the fit.
    function int serve(int unsigned queue, tb_pkt pkts[$], int unsigned limit = 32);
      longint sum_lo;
      longint sum_hi;
      int     taken_lo;
      int     taken_hi;
      sum_lo   = 0;
      sum_hi   = 0;
      taken_lo = 0;
      taken_hi = 0;
      foreach (pkts[i]) begin
        if (i >= limit) break;
        if (taken_lo == i && sum_hi + charge_hi[pkts[i].id] <= def_lo[queue]) taken_lo++;
        if (taken_hi == i && sum_lo + charge_lo[pkts[i].id] <= def_hi[queue]) taken_hi++;
        sum_lo += charge_lo[pkts[i].id];
        sum_hi += charge_hi[pkts[i].id];
      end
      if (taken_lo != taken_hi) return -1;
      sum_lo = 0;
      sum_hi = 0;
      for (int i = 0; i < taken_lo; i++) begin
        sum_lo += charge_lo[pkts[i].id];
        sum_hi += charge_hi[pkts[i].id];
      end
      def_lo[queue] -= sum_hi;
      def_hi[queue] -= sum_lo;
      if (taken_lo == pkts.size()) begin
        if (def_lo[queue] > 0) def_lo[queue] = 0;
        if (def_hi[queue] > 0) def_hi[queue] = 0;
      end
      trace.push_back($sformatf("queue 0x%04h served %0d packets, deficit %0d to %0d", queue,
                                taken_lo, def_lo[queue], def_hi[queue]));
      return taken_lo;
    endfunction

    // Correction of one packet, exact length less its charge
    function void correct(int unsigned queue, tb_pkt pkt);
      def_lo[queue] -= longint'(pkt.length) - charge_lo[pkt.id];
      def_hi[queue] -= longint'(pkt.length) - charge_hi[pkt.id];
    endfunction

    function string describe(int unsigned queue);
      return $sformatf("queue 0x%04h deficit %0d to %0d, quantum %0d", queue, def_lo[queue],
                       def_hi[queue], quantum[queue]);
    endfunction
  endclass

  tb_model model;

endpackage
