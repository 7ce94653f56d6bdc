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
``{index, s, 8'h00}`` of its channel. Each buffer is written as one AXI4 INCR burst of
one to eight 32-byte beats. The buffers of a packet that lie in consecutive slots of one
node are read as one INCR burst of up to 64 beats, and in build D up to three packets of
one buffer each in consecutive slots can share one burst (section 8.4). Only the last
buffer of a packet can be short.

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
ctm_csr        APB registers, shadowed configuration and commit
ctm_cnt        Per-queue enqueue, drop and ECN mark counters
=============  =============================================================================

Shared types live in ``ctm_pkg`` and sizes in ``ctm_cfg_pkg``. RAMs sit behind the
``ctm_ram_1r1w`` and ``ctm_ram_1rw`` wrappers, and SECDED behind ``ctm_secded_enc`` and
``ctm_secded_dec``.

4. Ingress and Enqueue
======================

Each ``ctm_ing`` writes its beats into a 512-line staging SRAM of 1,024-bit lines, shifted
by 16 bytes so that two lines hold one buffer. Staging is a circular FIFO per pipe and
every packet starts at an even line. Ingress ``tready`` falls when staging lacks a line,
before initialization has finished, for a tail-line write (interface specification,
section 4.1), and on both pipes while either pipe's admission request waits for
``enq_ready_o``. An errored packet is discarded from staging and never reaches admission.

Admission is decided once per packet at EOP, when its buffer count is known. The request
leaves ``ctm_ing`` in the clock after the last beat, or later by the clocks it waits for
``enq_ready_o``. Because that wait stops both pipes, requests reach ``ctm_adm`` in
last-beat order, up to two per clock, and pipe 0 is first when both pipes end a packet
in the same clock. This EOP order is kept by every later stage. An admitted packet also reserves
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
channel of the buffer's node, with at most 16 bursts outstanding per channel. The W FIFO
of each channel holds 32 staging lines, two nodes, because the memory drains a node in 85
to 170 clocks and a node that waits for room stops the staging read of its whole pipe. A
channel is reported busy to ``ctm_bufm`` while it has room for less than one node (16
lines), holds 12 bursts outstanding or has 14 addresses queued. The commit
reorder buffer retires packets in EOP order once all their write responses have returned
and ``ctm_qm`` signals room for their backlog events, and each retired packet raises its
queue's committed count. A response other than OKAY poisons the packet, which is still
committed and leaves with an error EOP. A staging line read with a double error poisons
its packet in the same way, through the same per-tag flag, and only the write response
case is logged by ``ctm_wr`` (code 6) because ``ctm_ing`` logs the check-bit error
(code 2). The flag is set three clocks after the grant of the packet's first burst at the
earliest and before any response of the burst that carries the line, so it is always in
place when the packet retires.

The poison reaches egress through one bit per buffer slot, eight per node, coded with
SECDED to 13 bits. The bits are held in three copies of 16 banks, one bank per channel.
``ctm_wr_poison`` holds the master copy, whose read port serves only the read-modify-write
of a set, and each egress pipe holds a copy whose read port serves only its own lookups.
Every copy takes the same writes from one bus with three lanes. Lanes 0 and 1 clear a
node two clocks after ``ctm_qm`` takes it from ``ctm_bufm``, so a node freed by a flush, a
quarantine or an audit sweep carries no stale bit into its next use, and no copy needs
clearing at reset. Lane 2 carries a set. A poisoned packet retires only as the first of
the two tags of a clock. While it waits, the ROB reads its first buffer from the
information banks, whose read port is idle because nothing retires, and hands it to the
set engine. The set is read, merged, encoded and put on the bus in a clock in which no
clear writes its bank, and the packet retires in the clock after. The allocator never
offers one channel in two clocks running, so a set waits at most one clock for its bank
and a poisoned packet retires six clocks later than an unpoisoned one would, or seven
when a clear holds its bank. Other packets are never held, and
packets held by a paused class hold nothing. A double error in the master word marks all
eight slots of the node.

``ctm_egr`` takes each record into a one-record stage, in which a packet's first record
reads the bit of its first buffer from the pipe's own copy. The read data holds until the
next read, which is only issued when the record moves on, so the stage keeps one record
per clock. A single-bit error is corrected and logged with code 1. A double error sends
the packet with an error EOP and logs code 2.

``ctm_bufm`` keeps per channel a flop cache of free identifiers, an on-chip stack of up
to 2,048 identifiers with SECDED (every node of a channel in build S), an overflow stack
threaded through the ``next`` fields of free link entries, and a fresh-node watermark, so
reset needs no list walk. The cache spills to and refills from the on-chip stack in every
channel at once, one node per clock each. A stack write is registered before it reaches
the RAM, and a pop in the next clock takes the word from that register. Link memory is
used only past the on-chip stack. The overflow stack of channel ``c`` is threaded through
link bank ``c`` and reached through stack port ``c mod 2`` of ``ctm_qm``. Each of the two
ports takes one spill or pop per clock for its eight channels, and the ports never address
one bank in the same clock. Each port grants its channels' spill and refill requests round
robin into a register, and the granted channel spills or refills in the next clock if it
still requests then. A link-memory stack operation therefore starts one clock after its
request, and no cache count waits on another channel's request. A channel keeps one pop in
flight, so past the on-chip stack it refills at most one node every six clocks (the grant,
the request register, the three-clock link read and the update of its top). Over twelve
channels a drain past the on-chip stacks frees 1.95 nodes per clock and allocation from
the link-memory stacks takes 2.00 per clock, against the 1.55 per clock of 64-byte line
rate (``make unit T=bufm_rate_d``). A drain of 64-byte one-frame queues past the on-chip
stacks of six channels runs at about 1.37 packets per clock, bound by the read path. Its
frees kept each stack port busy in 68 % of clocks, no cache count rose above 23, and
``free_ready_o`` stayed high in every clock, so the stacks held back no free
(``dv/top/run.sh D stack_rate_64 1``, counted by probes added to a copy of the testbench).
A copy of the design with on-chip stacks four times deeper sends nothing to link memory in
that run and gives the same windows, packet counts and rates, so the 1.49 and 1.32 % that
ports 0 and 1 lose there between the two windows do not come from the stacks. Each clock
the unit offers two nodes in different channels, taken from the channels with the most
free nodes that are not busy, using the previous clock's counts. The free bitmap checks
every allocation and free and refuses a double free or an out-of-range identifier.

The free count is kept as a running total. The takes of a clock and each channel's list
changes are registered first and added to the total in the next clock, so a take shows
in ``free_nodes_o`` in the second clock after it. ``ctm_qm`` returns a packet's node
reservation two clocks after its last take, and ``ctm_adm`` registers both the same
number of times, so the credits never count a taken node as free.

Each bitmap word holds the used bits and the audit mark bits of 64 nodes and is stored
with SECDED. A channel's bank has two lanes, each owning one copy of every word, and the
stored word is the exclusive OR of the two copies, so two read-modify-writes complete per
clock. A lane reads its word, decodes both copies in the next stage, and updates the word
in the stage after, forwarding the writes of the four clocks it could not see. Frees keep
their lane. The allocation check, then a sweep step (lane 1 only), then queued marks, and
last a scrub peek use the lanes left over. A peek reads a word without writing it and
returns its used bits, with the nodes held for allocation shown free. The audit marks
wait in an eight-entry ``ctm_evt_queue`` per channel that shows every entry and gives up
to two per clock. A sweep step keeps the nodes of its word with a queued mark from
release, but a rebuild still lists such a node when its used bit is clear, because the
mark may be stray (its node freed after the walk read it). A mark is made quiet when a
free of its node arrives with it or while it waits, and the marks of the unit's own
takes are always quiet. A free past the channel's fresh watermark does not
make a mark quiet, because the bitmap refuses it. A quiet mark still sets its mark bit
but reports no conflict, because its node was allocated when the mark was sent. The sweep
runs one word at a time per channel, all channels in parallel, and lists the nodes it
returns one per clock through the cache, so it needs no pause in allocation. A lost
channel keeps its ready list and is rebuilt by the next sweep, which also lists the nodes
that the bitmap shows free. A node of the channel already shown in an allocation slot
stays shown until it is taken. A bitmap word with a double-bit error loses its channel in
the same way, and the sweep that rebuilds the channel rewrites the word from the audit's
marks (section 10.4). The build S bank groups send their SECDED events to the error
log through one source, lowest channel first.

The audit ports of ``ctm_bufm`` are listed in the following table. Inputs are registered
on entry, so each takes effect one clock after it is driven.

===========================  ===  ==========================================================
Port                         Dir  Use
===========================  ===  ==========================================================
``audit_start_i``            in   Pulse. Clears every mark; takes from the next clock on are
                                  marked until the sweep ends
``audit_mark_valid_i[3:0]``  in   Marks of reachable nodes, any channels, four per clock
``audit_mark_node_i[3:0]``   in   Node of each mark
``audit_sweep_i``            in   Pulse after the last mark. Starts the sweep in every
                                  channel
``audit_busy_o``             out  High from the start pulse to the end of the sweep
``audit_sweep_done_o``       out  One-clock pulse when every channel has listed its returns
``audit_returned_o``         out  Nodes listed by the last sweep, valid with the done pulse
``audit_conflict_valid_o``   out  A mark found its node free in the bitmap
``audit_conflict_node_o``    out  That node, one report per clock, lowest channel first
===========================  ===  ==========================================================

The scrubber reads bitmap words through the peek ports in the following table. A peek
waits while its channel has no idle lane, and answers return in request order four clocks
after acceptance, because every channel has the same pipeline.

===========================  ===  ==========================================================
Port                         Dir  Use
===========================  ===  ==========================================================
``peek_valid_i``             in   Request for one word, held until accepted
``peek_node_i``              in   First node of the word (bits 5:0 zero)
``peek_ready_o``             out  Accepted in this clock
``peek_rsp_valid_o``         out  Answer of the oldest accepted peek
``peek_used_o[63:0]``        out  Used bits of the word, one per node. Held nodes read 0,
                                  and a word with a double-bit error reads all zeros
``peek_error_o``             out  The word of this answer has a double-bit error
===========================  ===  ==========================================================

5. Dequeue and Egress
=====================

``ctm_sch`` runs DWRR over the backlogged queues of each port and class, with a per-queue
quantum and deficit. Classes of a port are served by strict priority or by weight. A
class paused by ``pfc_pause_i`` is not eligible. Each pipe alternates between its two
ports and issues at most one dequeue operation per clock, carrying the queue and its
deficit. A port with credits enabled keeps a signed balance of wire bytes in use and is
served only while the balance is below 64 bytes per credit of PortCredit. A service
reserves its handed deficit plus 640 bytes at issue, its response replaces that with its
charge plus 20 bytes per packet, each packet's correction from egress is added, and
each credit pulse takes off 64 bytes. Responses, corrections and pulses are summed into
one register per port a clock ahead, so the balance update is a four-input add
(interface specification, section 5.3).

Each class round is kept as two linked lists per class, with a two-bit round tag on
every element. List A takes newly active queues, tagged with the round in progress, so
they are served once the queues already in that round have had their turn. List B takes
queues back from their responses, at the front while their turn goes on and at the back
when it has ended. Whether a response pushes to the front is decided in the clock before
the push from the round of that clock, and registered as a mask of classes, so a
selection never waits for the push logic. Every push writes a successor word, so the
write enable of the successor RAM does not wait for the pop either. A push into an empty
list, or into a list whose only element is popped in the same clock, writes the word of
a queue outside the list, which is written again before it can be read. The deficit is stored as two words with one writer each: the response
lane writes the result of a service, and the correction lane sums the corrections.
Because the issue reads both and a queue that leaves keeps the correction word, a
correction is never lost, whatever the queue's state when it returns.

Token buckets for every class and port of a pipe are updated every clock in one stage,
and a service is charged to them when it is issued (section 5.2). The pause cap keeps the room
per class as a register. The issue stage compares the deficit with the room and hands
the smaller, and the returns of the previous clock are added in the same stage. Answered
operations wait in a 256-entry RAM FIFO per pipe until their packets have returned their
corrections. Corrections arrive in dequeue order because egress keeps the pipe's order,
and responses arrive in issue order, which is the same order. The first packets of a
long service often leave egress before its response returns, so every correction is
first counted, and the count is matched to the oldest answered operation one packet per
clock. A correction that returns before its own response therefore waits in the count
until that operation's entry reaches the head, and is never taken by another operation.
Each matched packet releases part of the operation's charge, bounded by the largest
charge of the packets still to go. The FIFO's free entries gate the issue.

A class is selected in clock ``s`` and takes its room at issue in ``s + 3``. Selection
reads a flag per class that is registered from the room after each take, so the take
of clock ``s + 3`` is first seen by the selection of ``s + 4``. Two rules keep a class
whose room another service has just taken from being served:

* A class is not selected while two of its selections fall in the three clocks before,
  because their takes are not yet in the flag. Pops of one list are at least two clocks
  apart. A class can pop in consecutive clocks, from list B and then list A, when the
  first pop takes the last element of its list. The rule applies in that case too, and
  it never blocks a class selected every other clock.
* The issue stage reads the flag again. A service whose class has less than 9,472 bytes
  of room is not issued. Its list element, with its round tag and mode, goes into a
  four-entry cancel FIFO and is pushed back to the front of list B, one element per
  clock from the next clock on.

The list B push port serves the cancel FIFO first. A response that would push to list B
while the cancel FIFO or the four-entry defer FIFO holds an entry is written to the
defer FIFO instead. Once the cancel FIFO is empty, the defer FIFO pushes one entry per
clock in order, and a response push that arrives meanwhile joins its tail, so it
shrinks only in clocks with no response push to list B. Selection stops while either
FIFO holds an entry. A class with a deferred push is shown to selection as backlogged and
still loading, so it neither moves to the next round nor gives up its balance at a new
class round.

A service held back at issue was selected behind an older service of its class that
took the room. No younger selection of its class is in the issue stages. When the older
service was selected one or two clocks before the held-back one, the first rule holds
the class, and when it was selected three clocks before, the room flag already holds its
take. The held-back element therefore goes back to its own place, ahead of the queues
behind it. The older
service's response returns after the element has entered the cancel FIFO, so its front
push is deferred behind the element's push and the older queue's turn goes on first.
Assertion ``sch_no_front_push_over_cancel`` checks that no response pushes to the front
of a class with an element in the cancel FIFO. The in-flight count of the element's
round is released at its push, so the class never moves to the next round with the
element outside its lists.

A held-back selection is not undone in the class round robin, the port alternation or
the shaper selection windows, because it was a selection (interface specification,
section 5.3).

The scheduler registers its configuration once per clock, so a commit of new values by
``ctm_csr`` reaches every stage in the same clock.

The dequeue side of ``ctm_qm`` is split by egress pipe, because a queue's port fixes its
pipe. An operation removes whole committed packets while their charges fit the deficit,
up to 32. The charge of a packet is its buffer count times the cumulative bytes over
the cumulative cells of the node where it starts, formed with a reciprocal table instead
of a divider. For each packet the pipeline emits segment records, one per node touched,
into the pipe's segment FIFO, and the FIFO's credits gate the scheduler. The head link
entry is read again whenever the committed count runs past what the cached copy
describes.

``ctm_rd`` reads each data record with one AXI4 INCR burst, or in build D up to three
records of consecutive slots of one node, each a whole packet of one buffer, with one
burst (section 8.4). A data
record covers consecutive slots of one node for one packet, so a burst never crosses a
node and is at most 64 beats long, and a 1,500-byte packet costs one or two bursts
instead of six. Reorder slots are allocated one buffer per clock in record order, and a
burst is queued to its channel in the clock after its last slot is allocated, or later
while a record may still join it. The slots of one record are consecutive, but in build D
the records of one burst need not be, because records of other nodes may take slots
between them. Each returning beat finds its buffer and beat index from its position in
the burst, and its slot from the slot of its record, which the burst's queue and table
entries carry.

Every channel issues from its own queue of 16 bursts, independently of the other
channels, so a channel that waits on the memory holds back only its own bursts. Later
records to other channels are allocated and issued behind it. Allocation stops only when
the reorder buffer lacks a slot or when the queue of the next record's channel holds 16
bursts, whatever the channel's table of outstanding bursts holds. The bursts of a queue's
next node go to that node's channel as soon as they are allocated, so they overlap the
bursts of the current node and a single queue is not limited to the bandwidth of one
channel.

The read ID is ``{pipe, tag}``, where the 4-bit tag indexes the channel's table of 16
outstanding bursts and the bits between are zero. A response whose ID names no
outstanding burst of the pipe is taken and dropped, and raises ErrUnknownId with the
channel in the node field, so the channel never hangs on it. Read data of different IDs
may interleave beat by beat. Up to 256 buffers are in flight per pipe, and the reorder
buffer has 512 slots, so data waiting for egress does not count as in flight. The
requirements name 96 reads in flight per pipe, and the sizing in section 8.2 needs more
at 257 bytes. A burst counts from the clock its channel is granted, a clock before its AR
is presented, and each of its buffers counts until that buffer's last beat. The issue
decision uses a count that holds every grant up to the previous clock, so the count never
passes 256, which an assertion checks.

The two pipes share one AR port per channel. A presented AR keeps the port until it is
taken, and the pipes alternate at each handshake.

The reorder buffer is banked by beat index and writes one beat per bank per clock from
the channels' skid FIFOs. A beat is written only into its own slot. A beat returned with
SLVERR or DECERR marks its own buffer, so its packet ends with an error EOP, and one
ErrReadResp is logged per record with a marked buffer. Beats between the packets of a
shared burst are dropped before the skid FIFO. A slot that has drained and been reused is never marked
by a later beat of its former burst.

The reorder buffer data carries SECDED per beat. A single-bit error is corrected as the
line is read and logged as EccSingle. A double-bit error marks the line as errored, so its
packet ends with an error EOP, and is logged as EccDouble.

``ctm_egr`` frames each packet from its records, strips the header with a fixed 16-byte
shift, and sets ``tkeep`` from the on-chip length. Packets of one pipe never interleave.
After a packet's last beat it returns the exact length minus the charge to ``ctm_sch``
and the buffer count, queue and ingress port to ``ctm_adm``, and it frees every node whose
release record has left.

The egress takes one 1,024-bit line per clock and sends one beat per clock. Output beat
``j`` holds stored bytes ``16 + 128j`` to ``143 + 128j``, so it leaves when line ``j + 1``
arrives, and the last line of a packet sends a beat of its own in the next clock (the
flush) when it still holds packet bytes past its first sixteen. A one-line packet sends
its beat in the clock its line is taken. The first line of the next packet is taken in
the flush clock, which needs room for the flush beat in the output buffer and in the
release queue. That line loads the held bytes and the packet's queue, ingress port, node,
buffer count, charge, length, ECN and error state, while the flush beat carries the
values of its own packet, from which its length correction and admission release are
made once it leaves. The first line of a longer packet makes no beat in the flush clock,
and a one-line packet taken there sends its beat as a flush of its own in the next clock.

A packet of ``n`` bytes therefore takes ``ceil((n + 16) / 128)`` clocks, one per stored
line. A release or marker record that reaches the record stage between two packets takes
one more clock, in which no line is taken. Both ports of a pipe at line rate send 65.1
bytes on the wire per clock, and the following table gives the load of the egress in
that case, computed from the clocks per packet. ``make unit T=egr`` measures the clocks
per packet at 64, 113, 129, 257 and 1,500 bytes and for 129 and 64 bytes, and 257, 64
and 64 bytes, in turn.

=============  ==========  ==========  ============  ===========
Frame, bytes   Lines       Beats       Clocks        Load
=============  ==========  ==========  ============  ===========
64             1           1           1             77.5 %
113            2           1           2             97.9 %
150            2           2           2             76.6 %
257            3           3           3             70.5 %
1,500          12          12          12            51.4 %
9,216          73          72          73            51.5 %
=============  ==========  ==========  ============  ===========

The load is highest just past a line boundary of the stored packet (113 bytes), and no
mix of sizes exceeds it while no release or marker record comes between packets. Behind
a backlog the egress sends at its own rate, so a backlog left by a stall of the read path
clears only at the rate by which the egress outruns line rate, and the last packet of a
pipe leaves later after its sources stop as the load rises.

5.1 Service Rate
----------------

A queue has at most one service in flight, so the scheduler issues its next service only
after the response of the previous one. The rate of a single backlogged queue is then set
by the packets per service and by the clocks of one service. An operation removes up to
32 packets (``MaxPktsPerOp``), and its deficit limits it as before.

The clocks of one service of a queue are given in the following table. The figures were
measured with 64-byte frames and eight packets per service (``make perf``, entry
``uc1_64`` with ``+uc1_queues=1``, run with ``+sch_stats``).

==========================================  ===============  ==========================
Part of the service                         Clocks           Where
==========================================  ===============  ==========================
Acceptance to response, eight packets       24.0             ``ctm_qm`` dequeue
Of which in the executor, by estimate       10.5             One per packet, one per
                                                             node change, one to finish
Response to the next operation              6.5              ``ctm_sch`` response, list
                                                             and issue stages
Fixed part ``F``, by estimate               20.0
Executor clocks per packet ``E``, estimate  1.3
==========================================  ===============  ==========================

A service of ``P`` packets therefore repeats every ``F + E * P`` clocks, so a single queue
is served at ``P / (F + E * P)`` packets per clock. Line rate of 64-byte frames needs
0.3875 packets per clock, which holds for ``P`` of 16 or more. With eight packets the
bound is 0.263 packets per clock, or 68 Gb/s on the wire. With 32 packets the default
quantum of 2,048 bytes holds exactly 32 charges of 64-byte frames (charge 64, interface
specification, section 5.2), for 0.52 packets per clock. A quantum below 16 charges of
the queue's packets keeps a single queue below line rate, and more queues of the class
recover it.

With up to 32 packets a single queue of 64-byte frames at line rate keeps up with its
arrivals. Its operations carry 16.2 packets on average, take 34.7 clocks to their
response and 7.0 clocks to the next operation, and each one empties the queue
(``make perf``, entry ``uc1_64`` with ``+uc1_queues=1``, run with ``+sch_stats``).

The larger operation keeps every rule of the interface specification, section 5. A turn
still ends when the next packet does not fit the deficit, so DWRR shares are unchanged.
The pause cap hands each operation at most the room and releases nothing for the
packets still to go while they could hold the whole cap (four packets of 9,472 bytes
exceed 32,704), so the release table saturates at that point. The dequeue still stops
at the committed count.

Both ports of a pipe share one executor, and two single queues at line rate use 0.775
packets per clock of it. The executor clocks per operation have not been measured. The
estimate in the table gives a one-packet operation at least two executor clocks, but in
``spread_64``, where every operation carries one packet, a pipe took 0.72 operations per
clock, which is at most 1.39 executor clocks per operation. The clock to finish must
therefore overlap the next operation, and the split into ``F`` and ``E`` rests on an
estimate that this measurement contradicts. The executor load of two line-rate queues
is not known from it. ``F`` and ``E`` are still to be fitted from the executor busy
clocks of two service sizes (``+sch_stats``), for example 8 and 25 packets.

When every 64-byte packet goes to an empty queue, each operation takes one packet and
waits for a read of its head link entry before the executor can start it. An operation
holds an op queue entry from acceptance until the executor takes it, about 10 clocks at
the 0.775 operations per clock that a pipe needs. With eight entries, which include the
three lookup stages, a pipe took 0.72 operations per clock (``spread_64``, 95.8 to 96.9
Gb/s per port). The op queue therefore holds 16 entries and the dequeue tracks 32
operations in flight. The backlog events were not the limit in that test: each pipe sent
0.775 events per clock, below the one per clock it can send.

5.2 Shaper Charge at Issue
--------------------------

A service reserves ``R = h + 32 * WireOverhead`` bytes in the buckets of its class and
port when it is issued, where ``h`` is the deficit handed after the pause cap, and its
response replaces ``R`` with the wire bytes it consumed. Charged only at the response, a
class of 8 backlogged queues at 1 Gb/s would issue all 8 services before the first one
charged it, and its count would fall by up to the 34,340 wire bytes of the pause cap.
With the reservation, a selection sees every service issued before its window.

The issue stage registers ``R`` with the class and port of the service and whether each
of the two buckets is on, and the bucket update of the next clock subtracts it. A class
selected in clock ``s`` is issued in ``s + 3``, and its reservation is in the count from
``s + 5``. ``R`` and the two on bits are stored in the service's in-flight entry, so the
response returns exactly what was reserved, whatever WireOverhead or the rates have
become meanwhile. The response stage registers ``R - C`` one clock ahead, as the wire
bytes were registered before. Each bucket update is then the count or the burst, the
rate, a reservation, a return and a correction, a five-input add that a carry-save tree
reduces to one carry chain. The burst compare already selected between the count plus
the rate and the count alone, so taking a count above the burst back to the burst costs
a wider multiplexer and no extra carry chain.

The selector keeps the classes selected in the last four clocks as four one-hot masks.
The newest is decoded from the registered selection and the others are registers, and a
port sees the OR of its eight classes. A bucket holds its class or port while its
selections in the masks reach its window limit, one, two or three by the rate field.
The masks are registered, so the window adds a small function of four bits to the
readiness of each class, in parallel with the bucket sign. Assertion
``sch_window_meets_issue`` checks that the third mask equals the class issued in that
clock, and ``arb_window_within_limit`` that no selection is made at the limit.

The shares of weighted classes are kept by three rules at a class refill. A class whose
count is negative only because of its reservations still receives its weight, so each
class bucket also keeps the sum of its reservations in flight, and the refill asks the
sign of the count plus that sum. A class held only by its window neither receives less
weight nor delays the refill, so the port is not left idle while the window clears. A
class gains weight only while its balance is below 32,768 bytes, the largest service the
pause cap allows. A class at its shaper rate beside a class that starts a refill after
every service would otherwise gain weight at most refills and spend little of it, and
its 24-bit balance would wrap.

A slow shaper selects at most every fifth clock, which still passes one 64-byte frame per
service at 16.8 bytes per clock, above the 8 bytes per clock of its band. The port
choice favours the port not chosen last, so a port released by its window is chosen in
the next clock even when the other port is backlogged. The middle band allows two
selections, and the fast band three, enough for the 0.3875 one-packet services per clock
of 64-byte frames at 100 Gb/s with room for services that find their queue empty.

The reservation bounds the overshoot by the window instead of by the pause cap. At 1
Gb/s with the default quantum one reservation is at most 2,688 bytes, a service of 32
packets of 64 bytes, against the 3,255 bytes of 1% of 10^6 clocks. The largest overshoot of
each band is below 1% of 10^6 clocks at the lowest rate of the band, except in the slow
band, where it is a whole service and a service is never split.

Because the count keeps filling while reservations are out, reservations do not hold a
class or port below its rate. A port at 100 Gb/s with one-packet services to many queues
holds about 13 reservations of 2,688 bytes for 84 consumed, and after the responses
return the count is the same as if only the consumption had been charged. At the start
of such a backlog the count has to cover those 35 KB once, about 19 KB more than the
reset burst. A single queue has one service in flight and is not affected.

The cost per pipe is given in the following table. No RAM is added, and no stage is
added to the path of a service.

==============================================  ==========  ==========================
Item                                            Flops       Where
==============================================  ==========  ==========================
``R`` and two on bits in 32 in-flight entries   576         ``ctm_sch_inflight``
The same at the response stage                  18          ``ctm_sch_rsp``
Reservation register (value, class, on bits)    24          ``ctm_sch_shaper``
Return registers for class and port, net        48          ``ctm_sch_shaper``
Reservations in flight of 16 class buckets      336         ``ctm_sch_shaper``
Selection window (three masks)                  48          ``ctm_sch_arb``
==============================================  ==========  ==========================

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

Admitted packets wait for their tail read in a 32-entry enqueue FIFO. ``enq_ready_o``
follows the registered count, so it is high only while ``EnqReadyRoom`` entries are free,
two for each of the ``AdmLatency`` (7) clocks of the admission pipeline and two for the
clock of the request, or 16 in all. The room follows ``AdmLatency`` of ``ctm_adm_pkg``,
which ``ctm_adm`` asserts, and a room larger than the FIFO fails to elaborate.

Commits have back-pressure. Every commit can raise a backlog event, and the event
buffer of each pipe holds 40 coalesced events and sends one per clock. An event of a
queue with an operation in flight waits for that operation's response, and up to 32
operations are in flight per pipe, so 40 entries leave the 8 free entries below even
when every such queue holds one. ``ctm_qm``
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

==========  ========  =======  =====  ==========  =============
Frame       Stored    Buffers  Beats  Frames/clk  Write beats
                                                  per clock
==========  ========  =======  =====  ==========  =============
64 B        80 B      1        3      1.550       4.65
65 B        81 B      1        3      1.532       4.60
257 B       273 B     2        9      0.470       4.23
1,500 B     1,516 B   6        48     0.086       4.11
9,216 B     9,232 B   37       289    0.014       4.07
==========  ========  =======  =====  ==========  =============

When every read burst covers one packet part, reads equal writes and the memory carries
at most 9.3 of its 12 beats per clock. The limit of build D is then the memory's 16 bursts
per channel, shared by the reads of both pipes and by the writes, each read held for the
300-clock latency with up to 31 clocks of jitter. Build S, whose read latency is a few
clocks, must reach line rate at every size.

8.1 Read Path Measurement
-------------------------

The former read path issued one burst per buffer, allowed 96 reads in flight and eight
bursts per pipe and channel, and had 128 reorder slots and a channel queue of eight
buffers. It was measured in build D over the 98,000-clock window of ``make perf`` with
``+rd_stats``, which prints the figures of the following table. Two figures are the two
pipes.

==============================================  ===========  ===========  ===========
Measure                                         64 B         1,500 B      9,216 B
==============================================  ===========  ===========  ===========
Rate per port, Gb/s on the wire                 21.9 - 22.7  55.3 - 58.8  54.1 - 63.4
Buffers in flight, mean (limit 96)              55.5, 57.0   55.7, 54.4   57.7, 57.8
Reorder slots used, mean (of 128)               105, 106     111, 109     112, 112
Clocks with the reorder buffer full             31 %, 30 %   36 %, 35 %   39 %, 40 %
Clocks with allocation held by a channel queue  52 %, 44 %   49 %, 51 %   46 %, 44 %
Channels with a full table and reads waiting    2.8, 2.8     2.6, 2.6     2.4, 2.3
Channel issues refused by the in-flight limit   under 1 %    under 1 %    under 1 %
Memory bursts outstanding per channel, mean     7.5 - 8.4    8.9 - 9.4    8.9 - 9.7
Clocks a channel holds 16 bursts                6 - 12 %     15 - 20 %    18 - 26 %
Read beats per clock, all channels              1.04         2.38         2.41
==============================================  ===========  ===========  ===========

The in-flight limit was not what held the rate. Three causes were:

1. Every buffer took a burst of its own, held for about 370 clocks, so a node's reads
   queued in one channel behind the pipe's table of eight bursts. More than two channels
   per pipe had a full table with reads waiting at any time.
2. Slots were allocated in packet order, and allocation stopped for every channel while
   the channel queue of the next buffer was full, in 44 to 52 % of clocks. One busy
   channel held back the other fifteen.
3. Slots were allocated long before their reads could issue. A slot lived about 740
   clocks against 370 in flight, so the reorder buffer was full in 30 to 40 % of clocks.

Reads also held the memory's burst slots, so writes waited and ``ctm_wr``, which issues
in staging order, held ingress back (79 to 96 Gb/s offered per port at 1,500 and 9,216
bytes). Both effects follow from the burst count.

In build S one queue fed 64-byte frames at line rate (``port_isolation``) reached 66
Gb/s while the read path was idle in 74 % of clocks. The queue's dequeue operations came
once every 24.6 clocks, each answered 19.8 clocks after it was issued and each carrying
6.3 packets on average, so one queue was held to 0.26 packets per clock against the 0.39
needed. That limit is the operation round trip between ``ctm_sch`` and the dequeue side
of ``ctm_qm``, not the read path. Even eight packets per operation would give only 0.33
packets per clock at this round trip. Operations of up to 32 packets (section 5.1)
removed that limit.

8.2 Read Path Sizing
--------------------

A burst holds one of the 16 slots of its channel from its address handshake to its last
beat or its write response, and each of its beats takes a share of the channel's 0.75
beats per clock. In the runs of section 8.3 a 3-beat read burst held its slot for 320
clocks and a 3-beat write burst for 41. The sizing takes these times and adds 1 / 0.75
clock for each further beat of a longer burst. A channel that carries ``r`` packets per
clock is then bounded by its slots and by its beats, as the following table gives.

=======  =========================  ======================================================
Bound    Condition                  Terms
=======  =========================  ======================================================
Slots    ``r * (Hw + Hr) <= 16``    ``Hw`` and ``Hr`` are the slot clocks of the write and
                                    the read bursts of one packet
Beats    ``r * (Bw + Br) <= 0.75``  ``Bw`` and ``Br`` are the beats written and read for
                                    one packet
=======  =========================  ======================================================

Line rate needs ``r`` to equal the frames per clock of the table above over 16
channels, 0.0969 at 64 bytes. With one read burst per packet a 64-byte frame holds slots
for 41 + 320 clocks, so a channel carries 16 / 361 = 0.0443 packets per clock, 45.7 % of
line rate, while at line rate its beats would be only 78 % used.

A burst over ``n`` packets of 64 bytes in consecutive slots of one node reads ``8n - 5``
beats, because the unused tails of the first ``n - 1`` buffers, five beats each, lie
inside it. Sharing a burst frees slots and costs beats. The two bounds meet at 2.27
packets per burst, where all channels carry 1.36 packets per clock, or 88.0 % of line
rate. With the hold times kept at 320 and 41 clocks for every length they meet at 2.20
packets per burst, 1.37 packets per clock and 88.7 %. A burst carries whole packets, and
the following table gives the bounds of whole limits in percent of the 64-byte line
rate. The queue is assumed to fill its nodes, so a limit of three splits the eight
packets of a node into bursts of three, three and two.

=====  ===========  ===========  ==========  ==========  =======
Limit  Read bursts  Read beats   Slot bound  Beat bound  Bound
       per packet   per packet
=====  ===========  ===========  ==========  ==========  =======
1      1            3            45.7        129.0       45.7
2      0.5          5.5          80.0        91.1        80.0
3      0.375        6.125        98.5        84.8        84.8
4      0.25         6.75         128.0       79.4        79.4
8      0.125        7.375        182.8       74.6        74.6
=====  ===========  ===========  ==========  ==========  =======

These two bounds leave out the time a burst waits for its beats, and they are computed for
the reference memory, which is the testbench memory model at its default settings
(verification plan, section 3). Section 8.3 also measures build D at 64 and 65 bytes
under variants of that memory: a token bucket of two beats instead of four, write
responses 30 to 45 clocks after the last W beat instead of 20 to 51, a random port map
instead of ``p`` XOR 2, and R beats taken first or W beats taken first instead of in
turn.

Under the beat interleave of the reference memory a 19-beat read (three 64-byte packets)
is held 398 to 414 clocks, an 11-beat read about 375 and a 3-beat write 46 to 50. A
buffer then lives about 366 clocks from its grant to its last beat, and at the slot and
beat bound a pipe would hold about 238 buffers in flight and about 40 more in granted ARs
that the memory has not yet taken. The in-flight limit of 256 and the 512 reorder slots
therefore bind first, and the bound is about 73 Gb/s per port at 64 and 65 bytes. With
1,024 reorder slots it would be about 79 Gb/s, near the 79.4 % that the memory allows
alone, at about 1.1 Mbit more per pipe, which was not taken. Limits of two and four
packets give 69.9 and 67.4 %, so build D limits a burst to three packets (section 8.4).
No limit reaches line rate at 64 or 65 bytes, and the target of 100 Gb/s stands as a
miss.

The bound holds for the reference memory only. The bucket depth, the share order, the
write response time and the port map have no term of their own in the slot and beat
bounds. The beat bound takes the long-run rate of 0.75 beats per clock, which every
variant keeps, and the other conditions act through the hold times, which were measured
with the reference memory. The step from the slot and beat bound to about 73 Gb/s
through the in-flight limit and the reorder slots is an estimate and not a formula, so
the bound is not restated for the variants. Their measured cost is given in section 8.3.

A record shares a burst only when it and every record already in the burst cover one
buffer, which holds for frames of up to 240 bytes. A burst over packets of two or more
buffers would hold its slot for many more beats. A 41-beat burst over the buffers of
three 257-byte packets is held about 524 clocks, and a pipe would need about 340 buffers
in flight. Frames of 257 bytes and more are therefore read one packet part per burst, and
their figures are those of one packet per burst. The costs per packet and the load of one
channel at line rate are given in the following table, for one packet per burst and, at
64 and 65 bytes, for the limit of three, written as one / shared. The figures are
computed from the model above and were not measured.

==========  ============  ============  ============  ============  =============
Frame       Read bursts   Read beats    Slots held    Beats per     Bound per
            per packet    per packet    per channel   clock per     port, Gb/s
                                                      channel
==========  ============  ============  ============  ============  =============
64 B        1 / 0.375     3 / 6.1       35.0 / 16.2   0.58 / 0.88   45.7 / 73
65 B        1 / 0.375     3 / 6.1       34.6 / 16.1   0.57 / 0.87   46.3 / 73
257 B       1             9             12.2          0.53          100
1,500 B     1.5           48            4.4           0.51          100
9,216 B     5.5           289           3.4           0.51          100
Mix         2.05          70.5          4.3           0.51          100
==========  ============  ============  ============  ============  =============

The mix is the five sizes in equal packet counts, which each queue takes in random order
(``uc1_mix``). Its 64 and 65-byte packets can share bursts when they lie next to each
other in a node, which changes its load by little.

The bounds assume queues whose dequeue operations carry whole nodes. Packets of
different queues never share a node, so traffic that puts one packet into each queue
(``spread_64``) gains nothing and keeps the one-packet bound. Queues that hold fewer
packets give shorter bursts, and their backlog then grows until the operations are long
enough.

The in-flight limit is 256 buffers per pipe. At 257 bytes and line rate a pipe holds
about 170 buffers in flight, and the large frames need less than half the limit. At 64
and 65 bytes with shared bursts the limit binds, as given above. The reorder buffer has
512 slots. Its slots are taken at allocation, so besides the buffers in flight it holds
completed data that waits behind an earlier slot or for egress, and bursts whose AR waits
for the memory to take it. At 257 bytes the memory holds 16 bursts on a channel in 30 to
50 % of clocks, and a first build with 256 slots and 192 in flight was full in half the
clocks and reached 91 Gb/s per port (``make perf``). The record queue holds 1,024 records,
because at 64 bytes 512 slots carry 512 data records and 64 release records.

Issue uses the in-flight count of the previous clock. At or below 128 buffers every
channel with a queued burst issues in the same clock, because 16 bursts of at most eight
buffers cannot pass 256. Above 128, one channel per clock issues, by round robin, while
the count is at most 248. Each channel holds 16 bursts per pipe, the memory's own limit,
so the table of one pipe never refuses a burst that the memory could take. A shared
burst still lies in one node, so these rules hold for it unchanged.

The reorder banks are selected by beat index, so a 3-beat buffer writes banks 0 to 2
only and the reorder buffer takes at most three beats per clock at 64 and 65 bytes. That
is above the 2.33 beats per clock that one pipe needs at line rate. The unused beats of a
shared burst are dropped before the reorder buffer and take no bank.

8.3 Read Path Results
---------------------

The read path is measured by the use case 1 tests of ``make perf`` over the window of
98,000 clocks, with eight queues per port and, with ``+uc1_queues=1``, one queue per
port. Build D runs with the reference memory of section 8.2 unless a variant is named,
and with ReadBurst at its reset value (three packets) and the open bursts of section 8.4.
The rates on the wire per port are given in the following table, lowest to highest port
over the seeds run. Build D was run with seeds 1 to 8, except 1 to 4 at 64 bytes and 1
and 2 at 65 bytes, and build S with seeds 1 to 4. The last column is the bound of
section 8.2.

==========  ===============  ===============  ===============  ===============  ==========
Frame       Build S,         Build S,         Build D,         Build D,         Build D
            8 queues         1 queue          8 queues         1 queue          bound
==========  ===============  ===============  ===============  ===============  ==========
64 B        99.90 - 100.11   99.99 - 100.02   70.13 - 71.26    not run          73
65 B        99.90 - 100.12   100.01 - 100.02  71.16 - 71.67    not run          73
257 B       99.97 - 100.04   99.99 - 100.01   99.64 - 99.96    99.56 - 99.85    100
1,500 B     99.97 - 100.02   100.02 - 100.07  99.83 - 100.07   99.78 - 100.07   100
9,216 B     99.89            99.89            99.60 - 99.89    99.60 - 99.89    100
Mix         99.73 - 100.18   99.73 - 100.07   99.40 - 100.27   99.51 - 100.29   100
==========  ===============  ===============  ===============  ===============  ==========

The following tables give the drain of every run, in clocks from the stop of the sources
to the last packet of the slowest port. Every run is an entry of ``make perf``, and the
runs that fail the checks of ``+perf_check`` (verification plan, section 3) are listed
xfail.

=====================  ======  ======  ======  ======  ======  ======  ======  ======
Build D                Seed 1  Seed 2  Seed 3  Seed 4  Seed 5  Seed 6  Seed 7  Seed 8
=====================  ======  ======  ======  ======  ======  ======  ======  ======
64 B                   42,068  41,898  42,683  43,006
65 B                   41,016  40,817
257 B                  690     805     795     834     866     736     780     749
257 B, one queue       789     702     754     793     784     833     880     769
1,500 B                606     611     645     660     675     645     604     613
1,500 B, one queue     713     592     688     584     655     654     633     689
9,216 B                966     1,082   916     933     887     929     1,014   855
9,216 B, one queue     1,037   966     982     1,042   902     978     1,087   974
Mix                    1,017   968     950     971     887     888     888     852
Mix, one queue         1,033   961     962     928     821     1,069   909     1,004
=====================  ======  ======  ======  ======  ======  ======  ======  ======

=====================  ======  ======  ======  ======
Build S                Seed 1  Seed 2  Seed 3  Seed 4
=====================  ======  ======  ======  ======
64 B                   198     219     234     232
64 B, one queue        115     115     115     115
65 B                   249     241     226     200
65 B, one queue        110     110     110     110
257 B                  114     121     117     109
257 B, one queue       105     105     105     105
1,500 B                170     170     170     198
1,500 B, one queue     155     155     155     155
9,216 B                419     449     416     416
9,216 B, one queue     416     416     416     416
Mix                    400     392     372     449
Mix, one queue         405     385     366     405
=====================  ======  ======  ======  ======

The longest drain at 9,216 bytes under each memory of section 8.2 is given in the
following table, in clocks after the sources stop, for seeds 1 to 4.

=================================  ======  ======  ======  ======
Memory                             Seed 1  Seed 2  Seed 3  Seed 4
=================================  ======  ======  ======  ======
Reference                          966     1,082   916     933
Bucket of two beats                961     1,024   927     961
Write response 30 to 45, random    926     996     1,128   1,012
port map
Bucket, response and port map      903     1,020   1,035   948
The same, reads first              1,000   1,130   1,054   1,017
The same, writes first             933     878     932     984
=================================  ======  ======  ======  ======

The figures are explained below.

* At 64 and 65 bytes build D carries 70.13 to 71.26 and 71.16 to 71.67 Gb/s per port
  with the reference memory, against the bound of about 73 Gb/s. Under the memory
  variants of section 8.2 the lowest port carries 65.10 Gb/s at 64 bytes and 66.32 at
  65 bytes, both with reads first, and 68.98 and 69.37 with the other variants. The
  ports of one run lie within 0.4 Gb/s of each other, while the lowest ports of
  different seeds differ by up to 1.4 Gb/s. The queues stay short. An operation carries 3.0
  packets on average, a third of them carry one, and nearly every response empties its
  queue, but each node still fills with eight packets over several operations. A burst
  carries 2.3 packets, 53 % of the bursts carry three, 23 % leave because their hold
  ran out, none is evicted, and 4.8 entries are open on average. A pipe holds 206 to
  209 buffers in flight on average and 251 at most. The reorder buffer holds 330 to 335
  slots on average and is full in at most 345 clocks, so unlike the estimate of section
  8.2 it does not bind. Ingress ``tready`` is low in 45 to 46 % of the clocks, so the
  sources still hold a backlog, and the last packets leave 40,700 to 43,000 clocks
  after the sources stop.
* At 64 and 65 bytes the rate is set by the memory's burst slots. A channel carries its
  mean number of held bursts divided by the slot clocks of one packet, ``Hw + Hr / n``,
  where ``Hw`` and ``Hr`` are the mean hold times of a write and a read burst from the
  address to the response or the last beat and ``n`` is the packets per read burst. The
  rate per port computed in this way from the figures of ``+rd_stats`` lies within 0.25
  Gb/s of the mean rate of the four ports in every run at 64 and 65 bytes. With the reference memory a channel
  holds 14.7 bursts on average and 16 in 61 to 63 % of clocks, a read burst for 382
  clocks and a write burst for 49, so a packet costs 215 slot clocks. About four
  channels per pipe have an AR waiting for the memory to take it. The in-flight limit
  keeps the held bursts below 16, and the seeds differ in their mean held bursts, not
  in their hold times.
* The cost of each memory at 64 bytes is given in the following table, over seeds 1 to 4
  of ``dv/top/run.sh D uc1_64 <seed> +long +rd_stats`` with the plusargs of the
  verification plan, section 3. The change from slots is that of the slot clocks per
  packet alone, taken at the mean lowest port of the reference memory (70.50 Gb/s). The
  measured change is that of the lowest port against the reference memory with the same
  seed, averaged over the seeds. Hold times and slot clocks are in clocks, held bursts
  are per channel, and changes are in Gb/s per port.

  ==============================  =====  =====  ======  ======  ======  ========
  Memory                          Read   Write  Slot    Held    From    Measured
                                  hold   hold   clocks  bursts  slots
  ==============================  =====  =====  ======  ======  ======  ========
  Reference                       382.4  48.7   215.0   14.68   0       0
  Bucket of two beats             385.5  50.0   217.8   14.73   -0.89   -0.71
  Write response 30 to 45,        382.2  50.3   216.4   14.71   -0.44   -0.46
  random port map
  Bucket, response, port map      384.3  51.6   219.1   14.76   -1.33   -1.01
  The same, reads first           359.4  71.7   229.2   14.55   -4.37   -5.09
  The same, writes first          393.0  43.3   214.5   14.46   +0.16   -1.11
  ==============================  =====  =====  ======  ======  ======  ========

* A bucket of two beats does not lower the beats a channel delivers at 64 bytes. The
  channels read about 0.40 and write 0.20 beats per clock with either depth, 0.60 of
  the 0.75 they can carry. A two-beat bucket is full after three clocks in which no
  beat is taken, where a four-beat bucket takes six, and the tokens beyond it are lost.
  When R and W beats then fall due together, or several reads become ready at once,
  the channel can run above 0.75 beats per clock only while the bucket lasts, so those
  beats wait longer. A read burst is held about 3 clocks longer and a write burst 1.3,
  the slot clocks per packet rise by 1.3 %, and the rate falls by about as much because
  the slots bind.
* A write response of 30 to 45 clocks holds a write burst 1.6 clocks longer, which adds
  0.7 % to the slot clocks per packet. The random port map changes no hold time.
* With reads first a due R beat takes the bucket whenever it holds one beat. The ready
  reads of up to 16 bursts keep it below two beats, so the W beats wait. A write burst
  is then held 72 clocks and a read burst 359, the slot clocks per packet rise by 7 %,
  and the rate falls by about 5 Gb/s. The in-flight limit then seldom refuses an issue,
  and a pipe holds 184 to 185 buffers in flight.
* With writes first a write burst is held 43 clocks and a read burst 393, and the slot
  clocks per packet stay near those of the reference memory. Reads live longer, so the
  in-flight limit refuses more issues and the channels hold fewer bursts (14.46), and
  the lowest port falls by about 1 Gb/s.
* At 257 bytes a channel holds 16 bursts in 37 to 63 % of clocks with eight queues and
  in 42 to 72 % with one, and ingress is held back in up to 412 and 1,231 clocks of a
  run. A read that waits for a burst slot on a full channel holds every later record of
  its pipe, and the last packets wait for the backlog left behind it. The egress clears
  that backlog only with the share of its clocks that line rate leaves (section 5).
* At 1,500 bytes the reorder buffer is never full, allocation never waits on a channel
  queue, and 96 buffers per pipe are in flight on average.
* The W FIFO holds two nodes per channel. With one node the staging read of a pipe
  stops whenever the channel of its next node still holds lines of an earlier node,
  which the memory drains in 85 to 170 clocks, and the write path then holds the rate
  below line rate at 257 and 9,216 bytes.
* At 9,216 bytes a channel holds 16 bursts in 1 to 4 % of clocks, the reorder buffer
  is never full and ingress is never held back, so the drain is the latency of the last
  frame of each port, not a backlog. That frame enters an empty queue and takes five
  dequeue operations at the default quantum of 2,048 bytes, four of which stop on fit.
  Traced with a probe outside the repository in 10,000-clock runs, its last packet
  took about 300 clocks from the last ingress beat to its last write response, about 95
  from its commit to its first read record and about 540 in the read path, where a
  64-beat node takes 80 to 265 clocks on its channel and the two ports of a pipe share
  one egress stream in record order. The last ingress packet of a port falls between
  139 clocks before and 145 clocks after the stop, by the phase of the 283.75-clock frame
  period, so the figure also moves with the length of the run. A read path with no
  delay of its own would have left 1,000 to 1,047 clocks in some of those runs, and a
  scheduler share of 25 clocks up to 1,067.
* On the mix a burst carries 1.02 packets, because most records of the mix cover more
  than one buffer.
* With one queue per port at 64 and 65 bytes, build S was held to 68 to 70 Gb/s by the
  operation round trip of section 8.1 until the services grew to 32 packets. It now runs
  at line rate, and ``port_isolation`` passes (port 1 at 99.97 to 100.01 Gb/s).
* In ``spread_64`` nearly every packet takes a node of its own. Build D carries 47.76
  to 48.92 Gb/s per port over seeds 1 to 3 (``make perf``), a little above the
  one-packet bound of 45.7 Gb/s, because the channels read about 1.1 beats for each beat
  written and some bursts therefore carry two or three packets of one queue. About 90 %
  of the bursts carry one packet, and 0.8 entries are open on average. A channel holds
  16 bursts in 78 to 86 % of clocks, a read burst for 321 to 322 clocks and a write
  burst for 41, and ingress ``tready`` is low in 61 to 62 % of clocks.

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
reads per clock. Scrub, audit, flush and free-stack traffic use idle bank slots. The
ports of each bank and their users are listed in the following table, first user first.
Bank ``c`` takes stack operations only from stack port ``c mod 2``, so it sees at most one
spill or pop per clock.

======================  ===============================================================
Bank port               Users
======================  ===============================================================
Read                    Dequeue pipes 0 and 1, alternating when both want the bank, then
                        a pop of the bank's stack port, then a scrub read
Push 0 and 1            Enqueue lanes 0 and 1
Maintenance push        A spill of the bank's stack port, then a scrub write-back
======================  ===============================================================

Back-pressure runs from the memory channels through ``ctm_wr`` to staging and ingress
``tready``, and from egress ``tready`` through the reorder buffer and the segment credits
to the scheduler. Neither path waits on the other, so a full buffer cannot deadlock.

Every stage holds at most about two 32-bit adder delays (1.1 ns each at the slow corner)
or one 16x16 multiply (1.5 ns). SRAM outputs are registered before use, SECDED decode has
its own stage, and the channel choice, the reciprocal multiply and the class arbitration
are pipelined.

8.4 Shared Read Bursts
----------------------

Build D reads up to three packets of one node with one burst, as section 8.2 sizes it.
The allocator of ``ctm_rd`` keeps up to ``OpenBursts`` open bursts per pipe. A data
record joins an open burst when all of the following hold:

* it names the node of the burst, and with it the channel and the queue;
* its first slot follows the last buffer of the burst;
* it is a whole packet of one buffer, and so is every record already in the burst. The
  part of a longer packet that fills one buffer of a new node does not qualify;
* the burst holds fewer records than the limit, which is the ReadBurst register taken
  when the burst opened, at most ``ReadBurstPackets``.

Records of other nodes may come between the records of one burst. A record that joins no
burst opens one in a free entry. A burst leaves its entry for its channel queue in the
following cases:

* no record can join it any more, because its last buffer is slot 7, it holds the
  limit, it holds a record of two or more buffers, or a record in it frees its node
  (``free_node``);
* a record of its node reaches the allocator and does not join it, such as a packet of
  two or more buffers or a packet that does not start in the next slot. The records of
  one node arrive in slot order, so no later record could join;
* ``ReadBurstHold`` consecutive clocks pass in which no buffer joins it;
* a record needs an entry while every entry is open, and that record has room in its
  channel queue and in the reorder buffer. The burst that has waited longest since its
  last buffer leaves.

One burst leaves per clock. Bursts that can no longer grow or whose hold ran out are
taken in turn by a round-robin pointer over the entries, so a due burst waits at most
``OpenBursts`` - 1 clocks, and an eviction takes a clock in which none is due. A record
may open a burst in the entry that is emptied in the same clock. A burst never leaves
between the buffers of one record. A record that continues a packet from another node
counts as one record. A release record does not end a burst, because release records
do not enter the allocator, so the burst over the tail node of a queue that drains
leaves after its hold. The sizes are given in the following table.

======================  ==========  ==========  ==========
Item                    Build D     PnR         Build S
======================  ==========  ==========  ==========
``ReadBurstPackets``    3           3           1
``OpenBursts``          16          16          1
``ReadBurstHold``       48 clocks   48 clocks   Not used
Buffers per burst       8 at most   8 at most   8 at most
Beats per burst         64 at most  64 at most  64 at most
======================  ==========  ==========  ==========

A queue's packets of one node come in several dequeue operations when the queue is
short. At 64 bytes in ``uc1_64`` an operation carries 2.8 packets on average and over
a third carry one, while every node is filled with eight packets, so a rule that joins
only neighbouring records formed bursts of 1.90 packets. The next operation of the same
queue starts one operation round trip (section 5.1) after the response of the last, and
the hold of 48 clocks lets its first record join the burst that the last one left open.
Sixteen entries cover the sixteen queues of a pipe in ``uc1_64``. Neither the hold nor
the entry count was swept over other values (design review, case RB-15). With more active
queues the entries are taken by age, and traffic that puts one packet into each queue
(``spread_64``) forms one-packet bursts that each wait in an entry until a new record
needs it. A node cannot be freed and reused while a burst over it is open, because the
burst's records have not been read and the node's release record follows them.

A burst reads from the first beat of its first record to the last beat of its last
record, so every buffer except the last is read whole. Its queue entry and its table
entry carry, for each record but the last, the buffer index and the last beat of the
record's final buffer and the reorder slot of the record after it, two sets of 3, 3 and
9 bits at a limit of three. Beat ``k`` of the burst belongs to buffer ``k[5:3]`` with
beat index ``k[2:0]``. Its reorder slot is the slot of the first buffer plus ``k[5:3]``,
or, behind a record end, the slot of the next record plus the buffers past that record's
first. The beat is kept when its index is at most the last beat of its buffer, which is
7 except for the buffers named in the entry and the burst's last buffer. A dropped beat
is taken from the R channel and counted toward the burst's last beat, but it never
enters the skid FIFO, so the reorder buffer receives exactly the beats it receives with
one packet per burst. The first and the last beat of a burst are always kept.

Reorder slots are still allocated one buffer per clock in record order, and each record
keeps its own tag, so lines, ``buf_last`` and error reports stay per record. The slots of
one record are consecutive, but the records of a burst need not be, because records of
other nodes take slots between them. A burst takes one entry in its channel's queue, one
tag with its table entry, one AR and one of the memory's 16 slots, and the limits of 16
bursts per channel and pipe count bursts as before. The first buffer of a burst is
allocated only while the bursts queued to its channel and the open bursts of that
channel together leave room in the queue. A burst that leaves its entry therefore never
waits for its queue, and allocation still stops when that queue is full (design review,
case RP-1). A burst reaches its queue at the earliest one clock after its last buffer is
allocated. The in-flight count adds the burst's buffers at its grant, at most eight as
before, and subtracts each buffer at its last kept beat. An open burst holds reorder
slots whose reads have not been issued, so the reorder buffer holds more slots than
before for the same rate (section 8.3).

The open bursts cost about 1,400 flip-flops per pipe (16 entries of 86 bits), and the
slot of each record end adds 18 bits to each of the 256 queue entries and 256 table
entries of a pipe, 9,216 bits per pipe. Each record is compared with the node and next
slot of all 16 entries in the clock of its allocation, and the eviction waits on the
record's channel room and on the reorder buffer in the same clock. The allocation path was
not timed, because synthesis was not run after this change.

The hold costs latency at low load. A lone one-buffer packet whose node sees no further
record waits ``ReadBurstHold`` clocks before its AR, about 125 ns at 384 MHz, and while
its slot is the oldest in the reorder buffer the lines of both ports of its pipe wait
behind it. The assertion ``rd_burst_leaves`` checks that an open burst leaves within
``ReadBurstHold`` + ``OpenBursts`` clocks of its last buffer, counting no clock in which
a record is still being allocated into it.

A kept beat returned with SLVERR or DECERR marks its own buffer, so only the packet whose
bytes it carries ends with an error EOP. One ErrReadResp is logged for each record with
a marked buffer, with the record's queue and node, which is one per burst when a burst
holds one record. The response of a dropped beat is ignored. Its data belong to no
packet, and an external memory whose check bits were never initialized over the unused
tails would otherwise mark good packets or log an event for most shared bursts.

A flush changes nothing in the read path. Its release records follow every record issued
before it, including the records of an open burst and of a shared burst in flight, so
those packets leave whole or with an error EOP before their nodes are freed (section
10.3). A flush sends no data record, so a flushed packet never joins a burst. Reset
clears the open bursts and their hold counts together with the channel queues, the tables
and the reorder buffer. The memory controllers are held in reset by ``partner_rst_no``,
so no beat of an earlier burst returns after reset. Such a beat would be taken as data
of the new burst on its tag, because tags start again from 0, and the interface
specification forbids it (section 10).

The rule does not apply in build S. Its bank groups decode
SECDED on every beat they return, and the unused tail of a buffer is never written by
its packet, so a shared burst would decode stale or random check bits, log false code 1
and 2 events from unit 13, and answer SLVERR. Build S reaches line rate with one packet
per burst because its read latency is a few clocks. With ``ReadBurstPackets`` at one
the allocator has one entry. Every burst leaves it in the clock after its last buffer,
and the next record may open its burst in the same clock, as before shared bursts.

The changes by module are given in the following table.

========================  ======================================================================
Module                    Change
========================  ======================================================================
``ctm_cfg_pkg``           ``ReadBurstPackets`` per build
``ctm_csr``               ReadBurst register, shadowed, reset to ``ReadBurstPackets``
``ctm_rd_pkg``            ``ReadBurstHold``, and the record ends with the slot of the next
                          record in the burst queue entry
``ctm_rd``                Table of open bursts with their first slot, buffers, records and
                          record ends, the join and leave rules, a hold count per entry, the
                          queue room test for a burst's first buffer, and assertions on the
                          rules
``ctm_rd_chan``           Record ends in each table entry, the slot of each buffer from them,
                          the keep test per beat, a buffer done at its last kept beat, the
                          response of a dropped beat ignored, and the queue count for the
                          room test
``ctm_rd_rob``            None, because it receives the same beats and keeps one tag per record
``ctm_egr``, ``ctm_qm``,  None, because records and lines stay per packet and node
``ctm_core``
========================  ======================================================================

The top-level channel checker accepts a read burst over the buffers of up to three
consecutive one-buffer packets of one queue, and the memory model returns SLVERR on the
first beat of an armed burst, so ``slverr`` still expects exactly one packet with an error
EOP. ``slverr_burst`` puts SLVERR on every beat of one shared burst and expects an error
EOP on each of its packets.

The unit bench of ``ctm_rd`` is built with the build S package (``rd``) and with the build
D package (``rd_d``). Its checker finds the first record of every AR among the waiting
data records of its channel, takes the later records of that node that the burst covers,
and fails an AR that covers records the rule does not allow together, more records than
the limit, or a record of two or more buffers with another. One phase sends the records
of four nodes interleaved, as the operations of several queues arrive. The cases are
listed in the verification plan, section 2. A second formal harness puts two read
channels in front of the reorder buffer and proves the kept and dropped beats of shared
bursts (formal document, section 4.4). It gives the records of a burst consecutive
reorder slots, so the slots of records that lie apart are checked by the unit bench
only.

The unit bench results of the shared bursts are given in the following table, from
``make unit T=rd_d`` and ``make unit T=rd`` with seed 1. In ``rd`` every burst leaves
in the clock after its last buffer, so the 16 bursts of the last row were issued before
the record for the full queue arrived. A further phase of both benches puts SLVERR or
DECERR on a kept beat of the second and of the third record of a burst whose records
lie apart, and on every beat of the second, and each case marks only the lines of that
packet's buffer. The top-level rates with shared
bursts are given in section 8.3.

===================================================  ==============  ==============
Measure                                              ``rd_d``        ``rd``
===================================================  ==============  ==============
Records in runs over one node                        1,398           1,424
Bursts, equal to the count the rule gives            979             1,424
Shared bursts                                        275             0
Beats dropped between packets                        1,503           0
Records of four interleaved runs                     1,280           1,280
Bursts of the interleaved runs, equal to the rule    480             1,280
Bursts over records that lie apart                   296             0
Clocks from the next record to the AR of a burst     49              0
whose successor waits for a full channel queue
Clocks from its record to the AR of a burst held by  49              2
a full reorder buffer
Clocks from the last record to both ARs of a         7               7
one-buffer packet and a three-buffer packet behind
it in its node
Clocks from the last record to the AR of a burst     5               2
before a skipped slot, and of a burst whose last
record frees its node
Bursts in the 20 clocks after a record for a full    0               16
channel queue arrives while every entry is open
===================================================  ==============  ==============

9. Admission
============

Depths are counted in buffers, per queue and per ingress port, so that a flush returns
each group's charge exactly. A lossy packet is admitted when the queue's depth plus the
packet stays within the larger of its reserved minimum and alpha times the free shared
space, and when the available node credits cover its reservation plus the node reserve.
Alpha is a power of two per port and class. Free shared space is the smaller of the free
buffers and eight times the unreserved free nodes. A lossless packet that the shared
test refuses is charged to the headroom of its ingress group instead, and the interface
specification (sections 4.4 to 4.8) gives the rules.

9.1 Charge and release sums
---------------------------

Each entry of a queue and ingress port is kept as three running sums: the buffers, the
unreserved part (shared and headroom) and the headroom part. Each ingress pipe has a
charge lane that adds to these sums, and each egress pipe a release lane that adds to
its own copy of them for that pipe's queues. The sums only grow and wrap, so every RAM
has one writer (rule 6), and the part still held is the charge sum minus the release
sum. The RAMs of the two kinds of lane are listed in the following table.

==========================  ===============  =================================================
RAM                         Entries          Read by
==========================  ===============  =================================================
Charge owner, per pipe      All queues       Its own read-modify-write (two-clock forwarding)
Charge total, per pipe      All queues, x2   The two decision lanes
Charge word, per pipe       Half, x2         The release lane of each egress pipe
Release owner, per pipe     Its queues       Its own read-modify-write (two-clock forwarding)
Release total, per pipe     Its queues, x2   The two decision lanes
Quarantine bit              All queues, x2   The two decision lanes
==========================  ===============  =================================================

A release reads its own sums and the two charge words of the queue, adds the two charge
lanes, and moves each release sum up by the smaller of the cells and the part still
held: headroom first, then the unreserved part, and the rest falls to the reserve. The
charge words can miss the charges of the last nine clocks. The release is then split
as if it came before them, and no part can fall below zero. A flush is the same
operation with every port's release sums set equal to the charge sums, and it returns
the differences. It takes the release slot of its pipe and waits for a clock without a
release there, so ``flush_ret_ready_o`` is low in such a clock.

9.2 Decision pipeline
---------------------

A request is decided in the sixth clock after it arrives, and its result leaves in the
seventh (``AdmLatency``). The depth reads are issued in the first clock. In the second
clock every setting the decision uses is taken from the configuration, so a register
change never mixes within one decision, and the charges decided since the read are
summed from the history of decisions. The clocks that follow are listed in the following
table. Each holds at most one add or compare of counter
width, behind a select or a shift and a few adds of cell counts, which is about two
32-bit adder delays by estimate.

=====  ===================================================================================
Clock  Work
=====  ===================================================================================
3      Depth from the sums (charge lane 0 plus charge lane 1, less the release lane),
       and the packet's own cells with the forwarded charges kept apart as a narrow sum
4      Depth for each outcome of the pair being decided. Thresholds (reserved minimum,
       ECN low and high levels, shared-test offsets and node need) less the cells of
       each outcome of the next pair and of lane 0 in the same clock, and the headroom
       left for each headroom outcome of the next pair
5      The depth of the actual outcome is selected and compared with every prepared
       threshold, and the left sides of the shared test are formed
6      Decision. Each test is selected by the outcome of the previous clock and, for
       lane 1, by lane 0. Group usage is compared with the prepared headroom, and the
       pool state is updated from outcomes prepared beside the decision
=====  ===================================================================================

The thresholds are moved to the side of each compare that is known early, so the
minimum test reads ``depth <= min - x`` and the ECN tests ``depth <= m - x`` and
``depth <= m + 2^k - 1 - x``, where ``x`` is the cells that the outcome adds. The mark
level is ``(d - m) << (16 - k)`` over 16 bits, which the decision compares with 16 bits
of the lane's LFSR, so no divider is needed. The shared test keeps its two sides scaled
by powers of two, with the outcome's cells and lane 0's pool charge folded into a
prepared offset.

Group usage is charged from the registered charges, one clock after the decision, and
released by the release lanes. A decision therefore sees the headroom charges up to two
clocks back in the usage flops, and those of the previous clock through the prepared
headroom. When both lanes charge headroom of one ingress group in one clock, lane 1 is
tested against the usage plus lane 0's cells. The XOFF state is set and cleared from the
usage in the next clock. Buffer and node returns are summed a clock before they reach the
pool state, so every pool outcome is two adds deep.

Quarantine bits are read with the depths and forwarded through the pipeline, so a
change on ``quar_i`` applies to every result from the second clock after it.

9.3 Timing
----------

The clocks at which a decision and the XOFF state see other events are given in the
following table, counted from the clock in which the request arrives (``t``) or the
event arrives (``e``). The unit testbench model uses these figures.

=======================================  ==========================================
Event                                    Seen
=======================================  ==========================================
Result of a request                      ``t + 7``
Earlier decisions                        Every one, exactly
A release, in the queue depth            By requests with ``e <= t - 3``
A release, in group usage                By requests with ``e <= t + 1``
A release, in free buffers; node         By requests with ``e <= t + 3``
returns and the free-node count
A flush, in free buffers                 By requests with ``e <= t``
A quarantine change                      By requests with ``e <= t + 5``
A charge, by a release split             Charges of requests with ``t <= e - 9``
A charge or release, on ``pfc_xoff_o``   ``t + 9`` for a charge, ``e + 6`` for a release
=======================================  ==========================================

9.4 Check bits
--------------

Every admission RAM word carries SECDED, corrected on read. The word is mended by the
owner's next write, since every write rewrites the whole word. One check-bit event per
clock is queued for the error log, a double error first, with the queue of the read.
Ingress staging carries SECDED per 256-bit word. A double error raises
``stg_rd_err_o`` with the line's data, and the write path poisons the packet of that line
(section 4). The staging read compares the address with the
four tail-line entries in the read clock and selects the entry's data in the next clock,
because the read address also drives every staging macro.

9.5 Recovery and counter ports
------------------------------

``ctm_adm`` has the ports below for the recovery logic and the per-queue counters.

=====================  ===  =======================================================
Port                   Dir  Use
=====================  ===  =======================================================
``quar_i``             in   ``{valid, queue, set}``: set or clear a queue's quarantine,
                            applied to every result from the second clock after it
``flush_ret_i``        in   ``{valid, queue}``: return the queue's whole charge
``flush_ret_ready_o``  out  Low while the unit is initializing and in a clock with a
                            release on the queue's egress pipe
``cnt_evt_o``          out  Per decision lane, in the clock of the result: ``{valid,
                            queue, length, admitted, dropped, marked}``
``stat_o``             out  LossDrops, QuarDrops, EcnMarks and the XOFF levels, to
                            ``ctm_csr``
=====================  ===  =======================================================

A flush must follow the quarantine by at least eight clocks, so that every charge of
the queue is in the charge words, and no release of the queue may follow it.

10. Errors and Recovery
=======================

10.1 SECDED and scrub
---------------------

A single-bit error in a SECDED RAM is corrected on read and logged. A double-bit error
found on a queue's own state (a link entry read by a dequeue, flush or walk, the tail
state, the drain epoch or the head state) is passed from ``ctm_qm`` as a quarantine cause
with its queue. Causes of both dequeue pipes and the tail RAMs are merged onto one stream
with a two-entry queue per source, and a cause that finds its queue full is counted as a
lost event.

