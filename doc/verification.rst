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
``make formal`` runs the proofs, ``make mutants`` runs the mutant table and
``make coverage`` measures coverage.

Continuous integration (``.ci/run``) runs ``make lint test elab mutants`` until every
feature of the first release is built. ``make formal`` and ``make coverage`` stay as make
targets, are run by hand when the units they cover change, and return to continuous
integration when the first release is feature complete. The figures of sections 6 and 7
are from those hand runs.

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
              refill, double free and range checks, stack loss and rebuild, free
              back-pressure with no node lost at two frees per clock, audit return count
              and conflicts under traffic, bitmap SECDED, rates over 20,000 clocks
bufm_rate     Drain rate and allocation rate with the free nodes in the stacks
qm_enq        Tail state forwarding on both lanes, fresh node after a drain, node boundary,
              write plans against a placement model, linked-count broadcast
qm_deq        Committed counts, fit and charge, fresh and parked heads, drain decision,
              release records, head re-read, chain faults
sch           DWRR shares, strict and weighted classes, debt of an idle class, port
              alternation, port credits, pause, deficit correction against a deficit
              model in and out of the round, joins into the round in progress, shaper
              rates over 10^6 clocks, a shaped class skipped, pause cap with 9,216-byte
              packets
rd            Burst issue, ID use, reorder into packet order, four beats per clock, error
              marking
egr           Framing, header strip and check, error EOP causes, poison table, releases,
              free back-pressure
sram          Build S bank group, AXI4 slave behaviour, SECDED, error events, reset of a
              waiting event
csr           Register reset values and access, an access in the first clock after reset,
              indirect table access, error log order and overflow, interrupt, scrub pacing,
              reset in mid-traffic
ram_macro     RAM wrappers tiled from the platform macro models against a reference model,
              for seven shapes including a partial last row and an array left in flops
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
spread_64           S               64-byte frames at 100 Gb/s per port, each to one of
                                    4,096 queues, so nearly every packet takes and frees a
                                    node; fails below 99 Gb/s on the wire per port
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

