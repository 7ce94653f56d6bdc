=====================================
Cradock-TM Verification Plan
=====================================

1. Approach
===========

Every test is self-checking. Expected values come from one transaction-level reference
model written from the interface specification, never from the design's outputs. Tests
run in Verilator 5.052 with assertions on, from a random initial state, on fixed seeds.
Each prints one final line, ``TEST PASSED <name>`` or ``TEST FAILED <name>: <reason>``,
and a cycle watchdog fails a test that hangs.

The testbench models the outside devices:

* AXI4 memories with 300-clock reads, at most 16 bursts per channel, 75 % of raw
  bandwidth, out-of-order returns across IDs, and error and stall injection
* MAC sources that obey PFC and send 32 KiB after XOFF
* egress sinks that stall
* an APB driver

Invariant checkers count every node as free, linked or in flight and check the
stranded-buffer bound.

``make test`` runs the unit and top-level tests, ``make model`` runs the Murphi models,
and ``make formal`` and ``make mutants`` run the proofs and the mutant table once every
unit runs at the top level.

2. Unit Tests
=============

Only the hardest units have a testbench of their own. They are listed in the following
table with what each must show.

============  ==============================================================================
Test          Scope
============  ==============================================================================
ingwr         Staging alignment, errored packets, admission handshake, write bursts, commit
              order, write error poisoning, staging release order
adm           Thresholds, node credits and reserve, two requests per clock, releases
bufm          Channel choice, two allocations in different channels, cache spill and
              refill, double free and range checks, stack loss, free back-pressure with no
              node lost at two frees per clock
qm_enq        Tail state forwarding on both lanes, fresh node after a drain, node boundary,
              write plans against a placement model, linked-count broadcast
qm_deq        Committed counts, fit and charge, fresh and parked heads, drain decision,
              release records, head re-read, chain faults
sch           DWRR shares, strict and weighted classes, debt of an idle class, port
              alternation, port credits, pause, deficit correction
rd            Burst issue, ID use, reorder into packet order, four beats per clock, error
              marking
egr           Framing, header strip and check, error EOP causes, poison table, releases,
              free back-pressure
sram          Build S bank group, AXI4 slave behaviour, SECDED
csr           Register reset values and access, an access in the first clock after reset,
              indirect table access, error log order and overflow, interrupt, scrub pacing,
              reset in mid-traffic
============  ==============================================================================

3. Top-Level Tests
==================

The top-level tests are scenarios of one testbench (``dv/top``), run as
``dv/top/run.sh <S|D> <test> <seed>``, and each compares every egress packet with the
reference model and ends with the free node count and the error log. ``make test`` runs
the entries of ``dv/tests.list``, and ``make perf`` runs use case 1 over 100,000 clocks
from ``dv/perf.list``. The scenarios are listed in the following table.

==================  ==============  ==========================================================
Test                Builds          Stimulus and check
==================  ==============  ==========================================================
smoke               S, D            Fifteen sizes from 1 to 9,216 bytes on every port
uc1_64 ... uc1_mix  S, D            Every port at 100 Gb/s with 64, 65, 257, 1,500 and
                                    9,216-byte frames and a mix, rate measured in clocks
                                    (10,000 clocks, 100,000 with ``+long``)
backpressure        S               Egress stalls, port credits and memory stalls
err_eop             S               Errored ingress packets between good ones on one queue,
                                    so the good packets around an errored EOP share nodes
reset               S, D            Reset under traffic with partners held, and an access in
                                    the first clock after reset
node_boundary       S, D            Packets ending exactly on a node boundary
jumbo               S, D            9,216-byte frames into empty queues, five nodes each
slverr              D               One read SLVERR gives one packet with error EOP
stall               D               Fifteen channels stalled under traffic
pause               S               Two egress classes paused by ``pfc_pause_i``, then released
admission           S, D            Dynamic threshold drops on a paused queue, every decision
                                    checked
trickle             S               One queue fed one packet at a time (head re-read)
pipe_stall          S               Pipe 0 sink stalled while its queues drain, pipe 1 at full
                                    rate, no node leaked
port_isolation      S               Jumbo backlog on port 0 with its credits withheld, 64-byte
                                    stream on port 1 at full rate
node_exhaustion     S               Two ports paused, one 64-byte packet to each of more queues
                                    than there are nodes
bank_collide        S               64-byte line rate to queues that share every bank index
==================  ==============  ==========================================================

The following cases of the plan have no test yet: bit flips in the on-chip RAM models (use case 4), port
flush with reads in flight, the stranded-buffer bound under mixed traffic, and the
lossless incast of use case 2.

4. Cover Points
===============

Every test run collects the following cover points:

* both pipes ending a packet to one queue in one clock
* a tail read of a queue in the clock after its drain
* a drain decision blocked by an in-flight enqueue
* a head parked after the last slot that later moves to a successor
* a packet continuing into a new node
* a fresh chain on lane 1
* an operation that takes eight packets, and one that stops on fit
* a release record sent while egress is stalled
* a double free refused
* an allocation with one channel free
* every error code logged, and every egress error cause

5. Invariants
=============

The invariants checked at every clock are listed in the following table. Each is also a
concurrent assertion in the unit that owns the state.

====================================================  ======================================
Invariant                                             Checked by
====================================================  ======================================
Every node is free, linked or in flight exactly once  Testbench node checker, models
Packets of a queue leave in order, none lost or       Reference model compare
duplicated
No node is freed with a read or write outstanding     Memory model, models
The dequeue never passes the committed count          ``ctm_qm_deq`` assertion, models
Stranded buffers stay within 14 per non-empty queue   Testbench node checker
No lossless drop while headroom is unspent            Reference model compare
====================================================  ======================================

6. Formal and Mutants
=====================

SymbiYosys proves conservation of nodes in ``ctm_bufm`` (every identifier free or
allocated exactly once) and ordering in the ``ctm_rd`` reorder buffer at small sizes.
Each property is also written as concurrent SVA and runs in Verilator, and a bounded
proof states its depth.

Thirty one-line faults are drawn with ``shuf`` across the units, half of them in control
logic. The table of old text, new text and the catching test is committed before any run.
A surviving mutant gets a new test or is shown equivalent with ``eqy`` or ``mcy``, and at
most two are waived with a reason.

7. Known Issues
===============

The open items are listed in the following table, one line and one reason each.

==================================================  ==========================================
Issue                                               Reason
==================================================  ==========================================
Committed and linked counts combined by newest      Counterexample M-1 of the queue manager
modular compare go wrong when one lane's copy       model, and the rule of summed per-lane
is stale for half the count range                   counts is not yet in the RTL
Fresh head lookup by sequence number can alias a    Model finding M-2, and the toggle rule is
stale entry of the other lane                       not yet in the RTL
Staging, reorder buffer and bitmaps have no SECDED  Second review case R2-1, not built
Headroom, XOFF, XON, node watermark and ECN         Later step
Dequeued bytes per port and class not capped        Second review case R2-5, later step
after pause
Quarantine, flush, audit and scrub                  Later step, rules checked in the
                                                    lifecycle model only
==================================================  ==========================================
