-- =============================================================================
-- ctm_lifecycle.m : buffer lifecycle across both pipes
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and switches
-- -----------------------------------------------------------------------------
const
  NumNodes    : 3;
  NumSlots    : 2;      -- slots per node, eight in the RTL
  NumQueues   : 2;      -- queue q is served by egress pipe q
  MaxPktSlots : 2;
  SeqMod      : 4;
  DepthCap    : 2;      -- linked but not dequeued packets of queue 0
  SideCap     : 1;      -- queue 1 carries one-slot packets, one at a time
  EnqDepth    : 2;      -- enqueues between tail read and link write
  RobDepth    : 3;
  SegDepth    : 3;      -- segment credits per pipe
  NumEpochs   : 2;      -- two bits in the RTL

  -- Flush and audit steps
  Recovery             : true;
  -- One double-bit error in a linked entry
  LinkErrors           : true;
  -- Audit walk waits for enqueues that allocated before the audit began
  AuditWaitsForEnqueue : true;
  -- Drain decision also requires that no enqueue of the queue is in flight
  DrainChecksInflight  : true;
  -- Drain decision also requires that the queue still holds a node
  DrainNeedsHead       : true;

type
  NodeId   : scalarset(NumNodes);
  SlotIdx  : 0..NumSlots-1;
  SlotPos  : 0..NumSlots;
  QueueId  : 0..NumQueues-1;
  Seq      : 0..SeqMod-1;
  Epoch    : 0..NumEpochs-1;
  PktSize  : 1..MaxPktSlots;
  BufIdx   : 0..MaxPktSlots-1;
  SegCount : 0..SegDepth;
  SegIdx   : 0..SegDepth-1;
  EnqCount : 0..EnqDepth;
  EnqIdx   : 0..EnqDepth-1;
  RobCount : 0..RobDepth;
  RobIdx   : 0..RobDepth-1;

  NodeState : enum { NodeFree, NodeLinked, NodeInFlight, NodeLeaked };
  SegKind   : enum { SegData, SegRelease, SegMarker };
  AuditPhase: enum { AuditIdle, AuditMarker, AuditMark, AuditSweep };
  FlushPhase: enum { FlushIdle, FlushWait, FlushWalk };

  NodeRef : record
    ok : boolean;
    id : NodeId;
  end;

  SlotInfo : record
    seq  : Seq;
    idx  : BufIdx;
    last : boolean;
  end;

  LinkEntry : record
    next   : NodeRef;
    owner  : QueueId;
    fill   : SlotPos;
    broken : boolean;
    slot   : array [SlotIdx] of SlotInfo;
  end;

  BufData : record
    queue : QueueId;
    seq   : Seq;
    idx   : BufIdx;
  end;

  Place : record
    node : NodeId;
    slot : SlotIdx;
  end;

  Packet : record
    queue : QueueId;
    seq   : Seq;
    size  : PktSize;
    fresh : boolean;
    link  : NodeRef;    -- node whose next field gets the new node
    fresh_node : NodeRef;
    new_node   : NodeRef;
    audit_new    : boolean;
    place : array [BufIdx] of Place;
  end;

  SegRec : record
    kind  : SegKind;
    node  : NodeId;
    first : SlotIdx;
    slots : PktSize;
    seq   : Seq;
    idx   : BufIdx;
    pfirst: boolean;
    plast : boolean;
    free  : boolean;
  end;

  TailState : record
    valid : boolean;
    node  : NodeId;
    slot  : SlotPos;
    seen  : Epoch;
  end;

  HeadState : record
    valid : boolean;
    node  : NodeId;
    slot  : SlotPos;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  node_state : array [NodeId] of NodeState;
  node_queue : array [NodeId] of QueueId;
  link       : array [NodeId] of LinkEntry;
  memory     : array [NodeId] of array [SlotIdx] of BufData;
  write_busy : array [NodeId] of array [SlotIdx] of boolean;

  -- enqueue side
  tail       : array [QueueId] of TailState;
  linked     : array [QueueId] of Seq;
  epoch      : array [QueueId] of Epoch;
  inflight   : array [QueueId] of EnqCount;
  enq        : array [EnqIdx] of Packet;
  enq_count  : EnqCount;

  -- write path
  rob        : array [RobIdx] of Packet;
  rob_count  : RobCount;

  -- dequeue side
  committed  : array [QueueId] of Seq;
  linked_seen: array [QueueId] of Seq;
  consumed   : array [QueueId] of Seq;
  head       : array [QueueId] of HeadState;
  fresh_head : array [QueueId] of NodeRef;
  quarantine : array [QueueId] of boolean;

  -- segment FIFOs, reads and egress
  seg        : array [QueueId] of array [SegIdx] of SegRec;
  seg_count  : array [QueueId] of SegCount;
  in_packet  : array [QueueId] of boolean;

  -- recovery
  corrupted  : boolean;
  flush_phase: FlushPhase;
  flush_queue: QueueId;
  flush_next : NodeRef;
  audit_phase: AuditPhase;
  audit_wait : EnqCount;
  markers    : 0..NumQueues;
  walked     : array [QueueId] of boolean;
  swept      : array [NodeId] of boolean;
  mark       : array [NodeId] of boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function inc(x: Seq): Seq;
