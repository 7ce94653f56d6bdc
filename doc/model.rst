=====================================
Cradock-TM Protocol Models
=====================================

1. Models
=========

Two Murphi models check the rules by which nodes move between the free list, the queues
and the pipes. ``model/ctm_lifecycle.m`` describes the buffer lifecycle as messages
between the units across both egress pipes. ``model/ctm_qm_pipe.m`` describes the
``ctm_qm`` enqueue and dequeue pipelines clock by clock, with the tables they share.
``make model`` runs both with Rumur through ``scripts/run_model.sh``. A run fails on any
assertion, invariant, liveness or deadlock error, and on a timeout of five minutes.

Both models check ownership, per-queue order, data and deadlock at the smallest size at
which requests collide. Nodes have two slots instead of eight, so a node boundary is
reached by every second buffer. Packets take one or two slots, so a packet can fill a
node exactly, end on its last slot, or continue into a new node.

2. Buffer Lifecycle Model
=========================

2.1 Scope
---------

The lifecycle model has two queues, each served by its own egress pipe, and three nodes
shared by both. A step of the model is one message or one decision of a unit. The steps
are listed in the following table.

=========================  ==================================================================
Step                       Content
=========================  ==================================================================
enqueue tail               Tail read, drain-epoch compare, placement, node allocation
enqueue link               Link entry writes, write plan, linked-count broadcast
write responses and        The oldest packet's writes complete and it commits, in EOP order
commit
dequeue                    One committed packet as one record per node, parked-head release,
                           then the drain decision with its release record
egress                     The oldest record of a pipe leaves, its data is checked, and a
                           node whose release it carries is freed
link double-bit error      One entry of a linked node becomes unreadable
flush start, walk, end     Quarantine, wait for commits, release records along the chain,
                           queue reset
audit start, walk, sweep   Markers through both pipes, mark walk per queue, sweep of every
                           node neither free nor marked
=========================  ==================================================================

An enqueue is in flight from its tail read to its broadcast, and up to two are in flight
at once. A dequeue operation sends its records only when the pipe's segment FIFO (three
records) has room for all of them. Node allocation takes any free node, and the node
identifiers are a scalarset so that the checker merges permutations.

2.2 Properties
--------------

Every message is checked against the state of its receiver, and a message that the state
does not expect is an error. The checks are listed in the following table.

==================================================  ==============================================
Property                                            Check
==================================================  ==============================================
Every node free, linked to one queue, or in flight  Ghost node state moved only by allocation,
exactly once                                        release record and free, with an assertion on
                                                    each move, and the invariant that a node in
                                                    flight has exactly one record carrying its
                                                    release
No free of a node with a read outstanding           A free finds no data record of that node in
                                                    any pipe and no write outstanding
Per-queue order                                     The dequeue finds packet ``consumed + 1`` at
                                                    the head, buffer by buffer
Data                                                The buffer read at egress holds the queue,
                                                    packet and buffer index of its record
Framing                                             Records of a pipe alternate first and last
                                                    buffers correctly
Owner tags                                          A linked node's entry names its queue
No deadlock and no leak                             From every state a state with every node free
                                                    can be reached (liveness)
==================================================  ==============================================

2.3 Runs
--------

The model runs in the three configurations of the following table, set by constants of
the model file. Results are given in section 4.

======================  ====================================================================
Run                     Configuration
======================  ====================================================================
lifecycle_traffic       No recovery steps. Queue 0 holds up to two packets between tail read
                        and dequeue, queue 1 one one-slot packet
lifecycle_flush_audit   Flush and audit with both queues active, one packet per queue, no
                        link errors
lifecycle_link_error    One link double-bit error, flush with the nodes beyond the break
                        lost, and the audit sweep that recovers them. Queue 0 holds one
                        packet, and queue 1 carries only the audit marker
======================  ====================================================================

3. Queue Manager Pipeline Model
===============================

3.1 Scope
---------

The pipeline model advances one clock per step. The inputs of a clock are two enqueue
lanes, a scheduler operation, up to two commits, an egress pop and a link read response.
The modelled stages and tables are listed in the following table.

=========================  ==================================================================
Element                    Behaviour in the model
=========================  ==================================================================
Enqueue stage 0            Tail and drain-epoch RAM reads (data one clock later, writes of the
                           same clock not seen)
Enqueue stage 1            Bypass from the previous clock's tail writes and from stage 2,
                           lane 0 to lane 1 chaining, fresh decision, placement, node take.
                           Holds while ``ctm_bufm`` lacks nodes, latching the bypassed value
Enqueue stage 2            Tail write, link entry writes, linked-count broadcast per lane,
                           write plan into the commit order
Enqueue in flight          Every packet in stages 0 to 2, including stage 0 of the clock
Linked and committed       One copy per lane, each written by its own lane, summed on read
counts
Fresh head table           One entry per lane and queue with a toggle bit, written on a fresh
                           broadcast of that lane
Head state                 Valid, node, slot, consumed count, toggle bits taken, cached entry
Dequeue                    One operation at a time. The committed count is sampled at accept.
                           The head entry is read again when the cache is missing, older than
                           the head slot, or lacks a successor the packet needs. One record
                           per clock into a two-record segment FIFO. The drain decision uses
                           the linked counts before the clock and the in-flight list of the
                           clock, and waits for a segment credit for its release record
