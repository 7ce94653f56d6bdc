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
              refill, double free and range checks, stack loss
qm_enq        Tail state forwarding on both lanes, fresh node after a drain, node boundary,
              write plans against a placement model, linked-count broadcast
qm_deq        Committed counts, fit and charge, fresh and parked heads, drain decision,
              release records, head re-read, chain faults
sch           DWRR shares, strict and weighted classes, port alternation, port credits,
              pause, deficit correction
rd            Burst issue, ID use, reorder into packet order, four beats per clock, error
              marking
egr           Framing, header strip and check, error EOP causes, poison table, releases
sram          Build S bank group, AXI4 slave behaviour, SECDED
============  ==============================================================================

3. Top-Level Tests
==================

The top-level tests run build S unless marked D, and each compares every egress packet
with the reference model. They are listed in the following table.

==============================  =============================================================
Test                            Stimulus and check
==============================  =============================================================
top_line_rate                   Every port at 100 Gb/s for 100,000 clocks at 64, 65, 257,
                                1,500 and 9,216 bytes and a mix, no drop, rate measured
perf_d_small_frames             Build D, 64, 65 and 257 bytes, rate measured and reported
perf_d_large_frames             Build D, 1,500 and 9,216 bytes, rate measured and reported
top_node_boundary               Packets ending exactly on a node boundary, with and without
                                a next packet while the queue drains
top_trickle_mixed               One queue fed mixed sizes one at a time
top_drain_stalled_pipe          Pipe 0 sink stalled while its queues drain, pipe 1 at full
                                rate, no node leaked
top_s_node_exhaustion           Two ports paused, one 64-byte packet to each of 8,192 queues
top_s_bank_collide              64-byte line rate to queue pairs that share every bank index
top_jumbo_five_channels         A 9,216-byte packet spanning five nodes in five channels
top_errored_eop_shared_node     An errored EOP whose queue shares its first node with good
                                packets
top_fifteen_channels_stalled    Fifteen memory channels stalled
top_port_credit_isolation       Jumbo backlog on one port of a pipe, 64-byte backlog on the
                                other, port 1 rate measured
top_fairness                    Equal weights with 65 and 128-byte packets within 2 % over
                                20,000 packets, weights 1:4:16 within 2 %
top_slverr_first_buffer         SLVERR on a first buffer, one error EOP, framing kept
top_reset_mid_traffic           Reset during traffic, then an access in the first clock
                                after reset, for each reset
==============================  =============================================================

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