begin
  return (x + 1) % SeqMod;
end;

function depth(q: QueueId): Seq;
begin
  return (linked[q] + SeqMod - consumed[q]) % SeqMod;
end;

function free_nodes(): 0..NumNodes;
var n: 0..NumNodes;
begin
  n := 0;
  for i: NodeId do
    if node_state[i] = NodeFree then n := n + 1; end;
  end;
  return n;
end;

procedure set_none(var r: NodeRef);
begin
  r.ok := false;
  undefine r.id;
end;

procedure set_node(var r: NodeRef; n: NodeId);
begin
  r.ok := true;
  r.id := n;
end;

function needs_node(q: QueueId; size: PktSize): boolean;
begin
  if !tail[q].valid then return true; end;
  if tail[q].seen != epoch[q] then return true; end;
  return tail[q].slot + size > NumSlots;
end;

function rob_holds(q: QueueId): boolean;
begin
  for i: RobIdx do
    if i < rob_count then
      if rob[i].queue = q then return true; end;
    end;
  end;
  return false;
end;

function release_count(n: NodeId): 0..NumQueues*SegDepth;
var c: 0..NumQueues*SegDepth;
begin
  c := 0;
  for p: QueueId do
    for i: SegIdx do
      if i < seg_count[p] then
        if seg[p][i].kind = SegRelease & seg[p][i].node = n then c := c + 1; end;
        if seg[p][i].kind = SegData then
          if seg[p][i].node = n & seg[p][i].free then c := c + 1; end;
        end;
      end;
    end;
  end;
  return c;
end;

-- A node leaves the lists: the record that carries its release is queued
procedure take_node(n: NodeId; q: QueueId);
begin
  assert node_state[n] = NodeLinked "release of a node that is not linked";
  assert node_queue[n] = q "release of a node owned by another queue";
  node_state[n] := NodeInFlight;
  undefine node_queue[n];
  if audit_phase != AuditIdle then mark[n] := true; end;
end;

procedure push_seg(p: QueueId; r: SegRec);
begin
  assert seg_count[p] < SegDepth "segment FIFO overflow";
  seg[p][seg_count[p]] := r;
  seg_count[p] := seg_count[p] + 1;
end;

procedure push_release(p: QueueId; n: NodeId);
var r: SegRec;
begin
  undefine r;
  r.kind := SegRelease;
  r.node := n;
  push_seg(p, r);
end;

procedure pop_seg(p: QueueId);
begin
  for i: SegIdx do
    if i + 1 < seg_count[p] then seg[p][i] := seg[p][i + 1]; end;
  end;
  seg_count[p] := seg_count[p] - 1;
  undefine seg[p][seg_count[p]];
end;

-- Node returns to ctm_bufm
procedure free_node(n: NodeId);
begin
  assert node_state[n] = NodeInFlight "free of a node that is not in flight";
  for p: QueueId do
    for i: SegIdx do
      if i < seg_count[p] then
        if seg[p][i].kind = SegData & seg[p][i].node = n then
          error "free of a node with a read outstanding";
        end;
      end;
    end;
  end;
  for s: SlotIdx do
    assert !write_busy[n][s] "free of a node with a write outstanding";
  end;
  node_state[n] := NodeFree;
  undefine link[n];
  undefine memory[n];
  mark[n] := false;
