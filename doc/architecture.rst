=====================================
Cradock-TM Microarchitecture
=====================================

1. Design
=========

Cradock-TM stores packets from two 1,024-bit ingress pipes in a shared buffer of
256-byte buffers, queues them on 16,384 linked lists, and sends them on two 1,024-bit
egress pipes, each serving two ports. The block runs on ``clk_i`` at 384 MHz (2.604 ns)
with one active-low asynchronous reset, ``rst_ni``, synchronized by the integrator.

The buffer is spread over sixteen channels. Build D drives sixteen 256-bit AXI4 master
channels to external memory. Build S places a 1 MiB on-chip bank group behind an AXI4
slave front end on each of the same channel ports. A third size set exists only for
place and route. The build is chosen by its file list, which picks one ``ctm_cfg_pkg``,
so no RTL carries a build switch.

Two ideas are taken from the reference papers. From "Implementing Parallel Packet
Buffering: Part 1" (sections "The PPB Approach" and "Memory Module Selection") comes the
organization: many narrow memories whose total bandwidth is about twice the line rate,
with each new unit of storage written whole into the least-occupied memory that is not
busy. From "Addressing Queuing Bottlenecks at High Speeds" come implicit mapping of list
nodes to buffers and multi-buffer nodes (section 3), the alternate-mark-inversion
boundary mask and the cumulative length per node (section 5.1), scheduling on normalized
lengths (section 5.2), and the bound on stranded buffers (section 6).

2. Storage Format
=================