The following cases wait for the lossless features and have no test yet: the release
order of two queues sharing a lossless group (a release from one queue's reserve must
not free the other's headroom), many empty lossless queues spending the node reserve
while headroom is unspent, and the bytes that leave on a class after its pause rises
with a large deficit and 9,216-byte packets. The following cases of the plan have no
test yet either: bit flips in the on-chip RAM models (use case 4), port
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

SymbiYosys proves conservation of nodes in ``ctm_bufm`` and ordering in the ``ctm_rd``
reorder buffer at small sizes (``make formal``). The reorder buffer proof is unbounded
(k-induction). The free-node proof is bounded at 18 clocks. The formal document gives
the properties, sizes, depths and run times. Each property also runs as concurrent SVA in
a Verilator simulation of the same harness.

Thirty one-line faults are drawn with ``shuf`` across the units by
``scripts/mutants.py``, half of them in control logic, and kept in
``dv/mutants/mutants.tsv`` with the old text, the new text and the test that must catch
the fault. ``make mutants`` applies each to a copy of the RTL and runs its test. Only the
testbench can kill a mutant (a failed check, an assertion or the cycle watchdog). A
build error or a time-out decides nothing. A surviving mutant gets a new test or an
equivalence proof, at most two are waived with a reason in the table, and a survivor
without either is listed in ``dv/mutants/known.txt`` and in the known issues below.

7. Coverage
===========

``make coverage`` builds the unit testbenches and the build S top level with Verilator
line and user coverage, runs the unit tests and the top-level tests of
``dv/coverage/top.list`` on seed 1, merges the data and writes an annotated copy of every
source. Lines are the source lines of procedural code. Branches are the arms of every
if, case and conditional operator. A cover point is one ``CTM_COVER`` property, hit when
any instance of it is hit, or one corner counter that a unit testbench prints. The target
is 90 % of lines and of branches, with every cover point hit. Each exclusion in
``dv/coverage/exclusions.txt`` carries its reason.

The figures measured on build S by ``make coverage`` are given in the following table.

============  ========================  ===========
Measure       Covered                   Target
============  ========================  ===========
Lines         97.7 %                    90 %
Branches      97.5 %                    90 %
Cover points  53 of 56                  56 of 56
============  ========================  ===========

Continuous assignments are not measured by Verilator's line coverage, and the build D
channel path is not measured.

8. Known Issues
===============

The open items are listed in the following table, one line and one reason each. A figure
names the make target that measured it.

==================================================  ==========================================
Issue                                               Reason
==================================================  ==========================================
Build D misses 100 Gb/s per port at every size      300-clock reads with 96 in flight per
(``make perf``: 18.6 to 27.9 Gb/s at 64 bytes,      pipe and 16 bursts per channel bound the
21.1 to 25.3 at 65, 32.2 to 34.7 at 257, 53.6 to    read rate (DR-13, DR-14), and small frames
55.7 at 1,500, 48.4 to 59.4 at 9,216, 50.4 to 51.9  reach about half of the 41 and 68 Gb/s
on the mix)                                         estimates; the cause of that half is not
                                                    yet found
Headroom, XOFF and XON, the node watermark and      Later step; ``pfc_xoff_o`` is held low,
ECN marking are not built                           ECN is zero, use case 2 is not run
A shaped class can be overdrawn by one service per  Services issued while the token count
queue, so a slow class with many queues or large    is still positive are charged when they
quanta exceeds its rate over 10^6 clocks by more    return; only the unit test's one-queue
than 1%                                             case at 1 Gb/s is measured
A walk holds its pipe's executor for the length of  The walk runs in the dequeue executor;
the queue's chain, so the pipe's other queues wait  walks are paced to one offer every four
during the audit's mark phase                       clocks with at most two in flight
A quarantine refused by a full table is only        The table holds six entries; the refused
flushed by a port flush of its port                 queue stays quarantined until then
The flush and audit fences count enqueues and       A linked count that is never broadcast or
commits and rely on both staying in order           a commit out of order would stall them
Lost events of units other than ``ctm_qm`` are not  Only the queue manager reports a lost
counted in LostEvents bits 31:16                    event; the log counts its own
An out-of-range next pointer cannot arise in the    Every shipped build's node identifier
shipped builds, so its quarantine is never taken    covers its whole range
The conservation proof of ``formal/bufm`` has no    Waits for the free-node manager's audit
audit return or stack rebuild                       side to land
Per-queue enqueue, drop and mark counters and       Later step
shadowed configuration updates are not built
The pause cap counts normalized charges, so with    Charges are known at dequeue and exact
mixed packet lengths the exact bytes after a        lengths only at egress; equal lengths
pause can exceed 32 KiB by the charge error         are covered by the 64-byte margin
Staging and the reorder buffer have no SECDED       Second review case R2-1, not built
The release order of R2-3 and the node reserve      Built with headroom, a later step
rule of R2-6
Tail state and drain epoch RAMs are not scrubbed,   A single-bit error is corrected on read
and the scrubber walks every node, free or not      and rewritten by the next enqueue only
A pure drain frees 0.73 nodes per clock, and        One link request per clock serves the
allocation from the free stacks reaches 0.84        free stacks of all channels. Parallel
(``make unit T=bufm_rate``, listed xfail), against  spill and refill need a free-stack port
1.55 needed. Balanced takes and frees reach 2.0     per link bank. Egress waits on the free
                                                    path during a drain
64-byte frames spread over 4,096 queues per port   ``spread_64`` fails on it. The free-node
reach 95.4 to 97.0 Gb/s per port on the wire in     manager sustains 2.0 takes and 2.0 frees
build S (``make test``), against 99                 per clock in its unit test, and the tree
                                                    before the free-node changes measures the
                                                    same; the cause is not yet found
A double-bit error in a free-bitmap word refuses    The stored value is unknown, so its
every later operation on that word until reset      nodes leak as they are freed, and a
                                                    check that meets it loses its node
A mark that finds its channel's 8-entry queue full  Not seen in any test (cover points
is dropped, and so is a second conflict of a        ``chan_mark_overflow`` and
channel while one waits                             ``bufm_conflict_dropped``); a lost mark
                                                    stops that channel's sweep from
                                                    returning used nodes
