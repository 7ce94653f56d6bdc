=====================================
Cradock-TM Interface Specification
=====================================

1. Function
===========

Cradock-TM is the egress traffic manager of a 4x100G switch. Packets arrive on two
1,024-bit AXI4-Stream pipes, are admitted or dropped once their length is known, are
stored in a shared buffer and queued on one of the queues, and leave on two 1,024-bit
AXI4-Stream pipes. Egress pipe 0 serves ports 0 and 1, and egress pipe 1 serves ports 2
and 3. Everything runs on one clock, ``clk_i``, at 384 MHz.

Two builds share this interface except for the memory ports. Build D (``ctm_top_d``)
stores packets in external memory through sixteen 256-bit AXI4 master channels. Build S
(``ctm_top_s``) has the same sixteen channels inside the block, each on a 1 MiB on-chip
bank group, and has no memory ports.

The sizes of each build are given in the following table.

========================  ===========  ===========  ===========
Item                      Build D      Build S      PnR config
========================  ===========  ===========  ===========
Queues                    16,384       16,384       1,024
Queue index per class     512          512          32
Nodes (2 KiB each)        524,288      8,192        16,384
Buffers (256 bytes each)  4,194,304    65,536       131,072
Buffer space              1 GiB        16 MiB       32 MiB
Channel address width     26 bits      20 bits      21 bits
========================  ===========  ===========  ===========

A queue identifier is ``{port[1:0], class[2:0], index}``. The port and class of a
queue are its egress port and its priority. A queue's egress pipe is ``port[1]``.

2. Ports
========

2.1 Clock and reset
-------------------

The clock and reset ports are listed in the following table.

==================  ===  ===========================================================
Port                Dir  Description
==================  ===  ===========================================================
``clk_i``           in   Clock, 384 MHz
``rst_ni``          in   Asynchronous reset, active low, deassertion synchronous to
                         ``clk_i`` (synchronized by the integrator)
``partner_rst_no``  out  Reset for the stream partners and memory controllers, low
                         from ``rst_ni`` low until initialization has completed
==================  ===  ===========================================================

2.2 Ingress stream
------------------

Each ingress pipe ``p`` (0 or 1) has the AXI4-Stream slave ports below. Bits of pipe
``p`` are the ``p``-th element of each packed array.

=====================  ===  ==================  =====================================
Port                   Dir  Width per pipe      Description
=====================  ===  ==================  =====================================
``s_axis_tvalid_i``    in   1                   Beat valid
``s_axis_tready_o``    out  1                   Beat accepted when both are high
``s_axis_tdata_i``     in   1,024               Packet bytes, byte 0 in bits 7:0
``s_axis_tkeep_i``     in   128                 Byte enables
``s_axis_tlast_i``     in   1                   Last beat of the packet
``s_axis_tuser_i``     in   queue width + 4     ``{ect, err, in_port[1:0], queue}``
=====================  ===  ==================  =====================================

The queue, the ingress port and the ECN-capable bit ``ect`` are sampled on the first
beat of a packet, and the error bit on the last beat. Ports 0 and 1 normally enter on pipe 0 and ports 2 and 3
on pipe 1, but the block does not check this.

2.3 Egress stream
-----------------

Each egress pipe has the AXI4-Stream master ports below, and the block also takes one
credit return per egress port.

=====================  ===  ==================  =====================================
Port                   Dir  Width per pipe      Description
=====================  ===  ==================  =====================================
``m_axis_tvalid_o``    out  1                   Beat valid
``m_axis_tready_i``    in   1                   Beat taken when both are high
``m_axis_tdata_o``     out  1,024               Packet bytes, byte 0 in bits 7:0
``m_axis_tkeep_o``     out  128                 Byte enables, contiguous from bit 0
``m_axis_tlast_o``     out  1                   Last beat of the packet
``m_axis_tdest_o``     out  2                   Egress port of the packet
``m_axis_tuser_o``     out  queue width + 2     ``{err, ecn, queue}``
``port_credit_i``      in   4 (one per port)    One credit of 64 wire bytes per pulse
=====================  ===  ==================  =====================================

The queue and ECN bit are valid on every beat of a packet. The error bit is valid on
the last beat and is zero on the other beats.

A MAC pulses ``port_credit_i`` of its port once for every 64 wire bytes it has drained
from its buffer, whatever PortCredit holds. A frame of length ``L`` counts ``L + 20``
wire bytes whatever WireOverhead holds, where ``L`` is the bytes it received, also for a
frame that ends with the error bit set. The bytes short of 64 at the end of a frame are
carried into the next one. Only one pulse per clock is taken, so a MAC that drains more
than 64 bytes in a clock sends the extra pulses in later clocks. Section 5.3 gives the
use of the credits and the buffer a MAC needs.

2.4 Memory channels (build D)
-----------------------------