A node is 2 KiB in one channel and holds eight buffers, called slots. The node
identifier is ``{channel, index}``, and slot ``s`` of a node starts at byte address
``{index, s, 8'h00}`` of its channel. Each buffer is written and read as one AXI4 INCR
burst of one to eight 32-byte beats. Only the last buffer of a packet can be short.

A packet is stored as a 16-byte header followed by its bytes, so byte ``k`` of the
packet is at offset ``k + 16`` of its buffer chain. The header carries the length, the
queue, the ingress port, the ECN mark and a check code. The header is used only as a
check, because every field needed to read and release the packet is held on chip.

A packet occupies consecutive slots of its queue's nodes. When it does not fit in the
tail node it continues at slot 0 of a new node, which may be in any channel. The first
packet of a queue that was empty or drained starts at slot 0 of a new node. Two packets
never share a slot.

Every node has a link entry in on-chip SRAM with SECDED. The entry is rewritten by each
enqueue that touches the node, always before that packet commits. Its fields are listed
in the following table.

============  ===========================================================================
Field         Content
============  ===========================================================================
next          Successor node, valid once slot 7 is used and the queue has continued
owner         Valid bit and queue of the owning queue
ami           Polarity per slot, flipped at each new packet and continued across nodes
fill          Slots used, 0 to 8
cum_bytes     Sum of the lengths of the packets whose first buffer is in this node
cum_cells     Sum of the buffer counts of those packets, a spanning packet counted whole
last_beats    Per slot, beats minus one when the slot is a packet's last buffer
in_port       Per slot, ingress port of the packet whose first buffer is the slot
============  ===========================================================================

The sizes of each configuration are given in the following table.

=====================  ===========  ===========  ===========
Item                   Build D      Build S      PnR
=====================  ===========  ===========  ===========
Queues                 16,384       16,384       1,024
Nodes                  524,288      8,192        16,384
Nodes per channel      32,768       512          1,024
Node identifier        19 bits      13 bits      14 bits
Buffer space           1 GiB        16 MiB       32 MiB
=====================  ===========  ===========  ===========

3. Units
========

Every unit is instantiated once in ``ctm_core``, except ``ctm_ing``, ``ctm_rd`` and
``ctm_egr``, which are instantiated once per pipe. The units are listed in the
following table.

=============  =============================================================================
Unit           Function
=============  =============================================================================
ctm_ing        Stream receive, buffer-aligned staging, packet checks, admission request
ctm_adm        Admission by buffer thresholds and node credits, releases, XOFF and ECN
ctm_bufm       Free nodes per channel, channel choice, free bitmap checks
ctm_qm         Link memory, tail and head state, enqueue and dequeue pipelines
ctm_wr         Write bursts, write response tracking, commit in admission order
ctm_rd         Read bursts, reorder of returns into packet order
ctm_sch        DWRR per port and class, class and port arbitration, port credits, pause
ctm_egr        Header check and strip, egress beats, error EOP, node and packet release
ctm_ras        Error log and interrupt, scrub, quarantine, flush and audit
ctm_csr        APB registers and configuration
=============  =============================================================================

Shared types live in ``ctm_pkg`` and sizes in ``ctm_cfg_pkg``. RAMs sit behind the
``ctm_ram_1r1w`` and ``ctm_ram_1rw`` wrappers, and SECDED behind ``ctm_secded_enc`` and
``ctm_secded_dec``.

4. Ingress and Enqueue
======================

Each ``ctm_ing`` writes its beats into a 512-line staging SRAM of 1,024-bit lines, shifted
by 16 bytes so that two lines hold one buffer. Staging is a circular FIFO per pipe and
every packet starts at an even line. Ingress ``tready`` falls only when staging lacks a
line or initialization has not finished. An errored packet is discarded from staging and
never reaches admission.

Admission is decided once per packet at EOP, when its buffer count is known. ``ctm_adm``
takes up to two EOPs per clock, and pipe 0 is first when both pipes end a packet in the
same clock. This EOP order is kept by every later stage. An admitted packet also reserves
its worst-case node count (its buffers over eight, rounded up, plus one) from node credits
fed by the free count of ``ctm_bufm``, so node allocation never waits for an empty free
list. ``ctm_qm`` returns the whole reservation once the packet's allocations show in the
free count.

The enqueue pipeline of ``ctm_qm`` takes two admitted packets per clock in EOP order. It
reads the tail state, assigns slots, takes new nodes when the tail node is full or the
queue was drained, writes the link entries, adds to the linked count, and issues a write
plan per node touched, tagged with a commit slot. Two packets to one queue in one clock,
and packets to one queue in consecutive clocks, are chained by forwarding the tail state
between pipeline stages.

``ctm_wr`` reads staging in order per pipe and issues one burst per buffer to the
channel of the buffer's node, with at most 16 bursts outstanding per channel. Its commit
reorder buffer retires packets in EOP order once all their write responses have returned
and ``ctm_qm`` signals room for their backlog events, and each retired packet raises its
queue's committed count. A response other than OKAY
poisons the packet, which is still committed and leaves with an error EOP.

``ctm_bufm`` keeps per channel a flop cache of free identifiers, an overflow stack
threaded through the ``next`` fields of free link entries, and a fresh-node watermark, so
reset needs no list walk. Each clock it offers two nodes in different channels, taken
from the channels with the most free nodes that are not busy, using the previous clock's
counts. The free bitmap checks every allocation and free and refuses a double free or an
out-of-range identifier.

Each bitmap word holds the used bits and the audit mark bits of 64 nodes and is stored
with SECDED. A channel's bank has two lanes, each owning one copy of every word, and the
stored word is the exclusive OR of the two copies, so two read-modify-writes complete per
clock. A lane reads its word, decodes both copies in the next stage, and updates the word
in the stage after, forwarding the writes of the four clocks it could not see. Frees keep
their lane. The allocation check, then a sweep step (lane 1 only), then queued marks use
the lanes left over. The audit marks wait in an eight-entry queue per channel, and a
sweep step counts the queued marks of its word as held. The sweep runs one word at a time
per channel, all channels in parallel, and lists the nodes it returns one per clock
through the cache, so it needs no pause in allocation. A lost channel keeps its ready
list and is rebuilt by the next sweep, which also lists the nodes that the bitmap shows
free. The build S bank groups send their SECDED events to the error log through one
source, lowest channel first.

5. Dequeue and Egress
=====================

``ctm_sch`` runs DWRR over the backlogged queues of each port and class, with a per-queue
quantum and deficit. Classes of a port are served by strict priority or by weight. A
class paused by ``pfc_pause_i`` is not eligible. Each pipe alternates between its two
ports and issues at most one dequeue operation per clock, carrying the queue and its
deficit. A port with credits enabled is served only while its credit count is positive.

Each class round is kept as two linked lists per class, with a two-bit round tag on
every element. List A takes newly active queues, tagged with the round in progress, so
they are served once the queues already in that round have had their turn. List B takes
queues back from their responses, at the front while their turn goes on and at the back
when it has ended. The deficit is stored as two words with one writer each: the response
lane writes the result of a service, and the correction lane sums the corrections.
Because the issue reads both and a queue that leaves keeps the correction word, a
correction is never lost, whatever the queue's state when it returns.

Token buckets for every class and port of a pipe are updated every clock in one stage.
The response's charge and wire overhead and the egress correction are registered one
clock ahead, so each bucket update is a four-input add. The pause cap keeps the room
per class as a register. The issue stage compares the deficit with the room and hands
the smaller, and the returns of the previous clock are added in the same stage. Answered
operations wait in a 256-entry RAM FIFO per pipe until their packets have returned their
corrections, which arrive in dequeue order because egress keeps the pipe's order. Each
correction releases part of the oldest operation's charge, bounded by the largest charge
of the packets still to go. The FIFO's free entries gate the issue.

The scheduler registers its configuration once per clock, so a commit of new values by
``ctm_csr`` reaches every stage in the same clock.

The dequeue side of ``ctm_qm`` is split by egress pipe, because a queue's port fixes its
pipe. An operation removes whole committed packets while their charges fit the deficit,
up to eight. The charge of a packet is its buffer count times the cumulative bytes over
the cumulative cells of the node where it starts, formed with a reciprocal table instead
of a divider. For each packet the pipeline emits segment records, one per node touched,
into the pipe's segment FIFO, and the FIFO's credits gate the scheduler. The head link
entry is read again whenever the committed count runs past what the cached copy
describes.

``ctm_rd`` issues one burst per buffer of each data record, with ID ``{pipe, slot}``. Up
to 96 reads are in flight per pipe, and the reorder buffer has 128 slots, so data waiting
for egress does not count as in flight. The reorder buffer is banked by beat and accepts
at least four beats per clock from the channels' skid FIFOs.

``ctm_egr`` frames each packet from its records, strips the header with a fixed 16-byte
shift, and sets ``tkeep`` from the on-chip length. Packets of one pipe never interleave.
After a packet's last beat it returns the exact length minus the charge to ``ctm_sch``
and the buffer count, queue and ingress port to ``ctm_adm``, and it frees every node whose
release record has left.

6. Ownership and Ordering Rules
===============================

The rules below hold at every clock. The Murphi models and the testbench invariant
checkers verify them.

1. Every node is in exactly one state: free, linked to one queue, or in flight between
   the record that carries its release and its free. Every buffer is covered by the
   state of its node.
2. A node is freed only by ``ctm_egr`` once every earlier record of its pipe has left, or
   by the audit sweep. No read or write is then outstanding to it, and no two
   outstanding AXI transactions touch one buffer.
3. Packets of a queue are linked in EOP order and become visible in that order. The
   dequeue never passes the committed count.
4. Each node is released exactly once. When the dequeue moves the head past a node's
   last slot to a successor it has read, the node's last record carries the release.
   When a dequeue leaves the consumed count equal to the linked count, the queue still
   holds a node, and no enqueue of that queue is in flight, the dequeue marks the queue
   drained and sends a release record for the tail node under its own segment credits.
   The next enqueue that sees the mark starts a fresh node. A head parked after the last
   slot waits for the next commit, reads the successor, and releases the parked node with
   a release record. The enqueue pipeline never takes a close operation, and an empty
   queue holds no node.
5. Stranded buffers, which are consumed slots of head nodes and unused slots of tail
   nodes, never exceed 2 x 7 x the number of non-empty queues. A node waiting for its
   release record is in flight, not stranded.
6. Per-queue state is never stalled by a bank conflict. Each RAM copy has one writer
   stream of at most one operation per clock. State is split by egress pipe where the
   pipe fixes the queue, split into per-lane copies combined on read, replicated for
   extra read ports, or built as a 2R2W memory from 1R1W macros with a live-value table
   (the tail state). Operations on one queue in flight are forwarded.

7. Queue Manager Pipelines
==========================

The enqueue and dequeue sides of ``ctm_qm`` share per-queue state under the contract in
the following table. Both sides are built and verified against it.

=====================  ==============================  ==========================================
State                  Writer                          Readers and timing
=====================  ==============================  ==========================================
Tail state             Enqueue, two lanes (2R2W, LVT)  Enqueue tail read, forwarded in flight
Drain epoch            Dequeue drain event             Tail read one clock after the event
Linked count copies    Enqueue lane ``k``, copy ``k``  Dequeue of the queue's pipe
Committed count        Commit lane ``k``, copy ``k``   Dequeue of the queue's pipe
Fresh head table       Linked count copy ``k``         Dequeue, first packet after a drain
Head state             Dequeue of the pipe             Dequeue of the pipe
=====================  ==============================  ==========================================

Copy ``k`` of a count holds the number of broadcasts or commits of the queue that
arrived on lane ``k``, and the count is the sum of the two copies modulo
``2^PktCountWidth``. The ``seq`` field of a broadcast or commit is only checked against
this sum. Each copy is updated by a read-modify-write two clocks after its event, with
the two previous writes forwarded, and a second copy takes the same writes for the
dequeue's read port. Readers add the events of the two clocks before their read and of
every clock after it. A lane copy that is never written stays exact, so a queue whose
traffic always uses lane 0 is counted correctly over any number of packets.

A fresh broadcast on lane ``k`` also flips a toggle kept with copy ``k`` of the linked
count and writes the first node with the new toggle into the fresh head table of lane
``k``. The head state keeps the toggles it last took. A drained head whose queue has a
committed packet takes the node of the lane whose toggle differs. At most one fresh
chain is pending per queue, because a new one needs a drain, which needs the previous
chain consumed. A commit must arrive at least two clocks after the broadcast of its
packet, which the write path always satisfies.

Commits have back-pressure. Every commit can raise a backlog event, and the event
buffer of each pipe holds 16 coalesced events and sends one per clock. ``ctm_qm``
raises ``commit_ready_o`` one clock after both buffers have at least 8 free entries,
which covers the two commits per clock that can still arrive from the reorder buffer
over the three clocks from the measurement to the commit. Two commits per clock pass
while there is room. A sustained stream of two commits per clock to distinct queues of
one pipe is held to the one event per clock that the pipe can send.

An enqueue is in flight from its tail read up to and including its linked-count
broadcast, and the enqueue side lists every such enqueue each clock. The dequeue decides
that a queue is drained in clock ``t`` only if its consumed count equals the newest
linked count, counting every broadcast up to clock ``t - 1``, and no in-flight enqueue
names the queue in clock ``t``. A tail read in clock ``t + 1`` or later sees the new
epoch and starts a fresh node, so no enqueue can append to a node that has been
released.

8. Budgets
==========

Line-rate demand at 400 Gb/s with 20 bytes of wire overhead per frame is given in the
following table. The memory gives 0.75 beats per clock per channel, 12 beats per clock in
all.

==========  ========  =======  =====  ==========  =============  =======================
Frame       Stored    Buffers  Beats  Frames/clk  Write beats    Reads in flight per
                                                  per clock      pipe at 300 clocks
==========  ========  =======  =====  ==========  =============  =======================
64 B        80 B      1        3      1.550       4.65           232
65 B        81 B      1        3      1.532       4.60           230
257 B       273 B     2        9      0.470       4.23           141
1,500 B     1,516 B   6        48     0.086       4.11           77 to 95
9,216 B     9,232 B   37       289    0.014       4.07           78 to 95
==========  ========  =======  =====  ==========  =============  =======================

Reads equal writes, so the memory carries at most 9.3 of its 12 beats per clock. With 96
reads in flight per pipe and 300 clocks of read latency, a pipe completes at most 0.32
buffer reads per clock. Build D is therefore bounded at about 41 Gb/s per port for 64-byte
and 65-byte frames and 68 Gb/s for 257-byte frames. Build S, whose read latency is a few
clocks, must reach line rate at every size.

The per-queue state and its operations per clock at line rate are listed in the following
table.

=================================  ==========================================  =========================
State                              Writers per clock                           Readers per clock
=================================  ==========================================  =========================
Tail state                         2 enqueues                                  2 enqueues
Linked and committed counts        2 enqueues, 2 commits                       2 dequeues
Head state and drain epoch         1 dequeue per pipe                          1 dequeue per pipe,
                                                                               2 enqueues (epoch)
Depth per ingress port             2 admissions, 1 release per pipe, flush     2 admissions
Deficit and quantum                1 dequeue and 1 correction per pipe         1 dequeue per pipe
Counters                           1 copy per ingress pipe                     APB, summed
=================================  ==========================================  =========================

With shallow queues every 64-byte packet allocates and frees a node, so ``ctm_bufm``
handles two allocations and two frees per clock. Link memory is banked by channel, one
1R1W bank per channel with a request queue per bank, and carries about two writes and two
reads per clock. Scrub, audit, flush and free-stack traffic use idle bank slots.

Back-pressure runs from the memory channels through ``ctm_wr`` to staging and ingress
``tready``, and from egress ``tready`` through the reorder buffer and the segment credits
to the scheduler. Neither path waits on the other, so a full buffer cannot deadlock.

Every stage holds at most about two 32-bit adder delays (1.1 ns each at the slow corner)
or one 16x16 multiply (1.5 ns). SRAM outputs are registered before use, SECDED decode has
its own stage, and the channel choice, the reciprocal multiply and the class arbitration
are pipelined.

9. Admission
============

Depths are counted in buffers, per queue and per ingress port, so that a flush returns
each group's charge exactly. A lossy packet is admitted when the queue's depth plus the
packet stays within the larger of its reserved minimum and alpha times the free shared
space, and when the available node credits cover its reservation plus the node reserve.
Alpha is a power of two per port and class. Free shared space is the smaller of the free
buffers and eight times the unreserved free nodes.

Headroom, XOFF and XON hysteresis, the node watermark and ECN marking are defined by the
architecture but not built in this release. Lossless packets use the shared test until
then, and ``pfc_xoff_o`` stays low.

10. Errors and Recovery
=======================

10.1 SECDED and scrub
---------------------

A single-bit error in a SECDED RAM is corrected on read and logged. The scrubber writes
the corrected word back through the owner's write port and drops the write if the owner
wrote that word after the scrub read. It reads one link entry per ScrubInterval in node
order, in idle bank slots. A double-bit error found on a queue's own state (a link entry
read by a dequeue, flush or walk, the tail state, the drain epoch or the head state) is
passed from ``ctm_qm`` as a quarantine cause with its queue. Causes of both dequeue pipes
and the tail RAMs are merged onto one stream with a two-entry queue per source, and a
cause that finds its queue full is counted as a lost event.

