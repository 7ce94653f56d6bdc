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
``s_axis_tuser_i``     in   queue width + 3     ``{err, in_port[1:0], queue}``
=====================  ===  ==================  =====================================

The queue and the ingress port are sampled on the first beat of a packet, and the
error bit on the last beat. Ports 0 and 1 normally enter on pipe 0 and ports 2 and 3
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
``port_credit_i``      in   4 (one per port)    One 64-byte credit returned per pulse
=====================  ===  ==================  =====================================

The queue and ECN bit are valid on every beat of a packet. The error bit is valid on
the last beat and is zero on the other beats.

2.4 Memory channels (build D)
-----------------------------

Each of the sixteen channels ``c`` is an AXI4 master with the signals below. The
ID width is 8 bits, the data width 256 bits, and every burst has ``size`` 5 (32 bytes)
and ``burst`` INCR. Write IDs are 0 to 15 in each channel with the upper ID bits zero,
and at most 16 writes are outstanding per channel. A burst's write data can be presented
before its write address while all 16 IDs are in use, and the slave may hold
``wready`` low until the address arrives. Read IDs are ``{pipe, slot[6:0]}``.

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
count, and read with one burst of the same length. A buffer is never read while a write
to it is outstanding, and no two outstanding transactions of one channel touch the same
buffer.

4. Ingress and admission
========================

4.1 Receive
-----------

A beat is accepted when ``s_axis_tvalid_i`` and ``s_axis_tready_o`` are both high.
``s_axis_tready_o`` is low during reset and initialization, while the pipe's 64 KiB
staging memory lacks room for another beat, and while a completed packet waits for
admission. A packet whose last beat holds more than 112 bytes needs one staging write
more than it has beats. That write waits for a clock without a beat, so
``s_axis_tready_o`` also falls for a clock when four such writes are waiting or when one
of them holds up the release of staging space. Neither happens below line rate. Each
pipe accepts one beat, and so one packet start, per clock.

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

4.3 Buffer accounting
---------------------

Every admitted packet is charged ``cells`` buffers to its queue and ingress port until
its last beat leaves the egress pipe. The following quantities are used.

=====================  =========================================================================
Quantity               Definition
=====================  =========================================================================
``depth(q)``           Buffers charged to queue ``q`` over all ingress ports
``used``               Buffers charged to all queues
``free_buffers``       Total buffers of the build minus ``used``
``nodes(P)``           Worst-case nodes of packet ``P``: ``ceil(cells / 8) + 1``
``reserved``           Sum of ``nodes(P)`` over admitted packets that the queue manager has
                       not yet placed
``avail_nodes``        Free nodes minus ``reserved``
``free_shared``        ``min(free_buffers, 8 * avail_nodes)``
``alpha(g)``           ``2^alpha_log2`` of the queue's ``{port, class}`` (ClassCfg register)
``min(g)``             Reserved minimum of the queue's ``{port, class}`` (ClassMin register)
=====================  =========================================================================

4.4 Admission rules
-------------------

A packet to queue ``q`` with ``cells`` buffers is admitted when both conditions hold:

* ``depth(q) + cells <= max(min(g), alpha(g) * free_shared)``, where a negative
  ``alpha_log2`` shifts ``free_shared`` right.
* ``avail_nodes >= nodes(P) + NodeReserve`` for a lossy class, or
  ``avail_nodes >= nodes(P)`` for a class marked lossless in the Lossless register.

A dropped packet leaves no trace except its drop. Lossless headroom, XOFF and XON on
``pfc_xoff_o``, and ECN marking are not built in this release. ``pfc_xoff_o`` is held
low and the ECN bit is zero, and lossless classes are admitted by the same rules as
lossy classes apart from the node reserve. The known-issues list in the verification
plan carries these items.

4.5 Lossless classes (not built in this release)
------------------------------------------------

The rules below are fixed for the release that builds headroom, XOFF and XON. They are
given here so that the cases that motivated them stay specified.

* Headroom is charged per ingress group ``{in_port, class}``. Each queue keeps, per
  ingress port, its reserved usage beside its depth. A release is charged first to that
  entry's unreserved buffers (headroom, then shared) and only the remainder to its
  reserve, so headroom usage never reaches zero while headroom buffers are still stored.
* The node reserve for lossless traffic is at least one node per smallest frame summed
  over the headroom of every lossless group, plus the outstanding worst-case
  reservations, and the XOFF node watermark is at or above it.
* The bytes dequeued but not yet sent per egress port and class are capped below 32 KiB,
  and a service ends at that cap, so no more than 32 KiB of a class leaves after its
  ``pfc_pause_i`` bit rises.

4.6 Release
-----------

When a packet's last beat has been taken on the egress pipe, its ``cells`` are removed
from ``depth(q)`` and from ``used``. A packet that leaves with an error EOP is released
in the same way.

5. Scheduling
=============

5.1 Visibility
--------------

