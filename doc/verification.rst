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
``make coverage`` measures coverage. The RTL tree is formatted with Verible, and
``make format`` checks it.

Continuous integration (``.ci/run``) runs all six targets, ``make lint test elab
coverage formal mutants``, within a limit of 120 minutes and an aim of 30 on eight cores.
Every target starts at once. The tests and the mutants share one slot per core, which a
test or a mutant run holds while it builds and runs its bench. A waiting test goes ahead
of a waiting mutant, so the mutants fill the cores that the tests leave free, mostly
while the top-level builds run and at the end. The three top-level builds take no slot,
because every long test waits for them, and compile with three jobs each on six or more
cores, because a single compile of a coverage build takes up to 1.7 GB and nine such
compiles beside the eight slots must fit in 24 GiB. Formal, elab and lint are mostly
single-threaded and run beside the slots. The tests run in the coverage builds of the
unit benches and of both top levels, and ``make coverage`` then merges the data they
leave instead of running them a second time.

Every Verilator C++ compile of the run goes through ccache, with the cache in the build
folder. A mutant bench differs from the first bench of its kind by one line, so most of
its objects come from the cache. The mutant benches of one unit are built one after
another under a lock named after the bench, which they take before their slot, so that
only the first of them compiles in full. The script prints each target's result and
wall time, the ccache hits and the wall time of the whole run, and ends with one line of
passed and failed counts.

``make test`` starts the tests of ``dv/tests.list`` in list order as slots free up (a
top-level test once its build is done), so the list names the longest tests first. Each
result line gives the wall time and the CPU seconds (user and system) of the test, the
bench build included for a unit test. The CPU figure is the one to compare, because
the wall time depends on the other load of the machine.

The last run of ``.ci/run`` on a clean clone of commit ``8f6f366``, with an empty HOME,
took 5,080 s on eight cores, with the shared slots, the bench locks and ccache. The
machine also ran a synthesis at low priority and ``make perf`` runs of build D (load
average 10 to 30). Its targets are given in the following table. The run before it, on
``2da28d5``, took 6,227 s with the mutants after the tests.

==========  =========================================================  ==========
Target      Result                                                     Wall time
==========  =========================================================  ==========
lint        Failed on a Verilator ``PINCONNECTEMPTY`` warning of       190 s
            the due-burst arbiter in ``ctm_rd``. Fixed in
            ``4cda31d``, and lint alone then passed on ``2fac30f``
            (81 s)
elab        Passed                                                     512 s
formal      Passed, 12 tasks, two at a time                            2,048 s
test        137 passed, 1 failed: the ``rd_d`` bench sent a stray      4,994 s
            beat on a tag that the block granted in the same clock.
            The bench was fixed in ``81c7168``, and
            ``rd_d`` then passed with seeds 1 to 8 and in the
            coverage build with seeds 1, 2, 5 and 6
coverage    98.4 % of lines and of branches, 121 of 121 cover          23 s
            points
mutants     70 rows: 63 killed, 5 proved equivalent by eqy, 2          5,074 s
            waived, none survived or undecided
==========  =========================================================  ==========

The ccache hits were 647 of 1,219 compiles, and the run used 32,880 CPU seconds of user
time. The mutants ran beside the tests and ended with them, so the whole run is set by
the total work on eight cores, as the estimate below assumes.

The three top-level coverage builds took about 30 minutes of the run on ``2da28d5``. The top-level
testbench dispatches its scenarios from one initial process per group, because a
single process holding all of them compiled to one C++ coroutine that took gcc most of
an hour at -O1. Mutant benches compile at -O0, except the ``sch`` bench whose run
outweighs its build. A run of the whole of ``.ci/run`` after the listing changes was
not made.

Before the run on ``8f6f366`` the time was estimated from the CPU seconds of the run on
``2da28d5``, with the mutant figures scaled by the ccache savings measured on a subset.
The subset was run through ``make mutants`` one row at a time, with and without ccache,
on the same eight-core machine under a load average of 15 to 31. The first row of each
bench gained nothing within the scatter of the measurement, so it is counted at its
full cost. The rows after it are given in the following table.

==================  ==================  ===============  ============  ==================
Bench               Rows                Without ccache   With ccache   Factor in estimate
==================  ==================  ===============  ============  ==================
``adm``, ``egr``    M18, M19, M34, M35  222 CPU s        141 CPU s     0.64
``sch``             M08                 159 CPU s        58 CPU s      0.36
``bufm``            M42                 234 CPU s        181 CPU s     0.77
==================  ==================  ===============  ============  ==================

The factor of ``adm`` and ``egr`` stands for every bench other than ``sch`` and
``bufm``. The estimate adds the work of every target and divides it by eight cores,
because the slots keep every core busy while work is left and the longest chain (the
build D coverage build and ``uc2_incast``, about 2,100 CPU seconds) is far shorter.
Formal and elab are counted at the sum of the wall times of their tasks, which bounds
their CPU time because each task is single-threaded. Lint is counted at the CPU time that its three
Verilator runs reported, and its slang runs are left out. The work is given in the
following table.

==============================  ===============  ==================
Work                            Run of 2da28d5   Estimate
==============================  ===============  ==================
Top-level coverage builds       3,369 CPU s      3,369 CPU s
Tests, 134                      15,870 CPU s     15,870 CPU s
``stack_rate_64``, build D                       348 CPU s
Mutants, 64                     9,273 CPU s      6,462 CPU s
Formal                          3,343 s wall     3,343 CPU s
Elab                            1,472 s wall     1,472 CPU s
Lint                            151 CPU s        151 CPU s
Coverage merge                  37 s wall        37 CPU s
Total                                            31,052 CPU s
Whole run on eight cores        6,227 s wall     3,882 s (estimate)
==============================  ===============  ==================

``stack_rate_64`` of build D was added to the list after that run. It is counted at the
348 CPU seconds it took in the plain build D, because it was not timed in the coverage
build. The estimate is about 65 minutes, which is within the limit of 120 and more than
twice the aim of 30. It leaves out the ccache hits of the unit and top-level coverage
builds on the Verilator run-time library, and the mutant rows and equivalence proofs
added since that run. The tests and their builds alone take 19,587 CPU seconds, 41
minutes on eight cores, so the aim cannot be met by scheduling and caching. The
measured run took 5,080 s against the estimate of 3,882 s, because it also carried six
mutant rows, the eqy proofs, ``rebuild_stray_mark`` and the other load of the machine.

2. Unit Tests
=============

Only the hardest units have a testbench of their own. They are listed in the following
table with what each must show.

============  ==============================================================================
Test          Scope
============  ==============================================================================
ingwr         Staging alignment, errored packets, admission handshake, write bursts, commit
              order, write error poisoning, staging release order, staging bit flips,
              double-bit staging errors that poison exactly their own packets, the
              write-error bit of every packet checked at its commit, every write
              response failing while hundreds of packets wait for commit room, admission
              requests of both pipes in last-beat order, each one clock after its last
              beat plus its clocks waiting for ``adm_ready``
adm           Thresholds, node credits and reserve, two requests per clock, releases split
              by parts, headroom and its release order, XOFF against a model in every
              clock, node watermark, ECN mark rate on the ramp, quarantine and flush,
              counter events and status counters, admission RAM bit flips
bufm          Channel choice, two allocations in different channels, cache spill and
              refill, double free and range checks, stack loss and rebuild, free
              back-pressure with no node lost at two frees per clock, audit return count
              and conflicts under traffic, marks and takes followed at once by frees of
              their nodes, frees in their mark's own clock, marks held in the queue
              while frees of their nodes pass, a range-refused free of a conflict node
              in its mark's clock, conflicts in four channels at once, a mark flood, bitmap
              SECDED, rates over 20,000 clocks, a drain past the on-chip stacks and
              allocation back from link memory at 1.55 per clock or more each, which a
              single stack port cannot reach, scrub peeks of bitmap words against the
              owned nodes under traffic and during an audit, repair of a bitmap word with
              a double-bit error by the audit (frees refused, the channel lost, marked
              and allocated nodes kept, unreachable and freed nodes returned, the free
              count exact, the word read back by a peek), and pops of a separate
              on-chip stack in the clock after a push, which a channel never makes
bufm_rate     Drain rate and allocation rate with the free nodes in the stacks, on-chip stack
              SECDED, rebuild of the channel that lost its stack
bufm_rate_d   The same in build D over twelve channels, the others held busy, with link
              memory answering a pop three clocks after taking it. Every node of the
              twelve is taken once, 30,000 nodes are drained past the on-chip stacks into
              link memory and allocated back from it, each direction at 1.55 per clock or
              more over a window of 8,000 clocks, then allocation from the link-memory
              stacks of two channels only
bufm_repair   Two bitmap words of one channel with double-bit errors, the second above and
              below the first: losses, rebuilds and FreeNodes after each of two audits,
              peeks of the broken words answered with the error flag and of the repaired
              words against the held nodes. Stray frees of held nodes in a broken word
              before and after the audit start, then their marks, which must report
              conflicts and keep the nodes used through the repair, with every free node
              taken afterwards
qm_enq        Tail state forwarding on both lanes, fresh node after a drain, node boundary,
              write plans against a placement model, linked-count broadcast, link scrub
              at one read per clock, tail state scrub of an idle queue (every copy and
              both tags corrected, a second pass finds nothing), a double-bit tail flip
              reported and kept, scrub under traffic with flips and write-backs raced by
              the owner (no write-back follows an owner write), take to first link write
              reported, the enqueue FIFO filled to exactly its depth behind the
              admission latency, quarantine causes of one source held back by the
              containment unit and link error events from two banks in every clock, with
              each lost count checked against the events raised. The scrub link walker
              then runs over free entries filled with random words while write plans
              and node offers stall multi-node packets for up to 150 clocks, and no read
              may reach an entry not yet written, no check-bit event may be raised, and
              every packet is checked against the placement model
qm_deq        Committed counts, fit and charge, fresh and parked heads, drain decision,
              release records, head re-read, chain faults, a single-bit error on every link
              response beside flipped head words, head state scrub with flips under
              traffic and a scrub read in every clock without an op, held link
              responses returned back to back beside scrub reads of flipped idle rows,
              with the lost count checked against the events raised
sch           DWRR shares, strict and weighted classes, debt of an idle class, port
              alternation, port credits, PortCredit writes with traffic in flight and
              with a MAC still full, pause, deficit correction against a deficit
              model in and out of the round, joins into the round in progress, shaper
              rates over 10^6 clocks, 8 queues per shaped class at 1 and 10 Gb/s and a
              99 Gb/s port of one-packet services, a 45 Gb/s port beside a port ready in
              every clock, a shaped class skipped, pause cap with 9,216-byte packets, a
              class held back by its room with a service selected behind one that took
              it, the same beside 64 busy queues on the other port with whole turns
              checked, single and double bit flips in every scheduler RAM, more error
              events than the pipe's event queue holds
rd            One burst per record over consecutive buffers, ID use, reorder into packet
              order, beats per clock, error marking by beat, unknown IDs, a busy channel
              and a channel whose memory takes no AR, a late error in a long burst while
              the reorder buffer wraps, SECDED on the reorder data. Every AR is matched
              against the records of its channel. Runs of records in one node (bursts
              counted against the rule), records 2, 4, 5 and 8 clocks apart, an error on
              a kept beat, on a dropped beat and on every beat of three 64-byte packets,
              a flush behind a burst held 300 clocks, reset with bursts in flight, a burst
              closed while the next record waits for a full channel queue, a burst held
              by a full reorder buffer, sharing turned off by the register, a stray beat
              with RLAST on the ID of an AR that the memory holds back (dropped and
              logged as an unknown ID of its channel while the burst's own beats fill
              the lines, every stray counted as taken while its AR waited), and the
              end-list check of a channel against the rule on 4,000 random lists