10.2 Quarantine
---------------

``ctm_ras`` keeps the quarantine table of six entries and a queue of pending actions. A
new cause either takes a free entry or, with the table full, is refused, and both cases
queue an action. An action sends the queue's quarantine to ``ctm_adm`` (which takes one
per clock) and a quarantine op to the dequeue of the queue's pipe. The op sets the
``quar`` bit of the head state, so every later dequeue of the queue answers empty and
the scheduler drops the queue from its round. A fault found by the dequeue itself also
sets ``broken`` at once, before the op arrives.

Containment ops share the lookup port of the dequeue with scheduler ops and go first. An
op waits while its queue has any op in flight, so ops of one queue never overlap, and it
passes the lookup, prepare and executor stages like a scheduler op. Its result returns
to ``ctm_ras`` instead of the scheduler. An op offered to a pipe stays offered until it
is taken, and the offers of the quarantine logic and the audit are arbitrated on that
rule.

10.3 Flush
----------

One flush runs at a time, for table entries in quarantine order or for a whole port. It
starts with a fence that replaces knowledge of the admission pipeline. The engine waits
16 clocks in which the enqueue accepts packets, so every decision made before the
quarantine has reached the enqueue FIFO, then waits until as many packets have left that
FIFO as it held. From then on every packet of the queue admitted before the quarantine
is visible to the executor, as an enqueue in flight or as a linked count.