Each of the sixteen channels ``c`` is an AXI4 master with the signals below. The
ID width is 8 bits, the data width 256 bits, and every burst has ``size`` 5 (32 bytes)
and ``burst`` INCR. Write IDs are 0 to 15 in each channel with the upper ID bits zero,
and at most 16 writes are outstanding per channel. A burst's write data can be presented
before its write address while all 16 IDs are in use, and the slave may hold
``wready`` low until the address arrives. Read IDs are ``{pipe, 3'b000, tag[3:0]}``, and
each egress pipe has at most 16 reads outstanding per channel, one per tag. The slave
may return reads of different IDs in any order and may interleave their beats. A read
is outstanding from the clock after its AR handshake until its last beat is taken. A read
response whose ID is not outstanding is taken, dropped and logged as error code 14
(section 9) with the channel in the upper bits of the node field.

A read burst can cover beats that were never written (section 3). The buffer memory must
therefore be initialized before use, or report a read error on such a beat per beat and
with no other effect, such as an event or a halt of its own. Where neither holds, the
ReadBurst register must be set to 1 (section 8.1).

====================================================  ===  ==============================
Ports                                                 Dir  Notes
====================================================  ===  ==============================
``m_axi_aw{valid,id,addr,len,size,burst}_o``          out  Write address
``m_axi_awready_i``                                   in
``m_axi_w{valid,data,strb,last}_o``                   out  Write data, strobes all ones
``m_axi_wready_i``                                    in
``m_axi_b{valid,id,resp}_i``, ``m_axi_bready_o``      in   Write response
``m_axi_ar{valid,id,addr,len,size,burst}_o``          out  Read address
``m_axi_arready_i``                                   in
``m_axi_r{valid,id,data,resp,last}_i``                in   Read data
``m_axi_rready_o``                                    out
====================================================  ===  ==============================

2.5 Flow control, registers and interrupt
-----------------------------------------

The remaining ports are listed in the following table.

==================  ===  =====  ==========================================================
Port                Dir  Width  Description
==================  ===  =====  ==========================================================
``pfc_xoff_o``      out  32     XOFF request per ingress group ``{in_port, class}``
``pfc_pause_i``     in   32     Pause status per egress ``{port, class}`` from the MAC
``psel_i``          in   1      APB select
``penable_i``       in   1      APB enable
``pwrite_i``        in   1      APB write
``paddr_i``         in   12     APB byte address
``pwdata_i``        in   32     APB write data
``prdata_o``        out  32     APB read data
``pready_o``        out  1      APB ready
``pslverr_o``       out  1      APB error, for an unmapped address
``irq_o``           out  1      Interrupt, level, active high
==================  ===  =====  ==========================================================

3. Packet storage
=================

A packet of ``L`` bytes is stored as a 16-byte header followed by its bytes, so packet
byte ``k`` is at offset ``k + 16`` of its buffer chain. The packet uses
``cells = ceil((L + 16) / 256)`` buffers. Every buffer except the last holds eight
32-byte beats, and the last holds ``ceil(((L + 16) mod 256) / 32)`` beats, or eight
when that remainder is zero.

Buffers are grouped eight to a node, and a node lives in one channel. The byte address
of slot ``s`` of node index ``n`` in its channel is ``n * 2048 + s * 256``. A packet
occupies consecutive slots of its queue's nodes and continues at slot 0 of another node,
in any channel, when the node is full. The first packet of an empty queue starts at slot
0 of a new node.

The header occupies bytes 0 to 15 of the packet's first buffer, as the following table
shows. Multi-byte fields are little-endian.

=======  =========================================================================
Bytes    Content
=======  =========================================================================
0-1      Length ``L``
2-3      Queue
4        Bits 1:0 ingress port, bit 7 ECN mark, other bits zero
5        Zero
6-7      Check: ``0xC7A5 ^ L ^ queue ^ byte4``
8-15     Zero
=======  =========================================================================

Every buffer is written with exactly one AXI4 burst whose length is the buffer's beat
count. A read burst is one INCR burst over consecutive slots of one node, so it never
crosses the node. It covers the buffers of one packet that lie in the node or, in build
D, up to three packets of one queue that each take one buffer and lie in consecutive
slots of the node, from the first beat of the first packet to the last beat of the last.
The number of packets is at most the value of the ReadBurst register, and a packet of two
or more buffers never shares a burst. Every buffer of a burst
except the last is read whole, and the last is read to its beat count, so ``arlen`` is
``8 * (buffers - 1) + last_beats - 1``, at most 63.
The beats past a packet's stored beats inside a burst carry no packet byte, and their
data and response are ignored. Which packets share a burst is free. In build S every
burst covers one packet, so a bank group returns only beats that were written. A buffer
is never read while a write to it is outstanding, and no two outstanding transactions of
one channel touch the same buffer.

4. Ingress and admission
========================

4.1 Receive
-----------

A beat is accepted when ``s_axis_tvalid_i`` and ``s_axis_tready_o`` are both high.
``s_axis_tready_o`` is low during reset and initialization, while the pipe's 64 KiB
staging memory lacks room for another beat, and on both pipes while a completed packet
of either pipe waits for admission. A packet whose last beat holds more than 112 bytes
needs one staging write more than it has beats. That write waits for a clock without a
beat, so ``s_axis_tready_o`` also falls for a clock when four such writes are waiting or
when one of them holds up the release of staging space. Neither happens below line rate.
These staging stalls hold a beat before it is taken and never delay a packet whose last
beat was taken. Each pipe accepts one beat, and so one packet start, per clock.

Each pipe writes its buffers to memory in admission order, one burst at a time. A burst
that its channel does not take, while the channel holds ``awready`` or ``wready`` low or
all 16 of its write IDs wait for responses, therefore holds back every later write of its
pipe, whatever the channel of that write. The pipe's staging memory and write plans then
fill. Packets of both pipes are enqueued in
admission order, so admission stops on both pipes, and each pipe lowers
``s_axis_tready_o`` at its next completed packet or when its staging memory is full.
Both pipes resume when the channel takes the burst, and no packet is lost or dropped
because of the stall.

A packet is errored when its last beat has the error bit set, when a beat other than the
last has a ``tkeep`` bit clear, when the last beat's ``tkeep`` is not contiguous from
bit 0, or when its length is 0 or more than 9,216 bytes. An errored packet is discarded
whole, is not counted against any queue, and is reported as error code 12 (section 9).

4.2 Admission order
-------------------

Each good packet is admitted or dropped once, at its last beat. Packets are ordered by
the clock of their last beat. When both pipes end a packet in the same clock, pipe 0's
packet is first. This order decides every later ordering: packets of one queue leave in
this order, and an admission decision sees the charges of all earlier packets.

A packet waits for admission while the queue manager's enqueue FIFO lacks room. Neither
pipe takes a beat while a packet waits (section 4.1), so no packet can end behind a
waiting one. A packet whose last beat is taken in clock ``t`` and that waits ``w`` clocks
is decided in clock ``t + 7 + w``.

4.3 Buffer accounting
---------------------

Every admitted packet is charged ``cells`` buffers to its queue and ingress port until
its last beat leaves the egress pipe or its queue is flushed. A queue ``q`` has the
egress group ``g = {port, class}`` of its identifier. A packet from ingress port ``p``
belongs to the ingress group ``h = {p, class}``, where ``class`` is its queue's class.
Both groups are numbered ``port * 8 + class``. The following quantities are used.

=====================  =========================================================================
Quantity               Definition
=====================  =========================================================================
``depth(q)``           Buffers charged to queue ``q`` over all ingress ports
``depth(q,p)``         Buffers of ``depth(q)`` charged from ingress port ``p``
``rsv(q,p)``           Part of ``depth(q,p)`` charged to the reserved minimum
``hdr(q,p)``           Part of ``depth(q,p)`` charged to headroom
``shr(q,p)``           ``depth(q,p) - rsv(q,p) - hdr(q,p)``, the part charged to the shared pool
``head_used(h)``       Sum of ``hdr(q,p)`` over the queues of ``class`` and the port ``p`` of ``h``
``shared_used(h)``     Sum of ``shr(q,p)`` over the same queues and port
``used``               Buffers charged to all queues
``free_buffers``       Total buffers of the build minus ``used``
``nodes(P)``           Worst-case nodes of packet ``P``: ``ceil(cells / 8) + 1``
``reserved``           Sum of ``nodes(P)`` over admitted packets that the queue manager has
                       not yet placed
``avail_nodes``        Free nodes minus ``reserved``
``free_shared``        ``min(free_buffers, 8 * avail_nodes)``
``a(g)``               ``alpha_log2`` of ClassCfg ``g``, a signed value from -8 to 7
``min(g)``             Reserved minimum of ClassMin ``g``
=====================  =========================================================================

4.4 Admission rules
-------------------

A packet ``P`` of ``cells`` buffers to queue ``q`` is decided by the tests below, all
evaluated against the counts that include every earlier decision (section 4.2).

* ``min_ok``: ``depth(q) + cells <= min(g)``.
* ``shared_ok``: ``(depth(q) + cells) * 2^max(0, -a(g)) <= free_shared * 2^max(0, a(g))``.
  The test is exact, with no rounding.
* ``node_ok``: ``avail_nodes >= nodes(P) + NodeReserve`` for a lossy class, and
  ``avail_nodes >= nodes(P)`` for a class whose bit is set in Lossless.
* ``head_ok``: ``head_used(h) + cells <= Headroom(h)``.

The first row of the following table whose condition holds gives the outcome.

===============================  ========  ==============  ===========  ==================
Condition                        Outcome   Charged to      Drop reason  Logged
===============================  ========  ==============  ===========  ==================
Queue quarantined (4.8)          Dropped   None            Quarantine   No
``node_ok`` false                Dropped   None            Nodes        Code 13 if lossless
``min_ok``                       Admitted  ``rsv(q,p)``    None         No
``shared_ok``                    Admitted  ``shr(q,p)``    None         No
Lossless class and ``head_ok``   Admitted  ``hdr(q,p)``    None         No
Lossless class                   Dropped   None            Headroom     Code 13
Lossy class                      Dropped   None            Shared       No
===============================  ========  ==============  ===========  ==================

An admitted packet adds ``cells`` to ``depth(q)``, to ``depth(q,p)``, to the part named
in the table and so to the matching group count, and to ``used``. It adds ``nodes(P)``
to ``reserved``. A dropped packet changes no count. A lossless drop, other than one of a
quarantined queue, adds one to LossDrops and writes error code 13 with unit 2 and
its queue to the error log. The unit sends one log entry per clock from a queue of
four, so when lossless drops on both pipes outrun it, entries are lost from the log
while LossDrops still counts every drop. A drop of a quarantined queue adds one to
QuarDrops.
A lossless packet is therefore dropped only when its node credits are spent or its
group's headroom cannot hold it.

4.5 Lossless classes and PFC
----------------------------

A class is lossless when its bit is set in Lossless. Each ingress group ``h`` of a
lossless class keeps an XOFF state, which is the level of ``pfc_xoff_o[h]``. In every
clock the state is set or cleared by the following table, and otherwise holds.

=======  ========================================================================
Action   Condition
=======  ========================================================================
Set      ``head_used(h) > 0``, or ``shared_used(h) > Xoff(h)``, or
         ``avail_nodes < NodeWater``
Clear    ``head_used(h) = 0``, ``shared_used(h) < Xon(h)`` and
         ``avail_nodes >= NodeWater``
=======  ========================================================================

Set has priority when both hold, which can happen only when Xon is above Xoff. The
state of a group whose class is not lossless is cleared and its output is low. After
reset every state is clear. ``pfc_xoff_o`` follows a change of the counts within
16 clocks of the last beat that caused it, on ingress or on egress, and later only
while admission requests are held back by a full enqueue queue.

The XOFF state stays set while any buffer of the group is held in headroom, whatever
its shared usage. Headroom is therefore spent only by packets that arrive while the
partner is being paused, and the partner resumes only once every headroom buffer of
the group has left.

Lossy packets stop taking nodes at NodeReserve unreserved nodes, and every lossless
group is paused below NodeWater. Lossless traffic must always find a node for the
frames that arrive after its XOFF, so the registers must meet the node reserve rule
below whenever any class is lossless.

* ``NodeReserve >= sum of Headroom(h) over every group h of a lossless class + 384``
* ``NodeWater >= NodeReserve``

A 64-byte frame takes one buffer and at most one node, so the headroom sum in buffers
bounds the nodes its frames can hold. The constant covers the reservations of at most
64 admitted packets not yet placed by the queue manager, at 6 nodes each. The rule
applies while any class is lossless, and software sets Headroom, NodeReserve and
NodeWater by it before it sets a Lossless bit. At reset no class is lossless and the
rule asks for nothing. Headroom resets to 0, Xoff and Xon to 0xFFFF, NodeReserve to 64
and NodeWater to 0, so a lossless class that is not configured further is paused only
while it holds headroom, and it has none.

The bytes dequeued but not yet sent per egress port and class are capped below 32 KiB,
and a service ends at that cap, so no more than 32 KiB of a class leaves after its
``pfc_pause_i`` bit rises.

4.6 Release
-----------

When a packet's last beat has been taken on the egress pipe, its ``cells`` are removed
from ``depth(q)``, ``depth(q,p)`` and ``used``, where ``p`` is the packet's ingress
port. A packet that leaves with an error EOP is released in the same way. The release
is split over the parts of ``depth(q,p)`` in the order headroom, shared, reserve:

* ``take_hdr = min(hdr(q,p), cells)``
* ``take_shr = min(shr(q,p), cells - take_hdr)``
* ``take_rsv = cells - take_hdr - take_shr``

``head_used(h)`` falls by ``take_hdr`` and ``shared_used(h)`` by ``take_shr``. A release
touches only its own queue's parts, so a group's headroom usage stays above zero while
any queue of the group still holds a headroom part. Decisions and the XOFF state see a
release at most 16 clocks after its last beat left.

4.7 ECN marking
---------------

The ECT bit of ``s_axis_tuser_i`` tells that a packet is ECN-capable. An admitted
ECN-capable packet to a queue whose egress group ``g`` has the enable bit set in EcnCfg
is marked by the depth ``d = depth(q) + cells``, which includes the packet. With ``m``
the EcnCfg minimum and ``k`` its ramp field, the mark follows the table below.

==============================  ====================================================
Depth                           Mark
==============================  ====================================================
``d <= m``                      Never
``m < d < m + 2^k``             When ``r < (d - m) * 2^(16 - k)``, with probability
                                ``(d - m) / 2^k``
``d >= m + 2^k``                Always
==============================  ====================================================

Here ``r`` is bits 15:0 of a 32-bit LFSR of the packet's ingress pipe, as held in the
clock in which the packet is decided, ``t + 7 + w`` (section 4.2). In every clock
after reset each LFSR takes 16 steps of ``x = (x >> 1) ^ (x[0] ? 0x80200003 : 0)``,
the polynomial ``x^32 + x^22 + x^2 + x + 1``, from the seed 0x1F2E3D4C on pipe 0 and
0x5A6B7C8D on pipe 1. Over many packets at one depth the mark rate is
``(d - m) / 2^k``.

A marked packet is stored with bit 7 of header byte 4 set (section 3), leaves with the
ECN bit of ``m_axis_tuser_o`` high on every beat, and adds one to EcnMarks. A packet
that is not ECN-capable, a dropped packet and a packet of a group without the enable
bit are never marked.

4.8 Quarantine and flush
------------------------

When the recovery logic quarantines a queue (section 9), every later packet to the
queue is dropped as quarantined and counted in QuarDrops. A packet whose last
beat arrived before the quarantine took effect is admitted by the rules above. The
queue is then flushed: its whole remaining charge returns at once. For every ingress
port ``p``, ``depth(q,p)`` leaves ``used``, ``hdr(q,p)`` leaves ``head_used``,
``shr(q,p)`` leaves ``shared_used``, and every part of the queue becomes zero. A
lossless group's XOFF state then clears by the rule of section 4.5, once its
headroom usage is zero and its shared usage is below Xon. A queue leaves quarantine
when the recovery logic clears it, and its packets are admitted again from then on.

4.9 Configuration
-----------------

Every decision takes all of its configuration (ClassCfg, ClassMin, Lossless,
NodeReserve, Headroom and EcnCfg) in one clock, the second clock after its request.
A commit of the shadowed registers (section 8.2) is therefore seen whole or not at all
by each decision, and the two decisions of one clock use the same values. The XOFF state
takes Lossless, Xoff, Xon and NodeWater in one clock.

4.10 Check bits
---------------

The admission counters and ingress staging are SECDED-protected. A single-bit error is
corrected on read and logged as code 1. A double-bit error in an admission counter
word is logged as code 2 with unit 2 and its queue, and the packet whose decision or
release read it is handled as read, so the counts of that queue are no longer exact
and the queue should be quarantined and flushed. A double-bit error in a staging line
is logged as code 2 with the unit of its ingress pipe, and the packet of that line
leaves with an error EOP.

5. Scheduling
=============

5.1 Visibility
--------------

A packet becomes eligible for scheduling only after every write burst of the packet has
received its write response. Packets become eligible in admission order over all queues
and both pipes (section 4.2), at most two per clock, so a packet also waits for the
write responses of every earlier packet of other queues. A packet is never sent before
an earlier packet of its queue.

5.2 Queue service
-----------------

Within one port and class, backlogged queues are served by deficit weighted round robin.
Each queue has a quantum in bytes (per-queue table ``TabQuantum``, 18 bits, where the reset
value 0 means 2,048 bytes) and a signed 20-bit deficit in bytes. A service of a queue is
issued with a deficit and removes up to 32 whole packets from the queue while their
charges fit in it. The charge of a packet is its normalized length: the packet's buffers
times the average bytes per buffer of the packets that start in the same node. When the
packet's last beat has left, egress returns the difference between its exact length and
its charge, called its correction. The length of a packet cut short because its chain
broke (section 6) is the bytes sent up to and including its error EOP.

The deficit of a queue changes only by the events of the following table, and each event
is applied exactly once.

===================================  ======================================================
Event                                Change of the deficit
===================================  ======================================================
The queue joins a round or starts    The quantum is added. The quantum is read when the
its next round                       first service of that round is issued.
The response of a service returns    The charge of the service is subtracted.
A correction returns                 The correction is subtracted, whether the queue is in
                                     the round, has left it, or is idle.
A service finds the queue empty      The queue leaves the round and gives up
                                     ``max(0, D - charge)``, where ``D`` is the deficit the
                                     service was issued with.
===================================  ======================================================

A service is issued with the queue's deficit at its issue, so a correction that returns
while the service is in flight is kept even when the queue leaves. An idle queue
therefore holds a deficit of zero or less plus the corrections that returned since it
left, and it takes that deficit with it when it joins again. A service issued with a
deficit of zero or less removes nothing.

The queues of a class are served in rounds. In a round every queue of the round has one
turn, in round order, and a turn is one or more consecutive services of the queue. After
a service the queue continues its turn while the charge of its next packet fits in the
deficit the service was issued with less its charge. When the next packet does not fit,
the queue has finished its turn and waits for the next round, which starts when every
queue of the round has had its turn. A queue that becomes empty leaves the round.

A queue that becomes active joins the round in progress of its class at its end. It is
served in that round once every queue that was already in the round has had its turn,
and its quantum is added at its first service. A queue is active from its first eligible
packet until a service finds it empty. A packet that becomes eligible while a service of
its queue is in flight keeps the queue active even when that service finds it empty.
Such a queue joins the round in progress as above, except when it joins in the same
clock as another queue of its egress pipe becomes active. It then joins the next round of
its class.

Over many packets, each queue of a class receives bytes in proportion to its quantum.
Fairness is specified as byte shares within 2% of the quantum ratio over 20,000
packets.

5.3 Class and port service
--------------------------

Classes of a port marked strict in ClassCfg are served first, higher class number first.
The remaining classes share the rest by deficit weighted round robin with the ClassCfg
weight, in units of 1,024 bytes (weight 0 counts as 1). A weighted class with nothing
eligible when its port starts a new class round gives up any positive balance, so an
idle class builds up no credit, while a negative balance is carried into the next round.
A class receives its weight at a new class round only while its balance is below 32,768
bytes, so a class that its shaper holds back banks at most that much plus one weight.
Over many packets each backlogged weighted class of a port receives bytes in proportion
to its weight. Fairness is specified as byte shares within 2% of the weight ratio over
20,000 packets of the port, which ``make unit T=sch`` checks with weights 1, 4 and 16.

A class can be served only while all of the following hold:

* it has a backlogged queue in its current round;
* its ``pfc_pause_i`` bit is low;
* its class shaper does not hold it back (section 5.4);
* its pause room is at least 9,472 bytes (section 5.5).

A class held back by a negative token count of its shaper is skipped. It keeps its
balance and its place in the class round robin and does not delay the new class round of
the other classes. At a new class round it receives no weight while its token count plus
its reservations in flight (section 5.4) is negative, so reservations alone never cost a
class its weight. A class held back by its pause room keeps its balance and place in the
same way, but a positive balance of it delays the new class round, so the class weights
hold while the cap limits a class. A class held back only by the selection window of its
shaper (section 5.4) keeps its balance and receives its weight at a new class round, and
does not delay the new class round. A strict class held back by its pause room holds back
the classes below it, and a strict class held back by its shaper does not. A strict
class whose backlogged queues all have a service in flight has no queue to select. It is
passed over, and the classes below it are served until a response returns one of its
queues to its round. The order of
the queues of a held class is unchanged. A paused class is treated as a class with
nothing eligible. A packet already started always finishes.

A port can be served only while its port shaper does not hold it back (section 5.4), and,
when PortCredit is nonzero, while its credit balance is below its limit (below). Each
egress pipe starts at most one service per clock and alternates between its two ports when both can
be served. A service held back at its issue by its pause room (section 5.5) still counts
as a selection. It takes its port's turn in the alternation and its class's place in the
class round robin, and it counts in the selection windows of its shapers (section 5.4),
although it reserves nothing and is charged nothing. Byte shares are not changed by it,
because class balances are charged only at responses.

Each port keeps a signed balance of wire bytes in use, which starts at zero. The balance
changes by the events of the following table, whatever PortCredit holds.

=====================================  ================================================
Event                                  Change of the balance
=====================================  ================================================
A service of the port is issued        ``R = h + 640`` is added, where ``h`` is the
                                       deficit handed to the service (section 5.5)
The service's response returns         ``R`` is replaced by ``C = charge + 20 * packets``
A correction of a packet of the port   The correction (section 5.2) is added
returns
A ``port_credit_i`` pulse              64 is subtracted
=====================================  ================================================

When every packet of a service has left egress, the service has added exactly
``L + 20`` for each of its packets, the bytes for which its MAC returns credits
(section 2.3). The balance therefore holds the wire bytes not yet returned, with no
error that builds up, and a port that has fallen idle holds less than 64 bytes, the
remainder its MAC carries. A service is started for the port only while the balance is
below ``64 * PortCredit`` bytes.

Selection in clock ``s`` sees the reservations of the services selected up to clock
``s - 4``. After the last selection that found the balance below the limit, at most
four services of the port can therefore start, that one and the three selected in the
clocks before it, and each of them adds at most 32,704 + 640 = 33,344 wire bytes. The
wire bytes that a MAC has received and not yet returned as credits are therefore at most
``64 * PortCredit + 133,376`` plus ``E``, the corrections still to come of packets
dispatched to the port whose charge is below their length. ``E`` is zero when every
charge equals its packet's length, as for 64-byte frames that fill their nodes. For
packets of one length it is at most 21 bytes for each 32,704 bytes of their charges
(section 5.5), and for mixed lengths it follows the normalization of section 5.2. A MAC
buffer of that size is never overrun.

With PortCredit zero (the reset value) the port is served whatever its balance. A
PortCredit write leaves the balance as it is, and the gate uses the new value from the
second clock after the write. A port whose PortCredit is set from zero with services in
flight, or while its MAC still holds frames, is therefore served once the balance has
come below the new limit, and the bound above holds for the frames sent after that. A
port whose MAC never pulses must keep PortCredit at zero, because its balance only
grows. The balance saturates at the ends of its 24-bit range, which a MAC that pulses
as section 2.3 requires never reaches.

5.4 Shapers
-----------

Every egress port and every port and class ``g = port * 8 + class`` has a token-bucket
shaper with a rate and a burst register (section 8). A shaper with rate 0 is off. It holds
nothing back, and its token count is held at zero. Shapers count wire bytes, which are
packet bytes plus WireOverhead bytes per packet (reset 20, the preamble and the minimum
inter-frame gap of Ethernet).

A service is charged to the shapers of its class and its port when it is issued. It
reserves ``R = h + 32 * WireOverhead`` bytes in each of them that is on, where ``h`` is
the deficit handed to the service (section 5.5), zero when the queue's deficit is zero or
less. Its response replaces the reservation
with the wire bytes the service consumed, ``C = charge + packets * WireOverhead``, and a
shaper that was off at the issue is charged ``C`` alone. The charge never exceeds ``h``
and a service removes at most 32 packets, so ``R`` covers ``C`` while WireOverhead is
unchanged. ``R`` uses WireOverhead at the issue and ``C`` the value when the response
returns.

The token count ``T`` of a shaper is a signed number of bytes with 16 fraction bits, zero
after initialization. Every clock it is updated as

``T' = min(T, burst) + (T < burst ? rate : 0) - reserved + returned - corrections``

where ``reserved`` is the ``R`` of a service of the class or port selected four clocks
earlier, ``returned`` is ``R - C`` of a response of such a
service (``-C`` when the shaper was off at its issue), and ``corrections`` is the
correction of a packet of the class or port (section 5.2). Each term is zero when no
such event falls in the clock.

The rate is in units of 2^-16 bytes per clock, so one unit is 46.875 kb/s at 384 MHz.
The field for ``G`` Gb/s is ``round(G * 21,333.33)``, for example 21,333 for 1 Gb/s and
2,133,333 for 100 Gb/s. Rounding of the field is below 0.003% of any rate from 1 to 100
Gb/s.

A class or port is held back while ``T`` is negative. The reservation of a service
selected in clock ``s`` is first seen by the selection of clock ``s + 5``, so a shaper
also counts its services selected in the four clocks between, and holds its class or
port while that count has reached its window limit. The limit depends on the rate field,
as the following table gives, so that one-packet services of 64-byte frames can always
reach the rate.

=====================  ==================  =============  ===============================
Rate field             Rate                Window limit   Overshoot, WireOverhead 20
=====================  ==================  =============  ===============================
1 to 2^19 - 1          below 24.58 Gb/s    1              33,344 bytes
2^19 to 2^20 - 1       below 49.15 Gb/s    2              66,688 bytes
2^20 and above         49.15 Gb/s and up   3              100,032 bytes
=====================  ==================  =============  ===============================

A selection is made only while ``T`` is zero or more, and every service selected before
the window has reserved at least its charge and overhead. ``T`` therefore falls below
zero by at most the reservations in the window, each at most 32,704 + 32 *
WireOverhead bytes, which gives the overshoot of the table, plus the corrections still to
come of packets already charged. For a class the reservations in the window total at
most 34,624 bytes, because the pause cap bounds the deficits handed to its services in
flight.

The wire bytes of a class or port over an interval are counted as its packets leave
egress, where a MAC sees them. Over an interval of ``N`` clocks in which the class or
port is backlogged throughout, they differ from ``N`` times the rate by at most that
overshoot, plus the burst when the interval starts from a full bucket, plus what ``T``
holds at either end for its services that straddle that end, issued but with packets
still to leave egress. A straddling service holds its reservation ``R`` until its
response returns and then ``C`` plus the corrections still to come. With one service in
flight at a time, as at 1 Gb/s, the difference is at most the wire bytes of one service
plus one clock's rate. The 1%
target over 10^6 clocks (3,255 bytes at 1 Gb/s) therefore holds at 1 Gb/s for services of
at most 3,255 wire bytes, which includes 8 queues of 64-byte frames with the default
quantum (32 packets, 2,688 wire bytes per service). A larger quantum at a low rate gives
a larger step, because a service is never split.

The rate is added while ``T`` is below the burst, whatever the reservations in flight,
so reservations do not hold a class or port below its rate. At 100 Gb/s with one-packet
services to many queues about 13 services are in flight, holding about 35 KB of unused
reservations. ``T`` covers them once at the start of a backlog, which delays about 19 KB
with the reset burst, and the reservations come back as the responses return. A count
above the burst is taken back to the burst before the events of the clock are added, so
the unused reservations that return after a backlog ends do not raise the next burst.

A port shaper set to at most the MAC's line rate never overfeeds the MAC in the long
run, because it counts the overhead of every frame.

5.5 Pause cap
-------------

The bytes that a port and class has dequeued but not yet sent are capped at 32,704 bytes,
so that no more than 32 KiB of the class leave after its ``pfc_pause_i`` bit rises. The
used count of a port and class is the sum of

* the deficit handed to each service of the class that has been issued and has not yet
  returned its response, and
* the charge of each service of the class that has returned its response, less the part
  of it already released.

A service of ``n`` packets releases nothing until its packets return their corrections.
Once the ``k``-th of them has returned its correction, the service has released
``max(0, charge - (n - k) * 9,472)`` bytes, and after the last one its whole charge.
Because no packet is charged more than 9,472 bytes, the used count never falls below the
charges of the packets not yet sent.

The pause room is 32,704 minus the used count. A service is handed the smaller of the
queue's deficit and the pause room at its issue, where the room counts every service
issued before it. The service then ends at the cap, and the queue manager sees only a
smaller deficit. When the service stops at the cap with a next packet that still fits the
queue's own deficit, the queue continues its turn. A class whose room is below 9,472
bytes, the largest charge of one packet, is held back (section 5.3). The room is tested
again at the issue, so no service is issued while the room of its class is below 9,472
bytes, even when another service of the class took the room after this one was chosen.
Its queue then keeps its place in the round.

All bytes that can leave after ``pfc_pause_i`` rises are in the used count when the
scheduler sees the pause, so their charges total at most 32,704 bytes. For packets of one
length the charge is below the exact length by at most 21 bytes over such a window (the
worst case is 1,521-byte packets), and the cap is 32 KiB less 64 bytes to cover it. With
9,216-byte packets (charge 9,215 bytes), weight 16 and the largest quantum, at most three
packets, or 27,648 bytes, start after the pause rises.

5.6 Configuration changes
-------------------------

The scheduler registers the configuration presented by ``ctm_csr`` once per clock, and
every decision of one clock uses that one set. For the scheduler a commit of the
shadowed registers (section 8.2) takes effect between services: a service issued after
the change uses the new weight, quantum, shaper and overhead values, and a service
already issued finishes with the deficit it was issued with. A new quantum applies from the queue's next round. A new shaper rate or
burst applies from the next clock and keeps the token count. A new WireOverhead applies
to the reservations of services issued after the change and to the consumption of
responses that return after it, while a reservation returns with the value it was made
with.

5.7 Scheduler RAM errors
------------------------

The per-queue quantum, the two deficit words (the service result and the sum of
corrections), the active flags and the successor words of the class round lists are
held with SECDED. A single-bit error is corrected on read and logged as EccSingle. A
double-bit error is logged as EccDouble with the unit Sch and the queue whose word was
read, and is contained as the following table gives.

=============================  ==========================================================
Word read                      Action on a double-bit error
=============================  ==========================================================
Quantum, at a service          The service uses 2,048 bytes
Either deficit word, at a      The service is issued with the queue's quantum, and the
service                        deficit restarts from it. Corrections of the queue that
                               return before the reset has cleared the correction sum
                               are dropped
Correction sum, at a           The sum so far is dropped, and the correction is applied
correction                     to zero
Active flag, at a backlog      The queue is taken as active, so no second list entry is
event                          made. A queue that was not listed stays unserved
Successor word of a class      The list is cut after the entry read. The queues behind
round list                     the cut stay active and are no longer served
=============================  ==========================================================

A word with a single-bit error stays wrong in the RAM until it is next written. A
corrupt quantum is rewritten by software through TabQuantum, and every other word is
rewritten by the scheduler in normal operation.

6. Egress
=========

Each egress pipe sends one packet at a time, and the beats of two packets never
interleave. A packet's first beat carries packet bytes 0 to 127, and so on, with
``tkeep`` set for the valid bytes of the last beat. ``m_axis_tdest_o`` is the queue's
port, and ``m_axis_tuser_o`` carries the queue, the ECN bit of the stored header and the
error bit.

A packet leaves with the error bit set on its last beat in the cases of the following
table. Its bytes are still framed by the on-chip record, so later packets are
unaffected.

=========================================  ==========================================
Cause                                      Error code logged
=========================================  ==========================================
A read beat that carries bytes of the      7
packet returned SLVERR or DECERR
A write of one of its buffers returned     6
a response other than OKAY
The stored header's check, length, queue   8
or port disagrees with the on-chip record
The packet's chain broke after its first   2 or 5
buffer was sent
A beat of one of its buffers had a double  2
error in the reorder buffer
A staging line of the packet had a double  2, logged by its ingress pipe
error when the write path read it
The write-error bit of the packet's first  2
buffer had a double error
=========================================  ==========================================

The write-error mark of a packet is held per buffer, so every packet with a failed write
leaves with the error bit, however many such packets the block holds. Code 6 is logged
once for each such packet, when it is committed. The marks are held with SECDED. A
single-bit error is corrected and logged with code 1 by the write path or the egress
pipe that read it, so no packet is changed.

Code 7 is logged once for each packet and node with such a beat, with the packet's queue
and the node. An error on a beat errors the packet whose bytes it carries and no other.
An error on every beat of a burst over several packets, as a memory that reports errors
per transaction returns it, therefore ends each of its packets, up to three, with an
error EOP and logs code 7 for each.

The reorder buffer holds every beat with SECDED. A single-bit error is corrected as the
beat leaves and logged with code 1, so the packet is unchanged.

When the stored header disagrees with the on-chip record, the packet's length is taken
as the on-chip buffer and beat count allows, and its content is not defined.

7. Concurrent requests
======================

The outcome of requests that meet on one queue, node, counter or register is given
below.

===================================================  =============================================
Case                                                 Outcome
===================================================  =============================================
Both pipes end a packet to one queue in one clock    Pipe 0's packet is first in the queue, and
                                                     pipe 1's packet is admitted against a depth
                                                     that includes pipe 0's packet
A packet's write responses complete while the        The service sees the packet or not; the order
queue is being served                                is free, and the packet is never lost
A queue drains while a packet to it is being         The packet is sent after the drain in either
enqueued                                             case, and no node is lost
Both pipes end packets of one ingress group in       Pipe 0's packet is decided first. Pipe 1's
one clock                                            packet sees pipe 0's charge in the queue
                                                     depth, free space, node credits and
                                                     ``head_used``, so when only one fits in the
                                                     headroom, pipe 0's packet is admitted
Two releases of one ingress group in one clock,      The group counts fall by the sum of both
one per egress pipe                                  splits, each split by its own queue's parts
A release and a charge of one queue and ingress      The release is split either before or after
port within 16 clocks                                the charge. Either order keeps every part at
                                                     or above zero and the parts' sum equal to
                                                     ``depth(q,p)``
A release and a decision on one queue or group       The decision may use the counts from before
within 16 clocks                                     the release, never a count below the true one
A quarantine takes effect while packets of the       A packet whose last beat arrived before it is
queue are arriving                                   admitted by the rules, and every later packet
                                                     is dropped as quarantined
A write to a shadowed register during traffic        No unit sees it until the next commit
A commit while packets are being decided             Each decision uses the old set or the new set
                                                     whole, as section 8.2 gives, and the two
                                                     decisions of one clock use the same set
A commit while services are in flight                A service issued before the commit completes
                                                     with its deficit, and every later service
                                                     uses the new set
A commit during traffic, for the XOFF state          The XOFF state uses the new values from the
                                                     clock after the access phase
A TabQuantum write to a queue in service             The new quantum applies from the queue's next
                                                     round
A correction and a service response of one queue     Both are applied. The correction is kept
in one clock                                         whatever the service's outcome
A correction for a queue and its activation in one   The correction is applied before the queue's
clock                                                quantum is added, so the queue joins with both
A packet of a queue becomes eligible while a         The queue stays active and joins the round in
service of it is in flight, and the service finds    progress, or the next round when another queue
it empty                                             of its pipe becomes active in the same clock
A service response and a correction for one shaper   Both are subtracted in that clock together with
in one clock                                         the clock's rate
A commit of shaper or WireOverhead values during     Applies from the next clock, as section 5.6
traffic                                              gives, and the token count is kept
An APB counter read in the same clock as an update   The update is counted in the value read
of that queue
A counter clear in the same clock as an update of    The update is removed with every earlier
that queue                                           count
Updates of one queue from both pipes in one clock    Both are counted
Two error events in one clock                        Both are logged, in unit order
===================================================  =============================================

8. Registers
============

8.1 Register map
----------------

Registers are 32 bits wide at the byte addresses of the following table. Fields not
listed read as zero and ignore writes. An access to an unmapped address completes with
``pslverr_o`` high.

========  ============  ====  ==========  =================================================
Address   Name          Type  Reset       Fields
========  ============  ====  ==========  =================================================
0x000     Id            RO    0x43544D01  Block identifier
0x004     Ctrl          RW    0           0: scrub enable
0x008     Status        RO    0           0: initialization done
0x00C     Commit        RW    0           0: write 1 to commit the shadowed registers
                                          (reads 0), 1: uncommitted values (RO)
0x010     IrqStatus     W1C   0           Bit ``n`` set by an error of code ``n``
0x014     IrqEnable     RW    0           31:0, bit ``n`` enables status bit ``n`` onto
                                          irq_o (every bit is writable)
0x018     ErrCount      RO    0           7:0 entries in the error log
0x020     ErrLog0       RO    0           31:28 code, 27:24 unit, 15:0 queue (oldest entry)
0x024     ErrLog1       RO    0           Node of the oldest entry
0x028     ErrPop        WO    -           A write removes the oldest entry, reads 0
0x030     EccCorr       RO    0           Single-bit errors corrected (saturating)
0x034     FreeNodes     RO    -           Free nodes (all nodes after initialization)
0x038     Scrub         RW    0           15:0 clocks between scrub reads of each RAM
0x03C     Lossless      RW    0           7:0 lossless class mask
0x040     NodeReserve   RW    64          Node reserve for lossy admission (4.4)
0x044     NodeWater     RW    0           Free-node watermark for XOFF (section 4.5)
0x048     WireOverhead  RW    20          7:0 wire bytes added per packet by the shapers
0x04C     ReadBurst     RW    3 (D)       1:0 packets per read burst (section 3), 0 and 1
                              1 (S)       give one packet. Build S reads 1 and ignores
                                          writes
0x050     TabCtrl       RW    0           31 go (reads 1 while busy), 30 write,
                                          27:24 table, 15:0 index
0x054     TabWdata      RW    0           Table write data
0x058     TabRdata      RO    0           Table read data, bits 31:0
0x05C     TabRdataHi    RO    0           Table read data, bits 63:32 (section 8.4)
0x060+4p  PortCredit    RW    0           15:0 credits of port ``p``, 0 disables
0x100+4g  ClassCfg      RW    0x100       3:0 alpha_log2 (signed), 4 strict, 15:8 weight
0x180+4g  ClassMin      RW    16          15:0 reserved minimum in buffers
0x200+4g  Headroom      RW    0           15:0 headroom of ingress group ``g``, buffers
0x280+4g  Xoff          RW    0xFFFF      15:0 XOFF threshold of ``shared_used``
0x300+4g  Xon           RW    0xFFFF      15:0 XON threshold of ``shared_used``
0x380+4g  EcnCfg        RW    0           15:0 minimum ``m`` in buffers, 19:16 ramp
                                          ``k``, 31 enable
0x400     AuditCtrl     RW    0           0 start (reads 1 until the audit has begun),
                                          1 periodic
0x404     AuditPeriod   RW    0           31:0 clocks between periodic audits
0x408     AuditStatus   RO    0           0 busy, 1 start held behind a flush,
                                          31:16 audits completed (saturating)
0x40C     AuditRet      RO    0           19:0 nodes returned by the last sweep
0x410     PortFlush     RW    0           Bit ``p`` starts a flush of port ``p``,
                                          reads 1 until it has completed
0x414     QuarStatus    RO    0           2:0 quarantine entries in use, 31:16 refused
                                          an entry (section 9.3, saturating)
0x418     QuarRelease   WO    -           15:0 queue to release, reads 0
0x41C     LostEvents    RO    0           15:0 lost at the log, 31:16 lost at a unit
0x420+4i  QuarEntry     RO    0           31 valid, 30 flushed, 29 break found,
                                          27:24 cause code, 15:0 queue (``i`` 0 to 5)
0x438     EccUncorr     RO    0           Double-bit errors detected (saturating)
0x43C     ScrubPasses   RO    0           Completed scrub rounds (saturating)
0x440     StackLost     RO    0           Bit ``c`` set while channel ``c`` has lost its
                                          free stack and is not yet rebuilt
0x444     Rebuilds      RO    0           15:0 free stacks rebuilt by the audit sweep,
                                          saturating
0x480+8g  ShapeRate     RW    0           21:0 class shaper rate, 2^-16 bytes per clock,
                                          0 turns the shaper off
0x484+8g  ShapeBurst    RW    0x4000      19:0 class shaper burst in bytes
0x580+8p  PortRate      RW    0           21:0 port shaper rate, 2^-16 bytes per clock,
                                          0 turns the shaper off
0x584+8p  PortBurst     RW    0x4000      19:0 port shaper burst in bytes
0x600     LossDrops     RO    0           Lossless packets dropped (code 13)
0x604     QuarDrops     RO    0           Packets of quarantined queues dropped
0x608     EcnMarks      RO    0           Packets marked with ECN
0x60C     XoffStatus    RO    0           Bit ``g`` is ``pfc_xoff_o[g]``
========  ============  ====  ==========  =================================================

Here ``g`` is ``port * 8 + class``, the egress group for ClassCfg, ClassMin and EcnCfg
and the ingress group for Headroom, Xoff and Xon. NodeReserve and NodeWater are 20
bits wide in build D, 14 bits in build S and 15 bits in the PnR configuration. The drop
and mark counters are 32 bits wide and wrap. Counters marked saturating stop at their
largest value.

8.2 Shadowed configuration
--------------------------

The configuration registers of admission, PFC and the scheduler are shadowed. A write
to one of them changes only its shadow copy, and a read returns the shadow copy, that is,
the last value written. The units use the active copy, which takes the values of every
shadow copy at once when 1 is written to Commit bit 0. The shadowed registers are listed
in the following table, and every other register takes effect as written.

=============================================  ===============================
Registers                                      Used by
=============================================  ===============================
ClassCfg, ClassMin, Lossless, NodeReserve,     Admission decisions
Headroom, EcnCfg
Lossless, Xoff, Xon, NodeWater                 XOFF state
ClassCfg weight and strict bit, ShapeRate,     Scheduler
ShapeBurst, PortRate, PortBurst, WireOverhead
ReadBurst                                      Read path, taken when a burst opens
=============================================  ===============================

The active copy changes in the clock after the access phase of the Commit write, in one
clock for every register, and at no other time. After reset both copies hold the reset
values. Commit bit 1 reads 1 while any shadowed register holds a value other than its
active value, that is, while the shadow copies hold values that the units do not yet
use. A register written back to its active value is therefore not pending. Writing 0
to bit 0 has no effect, and bit 0 always reads 0, because the commit is complete before
the next APB access can read it.

A commit takes effect between packets, because every unit reads all of the
configuration that one operation needs in one clock:

* Admission. Each decision reads one set (section 4.9), and the two decisions of one
  clock read the same set. A packet whose admission is requested after the access phase
  of the Commit write is decided with the new set, and a packet requested more than two
  clocks before it with the old set. A packet requested in between is decided with one
  of the two sets, never a mix.
* XOFF state. Each clock's evaluation reads one set, and the new values apply from the
  clock after the access phase.
* Scheduler. Each service reads one set when it is issued (section 5.6). A service
  issued after the commit uses the new weights, shaper settings and WireOverhead, and a
  service already issued completes with the deficit it was issued with. A shaper takes
  its new rate and burst from the clock after the commit and keeps its token count.

The per-queue quantum of TabQuantum is not shadowed. A new quantum applies from the
queue's next round (section 5.2).

8.3 Indirect table access
-------------------------

Per-queue tables are read and written through TabCtrl. An access starts when TabCtrl is
written with bit 31 set while bit 31 reads zero, and its result is in TabRdata and
TabRdataHi once bit 31 reads zero again. The index is the queue. A counter table
ignores index bits above the queue width. A go write while an access is in progress is
ignored, and a write with bit 31 clear changes nothing. Bits 30, 27:24 and 15:0 read the
write bit, table and index of the last access started, zero after reset. The tables are
listed in the following table.

=====  =============  ============  =====  ====================================
Table  Name           Access        Width  Content per queue
=====  =============  ============  =====  ====================================
0      TabQuantum     Read, write   18     DWRR quantum in bytes (section 5.2)
8      CntEnqPkts     Read, clear   44     Packets admitted
9      CntEnqBytes    Read, clear   52     Bytes of the packets admitted
10     CntDropPkts    Read, clear   44     Packets dropped by admission
11     CntDropBytes   Read, clear   52     Bytes of the packets dropped
12     CntEcnPkts     Read, clear   44     Packets admitted with an ECN mark
=====  =============  ============  =====  ====================================

A read of any other table returns zero. TabRdataHi reads zero after an access to
TabQuantum.

8.4 Per-queue counters
----------------------

Every good packet that reaches admission (section 4.4) updates the counters of its
queue once, in the order of section 4.2. An admitted packet adds one to CntEnqPkts and
its length ``L`` to CntEnqBytes, and also one to CntEcnPkts when it is marked (section
4.7). A dropped packet adds one to CntDropPkts and ``L`` to CntDropBytes, whatever its
drop reason. An errored packet discarded at ingress (section 4.1) is counted nowhere,
and a packet removed later by a flush stays counted as admitted.

The counters are cleared by initialization and by software, never by a read. Every
counter wraps to zero at its width. At the highest rate the block can accept, two
packets and 256 bytes per clock, a packet counter wraps after no less than 6.3 hours
and a byte counter after no less than 12.7 hours, so software that reads each counter at
least once an hour sees every wrap.

A read of a counter table returns the counter in TabRdata (bits 31:0) and TabRdataHi
(bits 63:32), with the fields of the following table.

==========  ============  ==========================================================
Register    Bits          Content
==========  ============  ==========================================================
TabRdata    31:0          Counter bits 31:0
TabRdataHi  19:0          Counter bits 51:32, zero above the table's width
TabRdataHi  31            Restarted: a double-bit error has been found in the
                          queue's counters since they were last cleared
==========  ============  ==========================================================

A write access (TabCtrl bit 30 set) to any counter table clears all five counters of the
queue and its restarted bit. TabWdata is not used, and TabRdata and TabRdataHi read zero
after the clear.

A counter access completes within 12 clocks of the go write's access phase, and in
addition waits one clock for every clock in which a pipe's admission updates another
queue whose identifier has the same two lowest bits. A long wait needs one pipe to
decide packets of such queues in nearly every clock, which is above the line rate of
its two ports. The value read counts
every packet decided up to and including the clock of the go write's access phase, and
no packet decided after the clock in which bit 31 is first read as zero. A packet decided
in between is counted or not. A clear removes every count up to and including the clock
of the go write's access phase and keeps every count after its completion, and a packet
decided in between is kept or removed. The five counters of a queue are read by five
accesses, so with traffic running they are not read at one instant.

Each queue's counters are kept as two partial counts, one for the packets of each
ingress pipe, and a read returns their sum modulo the counter width. The five partial
counts of one queue and pipe share one word of on-chip RAM with SECDED. A single-bit
error is corrected, is logged with code 1, unit 12 and the queue, and counts in EccCorr.
A double-bit error is logged with code 2, unit 12 and the queue, and counts in
EccUncorr. The update that finds it restarts the five partial counts of that word from
zero, adds its own packet, and sets the restarted bit, so from then on the queue's
counters read low by the lost partial counts. A read that finds a double-bit error
before an update has restarted the word takes that partial count as zero and returns the
restarted bit set. Each access or update that finds an error logs it, so one error can
be logged more than once.

9. Errors and Containment
=========================

9.1 Error log and interrupt
---------------------------

Every error is written to a 32-entry log with its code, the unit that found it, and its
queue and node where known, and sets its IrqStatus bit. ``irq_o`` is registered. It is
high in the clock after any enabled status bit is set, and low in the clock after the
last enabled bit is cleared or disabled. Events of one clock are logged in unit order. An event that
finds the log full is not logged but still sets its IrqStatus bit and is counted in
LostEvents bits 15:0.

Each unit passes its events to the log through an event queue of its own, which takes
every event of a clock and passes one per clock on. A unit's events reach the log in the
order they were found, and events found in one clock keep the unit's source order. An
event that finds its unit's queue full is counted in LostEvents bits 31:16 and is neither
logged nor signalled. Both counts saturate at 65,535, and every lost event adds one,
however many are lost in a clock. Bits 31:16 count an event within four clocks of the
clock in which it was found.

The units that can lose events in this way are listed in the following table. The
events of the last column are counted in bits 31:16 as well, although no queue was full.

=============  ====  ==========================================  =====================================
Unit           Code  Queue, entries                              Also counted as lost
=============  ====  ==========================================  =====================================
Ingress pipe   0, 1  2                                           None
Admission      2     4                                           None
Free-node      3     8                                           Faults of the same kind in further
manager                                                          channels in the same clock, of which
                                                                 only the lowest channel is logged
                                                                 (the highest for refused frees)
Queue manager  4     4 per dequeue pipe, then 16 for the unit    A quarantine cause refused because
                                                                 the cause merge was full
Read pipe      6, 7  None                                        A second unknown ID on a channel
                                                                 whose first event still waits
Egress pipe    8, 9  2                                           None
Scheduler      10    4 per pipe, then 2 for the unit             None
Containment    11    None                                        An audit conflict that found four
                                                                 others waiting for quarantine
                                                                 (section 9.7)
Counters       12    4                                           None
Bank groups    13    1 per bank group                            None
=============  ====  ==========================================  =====================================

The write path (unit 5) passes its events through a queue of two entries and loses none,
because it reports at most one write error and one check-bit error of a write-error bit
for each poisoned packet, and poisoned packets commit at most one in six clocks.

The error codes are listed in the following table.

====  ===================  ==========================================================
Code  Name                 Cause
====  ===================  ==========================================================
1     EccSingle            Single-bit error corrected in an on-chip RAM
2     EccDouble            Double-bit error detected in an on-chip RAM
3     DoubleFree           A free of a node that was already free, refused, or a node
                           reached by a queue's chain that the free bitmap holds free
4     NodeRange            A node identifier out of range, refused
5     Owner                A link entry whose owner tag does not match its queue
6     WriteResp            A packet with a write response other than OKAY, logged once
                           per packet when it commits, with its first node
7     ReadResp             A read response other than OKAY on a beat that carries
                           packet bytes
8     Header               A stored header that disagrees with the on-chip record
9     None                 Not used
10    StackLost            A channel's free stack was discarded after a double error
11    CountRange           An accounting counter would have left its range
12    PktFormat            An errored ingress packet was discarded
13    Lossless             A packet of a lossless class was dropped (section 4.4)
14    UnknownId            A read response with an ID that has no read outstanding
15    Quarantine           A queue was quarantined (queue field), and the table had
                           no entry for it when the node field is all ones
====  ===================  ==========================================================

The unit field of a log entry is 0 and 1 for the ingress pipes, 2 admission, 3 free-node
manager, 4 queue manager, 5 write path, 6 and 7 the read pipes, 8 and 9 the egress pipes,
10 scheduler, 11 containment (scrub, audit, quarantine), 12 registers and 13 the on-chip
buffer of build S.

9.2 SECDED and scrub
--------------------

The queue state RAMs and the ingress staging are protected by SECDED over each word. A
single-bit error is corrected on every read, is logged with code 1, and counts in
EccCorr, and the corrected word is used. A double-bit error is logged with code 2, counts in EccUncorr, and leads to
the action of the following table.

===================  ===========================================  ==============================
RAM                  Double-bit error found by                    Action
===================  ===========================================  ==============================
Link memory          A dequeue, flush or audit walk of the queue  Quarantine of that queue
Link memory          A free-stack pop                             The channel's free stack is
                                                                  discarded (code 10)
Link memory          The scrubber                                 Logged only, the owner is not
                                                                  known from a bad word
Tail state           An enqueue or the scrubber                   Quarantine of that queue
Drain epoch          An enqueue or the scrubber                   Quarantine of that queue
Head state           A dequeue or the scrubber                    Quarantine of that queue
Ingress staging      The write path's read of a staging line      The packet of that line leaves
                                                                  with an error EOP (section 6)
===================  ===========================================  ==============================

When Ctrl bit 0 is set, the scrubber reads every RAM of the table above except the
ingress staging, each at one word every Scrub bits 15:0 clocks, or in every clock the
RAM's port is idle when the field is 0 or 1. The RAMs are read side by side. A round
visits every row of the head state of both pipes, both lane copies of the tail state and
the drain epoch of every queue, and the link entry of every node that the free bitmap
holds in use. Free nodes, and nodes held for allocation, are skipped because their
entries carry no queue state. A free-bitmap word with a double-bit error cannot tell
which of its nodes are in use, so its 64 nodes are skipped for that round (section 11.2).
A node that the queue manager has taken and whose link entry it has not yet written is
skipped as well, for as long as the enqueue waits (on the write path, on node allocation
or on link memory), so the scrubber never decodes an entry that has not been written and
logs no check-bit event for it. A word read with a single-bit error is written back
corrected through the RAM owner's write port, unless the owner wrote the word in or after
the clock of the scrub read, in which case the write-back is dropped and the owner's word
stands. The scrubber never changes a word that has no error, and the errors it finds are
logged and acted on as in the table above. ScrubPasses counts the completed rounds. A
scrub read takes only idle port slots, so scrubbing changes no traffic.

With the block idle and Scrub 0, a round takes 32,760 to 32,778 clocks in both build S
and build D (``scrub_round`` of ``make test``). The round is set by the tail state walk
of two reads per queue.

9.3 Quarantine
--------------

A queue is quarantined when any of the following is found on its own state:

* a double-bit error in one of its link entries, its tail state, drain epoch or head
  state (code 2);
* a link entry on its chain whose owner tag does not name the queue (code 5);
* a next pointer out of the build's node range (code 4), which cannot arise in the
  shipped builds because their node identifiers cover the whole range;
* a dequeue count that disagrees with the queue's link entries (code 11);
* a node on its chain that the audit finds free in the bitmap (code 3).

The cause is logged with its own code and the quarantine with code 15. From the clock
the quarantine takes effect, admission drops every packet to the queue (drop reason
quarantine, no charge), and a dequeue of the queue removes nothing, so the scheduler ends
the queue's round and clears its deficit. Dequeues that reached the queue manager before
that clock complete normally. Every packet whose first segment record has been issued
leaves the egress pipe, whole or, when its chain broke after its first record, with an
error EOP (section 6). No other queue, port or packet is affected.

Up to six quarantined queues are held in a table (QuarEntry registers). A cause found
on a queue that already has an entry, or that waits for one, is logged but changes
nothing else.

A cause found while all six entries are in use, or while another queue waits, is refused
an entry. It is logged with code 15 and a node field of all ones and counts in QuarStatus
bits 31:16. The queue is quarantined at once as above and waits for an entry. Up to 16
queues wait, in the order their quarantines were refused. When a release (section 9.5)
removes an entry, the oldest waiting queue takes it in the next clock, or once its own
quarantine has taken effect if that is later. The entry holds the code of the refused
cause, with the flushed and break bits clear, and no further event is logged. The queue
is then flushed in its turn (section 9.4) and is released like any other entry, so
every waiting queue is flushed without a port flush as entries are released.

A cause found while 16 queues already wait is logged and counted in the same way, and
the queue is quarantined, but it does not wait. It is flushed only by a port flush of
its port (section 9.6).

9.4 Queue flush
---------------

A quarantined queue is flushed once every packet admitted to it before the quarantine
has committed, that is, once all of their write responses have returned. The flush
walks the queue's chain from its head towards its tail and releases every node up to the
break, where the break is the first node whose link entry has a double-bit error, a
wrong owner tag or an out-of-range next pointer. The node at the break and every node
after it are not released by the flush, and stay allocated until the next audit sweep
returns them. A queue whose head state itself is unreadable releases no node. A queue
with no break releases every node it holds, including its tail node.

The releases pass through the queue's egress pipe behind every segment record issued
before them, so a node with reads in flight is freed only after those reads have
returned and its last beat has left. Nothing is read from memory for a flushed packet,
and no flushed packet leaves the egress pipe. Once the releases have passed the egress
pipe, the queue's whole admission charge (every ingress port, every buffer still
charged) is returned at once, and the QuarEntry flushed bit is set. From then on the
queue is empty. Its nodes, except those from the break on, are free, and its depth is
zero.