end;

-- -----------------------------------------------------------------------------
-- Dequeue operation: one packet at most, then the drain decision.
-- Runs dry first (apply = false) to count the records it would send.
-- -----------------------------------------------------------------------------
procedure dequeue(q: QueueId; apply: boolean; var records: 0..4; var stop: boolean);
var
  h     : HeadState;
  fh    : NodeRef;
  d     : Seq;
  n     : NodeId;
  s     : SlotPos;
  k     : 0..MaxPktSlots;
  first : SlotIdx;
  last  : boolean;
  pfirst: boolean;
  r     : SegRec;
  e     : LinkEntry;
  moved : boolean;
begin
  records := 0;
  stop    := false;
  h       := head[q];
  fh      := fresh_head[q];
  d       := consumed[q];

  if committed[q] != consumed[q] then
    -- fresh head after a drain
    if !h.valid then
      assert fh.ok "committed packet but no head node";
      h.valid := true;
      h.node  := fh.id;
      h.slot  := 0;
      set_none(fh);
    end;

    -- parked head moves to the successor
    if h.slot = NumSlots then
      if link[h.node].broken then
        stop := true;
        return;
      end;
      assert link[h.node].next.ok "parked head has no successor after a commit";
      records := records + 1;
      if apply then
        take_node(h.node, q);
        push_release(q, h.node);
      end;
      h.node := link[h.node].next.id;
      h.slot := 0;
    end;

    -- data records of the packet
    k      := 0;
    pfirst := true;
    last   := false;
    while !last do
      n := h.node;
      e := link[n];
      if e.broken then
        stop := true;
        return;
      end;
      assert e.owner = q "head node owned by another queue";
      assert node_state[n] = NodeLinked "head node not linked";
      first := h.slot;
      s     := h.slot;
      while s < NumSlots & !last do
        assert !isundefined(e.slot[s].seq) "head slot never written";
        assert e.slot[s].seq = inc(d) "packet out of order at the head";
        assert e.slot[s].idx = k "buffer out of order at the head";
        last := e.slot[s].last;
        k    := k + 1;
        s    := s + 1;
      end;
      undefine r;
      r.kind   := SegData;
      r.node   := n;
      r.first  := first;
      r.slots  := s - first;
      r.seq    := inc(d);
      r.idx    := k - (s - first);
      r.pfirst := pfirst;
      r.plast  := last;
      moved    := false;
      if s = NumSlots then
        if !last then
          assert e.next.ok "packet continues past a node without successor";
          moved := true;
        elsif e.next.ok then
          moved := true;
        end;
      end;
      r.free  := moved;
      records := records + 1;
      if apply then
        if moved then take_node(n, q); end;
        push_seg(q, r);
      end;
      if moved then
        h.node := e.next.id;
        h.slot := 0;
      else
        h.slot := s;
      end;
      pfirst := false;
    end;
    d := inc(d);
  end;

  -- drain decision
  if (h.valid | !DrainNeedsHead) & d = linked_seen[q] & (inflight[q] = 0 | !DrainChecksInflight) then
    records := records + 1;
    if apply then
      assert h.valid "drain of a queue that holds no node";
      assert tail[q].valid & tail[q].node = h.node "drained head is not the tail node";
      take_node(h.node, q);
      push_release(q, h.node);
      epoch[q] := (epoch[q] + 1) % NumEpochs;
    end;
    h.valid := false;
    undefine h.node;
    undefine h.slot;
  end;

  if apply then
    head[q]       := h;
    fresh_head[q] := fh;
    consumed[q]   := d;
  end;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------
startstate
begin
  for n: NodeId do
    node_state[n] := NodeFree;
    undefine node_queue[n];
    undefine link[n];
    undefine memory[n];
    for s: SlotIdx do write_busy[n][s] := false; end;
    mark[n] := false;
    swept[n] := false;
  end;
  for q: QueueId do
    undefine tail[q];
    tail[q].valid   := false;
    linked[q]       := 0;
    epoch[q]        := 0;
    inflight[q]     := 0;
    committed[q]    := 0;
    linked_seen[q]  := 0;
    consumed[q]     := 0;
    undefine head[q];
    head[q].valid   := false;
    set_none(fresh_head[q]);
    quarantine[q]   := false;
    walked[q]       := false;
    undefine seg[q];
    seg_count[q]    := 0;
    in_packet[q]    := false;
  end;
  undefine enq;
  enq_count   := 0;
  undefine rob;
  rob_count   := 0;
  corrupted   := false;
  flush_phase := FlushIdle;
  undefine flush_queue;
  undefine flush_next;
  audit_phase := AuditIdle;
  audit_wait  := 0;
  markers     := 0;
