-- =============================================================================
-- ctm_qm_pipe.m : ctm_qm enqueue and dequeue pipelines per clock
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and switches
-- -----------------------------------------------------------------------------
const
  NumNodes    : 3;
  NumSlots    : 2;      -- slots per node, eight in the RTL
  NumQueues   : 2;      -- both served by the modelled dequeue pipe
  NumLanes    : 2;
  MaxPktSlots : 2;
  SeqMod      : 4;      -- packet counts wrap here
  QueueCap    : 2;      -- packets of queue 0 from tail read to dequeue
  SideCap     : 1;      -- queue 1 carries one-slot packets, one at a time
  SegDepth    : 2;
  RobDepth    : 3;
  MaxOpPkts   : 2;
  NumEpochs   : 4;

  -- Counts per lane summed on read; false gives newest by modular compare
  SummedCounts : true;
  -- Fresh head from a per-lane toggle table; false takes it from the lane copy
  FreshToggle  : true;

type
  NodeId   : 0..NumNodes-1;
  NodeOpt  : -1..NumNodes-1;
  SlotIdx  : 0..NumSlots-1;
  SlotPos  : 0..NumSlots;
  QueueId  : 0..NumQueues-1;
  LaneId   : 0..NumLanes-1;
  Seq      : 0..SeqMod-1;
  Epoch    : 0..NumEpochs-1;
  PktSize  : 1..MaxPktSlots;
  BufIdx   : 0..MaxPktSlots-1;
  SegCount : 0..SegDepth;
  SegIdx   : 0..SegDepth-1;
  RobCount : 0..RobDepth;
  RobIdx   : 0..RobDepth-1;
  Input    : 0..2*NumQueues;    -- 0 idle, else queue (i-1)/2 and size (i-1)%2+1

  NodeState : enum { NodeFree, NodeLinked, NodeInFlight };
  SegKind   : enum { SegData, SegRelease };
  OpPhase   : enum { OpIdle, OpSample, OpRun, OpWait };

  SlotInfo : record
    seq  : Seq;
    idx  : BufIdx;
    last : boolean;
  end;

  LinkEntry : record
    next  : NodeOpt;
    owner : QueueId;
    fill  : SlotPos;
    slot  : array [SlotIdx] of SlotInfo;
  end;

  TailEntry : record
    valid  : boolean;
    node   : NodeId;
    slot   : SlotPos;
    seen   : Epoch;
    linked : Seq;
  end;

  Place : record
    node : NodeId;
    slot : SlotIdx;
  end;

  Stage1 : record
    valid : boolean;
    queue : QueueId;
    size  : PktSize;
    tail  : TailEntry;    -- RAM data, kept current by the bypass
    epoch : Epoch;
  end;

  Stage2 : record
    valid    : boolean;
    queue    : QueueId;
    size     : PktSize;
    seq      : Seq;
    fresh    : boolean;
    new_node : NodeOpt;
    link     : NodeOpt;
    place    : array [BufIdx] of Place;
    tail     : TailEntry;
  end;

  WriteBack : record
    valid : boolean;
    queue : QueueId;
    tail  : TailEntry;
  end;

  LaneCopy : record
    seq   : Seq;        -- absolute count, or lane count when summed
    fresh : boolean;
    first : NodeOpt;
  end;

  FreshEntry : record
    node   : NodeOpt;
    toggle : boolean;
  end;

  HeadState : record
    valid    : boolean;
    node     : NodeId;
    slot     : SlotPos;
    consumed : Seq;
    seen     : array [LaneId] of boolean;
    cached   : boolean;
    cache    : LinkEntry;
  end;

  SegRec : record
    kind   : SegKind;
    queue  : QueueId;
    node   : NodeId;
    first  : SlotIdx;
    slots  : PktSize;
    seq    : Seq;
    idx    : BufIdx;
    pfirst : boolean;
    plast  : boolean;
    free   : boolean;
  end;

  RobEntry : record
    queue : QueueId;
    seq   : Seq;
  end;

  BufData : record
    queue : QueueId;
    seq   : Seq;
    idx   : BufIdx;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  node_state : array [NodeId] of NodeState;
  node_queue : array [NodeId] of QueueId;
  link       : array [NodeId] of LinkEntry;
  memory     : array [NodeId] of array [SlotIdx] of BufData;

  -- enqueue side
  tail_ram   : array [QueueId] of TailEntry;
  epoch_ram  : array [QueueId] of Epoch;
  s1         : array [LaneId] of Stage1;
  s2         : array [LaneId] of Stage2;
  wb         : array [LaneId] of WriteBack;
  rob        : array [RobIdx] of RobEntry;
  rob_count  : RobCount;

  -- dequeue side tables, one writer each
  lnk_copy   : array [LaneId] of array [QueueId] of LaneCopy;
  cmt_copy   : array [LaneId] of array [QueueId] of Seq;
  fresh_tab  : array [LaneId] of array [QueueId] of FreshEntry;
  head       : array [QueueId] of HeadState;

  -- dequeue operation in progress
  op_phase   : OpPhase;
  op_queue   : QueueId;
  op_commit  : Seq;
  op_taken   : 0..MaxOpPkts;
  op_inpkt   : boolean;
  op_read    : NodeOpt;    -- link read outstanding
  op_busy    : array [QueueId] of boolean;

  seg        : array [SegIdx] of SegRec;
  seg_count  : SegCount;
  in_packet  : boolean;

  -- admission bound
  held       : array [QueueId] of 0..QueueCap;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function inc(x: Seq): Seq;