The scrubber in ``ctm_ras`` (``ctm_ras_scrub``) has one walker per RAM, and the walkers
run side by side. Each keeps its request up between reads when Scrub is 0 or 1, so a RAM
takes a scrub read in every clock its port is idle, and otherwise waits Scrub clocks after
each accepted read. A round ends when every walker has finished its RAM, and a walker that
finishes early waits for the others. The walkers are listed in the following table.

===========  ===============================  ====================================  ==========================
Walker       Words of a round                 Read slot                             Write-back slot
===========  ===============================  ====================================  ==========================
Link memory  Nodes in use in the free bitmap  Bank idle (no dequeue or stack read)  Maintenance push port, no
                                                                                    stack write to the bank
Head state   Every row, one walker per pipe   Lookup idle (no op in that clock)     Executor write port idle
Tail state   Both read-port copies of every   Tail read lane idle (no enqueue       Each enqueue write port
and epoch    queue, with the epoch copy of    read on that lane)                    in turn when idle, the
             the same lane                                                          epoch by the drain port
===========  ===============================  ====================================  ==========================

The link walker reads free bitmap words through the peek ports of ``ctm_bufm`` up to
eight words ahead and issues a link read for each node whose used bit is set, lowest
first, so a free word costs about one clock. An answer with the error flag is stored
with no node used, so a word with a double-bit error is skipped for the round. A node
held for allocation reads free. The hold lasts until four clocks after the take, and a
peek answer reaches the link walker three clocks after the bitmap read, so a node that an
answer shows used was taken at least seven clocks before the answer.