A packet becomes eligible for scheduling only after every write burst of the packet has
received its write response. Packets of one queue become eligible in admission order,
and a packet is never sent before an earlier packet of its queue.

5.2 Queue service
-----------------

Within one port and class, backlogged queues are served by deficit weighted round robin.
When a queue starts a round, its deficit grows by its quantum (bytes, per-queue table
``TabQuantum``; the reset value 0 means 2,048 bytes). In one service the block removes
up to eight whole packets from the queue while their charges fit in the deficit, and
subtracts those charges. The charge of a packet is its normalized length: the packet's
buffers times the average bytes per buffer of the packets that start in the same node.
When the packet's exact length is known at egress, the deficit is corrected by the
difference. A queue whose next packet does not fit goes to the end of the round, and a
queue that becomes empty leaves the round with its deficit cleared.

Over many packets, each queue of a class receives bytes in proportion to its quantum.
Fairness is specified as byte shares within 2% of the quantum ratio over 20,000
packets.

5.3 Class and port service
--------------------------

Classes of a port marked strict in ClassCfg are served first, higher class number first.
The remaining classes share the rest by deficit weighted round robin with the ClassCfg
weight. A weighted class with nothing eligible when its port starts a new class round
gives up any positive balance, so an idle class builds up no credit, while a negative
balance is carried into the next round.
A class whose ``pfc_pause_i`` bit is high is not served. A packet already started always
finishes. Shapers are not built in this release.

Each egress pipe starts at most one service per clock and alternates between its two
ports. When PortCredit of a port is nonzero, the port starts with that many 64-byte
credits. A service consumes ``ceil((charge + 20 * packets) / 64)`` credits, every
``port_credit_i`` pulse returns one, and no service starts for a port whose credit count
is zero or less. Services already being issued still take their credits, so the count
can fall below zero by the credits of at most two services. With PortCredit zero (the
reset value) credits are not used, and the order of a PortCredit write with services in
flight is free.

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
A read of one of its buffers returned      7
SLVERR or DECERR
A write of one of its buffers returned     6
a response other than OKAY
The stored header's check, length, queue   8
or port disagrees with the on-chip record
The packet's chain broke after its first   2 or 5
buffer was sent
=========================================  ==========================================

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
An APB write to ClassCfg, ClassMin, Lossless,        A packet whose admission is requested after
or NodeReserve during traffic                        the write's access phase is decided with the
                                                     new value, an earlier one with the old value
A TabQuantum write to a queue in service             The new quantum applies from the queue's next
                                                     round
Two error events in one clock                        Both are logged, in unit order
===================================================  =============================================

8. Registers
============

Registers are 32 bits wide at the byte addresses of the following table. Fields not
listed read as zero and ignore writes. An access to an unmapped address completes with
``pslverr_o`` high.

=========  ===========  ====  ==========  ===============================================
Address    Name         Type  Reset       Fields
=========  ===========  ====  ==========  ===============================================
0x000      Id           RO    0x43544D01  Block identifier
0x004      Ctrl         RW    0           0: scrub enable
0x008      Status       RO    0           0: initialization done
0x010      IrqStatus    W1C   0           Bit ``n`` set by an error of code ``n``
0x014      IrqEnable    RW    0           Bit ``n`` enables status bit ``n`` onto irq_o
0x018      ErrCount     RO    0           7:0 entries in the error log
0x020      ErrLog0      RO    0           31:28 code, 27:24 unit, 15:0 queue (oldest entry)
0x024      ErrLog1      RO    0           Node of the oldest entry
0x028      ErrPop       WO    -           A write removes the oldest entry
0x030      EccCorr      RO    0           Single-bit errors corrected
0x034      FreeNodes    RO    -           Free nodes (all nodes after initialization)
0x038      Scrub        RW    0           15:0 clocks between scrub reads
0x03C      Lossless     RW    0           7:0 lossless class mask
0x040      NodeReserve  RW    64          Node reserve for lossy admission
0x044      NodeWater    RW    0           Node watermark for XOFF (not used yet)
0x050      TabCtrl      RW    0           31 go (reads 1 while busy), 30 write,
                                          27:24 table, 15:0 index
0x054      TabWdata     RW    0           Table write data
0x058      TabRdata     RO    0           Table read data
0x060+4p   PortCredit   RW    0           15:0 credits of port ``p``, 0 disables
0x100+4g   ClassCfg     RW    0x100       3:0 alpha_log2 (signed), 4 strict, 15:8 weight
0x180+4g   ClassMin     RW    16          15:0 reserved minimum in buffers
0x200+4g   Headroom     RW    0           15:0 headroom in buffers (not used yet)
0x280+4g   Xoff         RW    0           15:0 XOFF threshold (not used yet)
0x300+4g   Xon          RW    0           15:0 XON threshold (not used yet)
0x440      StackLost    RO    0           Bit ``c`` set while channel ``c`` has lost its
                                          free stack and is not yet rebuilt
