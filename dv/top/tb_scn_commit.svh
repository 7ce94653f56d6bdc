// =============================================================================
// tb_scn_commit.svh : shadowed settings committed during traffic
// =============================================================================

  localparam int unsigned CommitPrefill1 = 400;
  localparam int unsigned CommitPrefill2 = 300;
  localparam int unsigned CommitPairs    = 160;
  localparam int unsigned CommitMinHigh  = 4000;
  localparam int unsigned CommitMinLow   = 16;
  localparam int unsigned CommitLate     = 19;

  typedef struct {
    int unsigned class_min;
    int          alpha_log2;
    bit          ecn_on;
  } adm_set_t;

  typedef enum int {
    OutcomeDrop,
    OutcomeAdmit,
    OutcomeMarked,
    OutcomeEither
  } outcome_e;

  function automatic string outcome_name(outcome_e outcome);
    case (outcome)
      OutcomeDrop:   return "dropped";
      OutcomeAdmit:  return "admitted";
      OutcomeMarked: return "admitted and marked";
      default:       return "either";
    endcase
  endfunction

  function automatic void write_set(adm_set_t set, output logic [31:0] data[3]);
    data[0] = set.class_min;
    data[1] = 32'h0000_0100 | 32'(set.alpha_log2 & 4'hF);
    data[2] = set.ecn_on ? 32'h8000_0000 : 32'h0;
  endfunction

  task automatic adm_set_write(int unsigned group, adm_set_t set);
    logic [31:0] data[3];
    write_set(set, data);
    apb_write(RegClassMin + 4 * group, data[0]);
    apb_write(RegClassCfg + 4 * group, data[1]);
    apb_write(RegEcnCfg + 4 * group, data[2]);
  endtask

  // One decision from the rules of admission with the depth and the block's
  // use known only within bounds. The ECN ramp is set to mark at every depth
  // (minimum 0, ramp 0), and the node tests pass with the few nodes in use.
  function automatic outcome_e adm_outcome(adm_set_t set, longint depth_lo, longint depth_hi,
                                           longint used_lo, longint used_hi, longint cells);
    outcome_e result[2];
    longint   depth;
    longint   used;
    longint   nodes;
    longint   shared;
    bit       admit;
    for (int corner = 0; corner < 2; corner++) begin
      depth  = corner ? depth_hi : depth_lo;
      used   = corner ? used_lo : used_hi;
      nodes  = TotalNodes - (used + SlotsPerNode - 1) / SlotsPerNode - (corner ? 0 : 128);
      shared = TotalBuffers - used;
      if (8 * nodes < shared) shared = 8 * nodes;
      admit  = depth + cells <= set.class_min;
      if (set.alpha_log2 >= 0)
        admit |= depth + cells <= shared * (longint'(1) << set.alpha_log2);
      else
        admit |= (depth + cells) * (longint'(1) << -set.alpha_log2) <= shared;
      result[corner] = !admit ? OutcomeDrop : set.ecn_on ? OutcomeMarked : OutcomeAdmit;
    end
    return (result[0] == result[1]) ? result[0] : OutcomeEither;
  endfunction

  function automatic bit explains(outcome_e expected, outcome_e seen);
    return expected == OutcomeEither || expected == seen;
  endfunction

  // ---------------------------------------------------------------------------
  // Admission settings committed between decisions
  // ---------------------------------------------------------------------------
  // Two paused queues of different classes are filled past the dynamic
  // threshold of alpha_log2 -8. The old set admits queue 1 by its reserved
  // minimum and drops queue 2, and the new set swaps the two, with ECN marking
  // at every depth enabled only where the set drops. Under either whole set no
  // admitted packet is marked, and a decision that mixed ClassMin, ClassCfg or
  // EcnCfg of the two sets would admit a packet the other set drops or mark
  // one. Both pipes end a packet in every clock of the window, and the Commit
  // write lands in its middle.
  task automatic run_commit_adm_midtraffic();
    int unsigned q1;
    int unsigned q2;
    int unsigned g1;
    int unsigned g2;
    adm_set_t    setup;
    adm_set_t    old1;
    adm_set_t    old2;
    adm_set_t    new1;
    adm_set_t    new2;
    tb_pkt       prefill[$];
    tb_pkt       trial[$];
    tb_pkt       pkt;
    longint      due;
    longint      commit_at;
    longint      depth[int unsigned];
    longint      count[int unsigned];
    longint      used;
    outcome_e    seen[$];
    outcome_e    by_old[$];
    outcome_e    by_new[$];
    bit          marked[int unsigned];
    int          first_new;
    int          last_old;
    int unsigned informative_old;
    int unsigned informative_new;
    logic [NumGroups-1:0] pause;

    q1 = make_queue(2, 1, 9);
    q2 = make_queue(3, 5, 9);
    g1 = q1 >> QueueIndexWidth;
    g2 = q2 >> QueueIndexWidth;
    model.scenario_calls[q1] = 1;
    model.scenario_calls[q2] = 1;
    setup = '{class_min: CommitMinHigh, alpha_log2: 0, ecn_on: 0};
    old1  = '{class_min: CommitMinHigh, alpha_log2: 7, ecn_on: 0};
    old2  = '{class_min: CommitMinLow, alpha_log2: -8, ecn_on: 1};
    new1  = old2;
    new2  = old1;

    // Fill both queues under the setup values
    pause = '0;
    pause[g1] = 1'b1;
    pause[g2] = 1'b1;
    pfc_pause = pause;
    model.set_pause(pause);
    adm_set_write(g1, setup);
    adm_set_write(g2, setup);
    commit_config(1);
    for (int i = 0; i < CommitPrefill1; i++) prefill.push_back(model.make(64, q1, 2 * (i % 2)));
    for (int i = 0; i < CommitPrefill2; i++) prefill.push_back(model.make(64, q2, 1 + 2 * (i % 2)));
    foreach (prefill[i]) model.push(prefill[i]);
    wait_ingress_idle();
    wait_clocks(200);

    // Old set in force, new set waiting in the shadow copies
    adm_set_write(g1, old1);
    adm_set_write(g2, old2);
    commit_config(1);
    wait_clocks(20);
    due = cycle + 40;
    for (int i = 0; i < CommitPairs; i++) begin
      trial.push_back(model.make(64, q1, 0));
      trial.push_back(model.make(64, q2, 3));
      trial.push_back(model.make(64, q2, 1));
      trial.push_back(model.make(64, q1, 2));
    end
    foreach (trial[i]) begin
      trial[i].ect = 1;
      model.push(trial[i], due + 2 * (i / 4) + (i % 4) / 2);
    end
    adm_set_write(g1, new1);
    adm_set_write(g2, new2);
    while (cycle < due + CommitPairs) @(posedge clk);
    commit_config(1);
    commit_at = cycle;
    $display("[%0d] Commit access phase at clock %0d, window %0d to %0d", cycle, commit_at, due,
             due + 2 * CommitPairs);
    wait_ingress_idle();
    wait_clocks(200);
    pfc_pause = '0;
    model.set_pause('0);
    drain();

    // Outcomes seen at egress
    foreach (order_log[port])
      foreach (order_log[port][i])
        marked[order_log[port][i].id] = order_log[port][i].ecn;
    depth[q1] = 0;
    depth[q2] = 0;
    foreach (prefill[i]) begin
      if (!marked.exists(prefill[i].id)) model.fail($sformatf("%s of the fill was dropped",
                                                              prefill[i].describe()));
      else depth[prefill[i].queue]++;
    end
    trial.sort() with (2 * item.eop_cycle + item.pipe);
    count[q1] = 0;
    count[q2] = 0;
    foreach (trial[i]) count[trial[i].queue]++;
    used = depth[q1] + depth[q2];
    foreach (trial[i]) begin
      pkt = trial[i];
      seen.push_back(!marked.exists(pkt.id) ? OutcomeDrop :
                     marked[pkt.id] ? OutcomeMarked : OutcomeAdmit);
      by_old.push_back(adm_outcome(pkt.queue == q1 ? old1 : old2, depth[pkt.queue],
                                   depth[pkt.queue] + count[pkt.queue], used,
                                   used + trial.size(), pkt.cells));
      by_new.push_back(adm_outcome(pkt.queue == q1 ? new1 : new2, depth[pkt.queue],
                                   depth[pkt.queue] + count[pkt.queue], used,
                                   used + trial.size(), pkt.cells));
    end

    // Every decision whole, old up to one switch point and new after it
    first_new = trial.size();
    last_old  = -1;
    informative_old = 0;
    informative_new = 0;
    foreach (trial[i]) begin
      if (!explains(by_old[i], seen[i]) && !explains(by_new[i], seen[i]))
        model.fail($sformatf("%s at clock %0d %s, the old set gives %s and the new %s",
                             trial[i].describe(), trial[i].eop_cycle, outcome_name(seen[i]),
                             outcome_name(by_old[i]), outcome_name(by_new[i])));
      else if (!explains(by_old[i], seen[i]) && first_new == trial.size())
        first_new = i;
      if (explains(by_old[i], seen[i]) && !explains(by_new[i], seen[i])) begin
        last_old = i;
        informative_old++;
      end
      if (!explains(by_old[i], seen[i])) informative_new++;
    end
    if (last_old >= first_new)
      model.fail($sformatf("%s was decided with the old set after %s with the new",
                           trial[last_old].describe(), trial[first_new].describe()));
    if (informative_old == 0 || informative_new == 0)
      model.fail($sformatf("%0d decisions show the old set and %0d the new, both expected",
                           informative_old, informative_new));

    // The switch against the Commit access phase, and never between the two
    // decisions of one clock
    if (first_new < trial.size() && last_old >= 0) begin
      $display("[%0d] switch after the packet ending at clock %0d and before the one ending at %0d, commit at %0d",
               cycle, trial[last_old].eop_cycle, trial[first_new].eop_cycle, commit_at);
      if (trial[first_new].eop_cycle <= commit_at - CommitLate)
        model.fail($sformatf("%s ended %0d clocks before the commit and was decided with the new set",
                             trial[first_new].describe(), commit_at - trial[first_new].eop_cycle));
      if (trial[last_old].eop_cycle > commit_at)
        model.fail($sformatf("%s ended %0d clocks after the commit and was decided with the old set",
                             trial[last_old].describe(), trial[last_old].eop_cycle - commit_at));
      if (trial[last_old].eop_cycle == trial[first_new].eop_cycle)
        model.fail($sformatf("the two decisions of clock %0d used different sets",
                             trial[first_new].eop_cycle));
    end
    $display("[%0d] %0d decisions, %0d shown old and %0d shown new", cycle, trial.size(),
             informative_old, informative_new);
  endtask

  // ---------------------------------------------------------------------------
  // Class weights committed during service
  // ---------------------------------------------------------------------------
  // Classes 1 and 2 of port 1 each hold one queue of 128-byte packets, filled
  // while paused. The weights start at 1 and 1, and class 2 is raised to 4
  // by a commit while both are served. The packets still in flight from the
  // old weights, at most the pause cap of each class, are let out before the
  // second window.
  localparam int unsigned WeightFill   = 6000;
  localparam int unsigned WeightSpan   = 3000;
  localparam int unsigned WeightSettle = 1000;

  task automatic run_commit_sch_midtraffic();
    int unsigned queues[$];
    int unsigned groups[$];
    int unsigned weights[$];
    longint      total;
    logic [NumGroups-1:0] pause;

    queues = '{make_queue(1, 1, 60), make_queue(1, 2, 61)};
    pause  = '0;
    foreach (queues[i]) begin
      groups.push_back(queues[i] >> QueueIndexWidth);
      pause[groups[i]] = 1'b1;
    end
    pfc_pause = pause;
    model.set_pause(pause);
    for (int k = 0; k < WeightFill; k++)
      foreach (queues[i]) model.send(128, queues[i], (2 * k + i) % NumPorts);
    wait_ingress_idle();
    wait_clocks(500);

    share_start(queues, WeightSpan);
    pfc_pause = '0;
    model.set_pause('0);
    share_wait(400000);
    total   = share_bytes[queues[0]] + share_bytes[queues[1]];
    weights = '{1, 1};
    foreach (queues[i])
      check_share($sformatf("class %0d before the commit", i + 1), share_bytes[queues[i]], total,
                  weight_share(weights, i));

    apb_write(RegClassCfg + 4 * groups[1], 32'h0000_0400);
    commit_config(1);
    share_start(queues, WeightSettle);
    share_wait(400000);
    share_start(queues, WeightSpan);
    share_wait(400000);
    total   = share_bytes[queues[0]] + share_bytes[queues[1]];
    weights = '{1, 4};
    foreach (queues[i])
      check_share($sformatf("class %0d after the commit", i + 1), share_bytes[queues[i]], total,
                  weight_share(weights, i));
    drain();
  endtask