Link memory is not cleared at reset, so a node must not be read between its take and the
first write of its entry. The enqueue writes a node taken for a packet's first step in
the clock of the take. A node taken as the successor of a step is written by the next
step of its lane, which can wait without bound on node allocation, on the write plan
FIFO or on link memory room. Each enqueue lane therefore reports that node, registered,
on ``unwritten_o`` and ``unwritten_node_o`` of ``ctm_qm_enq`` from the second
clock after its take to the clock after its write, and the link walker clears the used bit
of every reported node in each peek answer as the answer is stored. A node that is
written after its answer is therefore never read in that round, and a node that is
written before its answer holds an entry when it is read. A node that is freed after its
answer and taken again before its read is read with the entry of its previous use,
which is a whole code word, so no check-bit event is false. The walker asserts
(``scrub_link_unwritten``) that a stored answer never shows a reported node used, and the
enqueue asserts (``enq_unwritten_listed``) that every successor it takes is reported
until its write.

The link, head and tail scrub paths share one write-back queue (``ctm_qm_fix_queue``),
which keeps up to four reads in flight or waiting for write-back. Each read carries a
dirty bit per part of the word, set when an owner writes that part in the clock of the
read or later, because the read cannot have seen that write. A read with a single-bit
error queues a write-back of its parts that are not dirty, and a queued part is dropped
when its owner writes the word before it is issued. A link entry is owned by the enqueue
lanes and the free stack, a head word by the executor, a tail word by the enqueue lanes
and an epoch word by the drain of its pipe. A tail word is written back through both
enqueue write ports, one per clock, so that the data copies of both ports and both
live-value tags of ``ctm_ram_2r2w_lvt`` are replaced. The scrub read of a tail lane
passes the same decoders as an enqueue read, so its errors are logged, and its
double-bit errors quarantine the queue, on the same event sources. The head state scrub
is part of the dequeue lookup.