The flush op walks the chain in the executor like a dequeue with an unbounded deficit.
It reads successor entries through the normal read path and checks each owner tag, but
sends no data record. Each record that would have released a node becomes a release
record, and the last packet drains the queue, which releases the tail node and advances
the drain epoch. The records go through the segment FIFO under its credits, behind every
record issued before, so a node is freed only after the reads already issued for it.
When the queue still has commits or enqueues outstanding, the op stops at the committed
count and reports incomplete. The engine issues it again after 64 clocks, and the next
op continues from where the last one stopped. A walk that reaches a bad entry marks the
queue ``broken``, and the next flush op only sets the consumed count to the committed
count and drains the queue, so nothing from the break on is released.

A completed flush ends with a marker record. ``ctm_egr`` puts markers in its free queue,
so a marker leaves only after every packet before it has sent its last beat and every
free before it has reached ``ctm_bufm``. ``ctm_ras`` then returns the queue's charge to
``ctm_adm`` and sets the entry's flushed bit. A port flush quarantines every queue of the
port at admission, runs the fence once, issues flush ops with at most eight results or
markers outstanding, repeats the pass while any queue was incomplete, and finally
releases every queue at the dequeue and at admission.

10.4 Audit
----------

The audit sequencer in ``ctm_ras`` starts only when no flush runs or waits, and a flush
waits while an audit runs (DR-10). At the start it pulses ``audit_start`` to
``ctm_bufm``, which clears the marks and marks its own allocations from then on. A
marker op on each pipe then passes through egress, so every node released before the
start has been freed. Two counter fences follow. The first waits for as many linked-count
broadcasts as enqueues were between their tail read and their broadcast at the start,
which the enqueue issues in order. The second waits for as many commits as packets were
linked and not committed, which retire in the same order. After both, every node taken
before the start belongs to a committed packet.