end;

-- -----------------------------------------------------------------------------
-- Enqueue: tail read, placement and allocation
-- -----------------------------------------------------------------------------
ruleset q: QueueId; size: PktSize; nn: NodeId do
  rule "enqueue tail"
    enq_count < EnqDepth & enq_count + rob_count < RobDepth & !quarantine[q]
    & depth(q) < (q = 0 ? DepthCap : SideCap) & (q = 0 | size = 1)
    & (!needs_node(q, size) | node_state[nn] = NodeFree)
  ==>
  var
    p     : Packet;
    fresh : boolean;
    need  : boolean;
    n     : NodeId;
    s     : SlotPos;
  begin
    fresh := !tail[q].valid;
    if !fresh then fresh := tail[q].seen != epoch[q]; end;
    need := needs_node(q, size);

    undefine p;
    p.queue     := q;
    p.seq       := inc(linked[q]);
    p.size      := size;
    p.fresh     := fresh;
    p.audit_new := audit_phase != AuditIdle;
    set_none(p.link);
    set_none(p.new_node);
    set_none(p.fresh_node);

    -- node from ctm_bufm
    if need then
      node_state[nn] := NodeLinked;
      node_queue[nn] := q;
      if audit_phase != AuditIdle then mark[nn] := true; end;
      set_node(p.new_node, nn);
    end;

    -- first slot
    if fresh then
      n := nn;
      s := 0;
      set_node(p.fresh_node, nn);
    else
      n := tail[q].node;
      s := tail[q].slot;
    end;

    -- placement, continuing into the new node
    for k: BufIdx do
      if k < size then
        if s = NumSlots then
          set_node(p.link, n);
          n := nn;
          s := 0;
        end;
        p.place[k].node := n;
        p.place[k].slot := s;
        s := s + 1;
      end;
    end;

    tail[q].valid  := true;
    tail[q].node   := n;
    tail[q].slot   := s;
    tail[q].seen   := epoch[q];
    linked[q]      := p.seq;
    inflight[q]    := inflight[q] + 1;
    enq[enq_count] := p;
    enq_count      := enq_count + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Enqueue: link write, write plan and linked-count broadcast
-- -----------------------------------------------------------------------------
rule "enqueue link"
  enq_count > 0
==>
var
  p : Packet;
  n : NodeId;
  s : SlotIdx;
begin
  p := enq[0];
  for i: EnqIdx do
    if i + 1 < enq_count then enq[i] := enq[i + 1]; end;
  end;
  enq_count := enq_count - 1;
  undefine enq[enq_count];

  if p.new_node.ok then
    n := p.new_node.id;
    assert node_state[n] = NodeLinked & node_queue[n] = p.queue "new node lost before its link write";
    undefine link[n];
    set_none(link[n].next);
    link[n].owner  := p.queue;
    link[n].fill   := 0;
    link[n].broken := false;
  end;
  if p.link.ok then
    n := p.link.id;
    assert node_state[n] = NodeLinked & node_queue[n] = p.queue "link write into a node the queue lost";
    link[n].next := p.new_node;
  end;

  for k: BufIdx do
    if k < p.size then
      n := p.place[k].node;
      s := p.place[k].slot;
      assert node_state[n] = NodeLinked & node_queue[n] = p.queue "write plan into a node the queue lost";
      assert link[n].fill = s "slots of a node are not used in order";
      link[n].fill := s + 1;
      link[n].slot[s].seq  := p.seq;
      link[n].slot[s].idx  := k;
      link[n].slot[s].last := k = p.size - 1;
      assert !write_busy[n][s] "two writes outstanding to one buffer";
      write_busy[n][s] := true;
    end;
  end;

  assert rob_count < RobDepth "commit ROB overflow";
  rob[rob_count] := p;
  rob_count := rob_count + 1;

  linked_seen[p.queue] := p.seq;
  if p.fresh then
    assert !head[p.queue].valid & !fresh_head[p.queue].ok "fresh chain while the old one is live";
    fresh_head[p.queue] := p.fresh_node;
  end;
  inflight[p.queue] := inflight[p.queue] - 1;
  if p.audit_new = false & audit_phase != AuditIdle & audit_wait > 0 then
    audit_wait := audit_wait - 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Commit in EOP order once the packet's writes are done
