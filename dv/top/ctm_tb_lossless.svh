// =============================================================================
// ctm_tb_lossless.svh : admission parts, XOFF state and ECN of the model
// =============================================================================

  // Outcome rows of an admission decision
  typedef enum int {
    RowNodes,
    RowReserve,
    RowShared,
    RowHeadroom,
    RowDrop
  } adm_row_e;

  localparam int unsigned RowMaskAdmit = (1 << RowReserve) | (1 << RowShared) |
                                         (1 << RowHeadroom);
  localparam int unsigned XoffLatency  = 16 + 2;
  localparam int unsigned SplitWindow  = 16 + 4;
  localparam int unsigned EcnOffsets   = 24;
  localparam int unsigned LfsrStepsPerClock = 16;

  typedef enum int {
    TriFalse,
    TriTrue,
    TriEither
  } tri_e;

  // Lower and upper bound of one count
  typedef struct {
    longint lo;
    longint hi;
  } span_t;

  // Parts of depth(q,p)
  typedef struct {
    span_t rsv;
    span_t hdr;
    span_t shr;
  } entry_t;

  // Packet marked between the thresholds, for the LFSR check
  typedef struct {
    int unsigned id;
    int unsigned pipe;
    longint      eop_cycle;
    longint      threshold;
    bit          marked;
    bit          seen;
  } ecn_probe_t;

  // ---------------------------------------------------------------------------
  // Lossless accounting
  // ---------------------------------------------------------------------------
  // Every part is kept as a lower bound, which takes only certain charges,
  // and an upper bound, which takes every possible charge. A release is split
  // over the parts at the egress last beat on both bounds, and the release
  // order (headroom, shared, reserve) is monotone in each part. The block
  // splits it up to 16 clocks later, after any charges of that window, which
  // moves at most the released cells between parts, so each group's usage is
  // widened by the cells it released in the window.
  class tb_lossless;
    // Register mirror
    int unsigned headroom[NumGroups];
    int unsigned xoff_level[NumGroups];
    int unsigned xon_level[NumGroups];
    int unsigned node_water;
    int unsigned ecn_min[NumGroups];
    int unsigned ecn_ramp[NumGroups];
    bit          ecn_enable[NumGroups];

    entry_t      entries[int unsigned];
    span_t       head_used[NumGroups];
    span_t       shared_used[NumGroups];
    longint      slack[NumGroups];
    longint      slack_at[$];
    int unsigned slack_group[$];
    int unsigned slack_cells[$];
    longint      held_at;

    // XOFF expectations per ingress group
    int          want[NumGroups];
    longint      want_since[NumGroups];
    longint      set_possible_at[NumGroups];
    longint      clear_possible_at[NumGroups];
    logic        seen[NumGroups];
    longint      cfg_changed_at;
    int unsigned xoff_edges[NumGroups];
    longint      head_peak[NumGroups];
    int unsigned head_charges[NumGroups];
    int unsigned head_charges_sure[NumGroups];
    longint      clocks_called[NumGroups];
    longint      clocks_lossless[NumGroups];

    // LFSR of each ingress pipe, from the first clock after reset
    logic [31:0] lfsr_hist[NumPipes][$];
    longint      lfsr_base;
    ecn_probe_t  probes[$];
    int unsigned ecn_below;
    int unsigned ecn_above;
    int unsigned ecn_ramp_pkts;
    real         ecn_expected;
    int unsigned ecn_marked;

    function new();
      node_water = NodeWaterReset;
      lfsr_base  = -1;
      for (int h = 0; h < NumGroups; h++) begin
        xoff_level[h] = XoffReset;
        xon_level[h]  = XonReset;
        seen[h]       = 1'b0;
        want[h]       = -1;
      end
    endfunction

    static function int unsigned entry_key(int unsigned queue, int unsigned in_port);
      return queue * NumPorts + in_port;
    endfunction

    function void touch(int unsigned key);
      entry_t blank;
      if (!entries.exists(key)) begin
        blank = '{rsv: '{0, 0}, hdr: '{0, 0}, shr: '{0, 0}};
        entries[key] = blank;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Decision rows
    // -------------------------------------------------------------------------
    static function tri_e tri_of(bit certain, bit possible);
      if (certain) return TriTrue;
      if (!possible) return TriFalse;
      return TriEither;
    endfunction

    // Mask of the rows the decision can take, first true row wins
    function int unsigned rows(bit lossless, tri_e node_ok, tri_e min_ok, tri_e shared_ok,
                               tri_e head_ok);
      tri_e        cond[5];
      int unsigned mask;
      cond[RowNodes]    = node_ok == TriTrue ? TriFalse : node_ok == TriFalse ? TriTrue : TriEither;
      cond[RowReserve]  = min_ok;
      cond[RowShared]   = shared_ok;
      cond[RowHeadroom] = lossless ? head_ok : TriFalse;
      cond[RowDrop]     = TriTrue;
      mask = 0;
      for (int r = 0; r < 5; r++) begin
        if (cond[r] != TriFalse) mask |= 1 << r;
        if (cond[r] == TriTrue) break;
      end
      return mask;
    endfunction

    function longint head_hi(int unsigned h);
      return head_used[h].hi + slack[h];
    endfunction

    function longint head_lo(int unsigned h);
      return head_used[h].lo > slack[h] ? head_used[h].lo - slack[h] : 0;
    endfunction

    function longint shared_hi(int unsigned h);
      return shared_used[h].hi + slack[h];
    endfunction

    function longint shared_lo(int unsigned h);
      return shared_used[h].lo > slack[h] ? shared_used[h].lo - slack[h] : 0;
    endfunction

    function tri_e head_ok(int unsigned h, int unsigned cells);
      return tri_of(head_hi(h) + cells <= headroom[h], head_lo(h) + cells <= headroom[h]);
    endfunction

    // Releases of the last window, per group
    function void note_release(longint now, int unsigned h, int unsigned cells);
      slack[h] += cells;
      slack_at.push_back(now);
      slack_group.push_back(h);
      slack_cells.push_back(cells);
    endfunction

    function void expire(longint now);
      while (slack_at.size() != 0 && slack_at[0] + SplitWindow < now) begin
        slack[slack_group[0]] -= slack_cells[0];
        void'(slack_at.pop_front());
        void'(slack_group.pop_front());
        void'(slack_cells.pop_front());
      end
    endfunction

    // -------------------------------------------------------------------------
    // Charge and release
    // -------------------------------------------------------------------------
    function void charge(int unsigned queue, int unsigned in_port, int unsigned h,
                         int unsigned cells, int unsigned mask);
      int unsigned key;
      bit          single;
      key    = entry_key(queue, in_port);
      touch(key);
      single = $countones(mask) == 1;
      if (mask & (1 << RowReserve)) begin
        entries[key].rsv.hi += cells;
        if (single) entries[key].rsv.lo += cells;
      end
      if (mask & (1 << RowShared)) begin
        entries[key].shr.hi += cells;
        shared_used[h].hi   += cells;
        if (single) begin
          entries[key].shr.lo += cells;
          shared_used[h].lo   += cells;
        end
      end
      if (mask & (1 << RowHeadroom)) begin
        entries[key].hdr.hi += cells;
        head_used[h].hi     += cells;
        head_charges[h]++;
        if (single) head_charges_sure[h]++;
        if (single) begin
          entries[key].hdr.lo += cells;
          head_used[h].lo     += cells;
        end
      end
      if (head_used[h].hi > head_peak[h]) head_peak[h] = head_used[h].hi;
    endfunction

    // Release of a packet that left, on one side of the bounds
    function void release_side(int unsigned queue, int unsigned in_port, int unsigned h,
                               int unsigned cells, bit upper);
      int unsigned key;
      longint      hdr;
      longint      shr;
      longint      rsv;
      longint      take_hdr;
      longint      take_shr;
      key = entry_key(queue, in_port);
      touch(key);
      hdr = upper ? entries[key].hdr.hi : entries[key].hdr.lo;
      shr = upper ? entries[key].shr.hi : entries[key].shr.lo;
      rsv = upper ? entries[key].rsv.hi : entries[key].rsv.lo;
      take_hdr = hdr < cells ? hdr : cells;
      take_shr = shr < cells - take_hdr ? shr : cells - take_hdr;
      rsv      = rsv - (cells - take_hdr - take_shr);
      if (rsv < 0) rsv = 0;
      if (upper) begin
        entries[key].hdr.hi = hdr - take_hdr;
        entries[key].shr.hi = shr - take_shr;
        entries[key].rsv.hi = rsv;
        head_used[h].hi    -= take_hdr;
        shared_used[h].hi  -= take_shr;
      end else begin
        entries[key].hdr.lo = hdr - take_hdr;
        entries[key].shr.lo = shr - take_shr;
        entries[key].rsv.lo = rsv;
        head_used[h].lo    -= take_hdr;
        shared_used[h].lo  -= take_shr;
      end
    endfunction

    // A packet found dropped gives back what the upper bounds took for it
    function void unwind(int unsigned queue, int unsigned in_port, int unsigned h,
                         int unsigned cells, int unsigned mask);
      int unsigned key;
      longint      back;
      key = entry_key(queue, in_port);
      touch(key);
      if (mask & (1 << RowReserve)) begin
        back = entries[key].rsv.hi - cells < entries[key].rsv.lo ? entries[key].rsv.lo :
               entries[key].rsv.hi - cells;
        entries[key].rsv.hi = back;
      end
      if (mask & (1 << RowShared)) begin
        back = entries[key].shr.hi - cells < entries[key].shr.lo ? entries[key].shr.lo :
               entries[key].shr.hi - cells;
        shared_used[h].hi  -= entries[key].shr.hi - back;
        entries[key].shr.hi = back;
      end
      if (mask & (1 << RowHeadroom)) begin
        back = entries[key].hdr.hi - cells < entries[key].hdr.lo ? entries[key].hdr.lo :
               entries[key].hdr.hi - cells;
        head_used[h].hi    -= entries[key].hdr.hi - back;
        entries[key].hdr.hi = back;
      end
    endfunction

    function void clear();
      entries.delete();
      for (int h = 0; h < NumGroups; h++) begin
        head_used[h]   = '{0, 0};
        shared_used[h] = '{0, 0};
        slack[h]       = 0;
      end
      slack_at.delete();
      slack_group.delete();
      slack_cells.delete();
    endfunction

    // -------------------------------------------------------------------------
    // XOFF state
    // -------------------------------------------------------------------------
    // The state must be set once a set condition is certain, and clear once a
    // clear condition is certain and no set condition is possible, each within
    // the specification's 16 clocks. It may change only while its cause is
    // possible.
    function void check_xoff(longint now, logic [NumGroups-1:0] xoff, int unsigned lossless,
                             longint avail_lo, longint avail_hi, ref int unsigned fails,
                             output string message);
      bit set_certain;
      bit set_possible;
      bit clear_certain;
      bit clear_possible;
      int need;
      message = "";
      for (int h = 0; h < NumGroups; h++) begin
        if (!((lossless >> (h % NumClasses)) & 1)) begin
          set_certain    = 0;
          set_possible   = 0;
          clear_certain  = 1;
          clear_possible = 1;
        end else begin
          set_certain    = head_lo(h) > 0 || shared_lo(h) > xoff_level[h] ||
                           avail_hi < node_water;
          set_possible   = head_hi(h) > 0 || shared_hi(h) > xoff_level[h] ||
                           avail_lo < node_water;
          clear_certain  = head_hi(h) == 0 && shared_hi(h) < xon_level[h] &&
                           avail_lo >= node_water;
          clear_possible = head_lo(h) == 0 && shared_lo(h) < xon_level[h] &&
                           avail_hi >= node_water;
        end
        if (set_possible) set_possible_at[h] = now;
        if (clear_possible) clear_possible_at[h] = now;
        need = set_certain ? 1 : (clear_certain && !set_possible) ? 0 : -1;
        if ((lossless >> (h % NumClasses)) & 1) begin
          clocks_lossless[h]++;
          if (need >= 0) clocks_called[h]++;
        end
        if (need != want[h]) begin
          want[h]       = need;
          want_since[h] = now;
        end

        if (xoff[h] !== seen[h]) begin
          xoff_edges[h]++;
          if (xoff[h] === 1'b1 && now - set_possible_at[h] > XoffLatency &&
              now - cfg_changed_at > XoffLatency && message == "")
            message = $sformatf("pfc_xoff_o[%0d] rose with no set condition for %0d clocks (head_used %0d..%0d, shared_used %0d..%0d)",
                                h, now - set_possible_at[h], head_used[h].lo, head_used[h].hi,
                                shared_used[h].lo, shared_used[h].hi);
          if (xoff[h] === 1'b0 && now - clear_possible_at[h] > XoffLatency &&
              now - cfg_changed_at > XoffLatency && message == "")
            message = $sformatf("pfc_xoff_o[%0d] fell with no clear condition for %0d clocks (head_used %0d..%0d, shared_used %0d..%0d)",
                                h, now - clear_possible_at[h], head_used[h].lo,
                                head_used[h].hi, shared_used[h].lo, shared_used[h].hi);
          seen[h] = xoff[h];
        end

        if (want[h] >= 0 && xoff[h] !== logic'(want[h]) && now - want_since[h] > XoffLatency &&
            now - held_at > XoffLatency &&
            now - cfg_changed_at > XoffLatency && message == "")
          message = $sformatf("pfc_xoff_o[%0d] is %0b, %0d expected for %0d clocks (head_used %0d..%0d, shared_used %0d..%0d, Xoff %0d, Xon %0d)",
                              h, xoff[h], want[h], now - want_since[h], head_used[h].lo,
                              head_used[h].hi, shared_used[h].lo, shared_used[h].hi,
                              xoff_level[h], xon_level[h]);
      end
      if (message != "") fails++;
    endfunction

    // -------------------------------------------------------------------------
    // ECN
    // -------------------------------------------------------------------------
    static function logic [31:0] lfsr_next(logic [31:0] x);
      return (x >> 1) ^ (x[0] ? 32'h8020_0003 : 32'h0);
    endfunction

    function void lfsr_reset(longint now);
      lfsr_base = now;
      lfsr_hist[0].delete();
      lfsr_hist[1].delete();
      lfsr_hist[0].push_back(32'h1F2E_3D4C);
      lfsr_hist[1].push_back(32'h5A6B_7C8D);
    endfunction

    // Called once per clock after reset
    function void lfsr_step();
      logic [31:0] x;
      for (int p = 0; p < NumPipes; p++) begin
        x = lfsr_hist[p][$];
        for (int k = 0; k < LfsrStepsPerClock; k++) x = lfsr_next(x);
        lfsr_hist[p].push_back(x);
      end
    endfunction

    function logic [31:0] lfsr_at(int unsigned pipe, longint cycle);
      if (lfsr_base < 0 || cycle < lfsr_base || cycle - lfsr_base >= lfsr_hist[pipe].size())
        return 'x;
      return lfsr_hist[pipe][cycle - lfsr_base];
    endfunction

    // Expected mark: 0 never, 1 always, 2 by the LFSR, 3 depth not known well
    // enough to call
    function int ecn_expect(int unsigned g, bit ect, longint depth_lo, longint depth_hi,
                            int unsigned cells, output longint threshold);
      longint d_lo;
      longint d_hi;
      longint top;
      threshold = 0;
      if (!ect || !ecn_enable[g]) return 0;
      d_lo = depth_lo + cells;
      d_hi = depth_hi + cells;
      top  = longint'(ecn_min[g]) + (longint'(1) << ecn_ramp[g]);
      if (d_hi <= ecn_min[g]) return 0;
      if (d_lo >= top) return 1;
      if (d_lo != d_hi) return 3;
      threshold = (d_lo - ecn_min[g]) << (16 - ecn_ramp[g]);
      return 2;
    endfunction

    // The LFSR value a decision uses is not tied to a clock by the
    // specification, so every offset from the last beat is tried and one
    // offset must explain every probe.
    function string ecn_offsets_report(output int best_offset, output int unsigned best_hits);
      int unsigned hits[EcnOffsets];
      int unsigned total;
      logic [31:0] value;
      string       text;
      total = 0;
      foreach (probes[i]) begin
        if (!probes[i].seen) continue;
        total++;
        for (int k = 0; k < EcnOffsets; k++) begin
          value = lfsr_at(probes[i].pipe, probes[i].eop_cycle + k);
          if (!$isunknown(value) && ((longint'(value[15:0]) < probes[i].threshold) ==
                                     probes[i].marked))
            hits[k]++;
        end
      end
      best_offset = -1;
      best_hits   = 0;
      for (int k = 0; k < EcnOffsets; k++) begin
        if (hits[k] > best_hits) begin
          best_hits   = hits[k];
          best_offset = k;
        end
      end
      text = $sformatf("%0d probes, best LFSR offset %0d clocks after the last beat explains %0d",
                       total, best_offset, best_hits);
      return text;
    endfunction
  endclass