Each queue is then walked once by a walk op, one offer per pipe every four clocks and at
most two in flight. The walk steps through the committed packets in the executor without
records and marks the head node and every successor as its entry arrives. A bad entry
ends the walk and is reported as a cause. The head state written back is the one loaded,
so the walk changes nothing. Every record that releases a node while the audit runs also
marks it. Walk marks use mark ports 0 and 1 and release marks ports 2 and 3. A conflict
reported by ``ctm_bufm`` is matched against the last 16 walk marks of each pipe, and the
queue whose walk marked the node is quarantined. When every walk has answered, the
sweep is started, and its returned count is kept for AuditRet.

A walk holds the executor of its pipe for the length of the queue's chain, about one link
read per node, so dequeues of the other queues of that pipe wait meanwhile.

11. Reset and Initialization
============================

While ``rst_ni`` is low, all control state holds its reset value and every output is
idle. After reset, queue state, bitmaps, scheduler state and counters are cleared by a
sweep of at most 4,096 clocks, all banks in parallel. Until it ends, ingress ``tready``
is low and APB accesses to RAM-backed registers are held. Flop registers answer at once.

12. RAMs
========

The main RAMs of build D are listed in the following table. Every array over 4,096 bits
is a wrapper instance that maps to macros.

=======================  =======================================  =================================
RAM                      Size                                     Organization
=======================  =======================================  =================================
Link memory              16 banks of 32K x about 115 bits         1R1W per bank, SECDED
Tail state               16K x about 110 bits                     2R2W from 1R1W copies and a
                                                                  live-value table, SECDED