10.2 Quarantine
---------------

``ctm_ras`` keeps the quarantine table of six entries and a queue of pending actions.
Audit conflicts, which have no ready, wait in a four-entry queue in front of it while a
release or a full action queue holds the input, and go before the causes of ``ctm_qm``.
A new cause either takes a free entry or, with the table full, is refused, and both cases
queue an action. A refused cause also joins a wait list of 16 queues in flops, searched
like the table, so that a second cause on a waiting queue is recognized. A cause that
finds the wait list holding any queue is refused even when an entry is free, to keep the
flush order. The action of each waiting queue is counted when it completes, and when a
release frees an entry and the oldest waiting queue's action has completed, that queue
takes the entry in the next clock and joins the flush order. A waiting queue is never
released by a port flush, which skips it as it skips the queues of the table. A cause
that finds the wait list full is quarantined and has no place, so only a port flush of
its port flushes it. An action sends the queue's quarantine to ``ctm_adm`` (which takes one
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

One flush runs at a time in the flush engine (``ctm_ras_flush``), for table entries in
quarantine order or for a whole port. It starts with a fence that replaces knowledge of the admission pipeline. The engine waits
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

A bitmap word with a double-bit error is repaired by the sweep from the marks alone. The
first bitmap result of a channel that reports the error (free, check, mark or sweep step,
never a peek) loses the channel through the stack-loss path and loads the channel's
repair register: the word address, a 64-bit mask of remembered marks and a 64-bit mask
of remembered frees. Every later free or mark result on that word sets its bit, whether
the lane read the error or a good copy. A loud mark of a node whose free bit is set
reports a conflict and clears that bit, so the node is written used. The audit start
clears the mark mask and sets the register's ready bit, because only then does the mask
hold every mark of the audit. A sweep started while the channel is lost rebuilds it only
when the register is empty, or ready with no mark lost.