Drain epoch                Written by the drain event, seen by tail reads from the next clock
=========================  ==================================================================

Queue 0 carries packets of one or two slots with up to two packets between tail read and
dequeue. Queue 1 carries one-slot packets, one at a time. Both queues are served by the
modelled dequeue pipe. The second pipe's dequeue is an identical instance that shares
only the broadcasts and the free nodes.

3.2 Properties
--------------

The pipeline model checks the ownership moves, order, data and framing of section 2.2,
and in addition that the summed linked count equals the tail state's count whenever no
broadcast is pending, that the dequeue never passes the committed count, that a drained
head is the tail node, and that at most one fresh chain is pending per queue. Deadlock is
checked as a state whose every successor is itself.

4. Results
==========

The results of ``make model`` are given in the following table. Times were measured on a
shared machine with a load average above 40, so they vary from run to run. The pipeline
model is searched in parallel to a fixed depth, and its state count varies between runs
(443,462 and 373,405 states were seen), because a state can be first reached at
different depths.

======================  ===========  =========  =============  =============  ==========
Run                     Depth        Result     States         Rules fired    Time (s)
======================  ===========  =========  =============  =============  ==========
lifecycle_traffic       complete     pass       378,697        1,772,779      19
lifecycle_flush_audit   complete     pass       1,396,608      7,417,920      103
lifecycle_link_error    complete     pass       49,680         229,808        3
qm_pipe                 16 clocks    pass       373,405        1,317,358      57
======================  ===========  =========  =============  =============  ==========

5. Findings
===========

Each counterexample below is reproduced by setting the named constant of the model to the
other value. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 14 40 40

   * - ID
     - Switch
     - Counterexample
     - Rule
   * - M-1
     - ``SummedCounts``
     - Packets of queue 0 commit one per clock, so all use lane 0 and lane 1's copy keeps
       an old value. Once lane 0 is half the count range ahead, the modular compare
       takes lane 1's copy as the newer one and the dequeue passes the committed count
       (15 clocks with a 2-bit count). The same holds for the linked-count copies.
     - Each lane keeps its own event count for the queue, and the count is the sum of the
       copies. Every copy keeps one writer, updated by read-modify-write with a bypass for
       back-to-back events of one queue.
   * - M-2
     - ``FreshToggle``
     - A fresh packet on lane 0 is followed two clocks later by a second packet of the same
       queue on lane 0. If the lane copy of the last broadcast is the only record of the
       fresh node, the dequeue finds no head node for the first packet (8 clocks). A
       lookup by sequence number in a table written only on fresh broadcasts avoids this
       trace but can match a stale entry of the other lane after the count wraps.
     - The fresh table holds a node and a toggle bit per lane and queue. The head state
       keeps the toggle bits it last took, and the lane whose bit differs holds the
       pending fresh node. At most one fresh chain is pending per queue.
   * - M-3
     - ``AuditWaitsForEnqueue``
     - An enqueue takes a fresh node, the audit starts, the markers pass and both queues
       are walked before the enqueue writes its link entry. The node is unreachable and
       unmarked, and the sweep frees it (8 steps).
     - Nodes are marked from the audit start, and the mark walk waits until every enqueue
       in flight at the start has broadcast.
   * - M-4
     - ``DrainChecksInflight``
     - Packet A takes a fresh node. Packet B reads the tail, does not fit and will write
       A's node's successor. A is dequeued while B has not broadcast, so without the
       in-flight check the dequeue releases A's node before B's link write (5 steps).
     - The drain decision requires that no enqueue of the queue is in flight, as the
       contract states.
   * - M-5
     - ``DrainNeedsHead``
     - An operation on a queue that is already drained finds the consumed count equal to
       the linked count and releases the tail node a second time (1 step).
     - The drain decision also requires that the queue holds a head node.

The decisions taken where the contract left a choice are these:

* A head parked after the last slot releases the parked node with a release record when
  it moves to the successor. If the queue drains first, the drain's release is the
  node's only release.
* A packet that ends on a node's last slot moves the head, with the release on its record,
  when the entry read shows a successor. Otherwise the head parks.
* An enqueue held in stage 1 latches its bypassed tail value every clock, because the
  write-back register covers only the previous clock.
* The flush releases the node whose entry is broken, because its identity came from a
  clean predecessor, and leaves the nodes beyond it to the audit.
* An audit walk that meets a broken entry quarantines the queue and ends without a sweep.
* One bit of drain epoch is enough, because a drain needs a node that only an enqueue
  after the previous drain can supply. The RTL keeps two bits.

6. Limits
=========

The models leave out the following: link errors in the middle of a packet and the abort
record (a dequeue that meets a broken entry quarantines the queue and sends nothing),
scrub, admission thresholds and node credits (allocation simply needs a free node),
charges and fit, the reorder buffer and AXI IDs, multiple dequeue operations in flight,
and the second dequeue pipe in the pipeline model. The modelled enqueue pipeline has three
stages, fewer than the RTL, and covers the same hazard: a tail read that misses the tail
writes of its own clock and of the next one. The pipeline model is checked to a
depth of 16 clocks from reset, because the whole state space did not finish within five
minutes. The lifecycle runs with flush and audit hold one packet per queue, and the run with a
link error has one active queue.