At most one flush runs at a time. Flushes start in the order their queues were
quarantined.

9.5 Release
-----------

Software releases a quarantine by writing the queue to QuarRelease. The write takes
effect only when the queue has an entry whose flushed bit is set. The entry is then
removed, and a packet to the queue whose admission is decided after the release has
taken effect is admitted by the normal rules and is scheduled normally. The release
takes effect within 16 clocks of the write's access phase when no other quarantine or
release is waiting, and otherwise after those before it. A
release of a queue that has no entry, or whose flush has not completed, is ignored. A
released queue starts empty with a cleared deficit.

9.6 Port flush
--------------

Writing 1 to bit ``p`` of PortFlush flushes every queue of egress port ``p``. The bit
reads 1 until the port flush has completed. A port flush starts once no other flush and
no audit is running. It then quarantines the port's queues at admission one per clock in
queue order, so the last of them is quarantined within 4,096 clocks (256 in the PnR
config) plus one clock for each table quarantine or release made meanwhile. It then
flushes each queue as in section 9.4, and finally releases each of them. A queue that
holds an entry in the quarantine table, or waits for one, is skipped and keeps its entry
or its place among the waiting queues. The quarantines and releases that a port flush
makes log no event, take no entry in the quarantine table and are not counted in
QuarStatus.