The sweep step of the broken word needs both lanes, so it waits for a clock without a
free on either lane. Lane 0 carries a repair op that writes zero to copy 0, and lane 1
the sweep op, which sees that write through the same-clock forward and so writes the new
word whole into copy 1. Both copies therefore get fresh check bits, whichever replica
held the error. The new word is built from the register, not from the RAM:

=========  ===================================================================
Field      Value written
=========  ===================================================================
``used``   (marks and not frees) or held, where held covers the ready list,
           the allocation slots, the recent takes and the waiting marks
``mark``   marks
=========  ===================================================================

Every node not written as used goes to the rebuild returns of the step and is listed
like a free node of the rebuilt channel. Results of frees and marks still in the bitmap
pipeline read the repaired word through the forward path. A rebuild sweep that ends with
the register still loaded (the error was found after the audit start, or a mark was lost
before the step) raises a new loss instead of the rebuild, so the channel waits for the
next audit.

10.5 Error events
-----------------

The ingress pipes, admission, the free-node manager, the queue manager, the scheduler,
the egress pipes and the counters collect their error events in a ``ctm_evt_queue``. The
queue takes up to N pushes per clock and writes the taken ones behind its tail in source
index order, so the pushes kept in a clock that fills it are always the lowest sources.
It shows its oldest entries on its pop ports (one for an event queue) and lets as many
leave per clock as are taken from the head. It passes its head on at one per clock to
``ctm_ras``, which takes an event from every unit in every clock. A push that finds no
room is counted, and the count of each clock leaves the queue one clock later on
``lost_o``. Each unit adds the losses of its own merges (further channels of
``ctm_bufm``, refused quarantine causes of ``ctm_qm``) and reports the sum on
``err_lost_o``. ``ctm_ras`` registers the counts of all units, adds them in the next
clock and saturates LostEvents bits 31:16.