Head state               2 x 8K x about 155 bits                  1R1W per pipe, SECDED
Free and mark bitmaps    16 banks of 4 x 512 x 137 bits           1R1W, two copies replicated per
                                                                  lane, SECDED
Ingress staging          2 x 512 x 1,024 bits                     1R1W
Reorder buffer           2 x 128 slots x 8 beats x 256 bits       8 banks by beat
Scheduler, admission     16K entries each                         Split and replicated per rule 6
=======================  =======================================  =================================

13. Synthesis
=============

``make synth`` synthesizes builds D, S and PnR with the synthesis step of the OpenROAD
flow for ASAP7 and times each netlist with OpenSTA. Yosys reads the RTL through
``read_slang`` with ``CTM_RAM_MACROS`` defined and maps it with the flow's area script
against the slow-corner libraries (RVT, SS, 0.63 V, 100 C). The boundary of every unit
instance is kept, so that cells, area and paths can be given per unit. The flow
configuration, constraints, macro list and timing script are kept in ``syn/``, and
``scripts/synth.sh`` runs them into ``build/synth`` unless ``SYNTH_RUN`` names another
folder.

The constraints hold one clock of 2,604 ps on ``clk_i`` with 50 ps of uncertainty. Every
data input and output carries a maximum delay of 521 ps (a fifth of the period) and a
minimum delay of 20 ps, and no path starts at ``rst_ni``. The reset trees are built
during layout, so recovery and removal checks on asynchronous reset pins are left out
and only data pins are timed. The netlist is not placed, so wires add no load beyond pin
capacitance and high-fanout nets carry only the buffers that the mapper inserts.

13.1 RAM Mapping
----------------

An array of more than 4,096 bits in ``ctm_ram_1r1w`` or ``ctm_ram_1rw`` is tiled from
platform macros when ``CTM_RAM_MACROS`` is defined. Without it, as in simulation, lint
and ``make elab``, the wrappers infer the array. The wrapper takes the macro of least
total area from its own table, places depth in rows and width in columns, enables one
row per access and ties unused data bits to zero. A register holds the row of the last
read and selects the output, so the read data holds between reads as in the inferred
array. The macros are the following:

* ``ctm_ram_1r1w`` maps to ``fakeregfile`` (32x46, 64x64 or 128x64), which is 1R1W.
  Both of its clocks are ``clk_i``, and its write mask is tied to all ones because the
  wrapper writes whole words.
* ``ctm_ram_1rw`` maps to ``fakeram7`` (64x28, 256x32, 128x64, 2048x39 or 256x256),
  which is one-port with no write mask.