A packet to the port whose admission is decided after its queue has been quarantined is
dropped. The scheduler keeps serving a queue of the port until its flush reaches it, so
a packet admitted before the quarantine either leaves whole (or with an error EOP for the
causes of section 6) or is discarded without leaving the egress pipe, and which of the
two is free. No packet is cut short by the flush. Nothing leaks: once the bit reads 0,
FreeNodes, the admission depths and the buffers in use are those of the other ports'
traffic alone.

A port flush finishes only after the port's earlier packets have left, so it waits while
the port's egress ``tready`` is held low. Port flushes of several ports run one after
another in port order. Writing 0 to a bit has no effect, and writing 1 to the bit of a
port whose flush is running is ignored.

9.7 Audit
---------

The audit finds nodes that are neither free, nor linked to a queue, nor in flight, and
returns them to the free lists. It is started by writing 1 to AuditCtrl bit 0, or,
when AuditCtrl bit 1 is set, every AuditPeriod clocks counted from the end of the
previous audit (back to back when AuditPeriod is 0).

An audit has three phases. First a marker passes through both egress pipes, so every
node released before the start has been freed. Then every queue is walked from head to
tail. A queue's dequeues wait while that queue is walked, and only then. Nodes allocated
or released while the audit runs are marked as they go. Finally the sweep returns every
node that is neither free in the bitmap nor marked. AuditReturned holds the number of
nodes returned by the last sweep, and FreeNodes rises by that number. Enqueue, dequeue,
allocation and release continue at full rate throughout, and no packet changes.