The units whose events come from two levels keep a queue at each level. Each dequeue
pipe of ``ctm_qm`` and each scheduler pipe has its own queue, and a second queue of the
unit takes the pipes' outputs. The queue sizes are given in the interface
specification, section 9.1.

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
On-chip free stacks      16 x 2,048 x 21 bits                     1R1W, SECDED
Ingress staging          2 x 512 x 1,024 bits                     1R1W
Reorder buffer           2 x 512 slots x 8 beats x 266 bits       8 banks by beat, SECDED
Scheduler, admission     16K entries each                         Split and replicated per rule 6
Per-queue counters       2 lanes x 4 banks of 4K x 246 bits       1R1W per bank, SECDED
Write-error bits         3 copies x 16 banks of 32K x 13 bits     1R1W per bank, SECDED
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

The constraints hold one clock of 2,604 ps on ``clk_i`` with 50 ps of uncertainty. The
partners of the block are taken to be flops of the same clock with a fifth of the period
on their side of every port. Their delays are given in the following table.

==============  ================  ================  ==========================================
Ports           Maximum delay     Minimum delay     Reason for the minimum
==============  ================  ================  ==========================================
Data inputs     521 ps            20 ps             Earliest change after the partner's edge
``rst_ni``      521 ps            20 ps             Released from a flop of ``clk_i``
Outputs         521 ps            -26 ps            Held 26 ps after the edge, 1 % of the
                                                    period and above the 20 ps hold time of
                                                    the library's flops without scan
==============  ================  ================  ==========================================

The integrator synchronizes the release of ``rst_ni`` to ``clk_i`` (interface
specification, section 2.1), and no build holds a reset synchronizer, so the release must
reach the clear pin of every flop within one clock. It is timed by the recovery and
removal checks of OpenSTA, which ``syn/sta.tcl`` and ``syn/repair.tcl`` turn on. Both
report the worst slack and the failing endpoints of setup, hold, recovery and removal.
The netlist is not placed, so wires add no load beyond pin capacitance and high-fanout
nets carry only the buffers that the mapper inserts. The clock is ideal, so hold and
removal are checked against the 50 ps of uncertainty without clock skew.

13.1 RAM Mapping
----------------

An array of more than 4,096 bits in ``ctm_ram_1r1w`` or ``ctm_ram_1rw`` is tiled from
platform macros when ``CTM_RAM_MACROS`` is defined. Without it, as in simulation, lint
and ``make elab``, the wrappers infer the array. The macro tables and the choice of the
macro of least total area are kept in ``ctm_ram_macro_pkg``, one table per wrapper, and
both wrappers tile through ``ctm_ram_tiles``. It places depth in rows and width in
columns, enables one row per access and ties unused data bits to zero. A register holds the row of the last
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

==================================  ===========  ======================  ====================  ====================
RAM                                 Macro        Build D                 Build S               Build PnR
==================================  ===========  ======================  ====================  ====================
Ingress staging                     rf 128x64    2 x 512x1064: 4x17      2 x 512x1064: 4x17    2 x 512x1064: 4x17
Write data                          rf 32x46     16 x 32x1024: 1x23      16 x 32x1024: 1x23    16 x 32x1024: 1x23
Write commit records                rf 128x64    4 x 256x59: 2x1         4 x 256x47: 2x1       4 x 256x45: 2x1
Link memory                         rf 128x64    16 x 32,768x120: 256x2  16 x 512x114: 4x2     16 x 1,024x111: 8x2
Write-error bits                    rf 128x64    48 x 32,768x13: 256x1   48 x 512x13: 4x1      48 x 1,024x13: 8x1
Tail state                          rf 128x64    16 x 4,096x134: 32x3    16 x 4,096x121: 32x2  4 x 1,024x123: 8x2
Tail state tags                     rf 128x64    8 x 4,096x4: 32x1       8 x 4,096x4: 32x1     flops
Drain epochs                        rf 128x64    8 x 4,096x6: 32x1       8 x 4,096x6: 32x1     flops
Head state                          rf 128x64    4 x 4,096x187: 32x3     4 x 4,096x163: 32x3   4 x 256x167: 2x3
Linked counts, read copy            rf 128x64    8 x 4,096x23: 32x1      8 x 4,096x17: 32x1    8 x 256x18: 2x1
Linked counts, update copy          rf 128x64    8 x 4,096x24: 32x1      8 x 4,096x18: 32x1    8 x 256x19: 2x1
Committed counts, read copy         rf 128x64    8 x 4,096x23: 32x1      8 x 4,096x17: 32x1    8 x 256x18: 2x1
Committed counts, update copy       rf 128x64    8 x 4,096x23: 32x1      8 x 4,096x17: 32x1    8 x 256x18: 2x1
Fresh-head flags                    rf 128x64    8 x 4,096x20: 32x1      8 x 4,096x14: 32x1    flops
Admission charge owners             rf 128x64    8 x 4,096x309: 32x5     8 x 4,096x230: 32x4   2 x 1,024x243: 8x4
Admission charge words              rf 128x64    8 x 4,096x309: 32x5     8 x 4,096x230: 32x4   4 x 512x243: 4x4
Admission charge totals             rf 128x64    16 x 4,096x29: 32x1     16 x 4,096x23: 32x1   4 x 1,024x24: 8x1
Admission release owners            rf 128x64    4 x 4,096x309: 32x5     4 x 4,096x230: 32x4   2 x 512x243: 4x4
Admission release totals            rf 128x64    8 x 4,096x29: 32x1      8 x 4,096x23: 32x1    4 x 512x24: 4x1
Quarantine flags                    rf 128x64    8 x 4,096x4: 32x1       8 x 4,096x4: 32x1     flops
Free node local stacks              rf 128x64    16 x 2,048x21: 16x1     16 x 512x14: 4x1      16 x 1,024x15: 8x1
Free bitmaps                        rf 128x64    64 x 512x137: 4x3       flops                 flops
Scheduler deficit at issue          rf 128x64    4 x 4,096x26: 32x1      4 x 4,096x26: 32x1    4 x 256x26: 2x1
Scheduler deficit corrections       rf 128x64    4 x 4,096x26: 32x1      4 x 4,096x26: 32x1    4 x 256x26: 2x1
Scheduler queue state               rf 128x64    4 x 4,096x26: 32x1      4 x 4,096x26: 32x1    4 x 256x26: 2x1
Scheduler quanta                    rf 128x64    4 x 4,096x24: 32x1      4 x 4,096x24: 32x1    4 x 256x24: 2x1
Scheduler active flags, set copy    rf 128x64    4 x 4,096x4: 32x1       4 x 4,096x4: 32x1     flops
Scheduler active flags, clear copy  rf 128x64    4 x 4,096x4: 32x1       4 x 4,096x4: 32x1     flops
Scheduler list A links              rf 128x64    2 x 8,192x20: 64x1      2 x 8,192x20: 64x1    2 x 512x15: 4x1
Scheduler list B links              rf 128x64    2 x 8,192x20: 64x1      2 x 8,192x20: 64x1    2 x 512x15: 4x1
Scheduler pause cap releases        rf 128x64    2 x 256x26: 2x1         2 x 256x26: 2x1       2 x 256x26: 2x1
Per-queue counters                  rf 128x64    8 x 4,096x246: 32x4     8 x 4,096x246: 32x4   8 x 256x246: 2x4
Read reorder banks                  rf 128x64    16 x 512x266: 4x5       16 x 512x266: 4x5     16 x 512x266: 4x5
Read reorder records                rf 128x64    2 x 512x45: 4x1         2 x 512x39: 4x1       2 x 512x36: 4x1
Read record queue                   rf 128x64    2 x 1,024x73: 8x2       2 x 1,024x67: 8x2     2 x 1,024x64: 8x1
Build S bank groups                 ram 2048x39  none                    64 x 8,192x266: 4x7   64 x 16,384x266: 8x7
==================================  ===========  ======================  ====================  ====================

FIFOs and the charge tables stay in flops in every build. No array of more than 4,096
bits is left in flops in any build, and the one larger group of flops is a register.
This was checked on ``f15cfdb`` with
``syn/flop_arrays.sh``, which elaborates each build as the flow does (``read_slang`` and
``proc`` with ``CTM_RAM_MACROS``) and lists every inferred array and every group of flops
driven by one signal. The largest of them are given in the following table, with the
bits of one instance and the number of instances in build PnR. Arrays of exactly 4,096
bits are at the limit and stay in flops.