rd_d          The ``rd`` bench with the build D package, in which the runs share bursts
              of up to three one-buffer packets and drop the beats between them
egr           Framing, header strip and check, error EOP causes, the correction of a packet
              cut short, thirty poisoned packets held back and each sent with an error
              EOP, single and double check-bit errors in the write-error bits, releases,
              free back-pressure, back-to-back rates at 64, 113, 129, 257 and 1,500 bytes
              and for 129 and 64, and 257, 64 and 64 bytes in turn
egr_events    Header errors beside corrected check-bit errors of the write-error bits, with
              the event stream checked to end when both stop
sram          Build S bank group, AXI4 slave behaviour, SECDED, error events, reset of a
              waiting event
csr           Register reset values and access, an access in the first clock after reset,
              indirect table access, error log order and overflow, interrupt, scrub pacing,
              reset in mid-traffic, shadow read-back with the active set checked in every
              clock, commit in the clock after its access phase, Commit pending bit,
              counter tables routed with the high data word
cnt           Two lanes on one queue in one clock and in consecutive clocks, forwarding
              from each of the three writes in flight, reads and clears under updates on
              both lanes, a read held by a lane that uses its bank in every clock, single
              and double bit flips, sums and lane counts across the counter wrap, every
              queue against a per-lane model after a random run, initialization within
              4,100 clocks, reset in mid-traffic
ram_macro     RAM wrappers tiled from the platform macro models against a reference model,
              for seven shapes including a partial last row and an array left in flops
evt_queue     The common event queue at eight sizes (1 to 11 pushes, 1 to 8 pops per clock,
              2 to 8 entries) against a queue model in every clock, with random pushes,
              random pop counts and output stalls, bursts of every push into a queue one
              to N entries short of full, and floods. Every shown entry, its valid bit and
              the lost count per clock must match, and pushed events must equal popped
              plus lost
ras           Quarantine, flush, release, audit and port flush sequencing, error log
              against a model of unit order and overflow with random pops, LostEvents and
              EccCorr counts, scrub walkers (every word of a round exactly once, only
              nodes in use, no dead clock with Scrub 0, spacing with Scrub 3, a free
              bitmap word walked in about a clock), seven faults at once flushed in the
              order of a table model with the seventh after a release and no port flush,
              and a full wait list whose next queue only a port flush flushes, while that
              port flush skips the waiting queues of its port. Causes for the queues of
              port flush ops held back by the pipe, with the table free and full, and
              every op shown checked to stay until taken. Audit conflicts in the clock
              after a QuarRelease write and with the action queue full. A scrub round
              over bitmap words that answer with the error flag
============  ==============================================================================

The ``adm`` testbench decides every request with a model of the interface
specification and the unit's timing (architecture, section 9.3), and compares each
release split, the group usage and ``pfc_xoff_o`` in every clock. On the ECN ramp the
marks are random, so their count is compared with the sum of the mark probabilities of
the decisions on the ramp and must lie within four standard deviations of it. With
seed 1 (``make unit T=adm``) 1,053 marks were counted against 1,062.8 expected, with a
standard deviation of 13.5.

Five phases aim at the decision pipeline: one queue from both pipes in every clock across
the ECN step and the reserved minimum ("depth step"), the last packet that fits a group's
headroom on either lane ("headroom step"), quarantine changes every two to six clocks
under load ("quarantine toggle"), a flush at the shortest allowed distance after its
quarantine ("flush distance"), and XOFF set and cleared within the interface's bound of
16 clocks from the last beat ("XOFF timing", 9 clocks from the request and 6 from the
release). Each of these phases failed when one forwarding path of the pipeline was
removed by hand in a scratch copy.

3. Top-Level Tests
==================

The top-level tests are scenarios of one testbench (``dv/top``), run as
``dv/top/run.sh <S|D> <test> <seed>``, and each compares every egress packet with the
reference model and ends with the free node count and the error log. ``make test`` runs
the entries of ``dv/tests.list``, and ``make perf`` runs use case 1 and ``spread_64`` over
100,000 clocks and the three shaper tests over 10^6 clocks from ``dv/perf.list``. The
scenarios are listed in the following table.

``shaper_port_beside_backlog`` runs in ``make test`` with ``+short`` on seeds 1 and 3,
over a window of 10^5 clocks, and in ``make perf`` over 10^6 clocks on the same
seeds. The short window keeps all three checks. At 45 Gb/s, 1 % of the window is 174
frames of 84 wire bytes, and port 1 must still send at least as many packets as port 0
and drop some. The other long tests keep their length because their checks need it. In
build D, ``uc2_incast`` first fills two queues to 300 buffers below their shared limit,
which the smallest alpha_log2 (-8) places near 16,300 buffers. ``backlog_events_32``
needs its 4,096-packet chain to hold the executor through the audit walk, and then
drains it through one port. The ``sch`` unit test measures its shapers over the
requirement's window of 10^6 clocks.

==========================  ==============  ==========================================================
Test                        Builds          Stimulus and check
==========================  ==============  ==========================================================
smoke                       S, D            Fifteen sizes from 1 to 9,216 bytes on every port
uc1_64 ... uc1_mix          S, D            Every port at 100 Gb/s with 64, 65, 257, 1,500 and
                                            9,216-byte frames and a mix, rate measured in clocks
                                            (10,000 clocks, 100,000 with ``+long``)
spread_64                   S               64-byte frames at 100 Gb/s per port, each to one of
                                            4,096 queues, so nearly every packet takes and frees a
                                            node; fails below 99 Gb/s on the wire per port
                                            (10,000 clocks, 100,000 with ``+long``).
                                            ``+one_class=N`` sends every frame to the 512
                                            queues of class N of its port
audit_traffic               S               Periodic audits from the start of traffic to 256 queues
                                            per port; every packet unchanged, the last sweep returns
                                            nothing, every node free at the end
stack_rebuild               S, D            Two flipped bits in a channel's on-chip free stack; the
                                            channel loses its lists (StackLost, code 10), and an
                                            audit under traffic rebuilds them (Rebuilds, free count)
backpressure                S               Egress stalls, port credits and memory stalls
err_eop                     S               Errored ingress packets between good ones on one queue,
                                            so the good packets around an errored EOP share nodes
reset                       S, D            Reset under traffic with partners held, and an access in
                                            the first clock after reset
node_boundary               S, D            Packets ending exactly on a node boundary
jumbo                       S, D            9,216-byte frames into empty queues, five nodes each
slverr                      D               One read SLVERR, on the first beat of a burst, gives one
                                            packet with error EOP
slverr_burst                D               SLVERR on every beat of one burst over several 64-byte
                                            packets of one queue gives each of them an error EOP
                                            and a code 7 event, and no other packet an error EOP
stall                       D               Fifteen channels stalled under traffic
pause                       S               Two egress classes paused by ``pfc_pause_i``, then released
admission                   S, D            Dynamic threshold drops on a paused queue, every decision
                                            checked
trickle                     S               One queue fed one packet at a time (head re-read)
pipe_stall                  S               Pipe 0 sink stalled while its queues drain, pipe 1 at full
                                            rate, no node leaked
port_isolation              S               Jumbo backlog on port 0 with its credits withheld, 64-byte
                                            stream on port 1 at full rate
node_exhaustion             S, D            Two ports paused, one 64-byte packet to each of more queues
                                            than there are nodes. In build D, whose nodes the flood
                                            cannot use up, only the rate and ``tready`` checks apply,
                                            and the line-rate ports carry 1,500-byte frames
                                            (``+exh_line_bytes=1500``)
bank_collide                S               64-byte line rate to queues that share every bank index
audit                       S, D            Audits by AuditCtrl and by AuditPeriod under half-rate
                                            mixed traffic; two complete, the last sweep returns no
                                            node, and the scoreboard and FreeNodes stay exact
uc2_incast                  S, D            Use case 2. Ingress ports 0, 1 and 3 at 100 Gb/s each into
                                            egress port 2, which its credits pace to 100 Gb/s, a
                                            quarter each on lossy classes 0 and 1 and lossless classes
                                            3 and 4 (30,000 clocks, 100,000 with ``+long``). No
                                            lossless drop, lossy drops only where the model allows
                                            them, every group paused, XON after the drain, lossy
                                            drops and headroom charges. Build D first fills queue 10
                                            of classes 0 and 3 with 64-byte frames to 300 buffers
                                            below the shared limit, keeps Xoff and Xon of class 3 at
                                            their reset value, so that headroom alone raises its
                                            XOFF, and pauses both classes at egress for the first
                                            half of the incast
xoff_mid_packet             S, D            Jumbo frames of a lossless class into a paused queue, so
                                            XOFF arrives within a frame. The source finishes it, and
                                            every frame leaves once the class resumes
top_headroom_xoff           S               DR-6. A quarter of the buffers held by a paused lossy
                                            queue, then lossless frames one at a time past their
                                            shared limit with shared usage far below Xoff. XOFF rises
                                            within 16 clocks of the first headroom charge, and the
                                            32 KiB that follow drop nothing
top_headroom_release_order  S               R2-3. Queue A holds reserved buffers and queue B reserved,
                                            shared and headroom buffers of one ingress group. A
                                            drains while B is paused and XOFF must stay set. Then the
                                            source ignores XOFF, and the frames dropped by headroom
                                            must equal the model's headroom usage
top_pause_late_bytes        S, D            R2-5. One queue with the largest quantum and weight 16
                                            carries 9,216-byte frames, and its class is paused at
                                            eight phases of the stream with the sink stalling 20 % of
                                            clocks. At most 32 KiB and three packet starts may leave
                                            after each rising edge
top_lossless_many_queues    S               R2-6. Lossy jumbo frames fill the nodes down to the
                                            reserve, then two ingress ports send one 64-byte lossless
                                            frame to each of 1,024 empty queues. FreeNodes must fall
                                            below NodeReserve, the node watermark pauses both
                                            groups, and no lossless frame drops
ecn_rate                    S, D            Four paused queues of one ECN-enabled group fill one
                                            buffer at a time from both pipes through the ramp, beside
                                            frames without ECT and frames to a group without the
                                            enable bit. Marks below the minimum and missing marks
                                            above the ramp fail, the mark count on the ramp must be
                                            within four standard deviations of the configured line,
                                            and one LFSR offset must explain every ramp decision
lost_events                 S, D            Ingress ports 0 and 2 send 600 64-byte frames each, one
                                            per pipe and clock, to one paused lossless queue with 8
                                            headroom buffers while the sources ignore XOFF. Every
                                            log entry must be a lossless drop, LostEvents bits
                                            31:16 must be non-zero, and the logged drops plus both
                                            LostEvents counts must equal the model's lossless drops,
                                            as LossDrops must. In build D the queue is first filled
                                            to 400 buffers below its shared limit (15,919 frames)
port_flush                  S               PortFlush of an idle port between two batches; the flush
                                            completes (20,604 clocks in build S) and the port
                                            carries the second batch
fair_share                  S               Two queues of one class hold 14,000 packets of 65 bytes
                                            and 8,000 of 128 bytes, filled while paused. The byte
                                            share of each over the first 20,000 packets served is
                                            within 2 % of one half
weights                     S               Classes of one port with weights 1, 4 and 16, filled
                                            while paused. Byte shares over the first 8,000 packets
                                            are within 2 % of 1/21, 4/21 and 16/21
shaper                      S               Class shapers at 1 and 25 Gb/s and a port shaper at
                                            99 Gb/s, each offered more than its rate. Wire bytes over
                                            10^6 clocks are within 1 % of the rate field
ecc1_<ram>                  S, D            One bit flipped in every row of one kind of on-chip RAM
                                            during traffic (``link``, ``tail``, ``epoch``, ``head``,
                                            ``bitmap``, ``stack``, ``sched``, ``adm``, ``stage``, and
                                            ``bank`` in build S), or in one row of every N with
                                            ``+ecc_stride=N``. No packet changes, EccCorr rises,
                                            EccUncorr stays 0 and no queue is quarantined. In
                                            ``ecc1_tail`` the scrubber then corrects every copy of
                                            the tail state of a queue that takes no packet