With traffic stopped and the pipes empty, one sweep restores FreeNodes exactly to the
number of nodes minus the nodes held by queues. A walk that reaches a node free in the
bitmap quarantines that queue (section 9.3), and the audit then continues with the next
queue. Such a finding waits while quarantine is busy with a QuarRelease write or with
earlier quarantines and releases, up to four findings at a time. A finding that arrives
while four others wait, none of which is taken in that clock, is counted in LostEvents
bits 31:16 and quarantines nothing. Nodes of a quarantined queue that has not yet been
flushed are walked up to its break like any other queue, so the later flush and the
sweep never return the same node.

An audit never overlaps a flush. A start requested while a flush or port flush is
running is held (AuditStatus bit 1) and begins when no flush is running. A flush that
becomes ready while an audit runs waits until the audit ends. The quarantine itself is
never delayed, only the flush walk.

9.8 Requests that meet
----------------------

The outcome where containment requests meet on one queue or node is given in the
following table.

===================================================  =============================================
Case                                                 Outcome
===================================================  =============================================
Quarantine of a queue with commits outstanding       The flush waits until they have committed,
                                                     and their nodes are released by it
Quarantine of a queue while one of its packets is    That packet leaves whole, or with an error
being read                                           EOP if its chain broke after its first record
Two causes on one queue                              Both are logged, one entry is held
A cause on a queue that waits for an entry           Logged, the queue keeps its place
A release while queues wait for an entry             The oldest waiting queue takes the entry
                                                     that the release removed