-- -----------------------------------------------------------------------------
rule "write responses and commit"
  rob_count > 0
==>
var n: NodeId; s: SlotIdx; p: Packet;
begin
  -- every B of the oldest packet has returned
  p := rob[0];
  for k: BufIdx do
    if k < p.size then
      n := p.place[k].node;
      s := p.place[k].slot;
      assert write_busy[n][s] "write response without a write";
      write_busy[n][s] := false;
      memory[n][s].queue := p.queue;
      memory[n][s].seq   := p.seq;
      memory[n][s].idx   := k;
    end;
  end;
  committed[p.queue] := p.seq;
  for i: RobIdx do
    if i + 1 < rob_count then rob[i] := rob[i + 1]; end;
  end;
  rob_count := rob_count - 1;
  undefine rob[rob_count];
end;

-- -----------------------------------------------------------------------------
-- Dequeue operation from the scheduler
-- -----------------------------------------------------------------------------
ruleset q: QueueId do
  rule "dequeue"
    !quarantine[q]
  ==>
  var records: 0..4; stop: boolean;
  begin
    dequeue(q, false, records, stop);
    if stop then
      quarantine[q] := true;
    elsif records > 0 & seg_count[q] + records <= SegDepth then
      dequeue(q, true, records, stop);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Reads and egress
-- -----------------------------------------------------------------------------
ruleset p: QueueId do
  rule "egress"
    seg_count[p] > 0
  ==>
  var r: SegRec; n: NodeId; b: BufIdx;
  begin
    r := seg[p][0];
    pop_seg(p);
    if r.kind = SegData then
      -- the read is taken at the pop: buffer contents are stable from commit to free
      n := r.node;
      assert node_state[n] = NodeInFlight | node_state[n] = NodeLinked "read of a free node";
      for s: SlotIdx do
        if s >= r.first & s < r.first + r.slots then
          b := r.idx + s - r.first;
          assert !write_busy[n][s] "read before the write completed";
          assert !isundefined(memory[n][s].seq) "read of a buffer never written";
          assert memory[n][s].queue = p & memory[n][s].seq = r.seq & memory[n][s].idx = b
            "read data belongs to another packet";
        end;
      end;
      assert r.pfirst = !in_packet[p] "packet framing broken at egress";
      in_packet[p] := !r.plast;
      if r.free then free_node(r.node); end;
    elsif r.kind = SegRelease then
      free_node(r.node);
    else
      assert audit_phase = AuditMarker "audit marker outside the marker phase";
      markers := markers - 1;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Link corruption: one double-bit error in a linked entry
-- -----------------------------------------------------------------------------
ruleset n: NodeId do
  rule "link double-bit error"
    Recovery & LinkErrors & !corrupted & node_state[n] = NodeLinked & !isundefined(link[n].owner)
  ==>
  begin
    corrupted := true;
    link[n].broken := true;
  end;
end;

-- -----------------------------------------------------------------------------
-- Flush of one queue
-- -----------------------------------------------------------------------------
ruleset q: QueueId do
  rule "flush start"
    Recovery & flush_phase = FlushIdle & audit_phase = AuditIdle
  ==>
  begin
    quarantine[q] := true;
    flush_queue   := q;
    flush_phase   := FlushWait;
  end;
end;

rule "flush walk start"
  flush_phase = FlushWait & inflight[flush_queue] = 0 & !rob_holds(flush_queue)
==>
var q: QueueId;
begin
  q := flush_queue;
  if head[q].valid then
    set_node(flush_next, head[q].node);
  else
    flush_next := fresh_head[q];
  end;
  flush_phase := FlushWalk;
end;

rule "flush step"
  flush_phase = FlushWalk & flush_next.ok & seg_count[flush_queue] < SegDepth