link_double                 S, D            Two bits flipped in a link word in the middle of a paused
                                            queue's chain. The queue is quarantined with cause code 2
                                            and flushed, its packets before the break leave in order,
                                            at most one with an error EOP, and every other queue is
                                            unchanged. One audit then restores FreeNodes and matches
                                            AuditRet, and the released queue carries traffic again
quar_commits                S, D            The same flip found by the audit walk while the paused
                                            queue is still fed, so commits are outstanding. Nothing of
                                            the queue leaves, QuarDrops counts, and FreeNodes is exact
                                            after the flush and one audit
flush_reads                 S, D            Port 2 shaped to 20 Gb/s with a backlog and reads in
                                            flight is flushed. Its packets leave whole and in order or
                                            not at all, FreeNodes ends exact and the port carries
                                            traffic again
audit_flush                 S, D            An audit requested during a port flush is held
                                            (AuditStatus bit 1) and runs after it, and a port flush
                                            requested during an audit completes after the audit
                                            (DR-10)
shadow                      S               A class shaper written during traffic. ShapeRate reads
                                            the shadow copy and Commit bit 1 is set, the class keeps
                                            its offered 20 Gb/s until the commit and then runs within
                                            2 % of the new 5 Gb/s
counters                    S               Both pipes end 257-byte packets to one paused queue in
                                            the same clocks, past its threshold and up the ECN ramp.
                                            The five counters of that queue and of three others read
                                            through TabCtrl equal the packets sent and seen leaving
scrub_race                  S, D            Back-to-back scrubbing while every link word holds a
                                            single-bit error under traffic (DR-9). No packet changes,
                                            no queue is quarantined, no double-bit error is logged,
                                            and in build S a quiet scrub round finds no single-bit
                                            error left to correct
scrub_round                 S, D            Length of three scrub rounds with the block idle and
                                            Scrub 0, each within two reads per queue plus one clock
                                            per bitmap word and 4,000 clocks