A cause while queues wait and an entry is free       The queue waits behind them
PortFlush of a port with a queue that waits for an   That queue is skipped and keeps its place
entry
A cause on a queue of a port whose flush is running  The queue is quarantined and takes an entry
                                                     or waits for one, whether or not the port
                                                     flush has reached it, and the port flush
                                                     does not release it
A second cause on a queue during its flush           Logged, the flush goes on
Audit requested during a flush                       The audit starts after the flush has
                                                     completed (AuditStatus bit 1 meanwhile)
Flush ready during an audit                          The flush starts after the sweep
AuditCtrl bit 0 written during an audit              Ignored
PortFlush written for a port already flushing        Ignored
QuarRelease during the flush of that queue           Ignored, the entry stays
Scrub write-back to a word the owner rewrote         Dropped, the owner's word stands
A quarantined queue's node reached by another        The other queue is quarantined as well when
queue's chain                                        its owner check fails
Audit mark of a node and a free of the node in the   No conflict is reported (section 11.4)
same clock or later
===================================================  =============================================

10. Reset and initialization
============================

While ``rst_ni`` is low, every output is idle: ``tvalid``, AXI valid and ready outputs,
``pready_o`` and ``irq_o`` are low, and ``partner_rst_no`` is low. After ``rst_ni``
rises, the block clears its queue, scheduler, admission, free-node and per-queue counter
state with a sweep that writes every row of those RAMs once, all banks in parallel, in
4,096 clocks.
Initialization completes at most 4,100 clocks after ``rst_ni`` rises. In that clock
Status bit 0 is set, ``s_axis_tready_o`` may rise, and ``partner_rst_no`` rises. Before
it, no AXI request is issued and APB accesses to TabCtrl hold ``pready_o`` low. Flop
registers answer at once, including an access in the first clock after reset.