The platform's Verilog models do not match these macros (its register file model has one
port, and its RAM model ORs the write data into the word), so ``syn/models`` holds
models with the behaviour the wrappers rely on. A register file read of the
address written on the same edge returns the old word, and a single-port output holds
through writes and idle clocks. ``make unit T=ram_macro`` runs both wrappers, tiled from
these models, against a reference model for seven shapes.

What each RAM of the present RTL becomes is given in the following table. An entry
reads as instances x words x bits, then rows x columns of tiles. ``rf`` is
``fakeregfile`` and ``ram`` is ``fakeram7``, and flops means that the array holds 4,096
bits or fewer.

=============================  ===========  ======================  ====================  ====================
RAM                            Macro        Build D                 Build S               Build PnR
=============================  ===========  ======================  ====================  ====================
Ingress staging                rf 128x64    2 x 512x1024: 4x16      2 x 512x1024: 4x16    2 x 512x1024: 4x16
Write data                     rf 32x46     16 x 16x1024: 1x23      16 x 16x1024: 1x23    16 x 16x1024: 1x23
Write commit records           rf 128x64    4 x 256x59: 2x1         4 x 256x47: 2x1       4 x 256x45: 2x1
Link memory                    rf 128x64    16 x 32,768x120: 256x2  16 x 512x114: 4x2     16 x 1,024x111: 8x2
Tail state                     rf 128x64    16 x 4,096x134: 32x3    16 x 4,096x121: 32x2  4 x 1,024x123: 8x2
Tail state tags                rf 128x64    8 x 4,096x4: 32x1       8 x 4,096x4: 32x1     flops
Drain epochs                   rf 128x64    8 x 4,096x6: 32x1       8 x 4,096x6: 32x1     flops
Head state                     rf 128x64    4 x 4,096x187: 32x3     4 x 4,096x163: 32x3   4 x 256x167: 2x3
Linked counts, read copy       rf 128x64    8 x 4,096x23: 32x1      8 x 4,096x17: 32x1    8 x 256x18: 2x1
Linked counts, update copy     rf 128x64    8 x 4,096x24: 32x1      8 x 4,096x18: 32x1    8 x 256x19: 2x1
Committed counts, read copy    rf 128x64    8 x 4,096x23: 32x1      8 x 4,096x17: 32x1    8 x 256x18: 2x1
Committed counts, update copy  rf 128x64    8 x 4,096x23: 32x1      8 x 4,096x17: 32x1    8 x 256x18: 2x1
Fresh-head flags               rf 128x64    8 x 4,096x20: 32x1      8 x 4,096x14: 32x1    flops
Admission charge owners        rf 128x64    8 x 4,096x309: 32x5     8 x 4,096x230: 32x4   2 x 1,024x243: 8x4
Admission charge words         rf 128x64    8 x 4,096x309: 32x5     8 x 4,096x230: 32x4   4 x 512x243: 4x4
Admission charge totals        rf 128x64    16 x 4,096x29: 32x1     16 x 4,096x23: 32x1   4 x 1,024x24: 8x1
Admission release owners       rf 128x64    4 x 4,096x309: 32x5     4 x 4,096x230: 32x4   2 x 512x243: 4x4
Admission release totals       rf 128x64    8 x 4,096x29: 32x1      8 x 4,096x23: 32x1    4 x 512x24: 4x1
Quarantine flags               rf 128x64    8 x 4,096x4: 32x1       8 x 4,096x4: 32x1     flops
Free bitmaps                   rf 128x64    64 x 512x137: 4x3       flops                 flops
Scheduler deficit at issue     rf 128x64    4 x 4,096x20: 32x1      4 x 4,096x20: 32x1    4 x 256x20: 2x1
Scheduler deficit corrections  rf 128x64    4 x 4,096x20: 32x1      4 x 4,096x20: 32x1    4 x 256x20: 2x1
Scheduler queue state          rf 128x64    4 x 4,096x20: 32x1      4 x 4,096x20: 32x1    4 x 256x20: 2x1
Scheduler quanta               rf 128x64    4 x 4,096x18: 32x1      4 x 4,096x18: 32x1    4 x 256x18: 2x1
Scheduler list A links         rf 128x64    2 x 8,192x14: 64x1      2 x 8,192x14: 64x1    2 x 512x10: 4x1
Scheduler list B links         rf 128x64    2 x 8,192x14: 64x1      2 x 8,192x14: 64x1    2 x 512x10: 4x1
Scheduler pause cap releases   rf 128x64    2 x 256x24: 2x1         2 x 256x24: 2x1       2 x 256x24: 2x1
Read reorder banks             rf 128x64    16 x 128x256: 1x4       16 x 128x256: 1x4     16 x 128x256: 1x4
Read reorder records           rf 128x64    2 x 128x43: 1x1         2 x 128x37: 1x1       2 x 128x34: 1x1
Read record queue              rf 128x64    2 x 256x73: 2x2         2 x 256x67: 2x2       2 x 256x64: 2x1
Build S bank groups            ram 2048x39  none                    64 x 8,192x266: 4x7   64 x 16,384x266: 8x7
=============================  ===========  ======================  ====================  ====================