==>
var q: QueueId; n: NodeId;
begin
  q := flush_queue;
  n := flush_next.id;
  take_node(n, q);
  push_release(q, n);
  if link[n].broken then
    -- nodes beyond a broken link are lost until the audit
    for m: NodeId do
      if node_state[m] = NodeLinked then
        if node_queue[m] = q then
          node_state[m] := NodeLeaked;
          undefine node_queue[m];
        end;
      end;
    end;
    set_none(flush_next);
  else
    flush_next := link[n].next;
  end;
end;

rule "flush end"
  flush_phase = FlushWalk & !flush_next.ok
==>
var q: QueueId;
begin
  q := flush_queue;
  for m: NodeId do
    if node_state[m] = NodeLinked then
      assert node_queue[m] != q "flush left a node linked to the queue";
    end;
  end;
  tail[q].valid := false;
  undefine tail[q].node;
  undefine tail[q].slot;
  undefine tail[q].seen;
  undefine head[q];
  head[q].valid  := false;
  set_none(fresh_head[q]);
  linked_seen[q] := linked[q];
  committed[q]   := linked[q];
  consumed[q]    := linked[q];
  quarantine[q]  := false;
  flush_phase    := FlushIdle;
  undefine flush_queue;
  undefine flush_next;
end;

-- -----------------------------------------------------------------------------
-- Audit: marker through both pipes, mark walk per queue, sweep
-- -----------------------------------------------------------------------------
rule "audit start"
  Recovery & audit_phase = AuditIdle & flush_phase = FlushIdle
  & (forall q: QueueId do !quarantine[q] end)
  & (forall p: QueueId do seg_count[p] < SegDepth end)
==>
var r: SegRec;
begin
  for p: QueueId do
    undefine r;
    r.kind := SegMarker;
    push_seg(p, r);
  end;
  markers     := NumQueues;
  audit_phase := AuditMarker;
  if AuditWaitsForEnqueue then
    audit_wait := enq_count;
  else
    audit_wait := 0;
  end;
  for i: EnqIdx do
    if i < enq_count then enq[i].audit_new := false; end;
  end;
end;

rule "audit marks done"
  audit_phase = AuditMarker & markers = 0 & audit_wait = 0
==>
begin
  audit_phase := AuditMark;
end;

ruleset q: QueueId do
  rule "audit walk"
    audit_phase = AuditMark & !walked[q]
  ==>
  var c: NodeRef; broken: boolean;
  begin
    broken := false;
    if head[q].valid then
      set_node(c, head[q].node);
    else
      c := fresh_head[q];
    end;
    while c.ok & !broken do
      mark[c.id] := true;
      if link[c.id].broken then
        broken := true;
      else
        c := link[c.id].next;
      end;
    end;
    if broken then
      -- the queue goes to flush and this audit ends without a sweep
      quarantine[q] := true;
      for n: NodeId do mark[n] := false; end;
      for r: QueueId do walked[r] := false; end;
      audit_phase := AuditIdle;
    else
      walked[q] := true;
      if forall r: QueueId do walked[r] end then
        audit_phase := AuditSweep;
      end;
    end;
  end;
end;

ruleset n: NodeId do
  rule "audit sweep"
    audit_phase = AuditSweep & !swept[n]
  ==>
  begin
    if node_state[n] != NodeFree & !mark[n] then
      assert node_state[n] = NodeLeaked "sweep frees a node that is in use";
      node_state[n] := NodeFree;
      undefine link[n];
      undefine memory[n];
    end;
    swept[n] := true;
    if forall m: NodeId do swept[m] end then
      for m: NodeId do
        mark[m]  := false;
        swept[m] := false;
      end;
      for r: QueueId do walked[r] := false; end;
      audit_phase := AuditIdle;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "one release per node in flight"
  forall n: NodeId do
    release_count(n) = (node_state[n] = NodeInFlight ? 1 : 0)
  end;

invariant "linked node carries its owner tag"
  forall n: NodeId do
    (node_state[n] = NodeLinked & !isundefined(link[n].owner)) -> link[n].owner = node_queue[n]
  end;

invariant "counts in order"
  forall q: QueueId do
    (linked[q] + SeqMod - consumed[q]) % SeqMod >= (committed[q] + SeqMod - consumed[q]) % SeqMod
  end;

liveness "every node can return to the free list"
  forall n: NodeId do node_state[n] = NodeFree end;