begin
  return (x + 1) % SeqMod;
end;

function ahead(a: Seq; b: Seq): 0..SeqMod-1;
begin
  return (a + SeqMod - b) % SeqMod;
end;

function in_queue(i: Input): QueueId;
begin
  return (i - 1) / 2;
end;

function in_size(i: Input): PktSize;
begin
  return (i - 1) % 2 + 1;
end;

function cap(q: QueueId): 0..QueueCap;
begin
  return q = 0 ? QueueCap : SideCap;
end;

function newest(a: Seq; b: Seq): Seq;
begin
  if ahead(b, a) < SeqMod / 2 then return b; end;
  return a;
end;

function linked_count(q: QueueId): Seq;
begin
  if SummedCounts then
    return (lnk_copy[0][q].seq + lnk_copy[1][q].seq) % SeqMod;
  end;
  return newest(lnk_copy[0][q].seq, lnk_copy[1][q].seq);
end;

function committed_count(q: QueueId): Seq;
begin
  if SummedCounts then
    return (cmt_copy[0][q] + cmt_copy[1][q]) % SeqMod;
  end;
  return newest(cmt_copy[0][q], cmt_copy[1][q]);
end;

function free_count(): 0..NumNodes;
var c: 0..NumNodes;
begin
  c := 0;
  for n: NodeId do
    if node_state[n] = NodeFree then c := c + 1; end;
  end;
  return c;
end;

-- Tail value seen by a stage-1 entry after the bypass from older writes
function bypass(t: TailEntry; q: QueueId): TailEntry;
var r: TailEntry;
begin
  r := t;
  for l: LaneId do
    if wb[l].valid & wb[l].queue = q then r := wb[l].tail; end;
  end;
  for l: LaneId do
    if s2[l].valid & s2[l].queue = q then r := s2[l].tail; end;
  end;
  return r;
end;

function needs_node(t: TailEntry; ep: Epoch; size: PktSize): boolean;
begin
  if !t.valid then return true; end;
  if t.seen != ep then return true; end;
  return t.slot + size > NumSlots;
end;

-- Stage 1 cannot advance without the nodes it needs
function stage1_nodes(): 0..NumLanes;
var
  c  : 0..NumLanes;
  t0 : TailEntry;
  t1 : TailEntry;
  n0 : boolean;