bitmap_double               S, D            Two bits flipped in a free-bitmap word that holds a node
                                            of a paused queue, free nodes and nodes of running
                                            traffic, which goes on. The channel must be lost
                                            (StackLost, code 10 with the word's first node). Once
                                            the running queues are empty, one audit must return
                                            exactly the nodes the node checker holds out of the
                                            lists, clear StackLost, count one rebuild and leave
                                            FreeNodes at every node but the paused queue's. Every
                                            log entry must be code 2 or 10 of the free-node manager
                                            for a node of the word. The paused queue then drains
                                            and traffic reuses the word
bitmap_double_late          S, D            The same word flipped with the traffic stopped, just after
                                            an audit has begun, so that the audit's walk meets it
                                            first. That audit must leave the channel lost, and the
                                            next must repair it as above
quar_seven                  S, D            Two bits flipped in the middle of the chains of seven
                                            paused queues of seven groups, resumed beside traffic of
                                            the other groups. Six must be quarantined and flushed and
                                            the seventh refused an entry (QuarStatus bits 31:16 read
                                            1, one code 15 entry with a node field of all ones). The
                                            first release must hand its entry to the waiting queue,
                                            which is then flushed with no port flush. After every
                                            release one audit restores FreeNodes
scrub_enq_stall             S, D            Scrub 0 from reset beside line-rate 257, 1,500 and
                                            9,216-byte frames to 64 fresh queues per port. In build D
                                            every memory channel stops its handshakes for 400 clocks
                                            in every 600, so the enqueue waits between the take of a
                                            successor node and its link write, and a scrub peek must
                                            show such a node as used at least once. No check-bit
                                            event may be logged
sched_lost_events           S, D            One bit flipped in every row of every scheduler RAM, then
                                            64-byte line rate to 1,024 fresh queues per port.
                                            LostEvents bits 31:16 must count, and every log entry
                                            must be a corrected error of the scheduler
scrub_fresh_bitmap          S, D            Two bits flipped in a free-bitmap word of nodes never
                                            taken, under traffic to 64 queues per port, then two
                                            scrub rounds at Scrub 0. The link walker must skip the
                                            word, so no check-bit event names another node of it
                                            and EccCorr stays 0. A peek of the word logs no event
                                            and does not lose the channel, so with the channel not
                                            lost IrqStatus must show no code 2. This follows the
                                            change of the interface specification, section 11.2,
                                            with the fix of CR-3, where a logged peek error was
                                            expected before. The audit after the channel's loss
                                            must repair the word and bring FreeNodes to every node
stack_rate_64               D               Ten channels lost through a broken bitmap word of fresh
                                            nodes, then every class paused and one 64-byte frame at
                                            line rate to each queue, so that the nodes of the other
                                            six outnumber their on-chip stacks. The queues then
                                            drain at line rate with a read latency of 40 clocks.
                                            Once every on-chip stack of the six is full and frees go
                                            to the link-memory stacks, each port must carry at least
                                            99 % of its Gb/s in the earlier window with every free
                                            on chip. An audit then repairs the ten words
rebuild_stray_mark          S, D            Two rounds (``+stray_rounds=N``). Each flips two bits in
                                            the top four entries of the on-chip free stacks of four
                                            channels while paused classes fill with 64-byte frames
                                            beside short queues that keep flowing, so the four
                                            channels lose their lists while they hold part of the
                                            backlog. An audit walks every queue, and the backlog is
                                            released as its sweep starts, so nodes marked by their
                                            release records are freed into the lost channels while
                                            the sweep rebuilds them. After each sweep StackLost
                                            must be clear, Rebuilds must count the four channels,
                                            the log must hold exactly their code 10 entries, and the
                                            node checker must hold no free node out of the lists.
                                            With the traffic stopped, one more audit must bring
                                            FreeNodes to every node
dwrr_correction_left        S               Queue A holds seven 1-byte packets and a 2,032-byte packet
                                            that starts in their node, with a 1,032-byte quantum,
                                            beside queue B of the same class (1,500 bytes, quantum
                                            30,000). A must be served in runs of 7 and 1 and leave
                                            the round with the large packet in flight. It rejoins
                                            with 64-byte packets while B is backlogged, and its
                                            first run must be 1 or 17 packets, as the kept deficit
                                            gives (15 to 32 without the correction)
dwrr_correction_idle        S               The same with a 9,216-byte packet and a 1,768-byte
                                            quantum. A stays idle for 20,000 clocks and rejoins with
                                            240-byte packets behind a refilled B. Its first run must
                                            be 1 or 8 packets (7 or 14 without the correction)
dwrr_turn_order             S               ``dwrr_correction_left`` with a check of turn order. A
                                            turn is served as consecutive services, so every run of
                                            B between two runs of A must hold a whole turn of B, at
                                            least 19 packets
commit_adm_midtraffic       S               Two paused queues past the alpha_log2 -8 threshold. A
                                            Commit in a 320-clock window, in which both pipes end a
                                            packet in every clock, swaps which queue is admitted by
                                            ClassMin and which is dropped with ECN marking enabled.
                                            Every decision must be wholly old or wholly new, with one
                                            switch point that falls after every packet ending 19 or
                                            more clocks before the access phase, before every packet
                                            ending after it, and never within one clock
commit_sch_midtraffic       S               Classes 1 and 2 of one port, one queue each, filled while
                                            paused. Weights 1 and 1 are changed to 1 and 4 by a
                                            Commit during service. Byte shares over 3,000 packets
                                            before the commit, and over 3,000 packets after the
                                            1,000 that follow it, are within 2 % of the weights
shaper_many_queues          S               One class shaper at 1 Gb/s over eight backlogged queues
                                            of 64-byte frames on one port, offered 2 Gb/s. Wire bytes
                                            over 10^6 clocks after a 20,000-clock start are within
                                            1 % of the rate field
backlog_events_32           S, D            SV-2, seen at the ports of pipe 0's dequeue unit. Three
                                            waves of 64-byte packets to 96 fresh queues of egress
                                            pipe 0 beside a pipe 1 stream, then an audit walk of a
                                            paused 4,096-packet chain, which holds the pipe's
                                            executor while fresh queues fill the op queue. Once no
                                            response has come for 64 clocks, each queue with an
                                            operation in flight takes a second packet. Every one of
                                            those queues (at least 16) must then hold a commit behind
                                            its operation at one clock, no more than 32 operations
                                            may be in flight, pipe 1 must keep half its offered rate
                                            during the hold, and every packet leaves in order
shaper_port_beside_backlog  S               SR4-1. Port 0 is shaped to 45 Gb/s and offered 46 Gb/s
                                            of 64-byte frames over its 4,096 queues, while port 1 of
                                            the same pipe is offered 200 Gb/s over 64 queues with a
                                            64-byte quantum, so it is backlogged and its services
                                            carry one packet. Port 0's wire bytes over 10^6 clocks
                                            (10^5 with ``+short``, 174 frames within 1 %)
                                            after a 20,000-clock start must be
                                            within 1 % of the rate field. The pipe alternates its
                                            service starts between its ports, so port 1 must send at
                                            least as many packets as port 0
shaper_step                 S               One class shaper at 1 Gb/s over one queue of 1,500-byte
                                            frames with a 4,500-byte quantum, offered 2 Gb/s, so
                                            every service passes 4,560 wire bytes. Every window of
                                            10^6 clocks that starts in the 30,000 clocks after a
                                            20,000-clock start must be within one service and within
                                            1 % of the rate field
shaper_step_queues          S               The same over four queues of the class
pipe_order                  S, D, PnR       Both ingress pipes send pairs of packets to one queue,
                                            whose last beats hold 113 to 128 bytes, so each packet
                                            needs an extra staging write. Forty pairs of four beats
                                            end with pipe 1 one clock ahead, and 100 pairs of one
                                            to five beats are planned -3 to +3 clocks apart. The
                                            model orders the queue by the clock in which each last
                                            beat was taken, pipe 0 first in one clock, and every
                                            packet must leave in that order. At least eight pairs
                                            must end one to three clocks apart each way
pipe_order_queues           S, D            The same, each pair to one of four queues on four ports
write_err_many              D, PnR          Thirty-six packets of 2,000 bytes to four queues among
                                            clean traffic on four classes per port. The memory
                                            answers every write burst of them with SLVERR or DECERR
                                            in turn. Each must leave with an error EOP and every
                                            other packet good, and the error log, read every 400
                                            clocks, must hold exactly one code 6 entry per such
                                            packet with its queue and no code 9
write_err_paused            D, PnR          The same with the class of the failing packets paused
                                            by ``pfc_pause_i`` until 3,000 clocks after the last
                                            of them arrived. No packet of another class may wait
                                            more than 2,000 clocks while the pause holds
mac_credit                  S, D            Four queues of port 0 with a 64-byte quantum are offered
                                            300 frames of 64 bytes (64 to 300 bytes with ``+mac_mix``)
                                            with PortCredit 50 (``+mac_credits=N``). A MAC model takes
                                            the port's bytes into a buffer, drains 40 bytes per clock
                                            (``+mac_drain=N``) and pulses ``port_credit_i`` once per
                                            64 wire bytes drained, carrying the remainder across
                                            frames. Every frame must leave unchanged within the drain
                                            time at the lower of the drain and line rates, plus
                                            1,000 clocks for every 64 x PortCredit wire bytes and
                                            1,000 more. Once every frame has entered, the MAC may
                                            stay empty for at most 1,000 clocks while frames are
                                            owed. Its buffer may never hold more than
                                            ``64 * PortCredit + 133,376`` bytes (interface
                                            specification, section 5.3, with ``E`` taken as zero)
rd_stray_ar                 D               Traffic at 30 % load on every port. On channels 2, 7, 11
                                            and 14 in turn, the memory holds ``arready`` low while an
                                            AR waits, returns one R beat with that AR's ID and RLAST,
                                            and then takes the AR and returns its burst. Every packet
                                            must leave good and unchanged, and the error log must hold
                                            exactly one code 14 entry of a read pipe per stray beat,
                                            with its channel in the node field
==========================  ==============  ==========================================================

In build D the testbench serves every memory channel with its memory model
(``dv/top/ctm_tb_axi_mem.sv``), whose default is the memory described with the
measured results of the README. A read burst is ready 300 clocks plus a random 0 to 31 after its AR, and
each R beat is taken from a ready burst chosen at random, the oldest of each ID, so the
beats of different IDs interleave. A channel holds at most 16 bursts, reads and writes
together, and both ``awready`` and ``arready`` are low while it holds 16. At 15 only one
of them is offered, in turn, because both could otherwise be taken in one clock. R and
W beats share a token bucket that gains three quarters of a beat per clock and pays one
for each beat. A W slot is paid when ``wready`` rises, and a slot that carries no beat
is refunded before the cap, so the bucket never holds more than its depth. A write
response is given 20 clocks plus a random 0 to 31 after the last W beat, in order within
each ID.

The plusargs of the following table set a variant of the memory, and the last three
check the use case 1 tests against their targets and against a figure stated for a
variant. Every test takes the memory plusargs. ``make perf`` runs the default memory
and, in four entries, two variants checked against the figures that the README states
for them.

============================  ============  ==================================================
Plusarg                       Default       Effect
============================  ============  ==================================================
``+mem_bucket=N``             4             Token bucket depth in beats, at least 2
``+wr_latency=N``             20            Least clocks from the last W beat to the write
                                            response
``+wr_jitter=N``              32            Random 0 to N-1 clocks added to the write response
``+mem_share=S``              alternate     Order when R and W both want a beat and the bucket
                                            holds one: ``alternate``, ``read`` or ``write``
``+uc1_map=M``                xor2          Ingress port p feeds egress port p XOR 2 (``xor2``)
                                            or a random permutation of the ports drawn from the
                                            seed (``perm``)
``+perf_check``               off           Fails a port that carries less than 100 x (1 -
                                            1,000 / (T - 2,000)) Gb/s in a run of T clocks
                                            (98.98 with ``+long``), or whose last packet
                                            leaves more than 1,000 clocks after the sources
                                            stop
``+rate_floor=X``             none          Fails a port that carries less than X Gb/s on the
                                            wire in the rate window
``+drain_ceiling=N``          none          Fails a port whose last packet leaves more than N
                                            clocks after the sources stop
============================  ============  ==================================================

The share order ``alternate`` gives the R beat priority on every other clock, not every
other contended beat. Under steady contention the bucket grants three beats in every
four clocks, so the side that holds priority on two of those clocks can take two in
three of the contended beats. A bucket of one beat is refused, because the cap applies
before the clock's beats are paid and would hold the channel to 0.5 beats per clock.
The rate window starts 2,000 clocks after the sources start and ends when they stop,
and counts the packets whose first and last beats leave within it. Each port's drain is
printed from the stop of the sources and from the last ingress packet of any port, and
``+drain_ceiling`` checks the first.

The lossless tests configure Headroom, NodeReserve and NodeWater by the node reserve rule
of the interface specification (section 4.5) before they set a Lossless bit, and commit
them with the class settings of the scenario. Their MAC sources send at most 32 KiB of a
group after seeing its XOFF rise, finish a packet in progress, and resume on XON, and a
source that exceeds the budget fails the test. A group held by XOFF blocks none of the
other groups of its port.

The reference model keeps each admission count of the interface specification (depth,
the reserved, shared and headroom parts per queue and ingress port, the group sums, used
buffers and available nodes) as a lower and an upper bound. The lower bound takes only
certain charges, and the upper bound takes every possible charge. Depth and used
buffers leave the lower bound at the last egress beat and the upper bound 64 clocks
later. A release is split over the parts at the last egress beat, and because the block
may split it up to 16 clocks later after new charges, each group's headroom and shared
usage is widened by the cells the group released in that window. A decision is called
only when both bounds give the same outcome row, and a packet called admitted must
leave. Configuration reaches the model at a Commit write, as it reaches the block. The
lower bound of available nodes takes the worst-case nodes of every packet held. The build
D variant of ``uc2_incast`` fills two queues with 64-byte frames, so there it takes the
larger of that bound and one that allows each queue the nodes of its depth plus two for
the stranded buffers of its head and tail nodes, and each packet not yet wholly written
its reservation. Every test checks the following at every clock:

* ``pfc_xoff_o`` must be set within 18 clocks (the specification's 16 and two for
  sampling) once a set condition is certain, and clear within 18 clocks once a clear
  condition is certain and no set condition is possible. The allowance restarts while
  an ingress pipe holds a beat back, as admission may then wait.
  It may change only while the condition for the change is possible. A group of a class
  that is not lossless stays low.
* A lossless packet admitted by the model must leave. While the registers meet the node
  reserve rule and the source obeys XOFF, a lossless packet dropped although its group's
  headroom could hold it fails the test, whatever the model could tell of the node test.
  Each lossless drop must be logged with code 13, and the lossless tests end by
  comparing LossDrops and XoffStatus with the model and the port.
* Every buffer written on a memory channel lies in consecutive slots of its queue's
  nodes, and the stranded buffers of the linked nodes stay within 14 per non-empty queue
  (see section 5).
* The ECN bit of every egress packet matches its stored header and the depth rule.

The scheduler tests take their expected shares and rates from the specification
alone: equal quanta give equal byte shares, class weights give shares in proportion to
the weights, and a shaper passes ``N * rate / 2^16`` wire bytes in ``N`` clocks. The
containment tests keep a quarantined or flushed queue out of the strict compare. Its
packets may be missing, but those that leave must be whole, in order and unchanged, and
nothing may leave from a queue that is flushed while paused. The single-bit flips are
made through the RAM wrappers' arrays by hierarchical reference, and the double flip
picks a word from the link writes recorded while only the target queue is filled.

The node checker (``dv/top/ctm_tb_nodes.sv``) is placed in every test of builds S and D
and follows every node at every clock. It reads the unit interfaces by hierarchical
reference: the allocations taken by the queue manager, its link writes, the dequeue and
flush records that release a node, the frees accepted by the free-node manager and
their bitmap results, the sweep's returns, failed allocation checks and stack losses.
The states it keeps for a node are listed in the following table.

=============  ==========================================================================
State          Node
=============  ==========================================================================
Free           Listed by the free-node manager and counted in FreeNodes
Checking       Freed by egress, in the bitmap check
Stranded       Free in the bitmap of a channel that lost its stacks, not counted
Allocated      Taken by the queue manager, not yet linked
Linked         Written in link memory, or named as the next node, for its owner queue
In flight      Released by a dequeue or flush record, not yet freed by egress
Leaked         Left linked to a queue whose flush has completed (behind the break), or
               refused by a double-bit error in the bitmap
=============  ==========================================================================

The checker fails the test with ``TEST FAILED`` and a reason at the first of the
following:

* an allocation of a node that is not free
* a free of a node that is free or in the check (freed twice)
* a free of a node that has no release record (freed while linked)
* a release record of a node that no queue holds
* a free refused for any cause other than a double-bit error
* a sweep return of a node that is in flight, allocated but not linked, free, or linked
  to a queue that is not quarantined
* a sweep return of a linked or leaked node that the running audit marked, through the
  walk, a release or an allocation after its start
* a failed allocation check other than an ECC error
* in any clock, a FreeNodes value other than its count of free nodes
* after the drain and the free-count check, a node still in flight or in the check

When a channel loses its stacks, its ready list and the nodes shown in the allocation
slots stay free, and its other free nodes become stranded until the rebuild sweep lists
them. The checker also counts the nodes whose own link entry is first written more than
seven clocks after their take, and the scrub peek answers that show a taken node as used
before that write, which ``scrub_enq_stall`` requires at least once in build D. The plusarg
``+no_node_check`` turns the checker off. It added 0.2 % to the run
time of ``uc1_64`` over 100,000 clocks (``dv/top/run.sh S uc1_64 1 +long``, 25.90 s
against 25.86 s), so ``make perf`` leaves it on.

Two faults were applied by hand to a scratch copy of the RTL and run in ``smoke`` on
build S. With egress offering one free a second time, the checker failed the test 4,802
clocks after reset with "freed twice". With the free-node manager leaving one accepted
free out of its lists, it failed the test 4,806 clocks after reset because FreeNodes
read 8,191 while 8,192 nodes were free. With ``+no_node_check`` the same runs failed only
at the end of the test, on the error count and on FreeNodes after the drain, without
naming the node. With the checker on, every top-level test of ``dv/tests.list`` passes
in builds S and D, except the tests listed xfail, which fail for the reasons given in the
known issues.

The scheduler model (``tb_dwrr`` in ``ctm_tb_pkg``) keeps each queue's deficit by the
events of the interface specification, section 5.2, and charges each packet its buffers
times the average packet bytes per buffer of the packets that start in its node. The
rounding of that average is not specified, so each charge is taken to within one byte
per buffer, the deficit is kept as a lower and an upper bound, and a service is called
only when both bounds remove the same packets. The port shows turns, not services. A
turn that ends one round and the same queue's turn that starts the next can show as one
run, so the correction tests accept the first turn alone or joined with the next, and
their parameters keep both apart from the runs that a lost or doubled correction gives.

The admission commit test calls each decision with the old and the new set from the
exact depths of its paused queues. A decision is requested at or after its packet's last
beat and, with no enqueue back-pressure, within 16 clocks of it (interface specification,
section 4.5), so a packet that ended 19 or more clocks before the Commit access phase was
requested more than two clocks before it and must see the old set.

The loss and rebuild of a free stack in build D, the last case of the plan without a
top-level test, is now run by ``stack_rebuild`` in build D.

4. Cover Points
===============

Every test run collects the following cover points:

* both pipes ending a packet to one queue in one clock
* two decisions on one lossless ingress group in one clock behind a headroom charge,
  a pause held by headroom alone, a pause below the node watermark, an ECN mark, a
  quarantine drop, a flush return and a double-bit error in an admission RAM (``adm``)
* a tail read of a queue in the clock after its drain
* a drain decision blocked by an in-flight enqueue
* a head parked after the last slot that later moves to a successor
* a packet continuing into a new node
* a fresh chain on lane 1
* an operation that takes the most packets (32), and one that stops on fit
* a release record sent while egress is stalled
* a double free refused
* an allocation with one channel free
* every error code logged, and every egress error cause
* a scheduler pipe's error event that finds the pipe's event queue full
  (``sched_lost_events``)
* a bitmap word repaired by the audit sweep, and a repair refused for an error found
  after the audit start (``bitmap_double``, ``bitmap_double_late``)
* a waiting quarantine that takes a released table entry (``quar_seven``)
* a scrub peek answer that shows a taken node before its link write
  (``scrub_enq_stall``, build D)
* a counter access that rides on an update of its queue, and one that waits for its
  bank
* back-to-back counter updates of one queue, and a counter word restarted after a
  double-bit error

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

SymbiYosys proves conservation of nodes in ``ctm_bufm``, ordering in the ``ctm_rd``
reorder buffer, and the shared read bursts of two read channels in front of the reorder
buffer, at small sizes (``make formal``). Both read path proofs are unbounded
(k-induction). The free-node proof is bounded at 20 clocks, and unbounded attempts with
PDR and k-induction did not close. The formal document gives the properties, sizes,
depths and run times. Each property also runs as concurrent SVA in a Verilator
simulation of the same harness.

``make formal`` starts its runs in the order of their expected length: the tasks on abc
engines by depth, then the harness simulations, then the other tasks by depth. In
continuous integration two run at a time, because the two bounded free-node tasks at
depth 20 take about 250 s each and the rest take seconds or a few minutes. Each output line states the
engine, the mode and the depth (``k=`` for induction), and a run past
``FORMAL_TIMEOUT`` (3,600 s) fails.

Thirty one-line faults are drawn with ``shuf`` across the units by
``scripts/mutants.py``, half of them in control logic, and kept in
``dv/mutants/mutants.tsv`` with the old text, the new text and the test that must catch
the fault. Later draws add rows for units that join afterwards, such as the two of
``ctm_cnt``, and for the lines of later features (admission, containment, read path,
scheduler, free-node manager, write path, queue manager and registers, M34 to M50). The
draws of M51 to M62 and of M63 to M70 take only lines changed since an earlier commit
(``--since``). ``make mutants`` applies each fault to a copy of the RTL and runs its
test. Only the testbench can kill a mutant (a failed check, an assertion or the cycle
watchdog). A run that Verilator stops with ``DIDNOTCONVERGE`` also counts as killed,
because the build has passed and the fault has closed a combinational loop. A build
error or a time-out decides nothing. A surviving mutant gets a new test or an eqy
proof, at most two rows of the whole table are waived with a reason in the table, and a
survivor without either is listed in ``dv/mutants/known.txt`` and in the known issues
below.

A row follows its line when the line moves or is reformatted, and keeps its fault.
M03, M23 and M46 followed formatted lines, and M67 and M68 followed lines that the
containment fixes split or renamed, each with the same operator on the same operand.
M12 followed the busy mark of a reorder slot into the issue loop that the open read
bursts rewrote, where the mark of every buffer of a burst is now one line, and is
killed there by the ``rd`` bench.
M33 is the one rewritten fault. Its line was merged with the enqueue byte count, where
the operator would change both counts, so its new text splits the case item and gives
the drop byte count alone the original fault. An extra row for it would repeat M33.
M70 named the ``qm_deq`` bench, which does not compile ``ctm_qm_enq``, and now names the
``qm_enq`` bench, as M24 and M46 did before it. M09 followed its line when the port
credit consumption lost its rounding term, with the same operator on the same cast.
M28 faulted the single poison output of the commit reorder buffer, which the write-error
bits replaced. Its fault now sits on the line that starts the set of a poisoned packet's
bit, the first operator of the list on that line, and is the second rewritten fault. No row was redrawn, and a row leaves the
table only when it does not build or no line of the design does its job any more.

Six rows left the table earlier while a line of the design still did their job. M02 and
M31 left when their event queues were replaced by the common event queue, M04 and M06
when the admission decision was restructured, M11 when the entry update of the read
channel changed, and M14 because it did not build at the time. Each came back as an
extra row with its original fault on the line that now does the job, as given in the
following table. The faults of M72 and M73 reach further than the originals, because
their lines now serve every charge of an earlier packet and both lanes.

=====  ========  ==========================================================  ============
Row    Restores  Line that now does the job                                  Result
=====  ========  ==========================================================  ============
M71    M02       ``ctm_ing``, format error event into the event queue        Killed
M72    M04       ``ctm_adm_decide``, queue compare of the charge function    Killed
M73    M06       ``ctm_adm_decide``, node test of the lane verdict           Killed
M74    M11       ``ctm_rd_chan``, entry update on a returned beat            Killed
M75    M31       ``ctm_evt_queue``, space compare of a push                  Killed
M76    M14       ``ctm_bufm_bitmap``, lane 0 arm of the same-clock forward   Killed, loop
=====  ========  ==========================================================  ============

``make mutants`` runs half as many mutants at once as the machine has cores (in
continuous integration, as many as the shared slots allow, section 1), each on its
own copy with its own build, and starts the longest first (a top-level test, then the
order of ``dv/tests.list``). The scheduler's mutants run the ``sch`` unit test with
``+stop_on_error``, which ends it with ``TEST FAILED`` at its first error, so a killed
mutant stops there with the verdict of the whole test. A build takes most of the time of
the other mutants. Each result line gives the CPU seconds of the build and the test.
M54 is still run against ``lost_events`` at the top level, because it survived the
``ras`` and ``csr`` unit tests when ``make mutants`` ran it against each of them on a copy
of the table.

``scripts/mutant_equiv.py`` proves a surviving mutant equivalent with eqy on build S. It
writes one eqy configuration per row in the build folder, with the original RTL as gold
and the same sources with the mutated copy of the file as gate. The top of the proof is
the mutated module, or with ``--level`` the module that instantiates it. Every other
module below the top is a black box, whose inputs eqy matches and whose outputs feed
both sides alike. Only ports and register outputs keep their names, so eqy cuts the
design at them, with one partition per matched signal. Each partition is proved by
induction of depth 2, first with eqy's ``sat`` strategy under a limit of 60 s, and then,
where that does not close, with SymbiYosys and yices under a limit of 900 s. The whole
eqy run of a row is stopped after 3,600 s, because SymbiYosys has been seen to run past
its own limit. Every line of ``dv/mutants/known.txt`` that reads "proved equivalent" names a
proof that ``make mutants`` makes again after the mutant's test, and a failed or
undecided proof fails the target. The earlier script called the ``equiv_make``,
``equiv_simple`` and ``equiv_induct`` passes of Yosys directly. Its results are not
counted, and every proof below was made with eqy.

The proofs are given in the following table, with the wall time of each when run alone
by ``scripts/mutant_equiv.py --jobs 1`` on the shared machine (load average about 20),
except M24, which ran with ``--jobs 4`` at a load average of about 10. ``make mutants``
runs every proof with four eqy jobs (``MUTANT_EQY_JOBS``). The result names the
partitions that needed SymbiYosys.

=====  ======================  ==========  ========  ===================================
Row    Top                     Partitions  Time      Result
=====  ======================  ==========  ========  ===================================
M09    ``ctm_sch_rsp``         25          21 s      Equivalent, sat only
M23    ``ctm_ras``             30          –         Not decided, ``log_q`` open
M24    ``ctm_qm_enq``          577         476 s     Equivalent, sat only      
M36    ``ctm_adm_decide``      20          252 s     Equivalent, 2 by SymbiYosys
M42    ``ctm_bufm_chan``       217         78 s      Equivalent, sat only
M51    ``ctm_ras_scrub``       29          33 s      Equivalent, sat only
=====  ======================  ==========  ========  ===================================

M23 changes the saturation test of the error count from ``<`` to ``<=``. Its line runs
only when ``ecc_new`` is nonzero, so the sum never equals the count. eqy proves every
partition of ``ctm_ras`` but the error log (``log_q``), which the fault does not touch.
The ``sat`` strategy gave up on it after its 60 s, and SymbiYosys was still open after
20 minutes, past its own limit of 900 s, when the run was stopped. M23 therefore takes the
second waiver. The earlier script's proof of M23 is not counted.

M24 sets the valid bit of the context that ``ctm_qm_enq_calc`` hands on. That output
differs, so the proof at the module fails (eqy finds its ``ctx_o`` partition not
equivalent). The module's only two instances are in ``ctm_qm_enq``, whose loading stage
sets the valid bit of the record again. The proof at ``ctm_qm_enq`` compares every port
of the module where the output is observed, so M24 is proved at that level and not at
its own module. All 577 partitions were proved by the ``sat`` strategy in 476 s with
four eqy jobs. A first run with one job was stopped after 11 minutes with 335 proved.
``make mutants`` makes the proof again on every run, and the target fails if it does not
close.

M42 changes a generate condition on ``LocalDepth``, and the RTL has no check of that
parameter. The proof covers the depth of build S. Builds D and PnR also have a nonzero
depth, because ``LocalStackDepth`` is at least one. The ``stacked`` task of the
free-node proof sets ``LocalDepth`` to 0, where the mutant would build a local stack of
no entries, and the proof does not cover that configuration.

As a check of the method, M05, which its test kills, was given to the same script, and
eqy found its ``need_a_q`` partition not equivalent in 266 s.

M63 weakens the end-list check of ``ctm_rd_chan`` (``ends_ok``), which feeds the
``chan_req_ends`` and ``chan_head_ends`` assertions and no logic. The ``rd`` and ``rd_d``
benches end with a phase that gives 4,000 random end lists to that check of a channel
of the design and compares each answer with the rule, which kills M63. M70 drops the
enqueues of the lane stage from the in-flight list that drain decisions wait for. The
``qm_enq`` bench kills it without a new phase, because it checks that every linked count
is listed in flight and compares the records of every packet with its model.

The 70 rows of the table stand as listed below, each from its latest run of ``make
mutants`` and the proofs above. A run of the whole table with ``MUTANT_JOBS=3`` was
started and stopped after 31 minutes, when it had finished 10 rows (M01, M07, M08, M09
and the scheduler rows M47 to M49 and M55 to M57) with their earlier results and the
eqy proof of M09. The whole table has not been run in one go since the rows M71 to M76
were added.

==========================  =====  ====================================================
Result                      Rows   Mutants
==========================  =====  ====================================================
Killed by their test        63     All others
Proved equivalent by eqy    5      M09, M36, M42 and M51 at their modules, M24 in
                                   ``ctm_qm_enq``
Waived                      2      M16, whose round-robin pointer turns the other way,
                                   and M23, whose line runs only for a nonzero count
Survived, listed            0
==========================  =====  ====================================================

7. Coverage
===========

``make coverage`` builds the unit testbenches and both top levels (builds S and D) with
Verilator line and user coverage, runs every entry of ``dv/tests.list`` in these builds
and then the extra entries of ``dv/coverage/top.list`` (none at present), merges the
data and writes an annotated copy of every source. With ``COVERAGE_REUSE=1`` it takes
the data that ``make test`` left when it ran with ``COVERAGE_DATA`` set, as continuous
integration does, and every test that passed there must have left its data. The data of
a failing test, xfail entries included, is left out. Lines are the source lines of
procedural code. Branches are the arms of every if, case and conditional operator. A
cover point is one ``CTM_COVER`` property, hit when any instance of it is hit, or one
corner counter that a unit testbench prints. The target is 90 % of lines and of
branches, with every cover point hit. Each exclusion in ``dv/coverage/exclusions.txt``
carries its reason.

The run fails when a build or a test fails, when a unit, the build S top-level scope
(``tb_top.dut``) or a corner counter named in ``dv/coverage/required.txt`` has no data,
when a ``CTM_COVER`` property found in ``rtl/`` is missing from the merged data, and when
a missed cover point is not listed in ``dv/coverage/known.txt``. The listed misses are
the cover point rows of section 8. The coverage builds compile cold code at -O0, because
gcc -O1 takes over twenty minutes on the coverage set-up function of a top level.

Whether the coverage builds give every figure of ``make test`` exactly as the plain
builds do has not been compared test by test. The only difference seen so far is the
``shaper`` test with ``+short`` of section 8, which is not in ``dv/tests.list``.
In the run of ``.ci/run`` on commit ``8f6f366``, over the unit tests and the top-level
tests of builds S, D and PnR, ``make coverage`` measured 98.4 % of lines and 98.4 % of
branches, and all 121 cover points were hit. That run had no data from the ``rd_d``
bench, which failed there (section 1). ``local_pop_after_push`` (a pop of an on-chip free
stack in the clock after a push) cannot be reached in a channel, whose cache must fall
from the spill mark of 16 to the refill mark of 4 in between, and is hit by a phase of
the ``bufm`` unit test on a separate on-chip stack. ``err_lost`` is hit by
``sched_lost_events``. The
per-unit figures of that run were not copied into the table below, which is from the
earlier run with build S alone.

The figures measured by ``make coverage`` on commit ``f2f120d``, whose RTL is that of
``main`` at ``08b3e86``, are given by unit in the following table. Every unit and the
total meet the 90 % target. The 14 corner counters of the ``ingwr`` and ``sch``
testbenches are all hit, so 89 of the 93 cover points are hit. Three of the four misses
(``deq_err_lost``, ``qm_err_lost`` and ``cause_merge_lost``) are hit by the later
overflow phases of the ``qm_deq`` and ``qm_enq`` testbenches, seen in coverage builds of
those two testbenches alone, and the fourth is listed in section 8. The scenarios
``dwrr_correction_left``, ``dwrr_correction_idle``, ``commit_adm_midtraffic``,
``commit_sch_midtraffic`` and ``shaper_many_queues`` were added to
``dv/coverage/top.list`` after that run, and ``make coverage`` has not been rerun with
them.

==============================  ======================  ======================  ============
Unit                            Lines                   Branches                Cover points
==============================  ======================  ======================  ============
adm                             440 of 440, 100.0 %     95 of 96, 99.0 %        8 of 8
bufm                            341 of 341, 100.0 %     180 of 182, 98.9 %      6 of 6
cnt                             62 of 62, 100.0 %       44 of 44, 100.0 %       4 of 4
common                          106 of 106, 100.0 %     59 of 60, 98.3 %        2 of 2
core                            2 of 2, 100.0 %         6 of 6, 100.0 %         -
csr                             200 of 200, 100.0 %     143 of 143, 100.0 %     -
egr                             129 of 133, 97.0 %      70 of 70, 100.0 %       3 of 3
ing                             68 of 68, 100.0 %       52 of 52, 100.0 %       7 of 7
qm                              908 of 945, 96.1 %      462 of 488, 94.7 %      21 of 24
ras                             210 of 214, 98.1 %      220 of 231, 95.2 %      6 of 6
rd                              113 of 113, 100.0 %     87 of 87, 100.0 %       6 of 6
sch                             296 of 296, 100.0 %     214 of 215, 99.5 %      2 of 3
sram                            26 of 26, 100.0 %       36 of 36, 100.0 %       1 of 1
wr                              83 of 83, 100.0 %       74 of 74, 100.0 %       9 of 9
Total                           2,984 of 3,029, 98.5 %  1,742 of 1,784, 97.6 %  75 of 79
==============================  ======================  ======================  ============

The files of this release's lossless admission, counters, event queue, containment,
read reorder, pause cap and shaper features are given in the following table.

==============================  ======================  ======================  ============
File                            Lines                   Branches                Cover points
==============================  ======================  ======================  ============
``ctm_adm_group.sv``            36 of 36, 100.0 %       12 of 12, 100.0 %       2 of 2
``ctm_adm_release.sv``          50 of 50, 100.0 %       12 of 12, 100.0 %       -
``ctm_cnt.sv``                  3 of 3, 100.0 %         16 of 16, 100.0 %       -
``ctm_cnt_lane.sv``             59 of 59, 100.0 %       28 of 28, 100.0 %       4 of 4
``ctm_evt_queue.sv``            16 of 16, 100.0 %       6 of 6, 100.0 %         2 of 2
``ctm_ras.sv``                  56 of 56, 100.0 %       56 of 61, 91.8 %        1 of 1
``ctm_ras_audit.sv``            57 of 59, 96.6 %        63 of 66, 95.5 %        2 of 2
``ctm_ras_quar.sv``             97 of 99, 98.0 %        101 of 104, 97.1 %      3 of 3
``ctm_rd_rob.sv``               45 of 45, 100.0 %       32 of 32, 100.0 %       2 of 2
``ctm_sch_cap.sv``              32 of 32, 100.0 %       20 of 20, 100.0 %       1 of 1
``ctm_sch_shaper.sv``           22 of 22, 100.0 %       14 of 14, 100.0 %       -
==============================  ======================  ======================  ============

Continuous assignments are not measured by Verilator's line coverage, so ``rtl/top`` has
no row, and in that run the build D channel path was not measured.

8. Known Issues
===============

The open items are listed in the following table, one line and one reason each. A figure
names the make target that measured it.

==================================================  ==========================================
Issue                                               Reason
==================================================  ==========================================
An error on every beat of a read burst over         Packets of one buffer share a burst in
several packets ends each of them, up to three,     build D, and a memory that reports errors
with an error EOP, where use case 4 names one       per transaction marks every beat. The
packet (``slverr_burst``)                           interface specification, section 6, states
                                                    it, and ReadBurst at 1 avoids it
Build D carries 70.13 to 71.26 Gb/s per port at 64  The 16 burst slots of a channel set the
bytes over seeds 1 to 4 and 71.16 to 71.67 at 65    rate. A packet costs 215 slot clocks with
bytes over seeds 1 and 2 with the reference         the reference memory, and reads first
memory, against 100 and a bound of about 73, and    holds a write burst 72 clocks instead of
its last packets leave 40,700 to 43,000 clocks      49, so it costs 229 (architecture, section
after the sources stop (``uc1_64`` and ``uc1_65``   8.3). The bound of about 73 Gb/s holds for
of ``make perf``, listed xfail). Under the memory   the reference memory only. The drain is
variants of the README the lowest port carries      the backlog that the sources keep while
65.10 and 66.32 Gb/s with reads first and 68.98     the block carries less than line rate. The
and 69.37 with the others                           hold and the entry count of the open
                                                    bursts were not swept (design review,
                                                    RB-15)
In build D at 9,216 bytes the last packets of a     The drain is the latency of the last frame
port leave up to 1,082 clocks after the sources     of a port, not a backlog (architecture,
stop with eight queues and 1,087 with one over      section 8.3). That frame takes about 300
seeds 1 to 8 (above 1,000 with seeds 2 and 7, and   clocks to its last write response, about
1, 4 and 7), and up to 1,130 under the memory       95 to its first read record, since it
variants of the README, against the check of 1,000  enters an empty queue and needs five
(``uc1_9216`` of ``make perf``, the failing         services at the quantum of 2,048 bytes,
entries listed xfail). The rate stays at 99.60      and about 540 in the read path. In traced
Gb/s or more                                        runs a read path with no delay of its own
                                                    would still have left up to 1,047 clocks,
                                                    and a scheduler share of 25 clocks up to
                                                    1,067, so no change of one unit meets the
                                                    check
In build D on the mix the last packets of a port    Traced with a probe outside the repository
leave up to 1,017 clocks after the sources stop     over seeds 1 to 32 with one queue, the
with eight queues and 1,069 with one over seeds 1   last packet of the slowest port is nearly
to 8 (above 1,000 with seed 1, and 1, 6 and 8),     always a 9,216-byte frame, whose latency
against the check of 1,000 (``uc1_mix`` of          is that of the row above, and it may end
``make perf``, the failing entries listed xfail)    its ingress up to about 130 clocks after
                                                    the stop while its source still holds
                                                    frames. The same runs gave a mean drain of
                                                    946 clocks with 8 of 32 seeds above 1,000,
                                                    and 921 with 5 of 32 under the egress rule
                                                    before the flush-clock take (architecture,
                                                    section 5), a difference within the spread
                                                    between seeds. The drain with eight queues
                                                    was not traced
A release or marker record that reaches the egress  Read from the RTL. The stage in front of
record stage between two packets costs the egress   the record stage holds one record, and the
one clock in which no line is taken, so a stream    next packet's record enters it only when
in which such records follow many short packets     the release moves on. The use case 1
can load the egress above the table of the          figures of ``make perf`` include whatever
architecture, section 5. No test measures it        such records occur there
In build D a lone one-buffer packet waits up to     Ending the hold when the burst's first
the 48-clock hold of an open burst before its read  slot is the reorder head was proposed and
issues, and the lines of both ports of its pipe     not built (design review, RB-10)
wait behind it in the reorder buffer. No test
checks the latency at low load
In build D a lone one-buffer packet waits up to     Ending the hold when the burst's first
the 48-clock hold of an open burst before its read  slot is the reorder head was proposed and
issues, and the lines of both ports of its pipe     not built (design review, RB-10). The
wait behind it in the reorder buffer. No test       drain of the mix is set by its 9,216-byte
checks the latency at low load                      frames, not by this wait
The shared burst proof (``rd_rob_burst``) plays     The harness replaces the allocator of
the allocator of ``ctm_rd`` itself, so the          ``ctm_rd``, which the unit benches ``rd``
ReadBurst limit and the hold count are not          and ``rd_d`` check. Liveness is not
proven, nor that a kept beat arrives                stated in the harness
No test makes ``chan_r_last`` fire on an early      The assertion stops the simulation, and no
RLAST of a dropped beat                             bench runs a phase that expects it
``node_exhaustion`` in build D with the default     Build D is bound below 100 Gb/s per port
64-byte line-rate frames carries 70.4 and 92.3      at 64 bytes (architecture, section 8.2).
Gb/s on ports 2 and 3 against 95 required, holds    Not traced further. The run is identical
ingress ``tready`` low for 109 clocks against 32    with one link-memory stack port and with
and leaves 96 and 97 flood frames untaken           two, so the free-stack rate is not its
(``dv/top/run.sh D node_exhaustion 1``), so         limit. With 9,216-byte frames the
``make test`` runs it with 1,500 and 9,216-byte     line-rate ports carry 99.32 and 102.00
frames (``+exh_line_bytes``)                        Gb/s in the 10,571-clock window and
                                                    ``tready`` is never low (``make test``,
                                                    seed 1)
``spread_64`` in build D carries 47.76 to 48.92     Nearly every packet takes a node and a
Gb/s per port over seeds 1 to 3 against 99          read burst of its own, so the one-packet
required (``make perf``, listed xfail)              bound of 45.7 Gb/s per port holds
                                                    (architecture, section 8.2). Writes wait
                                                    for burst slots, and ingress ``tready`` is
                                                    low in 61 to 62 % of clocks
In ``spread_64`` in build D some packets wait       A queue whose rejoin meets another
101,176 to 203,109 clocks from their last ingress   queue's activation in the same clock
beat to egress, on 10 of the 12 ports of seeds 1    joins the next round of its class
to 3, against 3,068 to 3,565 clocks on average      (interface specification, section 5.2),
(``make perf``). Under plain DWRR with the          while queues that become active join
measured backlog of 270 to 1,157 packets per port   the round in progress. With activations
a queue waits at most about 12,400 clocks           in every few clocks that round never
                                                    ends, and the class changed rounds once
                                                    or twice in 210,000 clocks. All 30
                                                    packets traced (seeds 1 and 2) belong
                                                    to such queues. The rule itself allows
                                                    the wait, so both the specification
                                                    and ``ctm_sch_rsp`` must change (for
                                                    example a rejoin held one clock and
                                                    then added to the round in progress).
                                                    Not changed, and seed 3 not traced
The admission RAMs hold 28.3 Mbit in build D and    Three running sums per queue and port,
21.2 Mbit in build S, with check bits               copied per rule 6 for every reader
Lossless drops on both pipes in many consecutive    The unit passes one event per clock from a
clocks lose error log entries                       queue of four. Each lost entry is counted
                                                    in LostEvents bits 31:16 (``lost_events``)
                                                    and LossDrops counts every drop
Admission merges the check-bit errors that its      Each lane's RAM group reports one merged
RAMs find in one clock into one event, and the      check-bit event per clock
merged ones are not counted in LostEvents
A shaper steps by whole services, so at 1 Gb/s a    A service is never split, and a slow
service above 3,255 wire bytes can move the rate    shaper's count falls below zero by one
over 10^6 clocks by more than 1 %. Over four        reservation (interface specification,
queues of 1,500-byte frames with a 4,500-byte       section 5.4). Every window stays within
quantum, services of 3,040 to 4,560 wire bytes,     the specification's bound of one service.
the windows that start in a 30,000-clock span pass  With one queue every service holds three
-0.54 to +1.33 % of the rate                        frames, and a window holds 71 or 72 of
(``shaper_step_queues``, ``make perf``, listed      them. With four queues some services
xfail). With one queue they pass -0.54 to +0.86 %   hold two frames, so a window can hold
(``shaper_step``)                                   more services
A shaper turned on while services of its class or   Those services reserved nothing, so their
port are in flight charges them only at the         consumption is charged at the response,
response                                            and the count may dip once by their bytes
The SV-4 worked case of the design review counts    The row keeps the case as it was
a 64-byte frame as a charge of 80 (25 packets per   reviewed. Section 5.2 of the interface
service)                                            specification gives 64, which the block
                                                    charges and the model follows
A walk holds its pipe's executor for the length of  The walk runs in the dequeue executor;
the queue's chain, so the pipe's other queues wait  walks are paced to one offer every four
during the audit's mark phase                       clocks with at most two in flight
A quarantine refused while 16 queues already wait   The wait list is kept in flops and
for a table entry is flushed only by a port flush   searched like the table, which bounds its
of its port                                         length. The queue stays quarantined
The coverage figures of section 7 for               ``make coverage`` was not rerun after
``ctm_ras_quar.sv`` predate the wait list and the   the change
move of the flush engine to ``ctm_ras_flush.sv``,
which has no figure of its own
The flush and audit fences count enqueues and       A linked count that is never broadcast or
commits and rely on both staying in order           a commit out of order would stall them
An out-of-range next pointer cannot arise in the    Every shipped build's node identifier
shipped builds, so its quarantine is never taken    covers its whole range
The conservation proof of ``formal/bufm`` is        The link-memory refill, its stack loss
bounded at 20 clocks and does not reach the         and the rebuild lie beyond depth 20, and
rebuild of a lost channel. ``abc pdr`` proved 3 of  depth 22 took up to 2,014 s per task. The
its 12 assertions unbounded in 30 minutes, and      second k-induction attempt stopped on a
k-induction with eight per-node helper invariants   rebuild that a stray audit mark kept from
still fails its step (formal document, section      listing a free node, which is fixed, and
2.6)                                                it was not repeated after the fix. The
                                                    harness simulation, the ``bufm`` unit
                                                    test and the node checker cover the
                                                    rebuild
``rebuild_stray_mark`` does not reach a free whose  No stimulus at the ports was found that
audit mark is still queued when the rebuild sweep   makes a mark wait in the mark queue until
reads its word (formal document, section 2.7). On   its node's free arrives, so the top level
the RTL before the fix of that fault, every free    does not exercise the fix. On the fixed
that reached a lost channel during its rebuild      RTL only seed 1 of build S was run, with
sweep came at least 9 clocks after the node's last  the same figures, and seeds 2 to 5 of
audit mark in build S (66 to 78 such frees per      build D were not run
run, seeds 1 to 5) and more than 64 clocks after
it in build D (383 frees, seed 1), and no free
node was left out of the lists (``dv/top/run.sh``
with each seed)
The node checker accepts a sweep return of an       It cannot see where the chain broke. A
unmarked node linked to a quarantined queue         node returned ahead of the break fails
                                                    only when the flush later releases it
                                                    (freed twice)
At a stack loss the node checker reads the nodes    The kept nodes are taken from the
that stay free from the channel's ready list and    design, so a wrong choice shows only
the allocation slots                                through the free count
A counter access waits while one pipe updates       An update never waits; such a stream is
other queues of its bank in every clock, without    above the line rate of the pipe's ports
bound
The pause cap counts normalized charges, so with    Charges are known at dequeue and exact
mixed packet lengths the exact bytes after a        lengths only at egress; equal lengths
pause can exceed 32 KiB by the charge error         are covered by the 64-byte margin
In build D, allocation from the link-memory stacks  Each channel keeps one refill in flight,
of two channels only is 0.223 per clock with a      and the registered stack grant adds a
six-clock link latency                              clock to its loop. The rate was 0.250 per
(``make unit T=bufm_rate_d``)                       clock before the grant was registered. No
                                                    figure is stated for this case
A refused free of a node whose audit mark arrives   The queue compares marks with frees as
with it or waits in the mark queue makes the mark   they arrive, before the bitmap has decided
quiet when the free is refused as a double free,    whether the free is accepted. A free past
so the conflict of a node that the chain of a       the fresh watermark is left out on arrival
queue reaches can be hidden                         (unit test ``bufm``, audit with frees racing
                                                    the marks). The refused free itself is
                                                    logged
A second free-bitmap word of a channel with a       The channel keeps one repair register
double-bit error, found while the first waits for   (interface specification, section 11.5).
its repair, is repaired only by the next audit,     Unit test ``bufm_repair`` checks both
and the channel is lost once more in between        orders of the two words
A free-bitmap word with a double-bit error loses    The word cannot tell which nodes are
its whole channel until the next audit, so every    free. No test measures the effect on
free node of the channel leaves FreeNodes           admission while the channel is lost
A mark that finds its channel's 8-entry queue full  A lost mark stops that channel's sweep
is dropped, and so is a second conflict of a        from returning used nodes until the next
channel while one waits                             audit (unit test ``bufm``, mark flood and
                                                    conflict burst)
Held backlog events cannot reach the 32 of SV-2.    An event waits only while its queue has an
At most 17 queues of egress pipe 0 held a commit    operation in flight, and a pipe's
behind their operation at one clock                 operations in flight are the 16 of its op
(``backlog_events_32`` of ``make test``, seed 1,    queue, lookup stages included, and those
builds S and D), so the entries of the 40-entry     between the executor and the response. The
event buffer above that are checked only by         executor takes one operation at a time,
assertion ``bl_held_within_tags``                   and at most 19 were seen in flight, and 17
                                                    while the executor was held by an audit
                                                    walk. The test therefore holds the
                                                    executor and requires every operation then
                                                    in flight, at least 16, to hold an event.
                                                    With traffic flowing, at most one queue
                                                    (build S) or five (build D) held an event.
                                                    All 17 held events were sent after their
                                                    responses
``spread_64`` fails on 2 of 24 seeds (11 and 17)    The window is too tight for the figure,
in its 8,000-clock window, where port 0 carries     and the block keeps up. The window counts
98.77 and 98.74 Gb/s                                the packets that leave in it, so a port's
(``dv/top/run.sh S spread_64 N``). Over 98,000      figure is its offer plus its backlog at
clocks (``+long``) both seeds carry 99.94 to        the start less its backlog at the end, and
100.07 Gb/s on every port, and seed 1 carries       99 Gb/s leaves a margin of 31 packets. One
99.88 to 100.06 (``make perf``)                     service of this test moves a backlog by
                                                    one packet and a refill of the 16-entry op
                                                    queue by 16, but a port's backlog ranged
                                                    from 34 to 98 packets, at 136 to 155
                                                    clocks from last beat to egress on
                                                    average. Port 0 held 34 and 36 packets at
                                                    the start and 72 and 75 at the end (seeds
                                                    11 and 17), its whole shortfall of 38 and
                                                    39, while port 1 of the same pipe left 22
                                                    more than it was offered
Egress pipe 0 serves 0.48 packets per clock of      The dequeue side sets the rate. With
64-byte frames when every service carries one       ``+sch_stats`` (seed 3, 10^5 clocks) the
packet from a deep queue. In                        scheduler offers an operation in every
``shaper_port_beside_backlog`` (``make perf``,      clock, the dequeue holds it back in 55 %
seed 1, 10^6 clocks), port 1 carries 79.71 Gb/s     of clocks, and an operation of 1.06
beside the 45.04 Gb/s of port 0, although it is     packets takes 42 clocks from acceptance to
offered 200 Gb/s over 64 queues with a 64-byte      response. The same pipe serves 0.78
quantum                                             packets per clock in ``spread_64``, where
                                                    each one-packet service finds its queue
                                                    empty. The architecture, section 5.1,
                                                    expects more queues of a class to recover
                                                    a quantum below 16 charges, and 64 such
                                                    queues over eight classes do not. The
                                                    cause in the executor is not traced
Commits to fresh queues of one pipe are held to     One backlog event per clock per pipe
one per clock when sustained                        reaches the scheduler. Line rate needs
                                                    0.775 per pipe (``spread_64``)
The executor clocks per operation and the split     The estimate contradicts ``spread_64``,
into F and E of the architecture, section 5.1, are  which allows at most 1.39 executor clocks
estimates, and the executor load of two line-rate   per one-packet operation (SV-5); the fit
queues on one pipe is not known                     from two service sizes with ``+sch_stats``
                                                    is not run
Build D with 64-byte frames to the 512 queues of    Build D ingress is bound near 45 Gb/s
one class per port carries 44.96 to 45.01 Gb/s per  per port at 64 bytes by the memory
port against 45.25 offered, and 45.20 to 45.26      model, so the class's pause room
against 45.33 before the pause room hold-back       is never tested at 100 Gb/s with the
(``dv/top/run.sh D spread_64 1`` with               build D memory latency. Each of the
``+one_class=3 +sch_stats +long``)                  1,987 and 1,807 hold-backs per pipe
                                                    stopped selection for about one clock
The turn order of a held-back service under         Only the ``sch`` unit test checks it,
back-to-back responses is not checked at the top    beside a busy port. ``dwrr_turn_order``
level                                               with the other port of the pipe loaded
                                                    in build D is not written
A queue alone in its class is served below line     A service costs about 20 clocks outside
rate when its quantum holds fewer than about 16     the executor (architecture, section
charges of its packets                              5.1); more queues of the class recover it
Three-beat buffers use three of the eight reorder   Banking by beat index (RP-5); three beats
banks                                               per clock are above the 2.33 a pipe
                                                    needs at 64 bytes
A double-bit error in a class round list or an      The lists are not rebuilt from the active
active flag leaves the queues behind it unserved    flags
until reset
A queue that rejoins in the clock in which another  List A takes one push per clock
queue of its pipe becomes active joins the next
round instead of the round in progress
Egress frees a node when the whole packet has left  Safe, holds nodes of jumbo packets longer
Build PnR is laid out in part. Of its units only    A unit run was held to 6 GiB beside the
``ctm_core_rd_mux`` has passed ``make pnr``, and    other builds of the machine, and
``ctm_egr`` was still in detailed routing. The      ``ctm_ing``, ``ctm_ras`` and ``ctm_csr``
other units were not run                            have 47,000 to 61,000 cells after
                                                    synthesis. No size of the PnR
                                                    configuration was reduced
``make gatesim`` has not run on a netlist of        The synthesis of build PnR on ``f15cfdb``
build PnR                                           ran out of memory and left no netlist
                                                    (section 9). Compiling the unit netlists
                                                    of ``ctm_egr``, ``ctm_ras`` and
                                                    ``ctm_csr`` in Icarus took 10.5 to 14.7 KB
                                                    per cell (``GATE_DUT=unit``), so the
                                                    2,672,072 cells of the last PnR netlist
                                                    would need about 28 to 39 GB
Setup fails at the slow corner in build S           Before buffering, nets to macro pins and
(``make synth`` on ``ed2c838``): -27,680 ps before  across unit boundaries carry no buffers
buffering, with 271,792 failing endpoints in nine   (architecture, section 13.2). The
units, and -579 ps after ``syn/repair.tcl``, with   in-flight count was changed since and
18 endpoints, all on the read path's in-flight      checked by a unit run of ``ctm_rd`` only,
count                                               with 632 ps (section 13.3)
Setup fails at the slow corner in build D           Before buffering, as in build S. The
(``make synth`` on ``ed2c838``): -39,588 ps before  in-flight count was changed since
buffering, with 477,925 failing endpoints in eight  (architecture, section 13.3), and so was
units, and -576 ps after ``syn/repair.tcl``, with   the merge count's path. The event queue
350 endpoints: 18 on the read path's in-flight      path of ``ctm_bufm`` is not re-timed
count and 332 in ``ctm_bufm``, from a channel's
bitmap address ``u_bitmap.d_addr`` to the error
event queue (-145 ps) and the event merge count
(-87 ps)
Build S has not been timed with the present         The synthesis of build S on ``e613591``
constraints, which time the release of ``rst_ni``   (``make synth``) was ended by signal 9
by recovery and removal checks and hold every       after 90 minutes, at a peak of 9.3 GiB,
output for 26 ps after the edge. The setup          and left no netlist. The reset net to
figures above are from the earlier constraints      every clear pin is not buffered before
                                                    layout, so recovery is expected to fail
``ctm_core_rd_mux`` fails ``make pnr`` with half    Half the period is left beyond each of
the period on each side of a unit boundary: -374    its ports, so a path from an input to an
ps of setup slack at the slow corner                output port has no time for the mux. Its
(``pipe_ar_valid_i`` to ``ar_o``) and -7 ps of      feed-through ports need a budget per
hold slack at the fast corner (``pipe_r_ready_i``   interface or a register, and neither is
to ``r_ready_o``) on ``0bd8e85``                    in place
Build PnR was last synthesized on ``9eb79c3``       A run on ``f15cfdb`` ran out of memory.
(-1,466 ps before buffering, not buffered)          Its worst path, the bank group write data,
                                                    was changed since (unit run, architecture
                                                    section 13.3)
The read path proof covers the reorder buffer       AR issue, the in-flight limit and the
alone                                               record queue of ``ctm_rd`` are checked by
                                                    the unit testbench only
The queue manager pipeline model is bounded at 16   The full search did not finish in five
clocks                                              minutes; see the model document
``shaper`` with ``+short`` fails in the coverage    The 10^5 clocks are a tenth of the
build of ``make coverage`` run by hand: class 1 of  requirement's window. A service of that
port 0 passes 33,280 wire bytes in 10^5 clocks      class (512-byte quantum, 240-byte
against 32,552 within 1 % (2.2 % over, seed 1).     packets) is handed at most about 750
The build of ``dv/top/run.sh`` passes on seed 1     bytes and carries up to three packets,
with 0.64 % over                                    or 780 wire bytes, and with one service
                                                    in flight the count over any window can
                                                    be off by one service (interface
                                                    specification, section 5.4). That is
                                                    2.4 % of 32,552 bytes, against 325 bytes
                                                    for 1 %. Over 10^6 clocks 1 % is 3,255
                                                    bytes, and the same class passes there
Two files are below 90 % (``make coverage``):       The tests' packet lengths never look up 13
``ctm_qm_charge_table`` with 80.3 % of lines and    of the 64 cell counts of the reciprocal
79.7 % of branches, and ``ctm_qm_deq_exec`` with    table. The missed executor arms include
85.7 % of branches                                  the count-range faults of a bad layout or
                                                    context, which need a corrupted head state
``.ci/run`` took 5,080 s on a clean clone of         The tests and their builds alone take
``8f6f366``, against an aim of 30 minutes on        about 19,600 CPU seconds, 41 minutes on
eight cores (section 1)                             eight cores, and the mutants with their
                                                    proofs about 6,900 more. The machine ran
                                                    a synthesis and ``make perf`` runs
                                                    beside it. No run on an idle machine was
                                                    made
``make test`` runs in the coverage builds in        The figures of the two kinds of build
continuous integration, and its figures have not    were not compared test by test. Only the
been compared with those of the plain builds        ``shaper`` test with ``+short``, which is
                                                    not in ``dv/tests.list``, has been seen to
                                                    differ
A mutant's bench build takes most of its CPU time.  Each mutant is built on its own copy. In
``make unit T=rd`` took 211 CPU seconds, of which   continuous integration ccache serves the
6.5 were the test                                   files that the mutant leaves unchanged
                                                    (647 hits of 1,219 compiles on
                                                    ``8f6f366``)
Mutant M23 is waived because eqy left the error     The error log of ``ctm_ras``, which M23
log partition of ``ctm_ras`` open (section 6)       does not touch, is the only partition
                                                    of M23 left open, after 60 s of sat and
                                                    20 minutes of SymbiYosys
The whole mutant table has not been run in one go   The run with ``MUTANT_JOBS=3`` was
since M71 to M76 were added                         stopped after 10 rows. Every row has its
                                                    own latest run
The runner's wall-clock limit per test, the bench   A bench build alone took 1,140 s of wall
build included, is one hour (``TEST_TIMEOUT``)      time on the shared machine
                                                    (``make unit T=rd``), above the earlier
                                                    limit of 1,200 s. The testbench's cycle
                                                    watchdog still ends a hung test
In the six-target run on the loaded machine, the    A wall-clock limit counts the time other
``sch`` unit test in its coverage build and the     work takes from the run. Neither run is a
two bounded free-node proofs passed their limit     failed check, and neither decides anything
of 3,600 s of wall time, so test and formal fail
there
A test ended by its wall-clock limit shows 0 CPU    The limit stops the test's make or
seconds                                             simulation before its children are
                                                    reaped, so their time is not counted
In an attempt at build D's incast with weights of   Seen once while writing ``uc2_incast`` for
16 on classes 1 and 4 and 1 on classes 0 and 3,     build D. Not traced, and no test checks
the filled queues of classes 0 and 3 drained at     the byte shares of that case
about the same rate as with equal weights
In the flowing-traffic phase of                     Possibly an event raised before an
``backlog_events_32`` in build D, two backlog       operation that was still queued. Every
events left while their queue's operation was in    packet left whole and in order. Not traced
flight after a commit
Under traffic the model bounds available nodes by   Node placement and frees are not seen at
the worst-case nodes of each packet, so it rarely   the ports. Phases with nothing leaving use
calls a change of XOFF near NodeWater one without   exact node counts
cause
The stranded-buffer check counts the nodes of       Node frees are not seen at the ports, so
wholly written packets in the newest chain of each  the figure is a lower bound of the block's
queue                                               own
The top-level tests of the bitmap word repair, the  No full-design build of that RTL was
quarantine wait list and the scrub skip             completed
(``bitmap_double``, ``quar_seven``,
``scrub_enq_stall``) were not run on the RTL
before those changes, so their failure there is
not shown
``scrub_enq_stall`` in build S only checks that     No port of build S holds its write path,
Scrub 0 from reset beside line-rate enqueues logs   and admission reserves the worst-case
no check-bit event                                  nodes, so the enqueue never waits between
                                                    a take and the link write there
In build D, ``scrub_enq_stall`` meets a held        The walker passes each bitmap word once
successor node only when the link walker peeks its  per round of about 32,760 clocks. The node
word during a stall. With this release's RTL        checker counts the peeks that show such a
seeds 1 and 7 see no such peek and seeds 2 to 6     node, and the test fails when there is
one, so seed 1 fails on that count alone and is     none. A run of 16,800 clocks gave the same
listed xfail. No other check of it fails            counts, because the peeks that can meet a
                                                    held node fall early in the round
No top-level test fills the 16-entry quarantine     It needs 23 queues with faults at once.
wait list                                           ``quar_seven`` has one queue waiting
In build D a drain of one-frame queues past the     Not the stacks. A copy of the design
on-chip stacks of six channels leaves 1.363         with on-chip stacks four times deeper,
packets per clock against 1.374 with the frees on   which sends nothing to link memory,
chip, and ports 0 and 1 lose 1.49 and 1.32 % of     gives the same windows, packet counts
their rate against the 1 % allowed, ports 2 and 3   and losses with seed 1. The drain is
0.36 and 0.08 % (``stack_rate_64``, seed 1, run     held by the read path (full channel
with the coverage build, listed xfail). Seeds 2     queues), and the frees were never held
and 3 give -0.38 to +0.03 % and +1.66 to +2.47 %    back. The two windows differ by up to
                                                    2.5 % without the stacks, so the 1 %
                                                    test needs a control run instead
``shaper_port_beside_backlog`` with ``+short``      Not traced. The shortfall is about the
and seed 3 passes 1,444,464 wire bytes on port 0    same over 10^5 and 5 x 10^4 clocks
in 10^5 clocks against 1,464,844 within 1 %         (20,522 bytes short over 5 x 10^4), so
(-1.39 %), in the coverage build of ``.ci/run``.    it is not a rate error that grows with
Seed 1 passes. The entry is listed xfail, and the   the window. Over 10^6 clocks it would be
run over 10^6 clocks with seed 3 was not finished   0.14 %
A scrub peek that meets a double-bit error in a     The interface specification, section
free-bitmap word logs no event, so such an error    11.2, was changed with the fix of CR-3 to
in a word of free or fresh nodes is reported only   say so, and ``scrub_fresh_bitmap`` now
when an allocation, free or audit reaches the word  checks that the peek logs nothing (builds
                                                    S and D, seed 1)
A bitmap repair refused because a mark was lost in  The mark flood of the ``bufm`` unit test
a full mark queue has no top-level test             fills the mark queue.
                                                    ``bitmap_double_late`` is written for the
                                                    refusal of an error found after the audit
                                                    start
A packet with a failed write holds every commit     Its write-error bit is set after the
for about seven clocks, so a channel that fails     packet reaches the head of the commit
every write cuts commits to about 1.0 packets per   reorder buffer (design review, WE-P2).
clock at 64 bytes, below the 1.55 of line rate.     Starting the set at the last response was
No test runs a failed channel at line rate          not built
The write-error bits take 12,288 register-file      One 13-bit word per node in tiles 64 bits
tiles in build D, about 3.4 mm2 for 20.4 Mbit       wide, in three copies (design review,
(worked out from the tile picker, not               WE-P1 and WE-P3). Packing four nodes per
synthesized)                                        row needs a write mask on the RAM wrapper
Cover point ``egr_err_lost`` is not reached         The write-error table that filled the
(``make coverage``, listed in                       egress event queue is gone. Header errors
``dv/coverage/known.txt``)                          and corrected lookups of the write-error
                                                    bits reach it only at two events a clock,
                                                    and the ``egr_events`` bench does not
                                                    sustain that
No top-level test cuts a packet short or writes     The unit benches ``egr`` and ``sch`` cover
PortCredit in mid-traffic with port credits in use  both (design review, CR-P1 and CR-P2)
==================================================  ==========================================

9. Synthesis
============

``make synth`` last ran on build S from 23:46 UTC on 20 December 2026 and on build D from
01:00 UTC, both on the content of commit ``ed2c838`` before the RTL was formatted, which
changes no logic. Build PnR was last synthesized on ``9eb79c3``. The figures are given in
section 13 of the architecture document, and the failing paths in the known issues above.
RTL changed after these runs was checked by unit runs only (architecture, section 13.3):
the read path's in-flight count, the bank group write data, the scheduler's pause-room
flag, the free-node stack grant and event flags, and the shared scrub write-back queue.
The scheduler's defer FIFO and the deeper write FIFOs were not timed.

A synthesis of build PnR (``ctm_top_d`` with 1,024 queues and 16K nodes) on commit
``10bbcae`` was stopped by signal 9 after 2 hours 26 minutes in Yosys's optimization
passes, at a peak of 8.9 GB, under a virtual memory limit of 10 GiB set so that the
tests could run beside it. It gave no figure, and builds S and D were not synthesized
on the present RTL. A second run of build PnR on ``f15cfdb`` was ended by the kernel's
out-of-memory killer after 48 minutes, at a peak of 7.3 GB in Yosys's technology
mapping, and gave no figure either. Units of build PnR were then run alone on
``f15cfdb`` with ``make synth SYNTH_UNITS=...`` (architecture, section 13.4):
``ctm_sch``, ``ctm_adm``, ``ctm_ras``, ``ctm_egr`` and the dequeue, enqueue, tail state
and one link memory bank of ``ctm_qm``. None of them has a failing endpoint after buffering.
Before buffering only ``ctm_adm`` fails, by 319 ps on 235 endpoints. The other units were
not run.