A reset in mid-traffic loses every packet held in the block. The stream partners and
memory controllers must be reset by ``partner_rst_no``, so that no transfer begun before
the reset completes after it. In particular no read beat of a burst issued before the
reset may return after ``rst_ni`` rises, because read tags start again from 0.

11. Free nodes
==============

11.1 Free count
---------------

FreeNodes reads the nodes that can still be allocated. It equals the number of nodes of
the build after initialization, falls by one for every node the queue manager takes, and
rises by one for every accepted free. A refused free (code 3 or 4) leaves it unchanged.
The free-node manager takes up to two allocations and two frees per clock.

A node is freed by the egress pipe of its queue. Its free travels with the record that
last uses the node and is passed on once every packet begun up to that record has sent
its last beat. When the last beat of the last packet stored in a node is taken in clock
``t``, FreeNodes counts the free from clock ``t + 8``, and admission decisions count it
in ``avail_nodes`` (section 4.3) from clock ``t + 11``. Each egress pipe passes one free
per clock to the free-node manager, in record order. Every free of the same pipe that is
due in the same clock or earlier and still waits therefore adds one clock, as does every
clock in which the manager takes no frees because a channel's free cache lacks room. A
9,216-byte packet frees up to six nodes, so the last of them is counted from clock
``t + 13`` when no other free waits and the manager takes frees.