==============================  ========  =============  ==========  ==========  ==========
Array                           Unit      Shape, PnR     Bits, PnR   Bits, S     Bits, D
==============================  ========  =============  ==========  ==========  ==========
Active configuration            ctm_csr   register       4,775       4,773       4,785
(``active_q``)
Reorder beat arrival flags      ctm_rd    2 x 512x8      4,096       4,096       4,096
(``arrived_q``)
Tail state tags                 ctm_qm    2 x 1,024x4    4,096       RAM         RAM
Quarantine flags                ctm_adm   2 x 1,024x4    4,096       RAM         RAM
Dequeue expansion queue         ctm_qm    2 x 16x216     3,456       3,440       3,920
(``u_xq``)
Fresh-head flags                ctm_qm    8 x 256x15     3,840       RAM         RAM
Ingress pending packets         ctm_ing   2 x 256x15     3,840       3,840       3,840
(``u_pend``)
Scheduler in-flight table       ctm_sch   2 x 32x102     3,264       3,392       3,392
Read line FIFO                  ctm_rd    2 x 3x1038     3,114       3,114       3,114
Write commit cell counts        ctm_wr    512x6          3,072       3,072       3,072
(``remain_q``)
Drain epochs                    ctm_qm    4 x 512x6      3,072       RAM         RAM
==============================  ========  =============  ==========  ==========  ==========

The active configuration is one ``cfg_t`` register rather than an array, and synthesis
keeps flops only for its shadowed fields (section 14.1). The arrival flags are set per
beat by the read returns and cleared per slot by the drain, so they need more write
ports than a macro gives.

Several RAMs are held in more than one copy because a 1R1W macro has one read port. The
copies are given in the following table.

==============================  =========================================  ==========================================
RAM                             Copies                                     Reason
==============================  =========================================  ==========================================
Tail state                      One per read port and write port, and a    Two enqueue lanes read and write the
                                tag copy per write port                    state of any queue in one clock. The live
                                                                           word is chosen by the XOR of the tags
Linked and committed counts     A read copy and an update copy             The count event reads the update copy
                                                                           while the dequeue pipeline reads the read
                                                                           copy in the same clock
Admission charge words and      The owner copy of each ingress lane, a     The owner copy is read for the lane's own
totals                          totals copy per decision lane and a word   read-modify-write while every decision and
                                copy per release lane                      release lane reads in the same clock
Scheduler deficit               An issue copy and a correction copy        The issue and the correction read the
                                                                           deficit of different queues in one clock
Free bitmaps                    Each lane's copy replicated per reading    Both lanes read-modify-write one channel's
                                lane                                       bitmap in one clock, and the entry is the
                                                                           XOR of the lane copies
==============================  =========================================  ==========================================

Build D's link memory is the largest tiled RAM. Each of its 16 banks is a
``ctm_ram_1r1w`` of 32,768 words of 120 bits, because the deepest 1R1W macro of the
platform has 128 words. The bank is 256 rows by 2 columns of ``fakeregfile_128x64``, and
the read data passes a 256-to-1 multiplexer per bit after the macros. The figures of one
bank are from a unit run of ``ctm_ram_1r1w`` with ``Depth`` 32,768 and ``Width`` 120 on
``f15cfdb`` (``make synth SYNTH_UNITS=ctm_ram_1r1w:Depth=32768,Width=120``), which
synthesizes the wrapper alone with the flow settings of ``syn/``, buffers it with
``syn/repair.tcl`` and times it with ``syn/unit.sdc`` (section 13.4). The 16 banks are 16
times one bank. They are given in the following table.

===============================  =====================  =====================
Item                             One bank               Build D, 16 banks
===============================  =====================  =====================
Macros                           512                    8,192
Macro area                       140,897 um2            2.254 mm2
Standard cells                   65,252                 1,044,032
Standard cell area               6,418 um2              0.103 mm2
Flops (row of the last read)     8                      128
Multiplexer, decode and ties     53,230                 851,680
Buffers and inverters            12,014                 192,224
Read stages                      2                      2
Macro output to the read data    454 ps                 454 ps
===============================  =====================  =====================

The read takes two clocks. The address reaches every macro of the bank in the first, and
in the second the macro output passes the multiplexer into ``rd_code_o`` of
``ctm_qm_link_bank``. Of the 454 ps of that path, 218 ps are the macro's read delay and
236 ps are the multiplexer. The row register reaches the same output in 566 ps. The unit
run has no wires, and the 512 macros of a bank spread over at least 0.14 mm2, so layout
will add wire delay to this path. The read address fans out to 512 macro pins per bit,
which the unit run cannot buffer because it starts at an input port, so the run fails by
6,208 ps on 37,888 endpoints, all of them from input ports. No path from a register or
a macro fails.

A two-port SRAM of 32,768 words of 120 bits per bank would hold the bank in one macro. The
macro output would go straight to ``rd_code_o``, so the multiplexer, the row register and
the address and data trees to 512 macros would go, which is 65,252 cells per bank and
about 1.04 million cells in build D. The read would still take two clocks. The platform
gives no SRAM of that size, so its area is not given here. The register file tiles hold
0.034 um2 per bit, which puts the 3.93 Mbit of one bank at 132,000 um2 without the 8
unused bits of each word.

13.2 Results
------------

The figures measured by ``make synth`` for each build are given in the following table,
with the commit whose content was synthesized. Area includes the macros at their library
area, and a failing endpoint is a register or macro input with negative setup slack at
the slow corner. Run time and memory are those of the flow's synthesis step. "Buffered"
is the same netlist after ``repair_design -buffer_gain 4.0`` (``syn/repair.tcl``), which
buffers and sizes for slew, capacitance and fanout with a wire-load estimate and no
placement.

========  =========  ==========  ==========  ======  ============  ============  ===========
Build     Commit     Cells       Area (mm2)  Macros  Worst slack,  Worst slack,  Run time,
                                                     failing       buffered      peak memory
========  =========  ==========  ==========  ======  ============  ============  ===========
S         ed2c838    4,043,174   9.16        11,692  -27,680 ps,   -579 ps,      54 min,
                                                     271,792       18            11.1 GiB
D         ed2c838    4,837,776   6.00        20,076  -39,588 ps,   -576 ps,      80 min,
                                                     477,925       350           13.8 GiB
PnR       9eb79c3    2,672,072   12.60       4,710   -1,466 ps,    not run       25 min,
                                                     24,644                      7.0 GiB
========  =========  ==========  ==========  ======  ============  ============  ===========

These runs were timed with the constraints of their commit, which did not time
``rst_ni``, left recovery and removal unchecked and gave outputs a minimum delay of
+20 ps. Their figures are setup slack only. Build S has not been timed with the present
constraints. Its synthesis on ``e613591`` was ended by signal 9 after 90 minutes, at a
peak of 9.3 GiB in Yosys's generic optimization, and left no netlist. Until it is timed,
the recovery and removal slack of the reset release and the hold slack of the outputs
are not known. Before layout the reset is one net from ``rst_ni`` to the clear pin of
every flop, which synthesis does not buffer, so recovery is expected to fail there
until the reset tree is built during layout.

The build S run started at 23:46 UTC on 20 December 2026. Its content is that of
``ed2c838`` before the RTL was formatted, which changes no logic, and build D followed on
the same content. Build PnR was last synthesized on earlier content, before the
scheduler, free-node, containment and link changes that the S and D runs include.

A ``make synth`` run of build PnR on ``f15cfdb`` gave no figures. Its Yosys process was
ended by the kernel's out-of-memory killer after 48 minutes (1,490 CPU s), at a peak of
7.3 GB, in the technology mapping that follows the generic optimization. The machine's
memory was shared with other builds at the time. Builds S and D were not run on
``f15cfdb``, because they need 14 to 19 GB.

The figures of each unit of build S are given in the following table. A unit's figures
cover all its instances and submodules, the RAM wrappers included, and its slack is that
of the worst path that ends in it. A number after a unit is its instance count. The
worst slack and the failing endpoints are those before buffering, and the last column
gives the buffered netlist. In the macro column ``rf`` is ``fakeregfile_128x64``,
``rf32`` is ``fakeregfile_32x46`` and ``ram`` is ``fakeram7_2048x39``.

====================  =========  ===========  ==============  ===========  =========  ===========
Unit                  Cells      Area (um2)   Macros          Worst slack  Failing    Buffered
====================  =========  ===========  ==============  ===========  =========  ===========
``ctm_sram_chan`` 16  381,159    6,055,919    1,792 ram       -43 ps       240        met
``ctm_adm``           538,254    1,042,415    3,584 rf        -21,041 ps   124,013    met
``ctm_qm``            746,029    1,003,581    3,328 rf        -27,680 ps   119,952    met
``ctm_sch``           244,456    311,513      1,028 rf        -11,314 ps   9,734      met
``ctm_cnt``           187,294    301,924      1,024 rf        -18,336 ps   14,349     met
``ctm_rd`` 2          618,132    176,620      360 rf          -1,748 ps    2,332      -579 ps, 18
``ctm_bufm``          884,080    140,635      64 rf           189 ps       0          met
``ctm_ing`` 2         113,226    52,208       136 rf          -876 ps      962        met
``ctm_wr``            160,696    51,488       8 rf, 368 rf32  -2,511 ps    14         met
``ctm_csr``           60,926     8,460        none            1,198 ps     0          met
``ctm_egr`` 2         57,274     8,102        none            1,188 ps     0          met
``ctm_ras``           48,075     5,992        none            -11,455 ps   196        met
Core and top          3,573      342          none            742 ps       0          met
====================  =========  ===========  ==============  ===========  =========  ===========

The worst path of each failing unit before buffering is given in the following table.

=================  ===========  ==================================================================
Unit               Worst slack  Worst path
=================  ===========  ==================================================================
``ctm_qm``         -27,680 ps   Enqueue step register (``u_enq``) to the tail state read data
                                register (``u_tail.u_state``)
``ctm_adm``        -21,041 ps   Decision history register ``hist_q`` to ``u_decide.depth_q``
``ctm_cnt``        -18,336 ps   ``u_adm`` history register ``hist_q`` to the counter event
                                register ``evt_q``
``ctm_ras``        -11,455 ps   Quarantine action queue read pointer to the scrubber's head
                                index
``ctm_sch``        -11,314 ps   The same read pointer in ``ctm_ras`` to the operation FIFO count
``ctm_wr``         -2,511 ps    Commit register ``u_rob.commit_o`` to itself
``ctm_rd``         -1,748 ps    Reorder drain pointer to the drain stage's error flag
``ctm_ing``        -876 ps      Staging read line of ``ctm_wr`` to ``rd_hit_q``
``ctm_sram_chan``  -43 ps       W FIFO read pointer to the bank macros' ``wd_in``
=================  ===========  ==================================================================

Before buffering most failing endpoints are macro inputs. Synthesis maps each kept
module alone and assumes one standard load on each output, so it buffers neither the
5 fF macro inputs, which a tiled RAM puts on one net 32 times or more, nor a net that
fans out inside the next unit. All of these paths meet timing after buffering, so what
remains is the logic depth of one path, the in-flight count of ``ctm_rd``. It was
changed since, and so was the write data path of ``ctm_sram_chan`` (section 13.3).

The figures of each unit of build D are given in the following table, in the same form.

====================  =========  ===========  ==============  ===========  =========  ===========
Unit                  Cells      Area (um2)   Macros          Worst slack  Failing    Buffered
====================  =========  ===========  ==============  ===========  =========  ===========
``ctm_qm``            1,856,339  3,473,368    11,904 rf       -39,588 ps   291,822    met
``ctm_adm``           695,470    1,235,024    4,224 rf        -25,007 ps   158,496    met
``ctm_bufm``          757,875    375,338      1,024 rf        134 ps       0          -145 ps, 332
``ctm_sch``           247,608    311,773      1,028 rf        -11,343 ps   9,734      met
``ctm_cnt``           186,695    301,577      1,024 rf        -23,451 ps   14,350     met
``ctm_rd`` 2          640,321    178,775      360 rf          -1,806 ps    2,351      -576 ps, 18
``ctm_wr``            163,919    52,172       8 rf, 368 rf32  -2,504 ps    14         met
``ctm_ing`` 2         112,210    52,138       136 rf          -711 ps      962        met
``ctm_csr``           61,021     8,469        none            1,255 ps     0          met
``ctm_egr`` 2         59,555     8,437        none            1,068 ps     0          met
``ctm_ras``           53,969     6,709        none            -11,524 ps   196        met
Core and top          2,794      243          none            774 ps       0          met
====================  =========  ===========  ==============  ===========  =========  ===========

After buffering, build D fails in two units. Their path groups are given in the following
table, with the number of failing endpoints in each.

============  ===========  =========  ====================================================
Unit          Worst slack  Failing    Path
============  ===========  =========  ====================================================
``ctm_rd``    -576 ps      18         Read channel entry valid flags to ``inflight_q``,
                                      changed since (section 13.3)
``ctm_bufm``  -145 ps      325        A channel's bitmap address ``u_bitmap.d_addr`` to
                                      the error event queue slots
``ctm_bufm``  -87 ps       4          The same address to the event merge count
                                      ``merge_lost_q``
``ctm_bufm``  -67 ps       3          The same address to the event queue count
============  ===========  =========  ====================================================

13.3 Timing Changes
-------------------

The paths changed in the RTL since the build S and D runs are given in the following
table. They have not been re-timed by ``make synth``. Each was checked by a unit run
instead, which synthesizes the named modules with the flow settings of ``syn/``, buffers
the netlist with ``repair_design -buffer_gain 4.0`` and times it with the constraints of
``syn/constraints.sdc`` of its commit, which did not yet time ``rst_ni``. A figure is the
worst setup slack of the whole unit run at the slow corner, with the number of failing
endpoints where there are any.