begin
  c := 0;
  n0 := false;
  if s1[0].valid then
    t0 := bypass(s1[0].tail, s1[0].queue);
    n0 := needs_node(t0, s1[0].epoch, s1[0].size);
    if n0 then c := c + 1; end;
  end;
  if s1[1].valid then
    t1 := bypass(s1[1].tail, s1[1].queue);
    if s1[0].valid & s1[0].queue = s1[1].queue then
      -- lane 1 follows lane 0 of the same clock
      if n0 then
        c := c + (s1[1].size > NumSlots - s1[0].size ? 1 : 0);
      elsif t0.slot + s1[0].size + s1[1].size > NumSlots then
        c := c + 1;
      end;
    elsif needs_node(t1, s1[1].epoch, s1[1].size) then
      c := c + 1;
    end;
  end;
  return c;
end;

function stall(): boolean;
begin
  return stage1_nodes() > free_count();
end;

function inflight(q: QueueId; a0: Input; a1: Input): boolean;
begin
  if a0 != 0 then if in_queue(a0) = q then return true; end; end;
  if a1 != 0 then if in_queue(a1) = q then return true; end; end;
  for l: LaneId do
    if s1[l].valid & s1[l].queue = q then return true; end;
    if s2[l].valid & s2[l].queue = q then return true; end;
  end;
  return false;
end;

function lowest_free(skip: NodeOpt): NodeOpt;
begin
  for n: NodeId do
    if node_state[n] = NodeFree & n != skip then return n; end;
  end;
  return -1;
end;

procedure take_node(n: NodeId; q: QueueId);
begin
  assert node_state[n] = NodeLinked "release of a node that is not linked";
  assert node_queue[n] = q "release of a node owned by another queue";
  node_state[n] := NodeInFlight;
  undefine node_queue[n];
end;

procedure push_seg(r: SegRec);
begin
  assert seg_count < SegDepth "segment FIFO overflow";
  seg[seg_count] := r;
  seg_count := seg_count + 1;
end;

procedure free_node(n: NodeId);
begin
  assert node_state[n] = NodeInFlight "free of a node that is not in flight";
  for i: SegIdx do
    if i < seg_count then
      if seg[i].kind = SegData & seg[i].node = n then
        error "free of a node with a read pending";
      end;
    end;
  end;
  node_state[n] := NodeFree;
  undefine link[n];
  undefine memory[n];
end;

-- Stage 1 placement for one lane
procedure place(var e: Stage2; s: Stage1; t: TailEntry; node: NodeOpt);
var
  n : NodeId;
  p : SlotPos;
begin
  undefine e;
  e.valid    := true;
  e.queue    := s.queue;
  e.size     := s.size;
  e.fresh    := !t.valid | t.seen != s.epoch;
  e.seq      := inc(t.linked);
  e.new_node := -1;
  e.link     := -1;
  if needs_node(t, s.epoch, s.size) then
    assert node != -1 "stage 1 advanced without a node";
    e.new_node := node;
  end;
  if e.fresh then
    n := node;
    p := 0;
  else
    n := t.node;
    p := t.slot;
  end;
  for k: BufIdx do
    if k < s.size then
      if p = NumSlots then
        e.link := n;
        n := node;
        p := 0;
      end;
      e.place[k].node := n;
      e.place[k].slot := p;
      p := p + 1;
    end;
  end;
  e.tail.valid  := true;
  e.tail.node   := n;
  e.tail.slot   := p;
  e.tail.seen   := s.epoch;
  e.tail.linked := e.seq;
end;