The tail node of a queue that empties is freed in the same way, as the last node freed
by the queue's last packet. The dequeue that takes that packet finds every linked packet
taken and no enqueue of the queue in flight, and marks the queue drained. Otherwise a
later packet is linked or being enqueued, and the queue does not empty. A node that is
not freed with a packet, such as a full node whose last packet was taken before the next
packet of its queue had committed, is freed by a release record of a later service of
its queue. The figures above then count from the later of the clock in which the egress
pipe takes that record and the clock of the last beat of the packets begun before it.

The clock figures of this section were derived from the RTL and have not been measured.

11.2 Free-bitmap protection
---------------------------

Each free-bitmap word holds the free bits and the audit mark bits of 64 nodes of one
channel and is protected by SECDED. The outcomes of an error found by an operation are
given in the following table. The node of the logged event is the node of the
operation, or the first node of the word for the audit sweep.

============  ============================================  ====
Error         Outcome                                       Code
============  ============================================  ====
Single bit    Corrected. The operation completes normally   1
              and a write of the word stores the
              corrected value.
Double bit    The operation is refused and the word keeps   2
              its stored value. A free is not counted, a
              node about to be allocated stays out of the
              free lists, and a mark reports no conflict.
              The channel is lost (section 11.3) and the
              word is repaired by an audit sweep
              (section 11.5), one word of a channel at a
              time.
============  ============================================  ====

Events of the free-node manager carry unit 3. A scrub peek that meets a double-bit error
answers with an error flag and no node in use, and the scrubber skips the word for that
round (section 9.2). The peek logs no event, does not lose the channel and starts no
repair.

11.3 Free-stack loss and rebuild
--------------------------------

Each channel keeps its free nodes in a short list and a stack on chip, and in an
overflow stack threaded through the link entries of free nodes. The on-chip stack holds
up to 2,048 nodes, or every node of the channel in build S, and its entries carry SECDED.
A single-bit error in an on-chip stack entry is corrected and logged with code 1 and
unit 3. When the read of a link-memory stack entry returns a double-bit error or a
successor in another channel, or an on-chip stack entry has a double-bit error, the
channel discards all three lists and logs code 10, with the node whose link entry was
read or with index 0 of the channel for the on-chip stack. A double-bit error found in a
bitmap word by a free, an allocation check, a mark or a sweep step of a working channel
has the same effect, and code 10 then carries the first node of that word. From then
until the next audit sweep has rebuilt it, the following holds for that channel:

* No new node of the channel is shown for allocation. Up to four nodes that had already
  been checked for allocation stay counted in FreeNodes. A node already shown in an
  allocation slot at the loss can still be taken by its pipe, and the others are
  allocated after the rebuild.
* Every other free node of the channel leaves FreeNodes, which falls by that number in
  the second clock after the loss.
* A free of one of its nodes is checked against the bitmap as usual. An accepted free
  is not added to FreeNodes until the rebuild.
* Bit ``c`` of StackLost is set.

The next audit sweep lists every node of a lost channel that the bitmap shows free, as
well as the unmarked allocated nodes that every sweep returns. When that channel's part
of the sweep ends, its StackLost bit clears, Rebuilds counts one, and the channel
allocates again.

11.4 Audit sweep
----------------

The audit clears every mark when it starts. While it runs, every node that the queue
manager takes is marked as well as the nodes that the audit walk reports. A mark of a
node that the bitmap shows free is reported to the audit as a conflict, so that the
owning queue is quarantined.

A mark of a node that is allocated when the mark reaches the free-node manager (taken and
its free not yet accepted) never reports a conflict, even when a free of the node that
arrives in the same clock or later reaches the bitmap first. A mark of a node that is
free when it arrives reports no conflict if the node is checked for allocation, or a free
of the node arrives, before the mark reaches the bitmap. The marks of the manager's own
takes never report a conflict.

A free that is refused as out of range (code 4) never changes a mark. A free that is
refused as a double free (code 3) is compared with the marks before the bitmap refuses
it, so when it arrives with the mark of its node or while that mark waits, the mark
reports no conflict and only the double free is logged.

The sweep then visits every bitmap word of every channel, all channels in parallel, while
allocation and frees continue. It returns to the free lists every node that is allocated
in the bitmap, unmarked and not held for allocation, and on a lost channel also every
node that the bitmap shows free. Each returned node adds one to FreeNodes once it is
listed, so when the sweep reports done, FreeNodes has risen by exactly the returned count
given to the audit. A sweep therefore leaves FreeNodes equal to the nodes of the build
minus the nodes that are linked, in flight, or held for allocation.

11.5 Bitmap word repair
-----------------------

A bitmap word with a double-bit error can no longer tell which of its 64 nodes are used,
so the channel that holds it is lost (section 11.3) and every free node of the channel
leaves FreeNodes. The channel remembers the first such word as its broken word. From the
error until the repair, the operations on the broken word behave as follows:

* A free of one of its nodes that reads the error is refused and logged with code 2. A
  free that reads a good copy is accepted. In both cases the node is not added to
  FreeNodes and is remembered as freed.
* No allocation check is made, because the channel is lost.
* A mark of one of its nodes is remembered whether or not it reads the error. When it
  reads the error it reports no conflict, unless its node is remembered as freed. The
  remembered marks are cleared when an audit starts.
* A mark of a node remembered as freed reports a conflict, as the mark of a free node
  does, unless a free of the node arrived with the mark or while it waited (section
  11.4). The node is then no longer remembered as freed, so the queue whose walk marked
  it is quarantined and the repair keeps the node used until that queue's flush
  releases it.
* A scrub peek answers with the error flag (section 11.2).

The first audit that starts after the error repairs the word. Its sweep step of the
broken word ignores the stored value and writes both copies of the word with good check
bits. The nodes marked in this audit and not remembered as freed, the nodes held for
allocation and the nodes of marks still waiting are written as used, and every other
node of the word is written as free and listed, one per clock, like the free nodes of a
rebuilt channel. The mark bits written are the remembered marks. No event is logged by
the repair. The rest of the sweep rebuilds the channel as in section 11.3, so when the
sweep reports done, FreeNodes has risen by exactly the returned count, and with traffic
stopped and the pipes empty it equals the nodes of the build minus the nodes held by
queues.

The repair is not made, and the channel stays lost until the next audit, in the
following cases:

* The error was found after the audit had started, so the marks made before it were lost
  with the word.
* A mark of the channel was lost because its mark queue was full (section 11.4).

When the case is known as the sweep starts, the sweep lists nothing of that channel.
Otherwise the sweep goes on, and at its end the channel is lost again (code 10 with the
first node of the word), so the nodes listed by that sweep leave FreeNodes again.

A second word of the same channel with a double-bit error, found while the first waits
for its repair, is refused as in section 11.2 and is not remembered then. It is
remembered by the first operation that reads its error after the first word is repaired.
When it lies above the first word, that is the step of the same rebuild sweep, which
then ends with the channel lost again (code 10), so the nodes listed by that sweep leave
FreeNodes again. When it lies below, the rebuild completes without its nodes, and the
first later free of one of them loses the channel again. In both cases the next audit
repairs the second word.

11.6 On-chip bank groups (build S)
----------------------------------

Each 1 MiB bank group stores every 32-byte beat with SECDED. A read that finds a
single-bit error returns the corrected data with OKAY and logs code 1. A read that finds
a double-bit error returns SLVERR and logs code 2. Both events carry unit 13 and the
node that holds the beat (channel and address bits 19:11). Events are logged one per
clock, lowest channel first. A bank group holds one event while it waits, and an event
found in that time is not logged. A reset clears the request queues, the responses in
flight and a waiting event of every bank group, and keeps the stored beats.