0x444      Rebuilds     RO    0           15:0 free stacks rebuilt by the audit sweep,
                                          saturating
=========  ===========  ====  ==========  ===============================================

Here ``g`` is ``port * 8 + class``. Table 0 of TabCtrl is the per-queue quantum, indexed
by queue. An indirect access starts when TabCtrl is written with bit 31 set, and its
result is in TabRdata when bit 31 reads zero.

9. Errors and interrupt
=======================

Every error is written to a 32-entry log with its code, the unit that found it, and its
queue and node where known, and sets its IrqStatus bit. ``irq_o`` is high while any
enabled status bit is set. The error codes are listed in the following table.

====  ===================  ==========================================================
Code  Name                 Cause
====  ===================  ==========================================================
1     EccSingle            Single-bit error corrected in an on-chip RAM
2     EccDouble            Double-bit error detected in an on-chip RAM
3     DoubleFree           A free of a node that was already free, refused
4     NodeRange            A node identifier out of range, refused
5     Owner                A link entry whose owner tag does not match its queue
6     WriteResp            A write response other than OKAY
7     ReadResp             A read response other than OKAY
8     Header               A stored header that disagrees with the on-chip record
9     PoisonFull           The write-error table was full
10    StackLost            A channel's free stack was discarded after a double error
11    CountRange           An accounting counter would have left its range
12    PktFormat            An errored ingress packet was discarded
====  ===================  ==========================================================

10. Reset and initialization
============================

While ``rst_ni`` is low, every output is idle: ``tvalid``, AXI valid and ready outputs,
``pready_o`` and ``irq_o`` are low, and ``partner_rst_no`` is low. After ``rst_ni``
rises, the block clears its queue, scheduler, admission and free-node state with a sweep
that writes every row of those RAMs once, all banks in parallel, in 4,096 clocks.
Initialization completes at most 4,100 clocks after ``rst_ni`` rises. In that clock
Status bit 0 is set, ``s_axis_tready_o`` may rise, and ``partner_rst_no`` rises. Before
it, no AXI request is issued and APB accesses to TabCtrl hold ``pready_o`` low. Flop
registers answer at once, including an access in the first clock after reset.

A reset in mid-traffic loses every packet held in the block. The stream partners and
memory controllers must be reset by ``partner_rst_no``, so that no transfer begun before
the reset completes after it.

11. Free nodes
==============

11.1 Free count
---------------

FreeNodes reads the nodes that can still be allocated. It equals the number of nodes of
the build after initialization, falls by one for every node the queue manager takes, and
rises by one for every accepted free. A refused free (code 3 or 4) leaves it unchanged.
The free-node manager takes up to two allocations and two frees per clock.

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
              free lists, a mark reports no conflict, and
              the audit sweep returns nothing from the
              word.
============  ============================================  ====

Events of the free-node manager carry unit 3.

11.3 Free-stack loss and rebuild
--------------------------------

Each channel keeps its free nodes in a short list and a stack on chip, and in an
overflow stack threaded through the link entries of free nodes. The on-chip stack holds
up to 2,048 nodes, or every node of the channel in build S, and its entries carry SECDED.
A single-bit error in an on-chip stack entry is corrected and logged with code 1 and
unit 3. When the read of a link-memory stack entry returns a double-bit error or a
successor in another channel, or an on-chip stack entry has a double-bit error, the
channel discards all three lists and logs code 10, with the node whose link entry was
read or with index 0 of the channel for the on-chip stack.From then until
the next audit sweep has rebuilt it, the following holds for that channel:

* No node of the channel is allocated. Up to four nodes that had already been checked
  for allocation stay counted in FreeNodes and are allocated after the rebuild.
* Every other free node of the channel leaves FreeNodes, which falls by that number in
  the clock after the loss.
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
owning queue is quarantined. The sweep then visits every bitmap word of every channel,
all channels in parallel, while allocation and frees continue. It returns to the free
lists every node that is allocated in the bitmap, unmarked and not held for allocation,
and on a lost channel also every node that the bitmap shows free. Each returned node
adds one to FreeNodes when it is listed, so when the sweep reports done, FreeNodes has
risen by exactly the returned count given to the audit. A sweep therefore leaves
FreeNodes equal to the nodes of the build minus the nodes that are linked, in flight, or
held for allocation.

11.5 On-chip bank groups (build S)
----------------------------------

Each 1 MiB bank group stores every 32-byte beat with SECDED. A read that finds a
single-bit error returns the corrected data with OKAY and logs code 1. A read that finds
a double-bit error returns SLVERR and logs code 2. Both events carry unit 13 and the
node that holds the beat (channel and address bits 19:11). Events are logged one per
clock, lowest channel first. A bank group holds one event while it waits, and an event
found in that time is not logged. A reset clears the request queues, the responses in
flight and a waiting event of every bank group, and keeps the stored beats.