-- -----------------------------------------------------------------------------
-- Reset and initialization sweep
-- -----------------------------------------------------------------------------
startstate
begin
  for n: NodeId do
    node_state[n] := NodeFree;
    undefine node_queue[n];
    undefine link[n];
    undefine memory[n];
  end;
  for q: QueueId do
    undefine tail_ram[q];
    tail_ram[q].valid  := false;
    tail_ram[q].linked := 0;
    epoch_ram[q] := 0;
    undefine head[q];
    head[q].valid    := false;
    head[q].consumed := 0;
    head[q].cached   := false;
    for l: LaneId do
      head[q].seen[l]        := false;
      lnk_copy[l][q].seq     := 0;
      lnk_copy[l][q].fresh   := false;
      lnk_copy[l][q].first   := -1;
      cmt_copy[l][q]         := 0;
      fresh_tab[l][q].node   := -1;
      fresh_tab[l][q].toggle := false;
    end;
    op_busy[q] := false;
    held[q]    := 0;
  end;
  for l: LaneId do
    undefine s1[l];
    s1[l].valid := false;
    undefine s2[l];
    s2[l].valid := false;
    undefine wb[l];
    wb[l].valid := false;
  end;
  undefine rob;
  rob_count := 0;
  op_phase  := OpIdle;
  undefine op_queue;
  undefine op_commit;
  op_taken  := 0;
  op_inpkt  := false;
  op_read   := -1;
  undefine seg;
  seg_count := 0;
  in_packet := false;
end;

-- -----------------------------------------------------------------------------
-- One clock. Inputs: lane 0 and lane 1 packets at the tail read, a scheduler
-- operation, commits, an egress pop and a link read response.
-- -----------------------------------------------------------------------------
ruleset a0: Input; a1: Input; opq: 0..NumQueues; commits: 0..2; pop: boolean; rsp: boolean do
rule "clock"
  (a0 != 0 | a1 = 0)
  & commits <= rob_count
  & (!pop | seg_count > 0)
  & (!rsp | (op_phase = OpWait & op_read != -1))
  & (opq = 0 | (op_phase = OpIdle & !op_busy[opq - 1]))
  & (a0 = 0 | ((in_queue(a0) = 0 | in_size(a0) = 1) & held[in_queue(a0)] < cap(in_queue(a0))))
  & (a1 = 0 | ((in_queue(a1) = 0 | in_size(a1) = 1)
               & held[in_queue(a1)] + (a0 != 0 & in_queue(a0) = in_queue(a1) ? 1 : 0) < cap(in_queue(a1))))
  & rob_count + (s2[0].valid ? 1 : 0) + (s2[1].valid ? 1 : 0) <= RobDepth
  & ((a0 = 0 & a1 = 0) | !stall())
==>
var
  -- next-state copies
  n_tail   : array [QueueId] of TailEntry;
  n_epoch  : array [QueueId] of Epoch;
  n_link   : array [NodeId] of LinkEntry;
  n_lcopy  : array [LaneId] of array [QueueId] of LaneCopy;
  n_ccopy  : array [LaneId] of array [QueueId] of Seq;
  n_fresh  : array [LaneId] of array [QueueId] of FreshEntry;
  n_s1     : array [LaneId] of Stage1;
  n_s2     : array [LaneId] of Stage2;
  n_wb     : array [LaneId] of WriteBack;
  t        : TailEntry;
  t0       : TailEntry;
  n0       : NodeOpt;
  n1       : NodeOpt;
  e        : Stage2;
  r        : SegRec;
  h        : HeadState;
  q        : QueueId;
  n        : NodeId;
  s        : SlotPos;
  k        : 0..MaxPktSlots;
  last     : boolean;
  moved    : boolean;
  fresh_ok : boolean;
  stalled  : boolean;
  d        : Seq;