FIFOs and the charge tables stay in flops in every build. In build D the link memory
needs a 256-to-1 read multiplexer per bit after the macros, because the deepest 1R1W
macro of the platform has 128 words. A two-port SRAM of 32K words would remove it.

13.2 Results
------------

The figures measured by ``make synth`` for each build are given in the following table.
Area includes the macros at their library area, and a failing endpoint is a register or
macro input with negative setup slack at the slow corner. Run time and memory are those
of the flow's synthesis step.

========  ==========  ==========  ======  ===========  ==========  ==================
Build     Cells       Area (mm2)  Macros  Worst slack  Failing     Run time, peak
                                          (ps)         endpoints   memory
========  ==========  ==========  ======  ===========  ==========  ==================
D         3,329,871   4.44        15,042  -26,350      366,251     30 min, 9.6 GiB
S         2,623,186   7.97        8,002   -22,181      190,313     25 min, 7.3 GiB
PnR       2,672,072   12.60       4,710   -1,466       24,644      25 min, 7.0 GiB
========  ==========  ==========  ======  ===========  ==========  ==================

The cells, area in thousands of um2 and worst setup slack of each unit are given in the
following table. A unit's figures cover all its instances and submodules, the RAM wrappers
included, and its slack is that of the worst path that ends in it.

=================  =========  =======  =======  =======  =======  =======  =========  ========  =========
Unit               Cells D    Area D   Slack D  Cells S  Area S   Slack S  Cells PnR  Area PnR  Slack PnR
=================  =========  =======  =======  =======  =======  =======  =========  ========  =========
``ctm_ing``        92,891     47.3     -799     92,674   47.3     -785     92,397     47.3      -758
``ctm_adm``        176,693    441.3    -12,132  134,775  436.9    -12,132  34,856     30.7      291
``ctm_bufm``       293,244    104.5    -326     383,735  51.9     -225     594,186    80.2      -253
``ctm_qm``         1,776,356  3,463.1  -26,350  665,014  993.2    -22,181  727,624    207.1     -113
``ctm_wr``         163,312    51.9     -2,517   158,594  51.1     -2,508   158,197    51.1      765
``ctm_sch``        342,548    254.4    -5,471   342,496  254.4    -5,563   86,531     24.3      -654
``ctm_rd``         384,131    68.4     12       372,526  67.1     247      374,389    66.1      224
``ctm_egr``        55,137     7.9      1,261    53,092   7.5      1,101    52,917     7.5       1,126
``ctm_csr``        15,830     2.3      1,296    15,524   2.2      1,304    17,832     2.6       1,318
``ctm_ras``        27,468     3.4      146      24,666   2.9      49       28,168     3.0       84
``ctm_sram_chan``  none                         378,241  6,055.6  -153     503,082    12,081.1  -1,466
Core glue          2,099      0.2      1,913    1,849    0.2      2,190    1,893      0.2       2,186
Top and ports      162        0.0      875      0        0.0      843      0          0.0       856
=================  =========  =======  =======  =======  =======  =======  =========  ========  =========

Most failing endpoints are macro inputs (351,296 of 366,251 in build D, 173,456 of
190,313 in build S, 13,134 of 24,644 in build PnR). Synthesis maps each kept module
alone and assumes one standard load on each output, so it buffers neither the 5 fF macro
inputs, which a tiled RAM of 32 rows puts on one net 32 times or more, nor a net that
fans out inside the next unit. Those nets reach slews of several nanoseconds, which
layout buffering is expected to remove, and no layout has run yet. Of the paths traced,
one fails on logic depth alone, from the link bank counts of ``ctm_qm`` to the free node
total of ``ctm_bufm``. The known issues of the verification plan list the worst path of
every unit, with its cause where it was traced.