==============================  ================================  ==================  ============  =========
Path                            Change                            Unit run            Before        After
==============================  ================================  ==================  ============  =========
Read channel entry valid flags  Each channel's table full flag    ``ctm_rd``, build   -577 ps (9    632 ps
to the in-flight count          is a register, set from a count   D                   endpoints)
(``ctm_rd``, ``ctm_rd_chan``)   of entries in use. Both
                                candidate issue counts are
                                summed from the requests in a
                                balanced tree, and the limit
                                compare only selects between
                                them
W FIFO read pointer to the      The check bits are added before   ``ctm_sram_chan``,  1,298 ps      1,265 ps
bank macros' ``wd_in``          the W FIFO, so the write data     build PnR
(``ctm_sram_chan``)             net of the bank group starts at
                                the FIFO read mux
Pause room to the selection     The room flag is registered from  ``ctm_sch``, build  251 ps from   206 ps
and the issue                   the room after the take, with     D                   registers     from
(``ctm_sch_cap``,               the three cases of the take                                         registers
``ctm_sch_pipe``)               compared in parallel. The issue
                                reads the flag of its class to
                                hold a service back
Stack count of one channel to   The round-robin stack grant is    ``ctm_bufm``,       none          311 ps
another channel's cache count   registered, and the granted       build S
(``ctm_bufm``)                  channel spills or refills in the
                                next clock
Same, the channel side          Same                              ``ctm_bufm_chan``,  none          172 ps
                                                                  build D
==============================  ================================  ==================  ============  =========

The read path figures are from ``ed2c838`` (before) and ``41828eb`` (after). The issue
decisions, the count and the latencies are unchanged, and the unit run holds 317,697
cells against 324,061 before. The worst path of the unit is still the one into
``inflight_q``, now from the read pointer of a channel's burst queue.

The pause room row compares ``a19fcda`` with ``a9592d1``, and in both runs the worst
path from a register is the class list count through the selection back to the count.
The defer FIFO of the list B push port, added after that run, has not been timed.

The bank group path meets timing after buffering both before and after its change, so
its figures are also given before buffering, where it was the worst path of build PnR
(-1,466 ps on ``9eb79c3``). The unit run before buffering went from -1,491 ps (736
endpoints, the worst on ``wd_in``) to -47 ps (1,792 endpoints, all on the AW address to
the macros' ``addr_in``), on ``a19fcda`` and ``3d3d740``.

The stack path failed by 123 ps in build D with plain ``repair_design`` on ``02fe63e``
and passed with gain buffering, so no unit run before the change exists. The ``ctm_bufm``
figure is from ``e95ff89``. In that run the stack requests reach the grant registers with
993 ps to spare and the cache counts with 740 ps, and the worst path runs from a
channel's ready list through the bitmap result to the error event queue. On ``6b4e6f0``
the worst path was the event merge count, with 18.5 ps, so its channel flags are now
registered and counted in the next clock, which leaves ``err_lost_o`` in the same clock
as before. The whole unit needs more memory in build D than a unit run may take, so its
channel side was run alone on ``6b4e6f0``, with 405 ps into the cache counts.

Plain ``repair_design`` inserts no buffers on nets to macro pins, so ``syn/repair.tcl``
gives it a buffer gain. Without it, the full build D figure on ``02fe63e`` was
-12,097 ps.

Unit runs of build D units on content after ``02fe63e`` are given in the following
table, with the same buffering. The runs on ``a19fcda`` are of the formatted RTL of the
build S run and were also timed before buffering.

=================  ===========  ==========  ==============  ==================================
Unit run           Commit       Buffered    Not buffered    Note
=================  ===========  ==========  ==============  ==================================
``ctm_adm``        ``035bf37``  182 ps      not timed       -7,996 ps with plain
                                                            ``repair_design``
``ctm_qm_tail``    ``035bf37``  1,007 ps    not timed       From registers. The paths from the
                                                            queue number inputs fail, because
                                                            their nets of up to 771 macro pins
                                                            are not buffered in the unit run
``ctm_ing``        ``a19fcda``  254 ps      -118 ps (476)   Staging macros' ``waddr_in``
``ctm_wr``         ``a19fcda``  754 ps      823 ps
``ctm_egr``        ``a19fcda``  1,197 ps    1,222 ps
``ctm_ras``        ``a19fcda``  662 ps      940 ps
=================  ===========  ==========  ==============  ==================================

The shared scrub write-back queue of the queue manager was checked by build D unit runs
of the same kind on the queue manager's branch: the enqueue with ``ctm_qm_link`` has
114 ps, ``ctm_qm_tail`` 1,124 ps and ``ctm_qm_deq`` 314 ps from registers (its paths from
the ``commit_i`` and ``lnk_cnt_i`` inputs fail by 722 ps, because a unit run cannot
buffer an input port). The deeper W and AW FIFOs of ``ctm_wr`` (section 4) have not been
timed by a unit run.

13.4 Unit Runs of Build PnR
---------------------------

The whole build PnR gave no figures on ``f15cfdb`` (section 13.2), so its units were
synthesized and timed one at a time on that commit with
``make synth SYNTH_UNITS="ctm_sch ctm_adm ..."``. A unit run synthesizes the module flat
with the flow settings of ``syn/``, as the synthesis step of ``make pnr`` does, times the
netlist with OpenSTA against ``syn/unit.sdc`` and buffers it with ``syn/repair.tcl``
against the same constraints. These runs used the unit budget of that commit, which left
a fifth of the period beyond every port, so a path between two units could take four
fifths of the period on each side. They have not been repeated with the present budget
of half the period on each side (section 13.5), which affects only the paths from and to
the ports of a unit. Flow memory was limited to 6 GB per run. The runs of ``ctm_sch``
and ``ctm_adm`` were made with the same flow steps
and scripts before ``SYNTH_UNITS`` was added to ``scripts/synth.sh``. No RTL changed
between them and the later runs.

The figures of each unit are given in the following table. Flops, macros and logic split
the cells and area of the unit. The logic holds the read multiplexers of the tiled RAMs,
whose size is given as 2-to-1 multiplexer bits computed from the tile geometry of section
13.1 (rows less one, times the width, summed over the instances). They are not counted in
the netlist. In build D's link memory, 30,600 such bits map to 53,230 gates (section 13.1).

========================  ========  =========  ======  ======  ========  =========  ==============  ========
Unit run                  Cells     Area       Flops   Macros  Logic     Read mux   Worst slack     Buffered
                                    (um2)                                bits       (failing)
========================  ========  =========  ======  ======  ========  =========  ==============  ========
``ctm_sch``               160,646   35,018     19,005  52      141,589   640        272 ps          met
``ctm_adm``               138,772   74,628     12,140  208     126,424   8,736      -319 ps (235)   met
``ctm_qm_deq``, pipe 0    164,775   35,268     28,783  44      135,948   626        422 ps          met
``ctm_qm_enq``            38,623    5,412      6,253   0       32,370    0          647 ps          met
``ctm_qm_tail``           62,657    25,770     8,568   64      54,025    3,444      694 ps          met
``ctm_qm_link_bank``,      12,100    5,809      1,024   16      11,060    777        640 ps          met
one of 16
``ctm_ras``               47,582    5,806      4,504   0       43,078    0          807 ps          met
``ctm_egr``, one of two   28,123    4,001      5,581   0       22,542    0          1,156 ps        met
========================  ========  =========  ======  ======  ========  =========  ==============  ========

The queue manager as a whole did not fit in the 6 GB limit (the mapper stopped at
5.98 GB after 34 minutes), and nor did ``ctm_qm_link`` with its 16 banks (after 11
minutes). Its parts were therefore run one at a time: one of the two dequeue pipes, the
enqueue, the tail state and one link memory bank. The bank arbitration of
``ctm_qm_link``, the event merge and the error queue were not run alone. The units ``ctm_ing``, ``ctm_wr``, ``ctm_cnt``, ``ctm_csr`` and the
core's read multiplexer were not run on ``f15cfdb``, nor were ``ctm_bufm`` and
``ctm_rd``.

The worst slack before buffering includes the paths from input ports. The only failing
paths are those of ``ctm_adm``, from the decision history register ``hist_q`` to the
shared and head use counts of ``u_group``. The history bit drives 40 loads through one
inverter, which takes 1,077 ps unbuffered and slows the next gate to 494 ps, and the
logic after them takes 1,150 ps. These paths meet timing after buffering. After
buffering no endpoint of any of these runs has negative slack, so no RTL path was
pipelined or restructured.

The flops take 26 to 51 % of the standard cell area of a unit, the rest being logic. The
macros take 77 % of the area of ``ctm_adm``, 68 % of ``ctm_qm_tail``, 41 % of
``ctm_sch`` and 34 % of ``ctm_qm_deq``.

13.5 Unit Layout
----------------

``make pnr`` lays out units of build PnR one at a time with the stock OpenROAD flow for
ASAP7: synthesis with the unit as top, floorplan, placement, clock tree synthesis,
routing and the final reports. ``scripts/pnr.sh`` runs each unit of ``PNR_UNITS`` into a
folder of its own under ``build/pnr``, unless ``PNR_RUN`` names another folder. A unit
is a module name, with parameters after a colon where it needs them (``ctm_rd:Pipe=1``),
and by default every unit of the build is run, the smallest first. The flow settings of
build PnR in ``syn/config.mk`` apply, with the unit synthesized flat, a core utilization
of 40 % and a placement density of 0.55. ``scripts/pnr_report.py`` then reads each
unit's reports into the layout table of the README, and it fails on a missing report or
a line it cannot parse.

Every unit is timed against ``syn/unit.sdc``. It holds one clock of 2,604 ps on
``clk_i`` with 50 ps of uncertainty. Each other input and output faces a flop of a
neighbouring unit, so every boundary gets the same budget. The maximum delay is 1,302 ps
(half the period), so the two sides of a boundary sum to one period and a path between
two units that pass their own runs fits in one clock. The minimum delay is 26 ps (1 % of
the period, above the 20 ps hold time of the library's flops without scan): an input may
change that soon after the edge, and an output must not change sooner. The reset input
carries the same delays, and its release is timed by the recovery and removal checks at
the flops it clears, because its deassertion is synchronous to ``clk_i``. Inputs are
driven by ``BUFx2_ASAP7_75t_R`` and every output carries 3.898 fF. A combinational path
from an input to an output port of a unit is left no time by this budget, so such a unit
fails (``ctm_core_rd_mux``, listed in the known issues of the verification plan).

The platform keeps every cell with ``xp`` in its name out of use, and with them its
hold buffers ``HB1xp67`` to ``HB4xp67``. Unit runs allow the hold buffers, because the
minimum input delay leaves hold to be repaired on whole buses after the clock tree is
built. After the final report ``syn/unit_report.tcl`` writes the worst setup slack at
the slow corner (WC), the worst hold slack at the fast corner (BC) and whether every
net is routed, which the flow's own metrics give only as the worst over both corners.

A unit passes with every net routed, no violation left by the detailed router, no
negative setup slack at the slow corner and no negative hold slack at the fast corner.
The units whose settings differ from the defaults are given in the following table.

===================  =====================  ===============================================
Unit                 Setting                Reason
===================  =====================  ===============================================
``ctm_core_rd_mux``  Core utilization 8 %   The mux has 1,988 pins on 213 um2 of cells, so
                                            its die is sized by the pin slots of the IO
                                            placer. It takes only the pipe bit of each R
                                            channel ID, because a die sized for the whole R
                                            payload (6,242 pins) needed 10 GB in detailed
                                            routing
===================  =====================  ===============================================

14. Registers and Counters
==========================

14.1 Shadowed configuration
---------------------------

Every configuration register of ``ctm_csr`` is a flop written by APB. These flops are
the shadow copy and are what a read returns. They are gathered into one ``cfg_t`` value,
and a second ``cfg_t`` register holds the active copy. A constant mask names the
shadowed fields, and ``cfg_o`` takes those fields from the active copy and every other
field from the shadow copy, so a new shadowed register is one line of the mask function.
A Commit write copies the whole shadow value into the active register at the end of its
access phase. Only the masked bits of the active register are used, so synthesis keeps
flops for those alone.

The active register loads once in the first clock after reset, which starts it at the
reset values without a second list of them. In that clock ``cfg_o`` takes every field
from the shadow copy. Commit bit 1 is a registered compare of the masked fields of the
two copies. It lags the copies by one clock, which no APB access can observe because an
access takes two clocks.

Admission reads all the configuration of a decision in one stage, and the scheduler
registers its configuration once per clock, so a commit between two clocks never gives
one operation a mix of two sets.

14.2 Counter copies
-------------------

At 64 bytes the counters take 1.55 updates per clock, and two admission decisions can
update one queue in one clock (DR-11). ``ctm_cnt`` therefore keeps one copy of the
counters per admission lane. Each copy is a 237-bit word per queue, holding the five
partial counts and the restarted bit, with 9 check bits. A copy is split into four banks
by queue bits 1:0, so the shared sweep clears the 16,384 rows of a copy in 4,096 clocks.
Two copies of 16K words are 8.1 Mbit in builds S and D, and 0.5 Mbit in the PnR config.

Each lane runs a read-modify-write pipeline of four stages, given in the following
table. One update enters per clock and never waits.

=====  ==========================================================================
Stage  Work
=====  ==========================================================================
0      The update reads its bank. A software access is issued in another bank in
       the same clock, or rides on the update when it names the same queue.
1      The bank output is selected and decoded.
2      The word is forwarded, restarted on a double-bit error, and the counts are
       added.
3      The word is encoded and written back, and a software result goes to the sum.
=====  ==========================================================================

A read in stage 0 misses the writes of the three operations issued in the three clocks
before it, because the RAM returns the old word when it is read and written in one clock.
Stage 2 therefore compares its queue with the operation in stage 3 and with the two
words written in the previous two clocks, and takes the newest match. Back-to-back
updates of one queue, and updates of one queue in the same clock on both lanes, are then
exact, because each lane counts only its own updates.

A software access holds one request per lane until that lane issues it. A clear writes
zero without a read, so it neither checks nor reports the old word. When both lanes have
answered, the selected counter of the two words is summed modulo its width and returned
with the OR of the restarted bits. An access waits only while its lane updates another
queue of the same bank in every clock.

14.3 Counter errors
-------------------

Each lane can report one error event per slot and clock, so up to four events arise in
one clock. They enter a four-entry event queue (section 10.5), and every event that
finds it full is counted in LostEvents bits 31:16.