begin
  n_tail  := tail_ram;
  n_epoch := epoch_ram;
  n_link  := link;
  n_lcopy := lnk_copy;
  n_ccopy := cmt_copy;
  n_fresh := fresh_tab;
  stalled := stall();

  -- ---------------------------------------------------------------------------
  -- Enqueue stage 2: tail write, link write, broadcast, write plan
  -- ---------------------------------------------------------------------------
  for l: LaneId do
    undefine n_wb[l];
    n_wb[l].valid := false;
    if s2[l].valid then
      e := s2[l];
      q := e.queue;
      n_tail[q] := e.tail;
      n_wb[l].valid := true;
      n_wb[l].queue := q;
      n_wb[l].tail  := e.tail;

      if e.new_node != -1 then
        n := e.new_node;
        undefine n_link[n];
        n_link[n].next  := -1;
        n_link[n].owner := q;
        n_link[n].fill  := 0;
      end;
      if e.link != -1 then
        n := e.link;
        assert node_state[n] = NodeLinked & node_queue[n] = q "link write into a node the queue lost";
        n_link[n].next := e.new_node;
      end;
      for b: BufIdx do
        if b < e.size then
          n := e.place[b].node;
          s := e.place[b].slot;
          assert node_state[n] = NodeLinked & node_queue[n] = q "write plan into a node the queue lost";
          assert n_link[n].fill = s "slots of a node are not used in order";
          n_link[n].fill := s + 1;
          n_link[n].slot[s].seq  := e.seq;
          n_link[n].slot[s].idx  := b;
          n_link[n].slot[s].last := b = e.size - 1;
          memory[n][s].queue := q;
          memory[n][s].seq   := e.seq;
          memory[n][s].idx   := b;
        end;
      end;

      -- linked count broadcast
      if SummedCounts then
        n_lcopy[l][q].seq := inc(n_lcopy[l][q].seq);
      else
        n_lcopy[l][q].seq := e.seq;
      end;
      n_lcopy[l][q].fresh := e.fresh;
      n_lcopy[l][q].first := e.fresh ? e.new_node : -1;
      if e.fresh then
        n_fresh[l][q].node   := e.new_node;
        n_fresh[l][q].toggle := !n_fresh[l][q].toggle;
      end;

      assert rob_count < RobDepth "commit ROB overflow";
      rob[rob_count].queue := q;
      rob[rob_count].seq   := e.seq;
      rob_count := rob_count + 1;
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- Enqueue stage 1: bypass, fresh decision, placement, node take
  -- ---------------------------------------------------------------------------
  for l: LaneId do
    undefine n_s2[l];
    n_s2[l].valid := false;
  end;
  n_s1 := s1;
  for l: LaneId do
    if s1[l].valid then
      n_s1[l].tail := bypass(s1[l].tail, s1[l].queue);
    end;
  end;
  if !stalled then
    n0 := -1;
    n1 := -1;
    if s1[0].valid then
      t0 := n_s1[0].tail;
      if needs_node(t0, s1[0].epoch, s1[0].size) then
        n0 := lowest_free(-1);
        node_state[n0] := NodeLinked;
        node_queue[n0] := s1[0].queue;
      end;
      place(n_s2[0], s1[0], t0, n0);
    end;
    if s1[1].valid then
      if s1[0].valid & s1[0].queue = s1[1].queue then
        t := n_s2[0].tail;
      else
        t := n_s1[1].tail;
      end;
      if needs_node(t, s1[1].epoch, s1[1].size) then
        n1 := lowest_free(-1);
        node_state[n1] := NodeLinked;
        node_queue[n1] := s1[1].queue;
      end;
      place(n_s2[1], s1[1], t, n1);
    end;
    for l: LaneId do
      undefine n_s1[l];
      n_s1[l].valid := false;
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- Enqueue stage 0: tail and epoch reads
  -- ---------------------------------------------------------------------------
  if a0 != 0 then
    q := in_queue(a0);
    n_s1[0].valid := true;
    n_s1[0].queue := q;
    n_s1[0].size  := in_size(a0);
    n_s1[0].tail  := tail_ram[q];
    n_s1[0].epoch := epoch_ram[q];
    held[q] := held[q] + 1;
  end;
  if a1 != 0 then
    q := in_queue(a1);
    n_s1[1].valid := true;
    n_s1[1].queue := q;
    n_s1[1].size  := in_size(a1);
    n_s1[1].tail  := tail_ram[q];
    n_s1[1].epoch := epoch_ram[q];
    held[q] := held[q] + 1;
  end;

  -- ---------------------------------------------------------------------------
  -- Dequeue operation
  -- ---------------------------------------------------------------------------
  if rsp then
    h := head[op_queue];
    h.cached := true;
    h.cache  := link[op_read];
    head[op_queue] := h;
    op_read  := -1;
    op_phase := OpRun;
  elsif op_phase = OpSample then
    op_phase := OpRun;
  elsif op_phase = OpRun then
    q := op_queue;
    h := head[q];
    d := h.consumed;
    if op_taken < MaxOpPkts & ahead(op_commit, d) > 0 & seg_count < SegDepth then
      -- fresh head after a drain
      if !h.valid then
        if FreshToggle then
          fresh_ok := false;
          for l: LaneId do
            if fresh_tab[l][q].toggle != h.seen[l] then
              assert !fresh_ok "two fresh chains pending for one queue";
              fresh_ok := true;
              h.node := fresh_tab[l][q].node;
              h.seen[l] := fresh_tab[l][q].toggle;
            end;
          end;
        else
          fresh_ok := false;
          for l: LaneId do
            if lnk_copy[l][q].fresh & lnk_copy[l][q].seq = inc(d) then
              fresh_ok := true;
              h.node := lnk_copy[l][q].first;
            end;
          end;
        end;
        assert fresh_ok "committed packet but the fresh head node is lost";
        h.valid  := true;
        h.slot   := 0;
        h.cached := false;
      end;

      if !h.cached | (h.slot < NumSlots & h.cache.fill <= h.slot) then
        -- head entry missing or older than the head packet
        op_read  := h.node;
        op_phase := OpWait;
      elsif h.slot = NumSlots then
        -- parked after the last slot
        if h.cache.next = -1 then
          op_read  := h.node;
          op_phase := OpWait;
          h.cached := false;
        else
          take_node(h.node, q);
          undefine r;
          r.kind  := SegRelease;
          r.queue := q;
          r.node  := h.node;
          push_seg(r);
          h.node   := h.cache.next;
          h.slot   := 0;
          h.cached := false;
        end;
      else
        -- one record for the head node
        n := h.node;
        assert node_state[n] = NodeLinked & node_queue[n] = q "head node not owned by the queue";
        s := h.slot;
        k := 0;
        last := false;
        if op_inpkt then
          k := 1;
        else
          assert h.cache.slot[s].seq = inc(d) & h.cache.slot[s].idx = 0 "packet out of order at the head";
        end;
        r.first := s;
        while s < NumSlots & !last do
          assert h.cache.slot[s].seq = inc(d) "head slot of another packet";
          assert h.cache.slot[s].idx = k "buffer out of order at the head";
          last := h.cache.slot[s].last;
          k := k + 1;
          s := s + 1;
        end;
        moved := false;
        if s = NumSlots & !last & h.cache.next = -1 then
          -- successor written after this copy was read
          op_read  := h.node;
          op_phase := OpWait;
          h.cached := false;
        else
          if s = NumSlots & h.cache.next != -1 then moved := true; end;
          undefine r;
          r.kind   := SegData;
          r.queue  := q;
          r.node   := n;
          r.first  := h.slot;
          r.slots  := s - h.slot;
          r.seq    := inc(d);
          r.idx    := k - (s - h.slot);
          r.pfirst := !op_inpkt;
          r.plast  := last;
          r.free   := moved;
          if moved then take_node(n, q); end;
          push_seg(r);
          op_inpkt := !last;
          if moved then
            h.node   := h.cache.next;
            h.slot   := 0;
            h.cached := false;
          else
            h.slot := s;
          end;
          if last then
            h.consumed := inc(d);
            op_taken := op_taken + 1;
            held[q] := held[q] - 1;
          end;
        end;
      end;
      head[q] := h;
    elsif op_inpkt then
      -- packet continues: wait for the segment credit
    elsif op_taken = MaxOpPkts | ahead(op_commit, d) = 0 then
      -- drain decision: broadcasts before this clock, stages in flight now
      if h.valid & d = linked_count(q) & !inflight(q, a0, a1) then
        if seg_count < SegDepth then
          assert tail_ram[q].valid & tail_ram[q].node = h.node "drained head is not the tail node";
          take_node(h.node, q);
          undefine r;
          r.kind  := SegRelease;
          r.queue := q;
          r.node  := h.node;
          push_seg(r);
          n_epoch[q] := (epoch_ram[q] + 1) % NumEpochs;
          h.valid  := false;
          undefine h.node;
          undefine h.slot;
          h.cached := false;
          undefine h.cache;
          head[q]  := h;
          op_phase := OpIdle;
          op_busy[q] := false;
        end;
      else
        op_phase := OpIdle;
        op_busy[q] := false;
      end;
    end;
  end;

  if opq != 0 then
    op_queue  := opq - 1;
    op_commit := committed_count(opq - 1);
    op_taken  := 0;
    op_inpkt  := false;
    op_phase  := OpSample;
    op_busy[opq - 1] := true;
  end;
  if op_phase = OpIdle then
    undefine op_queue;
    undefine op_commit;
    op_taken := 0;
  end;

  -- ---------------------------------------------------------------------------
  -- Commits, in EOP order, lane 0 first
  -- ---------------------------------------------------------------------------
  for l: LaneId do
    if l < commits then
      q := rob[0].queue;
      if SummedCounts then
        n_ccopy[l][q] := inc(n_ccopy[l][q]);
      else
        n_ccopy[l][q] := rob[0].seq;
      end;
      for i: RobIdx do
        if i + 1 < rob_count then rob[i] := rob[i + 1]; end;
      end;
      rob_count := rob_count - 1;
      undefine rob[rob_count];
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- Clock edge
  -- ---------------------------------------------------------------------------
  tail_ram  := n_tail;
  epoch_ram := n_epoch;
  link      := n_link;
  lnk_copy  := n_lcopy;
  cmt_copy  := n_ccopy;
  fresh_tab := n_fresh;
  s1 := n_s1;
  s2 := n_s2;
  wb := n_wb;

  -- ---------------------------------------------------------------------------
  -- Egress pop: data check and node free, seen from the next clock
  -- ---------------------------------------------------------------------------
  if pop then
    r := seg[0];
    for i: SegIdx do
      if i + 1 < seg_count then seg[i] := seg[i + 1]; end;
    end;
    seg_count := seg_count - 1;
    undefine seg[seg_count];
    if r.kind = SegData then
      assert r.pfirst = !in_packet "packet framing broken at egress";
      in_packet := !r.plast;
      for b: SlotIdx do
        if b >= r.first & b < r.first + r.slots then
          assert memory[r.node][b].queue = r.queue & memory[r.node][b].seq = r.seq
                 & memory[r.node][b].idx = r.idx + b - r.first "read data belongs to another packet";
        end;
      end;
      if r.free then free_node(r.node); end;
    else
      free_node(r.node);
    end;
  end;
end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "linked node carries its owner tag"
  forall n: NodeId do
    (node_state[n] = NodeLinked & !isundefined(link[n].owner)) -> link[n].owner = node_queue[n]
  end;

invariant "summed linked count matches the tail state"
  forall q: QueueId do
    (SummedCounts & !s2[0].valid & !s2[1].valid) -> linked_count(q) = tail_ram[q].linked
  end;

invariant "dequeue never passes the committed count"
  forall q: QueueId do
    ahead(committed_count(q), head[q].consumed) <= QueueCap
  end;