Commits to fresh queues of one pipe are held to     One backlog event per clock per pipe
one per clock when sustained                        reaches the scheduler
A read response with an unknown ID is dropped       Only an assertion flags it
without an error event
Three-beat buffers use three of the eight reorder   Banking by beat index; the cap of 0.9
banks                                               buffers per clock is above the 0.78
                                                    needed
A queue that rejoins in the clock in which another  List A takes one push per clock
queue of its pipe becomes active joins the next
round instead of the round in progress
Egress frees a node when the whole packet has left  Safe, holds nodes of jumbo packets longer
No layout run (``make pnr``)                        Not built
Setup fails at the slow corner before layout        Synthesis leaves nets to macro pins and
(``make synth``): worst slack -26,350 ps in build   nets that cross a kept unit boundary
D, -22,181 ps in S and -1,466 ps in PnR, with       unbuffered, and most failing endpoints are
366,251, 190,313 and 24,644 failing endpoints       macro inputs. The rows below give the
                                                    worst path of each unit
``ctm_qm`` tail state: ``u_tail.u_state`` write     Not traced. The write code of
stage (``wr_err_addr_o`` register) to the data      ``ctm_ram_2r2w_lvt`` feeds four banks of
macros' ``wdata_in``, -22,181 ps (S)                two 32-row copies each
``ctm_qm`` tail state:                              Not traced. The register selects the write
``u_tail.u_state.init_busy_q`` to the data macros'  index and code of every bank, copy and row
``waddr_in``, -26,350 ps (D)                        of ``ctm_ram_2r2w_lvt``
``ctm_qm`` link: ``u_deq.lnk_rd_valid_o`` to the    Not traced. The request selects among
link request stage ``s1_entry_q``, -22,340 ps (D)   reads of the 256-row link RAMs of build D
``ctm_qm`` dequeue: ``u_sch`` operation FIFO read   Not traced. The path crosses from
pointer to ``u_lookup.f1_commit_inc_q``, -19,331    ``ctm_sch`` and passes the 32-row count
ps (S)                                              RAMs
``ctm_qm`` link: bank count ``count_q`` to the      A net of 113 loads with an 825 ps slew
bank write queue ``queue_q``, -113 ps (PnR)
``ctm_adm``: ``s0_pipe_queue`` to ``s1_q`` and to   Not traced. The queue number addresses
the reader copies' ``raddr_in``, -12,132 ps (S),    32-row tiled RAMs
-12,132 ps (D)
``ctm_sch``: ``b_push_class`` to the quantum RAM    In PnR one net of 21 loads into the
``raddr_in`` and to ``i1_queue_q``, -5,563 ps (S),  arbiter has a 1.2 ns slew. S is not traced
-5,471 ps (D), -654 ps (PnR)
``ctm_wr``: ``u_rob.commit_o`` back to itself,      Not traced. It meets timing in PnR
-2,508 ps (S), -2,517 ps (D)
``ctm_ing``: ``u_wr`` staging read line             One inverter drives 69 loads (324 fF)
(``stg_rd_line_o``) to ``rd_hit_data_q``, -785 ps   across the unit boundary, and the logic
(S), -799 ps (D), -758 ps (PnR)                     after it takes 0.43 ns
``ctm_bufm``: ``u_qm.u_link`` bank count to         Logic depth: link acceptance, enqueue, the
``free_nodes_o``, -225 ps (S), -253 ps (PnR), -326  channel counts and the free total adder in
ps (D)                                              one clock, about 60 cells with no slow net
``ctm_sram_chan``: write FIFO read pointer to the   Nets of 32 to 36 macro pins (160 fF) with
bank macros' ``wd_in``, -153 ps (S), -1,466 ps      2.2 ns slews. The FIFO read and SECDED
(PnR)                                               encoding fit
``make format`` flags 71 of 80 RTL files            Verible cannot align parameters, typedefs
                                                    and declarations of several names in a
                                                    module body, and it pads packed
                                                    dimensions. The tree is not reformatted
==================================================  ==========================================

9. Synthesis
============

``make synth`` last ran on 20 December 2026, from 16:09 to 17:37 UTC, on the content of
commit ``9eb79c3``. That commit holds the RTL of ``main`` at ``69af8f5`` with the RAM
macro mapping, so RTL landed after it has not been synthesized. The figures are given in
the architecture document, section 13, and the failing paths in the known issues above.
