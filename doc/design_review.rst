=====================================
Cradock-TM Design Review
=====================================

1. Plan Review
==============

The architecture plan was reviewed before design work by working concrete cases through
it: operations that meet on one state, full queues, errors and resets in mid-operation,
and the budgets recomputed. Every fault that could be shown with a failing case was fixed
in the plan. The findings are listed in the following table. A coverage entry marked
"planned" names a test that does not exist yet, and a model run names the Murphi run of
``make model`` that checks the rule (see the model document).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - DR-1
     - A packet is enqueued into the head node after that node's entry was cached by the
       dequeue. The cached entry lacks the new packet's boundary, beats and successor, so
       the dequeue emits wrong records or hangs.
     - High
     - The dequeue reads the head entry again whenever the committed count runs past what
       the cached copy describes. The enqueue writes the entry before the packet commits.
     - Model run ``qm_pipe``. Unit test ``qm_deq`` (trickle phase). Top-level test
       ``trickle`` in build S.
   * - DR-2
     - A packet fills slots 6 and 7 of the tail node. The dequeue both retires the node and
       asks for a close, so the node is freed twice, or the free stack overwrites its
       ``next`` before the head reads it.
     - High
     - One release event per node (rule 4). A head parked after slot 7 reads its successor
       only after the next commit.
     - Model runs ``lifecycle_traffic`` and ``qm_pipe``. Unit tests ``qm_deq`` and
       ``qm_enq`` (node boundary phases). Top-level test ``node_boundary`` in builds S and D,
       which ends with the free node count and an empty error log.
   * - DR-3
     - One grant per clock on the read return path gives a pipe one beat per clock against
       2.06 to 2.33 needed, and read IDs shared by both pipes collide on a channel.
     - High
     - Read ID ``{pipe, slot}``, a skid FIFO per channel, and a reorder buffer banked by
       beat that accepts at least four beats per clock per pipe.
     - Unit test ``rd`` (8.0 beats accepted per clock over 64 clocks in the burst phase).
       Top-level tests ``uc1_1500`` and ``uc1_9216`` in build S at line rate.
   * - DR-4
     - Egress ``tready`` is low and the segment FIFO is full when a close is accepted, so
       the release is lost or the shared enqueue pipeline stalls and blocks the other pipe.
       Closes also took enqueue slots the budget lacked.
     - High
     - The dequeue decides the drain and sends the release record under its own segment
       credits. The enqueue pipeline takes no close operation.
     - Model runs ``lifecycle_traffic`` and ``qm_pipe``. Unit test ``qm_deq`` (pipe 0 sink
       stalled while pipe 1 runs). Top-level test ``pipe_stall`` in build S.
   * - DR-5
     - In build S, with two ports paused, 8,192 queues each receive one 64-byte packet. All
       nodes are held while admission sees 12.5 % of buffers used, and the next enqueue
       waits for a node forever with no drop and no XOFF.
     - High
     - Each admitted packet reserves its worst-case node count, free shared space is capped
       by eight times the unreserved free nodes, and lossy packets keep a node reserve. The
       XOFF node watermark is not built yet.
     - Top-level test ``node_exhaustion`` in build S: no lossless drop, the free node
       count settles exactly at the reserve, lossless ports keep line rate while the
       nodes are held, and everything drains afterwards.
   * - DR-6
     - The pool is full of lossy traffic. A lossless group charges its headroom but its
       shared usage never reaches the XOFF threshold, so no pause is sent and the group
       drops once headroom is spent.
     - High
     - XOFF is held while headroom usage is above zero. XON needs zero headroom usage and
       shared usage below the XON threshold.
     - Unit test ``adm``: XOFF compared with a model in every clock of every phase with
       free nodes to spare, and phase "one lossless group from both pipes" (headroom
       charged, spent and dropped on one group, two decisions per clock). Top-level test
       ``top_headroom_xoff`` in build S (XOFF 10 clocks after the last beat of the first
       headroom charge, no drop).
   * - DR-7
     - A packet's first record has left when its second node's entry shows a double-bit
       error. Egress waits for the rest, or takes the next packet as its tail, and every
       later packet of the pipe is framed wrongly. SLVERR on a first buffer does the same.
     - High
     - Records carry packet start, end and the on-chip length. The header is only a check,
       and a broken chain closes the packet with an abort record.
     - Unit tests ``qm_deq`` (double-bit error and owner mismatch in the middle of a
       packet) and ``egr`` (abort record). Top-level tests ``slverr`` in build D and
       ``link_double`` in builds S and D (a double-bit flip in a link entry in the middle
       of a queue's chain: one packet with error EOP, the queue quarantined and flushed).
   * - DR-8
     - A flushed queue holding 300 buffers of a lossless group never passes egress, so the
       group stays charged and its XOFF stays on.
     - High
     - Depth is kept per queue and ingress port, and the flush returns the whole charge.
       The recovery logic drives the admission unit's flush return.
     - Unit test ``adm``, phase "quarantine and flush": a lossless queue holding headroom
       is quarantined and flushed, its group's usage returns to zero and XOFF clears.
       Planned: ``top_flush_headroom``.
   * - DR-9
     - The scrubber reads an entry with a single-bit error, an enqueue rewrites the entry,
       and the scrub write-back restores the old ``next``.
     - High
     - The write-back goes through the owner's port and is dropped if the owner wrote the
       word after the scrub read.
     - Unit test ``qm_enq`` (scrub write-back dropped after an enqueue write). Top-level
       test ``scrub_race`` in builds S and D (single-bit flips in link entries under
       enqueue while the scrubber runs, no change in traffic). Unit test ``qm_deq`` (head state flips
       under traffic corrected by the dequeue or the scrubber, an idle head rewritten by
       the scrubber). Unit test ``qm_enq`` (a single-bit flip in one lane copy of an idle
       queue's drain epoch is written back, a double-bit flip is reported and kept). The
       tail state RAM is not scrubbed yet (known issues).
   * - DR-10
     - The audit sweep frees nodes whose release records, or whose writes beyond a broken
       link, are still in flight.
     - High
     - The audit never overlaps a flush, and the flush starts only after the queue's
       commits have drained. The audit also waits for two fences, so every node taken
       before its start belongs to a committed packet when the walks begin.
     - Model runs ``lifecycle_flush_audit`` and ``lifecycle_link_error``. Unit test ``ras``
       (audit asked for during a flush is held until the charge return, a quarantine during
       the walks is flushed after the sweep, walks start only after every earlier enqueue
       has committed). Unit test ``qm_deq`` (walks under traffic, release marks equal to
       frees). Top-level test ``audit`` in builds S and D (audits under traffic, no node
       returned, scoreboard and FreeNodes exact) and ``audit_flush`` in builds S and D (an
       audit requested during a flush is held, a flush requested during an audit runs after
       it).
   * - DR-11
     - At 64 bytes the per-queue counters need 1.55 updates per clock, and clearing 16,384
       entries one per clock takes four times the initialization budget.
     - High
     - One counter copy per admission lane, each a read-modify-write pipeline with
       forwarding, summed on an APB read. Four banks per copy, all cleared in parallel in
       4,096 clocks. A software access takes a bank slot that the update of its clock
       leaves free.
     - Unit test ``cnt`` (two lanes on one queue in one clock and in consecutive clocks,
       every queue against the model after a random run, initialization in 4,096 clocks,
       reads and clears under updates). Top-level test ``counters`` in build S (packets of
       both pipes ending on one queue in one clock, every counter equal to the model).
   * - DR-12
     - Two queues sharing a bank, fed 64-byte frames from both pipes, limit enqueue to
       64.5 % of line rate, and two allocations in one clock pick the same channel.
     - High
     - Rule 6 (split by pipe or lane, replicated reads, 2R2W tail state with a live-value
       table) and two allocations per clock in different channels.
     - Model run ``qm_pipe`` (same-queue forwarding). Unit test ``qm_enq`` (two queues on
       one bank index, 1.74 packets per clock against 1.55 needed) and ``bufm`` (two
       allocations per clock). Top-level test ``bank_collide`` in build S (99.8 to 100.5
       Gb/s per port).
   * - DR-13
     - In build D a node's eight reads queue in one channel behind writes, so a read slot
       lives about 366 clocks, against 368 to 374 that 96 slots allow at 1,500 and 9,216
       bytes.
     - Medium
     - More reorder slots than reads in flight, and per-node pacing with reads issued ahead
       into other channels. Listed at risk until measured.
     - Top-level tests ``uc1_1500`` and ``uc1_9216`` in build D with ``+long``. The former
       read path reached 53.6 to 59.4 Gb/s per port. With one burst per record and the
       read path review of section 5, 1,500 bytes reach 99.92 to 100.07 Gb/s and 9,216
       bytes 98.73 to 99.02, which is listed in the known issues.
   * - DR-14
     - With 300 clocks of read latency, 96 reads in flight per pipe complete 0.32 reads per
       clock, so build D reaches about 41 Gb/s per port at 64 and 65 bytes and 68 Gb/s at
       257 bytes.
     - High (requirement)
     - None within the required buffer format. The target stands and the figures are
       measured and listed as known misses. Build S must reach line rate at every size.
     - Top-level tests ``uc1_64``, ``uc1_65`` and ``uc1_257`` in build D (42.3 to 43.2 Gb/s
       per port at 64 and 65 bytes against a bound of 48, and 96.1 to 96.2 at 257 bytes,
       ``make perf``, listed in the known issues) and every ``uc1`` test in build S (line rate at every size). The
       bound is recomputed in the architecture, section 8.2.
   * - DR-15
     - Eight-beat bursts for every buffer need 4.9 Tb/s at 64 bytes against 1.18 Tb/s of
       memory.
     - High (requirement)
     - One burst per buffer of one to eight beats, sized from the on-chip beat count.
     - Every top-level test: the channel checker compares each burst's length with the
       buffer's stored length. Unit test ``ingwr`` does the same on the write side.
   * - DR-16
     - A queue is quarantined while packets admitted before it are still in the enqueue
       FIFO or waiting for write responses. The flush drains the queue and returns its
       charge, then a late packet links onto a fresh chain, and its release at egress
       takes the charge a second time.
     - High
     - The flush starts behind a fence (16 clocks with the enqueue accepting, then every
       packet that was in the enqueue FIFO has left it), and a flush op completes only
       when the committed count equals the linked count and no enqueue of the queue is in
       flight. Otherwise it reports incomplete and is issued again 64 clocks later.
     - Unit test ``qm_deq`` (a queue quarantined with twelve packets waiting for commits:
       the flush is retried, then releases every node once). Unit test ``ras`` (no flush op
       while an enqueue from before the quarantine waits, retries until the commits are
       in, one charge return per flush).

2. Second Review
================

A second reading of the plan against the requirements gave the cases of the following
table, each with its present status.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Case
     - Failing case
     - Severity
     - Status
     - Coverage
   * - R2-1
     - Staging, the reorder buffer and the free and mark bitmaps have no check bits. One
       flipped payload bit leaves with a good EOP, and one flipped bitmap bit makes the
       audit quarantine a healthy queue.
     - High
     - Fixed. The build S bank groups, the free and mark bitmaps, ingress staging and the
       reorder buffer carry SECDED. A double error in staging poisons its packet in the
       write path, so it leaves with an error EOP.
     - Unit tests ``bufm`` (one and two flipped bitmap bits), ``sram`` (error events),
       ``ingwr``, phases "staging-flips" (single flips corrected under traffic) and
       "staging-double" (two flips in one word, exactly that packet poisoned), and
       ``rd`` (reorder SECDED phase: one flip corrected and logged, two flips end the
       packet with error). Top-level tests ``ecc1_stage``, ``ecc1_bitmap`` and ``ecc1_bank``
       (single flips change no traffic). A top-level double flip in staging or the reorder
       buffer is not written.
   * - R2-2
     - Port 0 has a backlog of 9,216-byte packets and port 1 of 64-byte packets on one
       pipe. Port 0's MAC fills and stalls the shared ``tready``, and port 1 falls to about
       7 Gb/s, or stops when MAC 0 stalls.
     - High
     - Fixed. Each egress port has a credit input, and the scheduler serves a port only
       while its credits are positive.
     - Unit test ``sch`` (port credits). Top-level test ``port_isolation`` in build S:
       port 0 never exceeds its credits, and port 1's rate is the same with port 0
       stalled as with no credit limit, 100.0 Gb/s in both phases from a single queue fed
       at line rate (SR-1).
   * - R2-3
     - Two queues share a lossless group. Releases from one queue's reserved buffers are
       taken from headroom first, so headroom usage reaches zero while the other queue's
       headroom buffers are still stored, and the group is granted its headroom again.
     - High
     - Fixed. Reserved and headroom usage are kept per queue and ingress port beside the
       depth, and a release is charged to the unreserved buffers of that entry first
       (headroom, then shared) and only the remainder to its reserve.
     - Unit test ``adm``, phase "release order": the reserved queue drains while the
       other queue's headroom stays charged and XOFF stays on, then both drain and XOFF
       clears. Every release split is also compared with the model in every phase.
       Top-level test ``top_headroom_release_order`` in build S.
   * - R2-4
     - A reset in mid-traffic leaves a memory channel waiting for the rest of a burst, old
       B or R responses matching reused IDs, and an ingress partner sending the rest of a
       packet.
     - High
     - Fixed. The ``partner_rst_no`` output resets every stream partner and memory
       controller with the block and holds them until initialization ends. Its connection
       is required by the interface specification.
     - Top-level test ``reset`` in builds S and D (reset in mid-traffic, partners held,
       an access in the first clock after reset).
   * - R2-5
     - A lossless queue with a large deficit removes eight 9,216-byte packets in one
       operation just before ``pfc_pause_i`` rises. All of them still leave, far more than
       the 32 KiB a partner can absorb after XOFF.
     - High
     - Fixed. The bytes dequeued but not yet sent are capped at 32,704 per port and
       class, and each operation is handed at most the room left under the cap, so it
       ends there. Charges are released packet by packet as egress returns corrections.
     - Unit test ``sch`` (``make unit T=sch``, pause cap phase): with 9,216-byte
       packets, weight 16 and the largest quantum, at most 18,432 bytes (two packets)
       started after the pause rose in 20 trials, against 32 KiB, with the class at
       99.3% of line rate unpaused. Top-level test ``top_pause_late_bytes`` in builds S and D
       (at most 26,624 and 27,648 bytes after the pause rose).
   * - R2-6
     - Headroom is sized in buffers, but a packet to an empty queue takes a whole node.
       Small frames to many empty lossless queues spend the node reserve while seven
       eighths of the headroom is unspent, and lossless packets drop.
     - High
     - Fixed by configuration. Rule (interface specification, section 4.5): the node
       reserve is one node per smallest frame summed over the headroom of every lossless
       group, plus 384 nodes of outstanding reservations, and the XOFF node watermark is
       at or above it. Below the watermark every lossless group is paused.
     - Unit test ``adm``, phase "node watermark" and phase "node credits" (lossless
       packets spend nodes below the lossy reserve). Top-level test
       ``top_lossless_many_queues`` in build S (FreeNodes below NodeReserve, both groups
       paused, no lossless drop).

3. Model Findings
=================

Model checking of the protocol gave the cases of the following table. Each is described
with its counterexample in the model document.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Case
     - Failing case
     - Severity
     - Status
     - Coverage
   * - M-1
     - Committed and linked counts are kept as one copy per lane and combined by taking the
       newer by modular compare. A queue whose packets all use lane 0 for half the count
       range leaves lane 1's copy so far behind that it compares as newer, and the
       dequeue passes the committed count.
     - High
     - Fixed. Each lane keeps its own count of events and the counts are summed on read.
     - Model run ``qm_pipe``. Unit test ``qm_deq`` (one queue on lane 0 only past half the
       count range).
   * - M-2
     - A fresh chain's first node kept in a per-lane copy of the last broadcast is
       overwritten by the next packet of the same queue on that lane before the dequeue
       takes the head.
     - High
     - Fixed. A one-bit toggle per lane and queue in the fresh table, with the bits last
       taken kept in the head state.
     - Model run ``qm_pipe``. Unit test ``qm_deq`` covers it with random traffic only.
   * - M-3
     - The audit walk starts while an enqueue has taken a node but not yet written its
       link entry, so the node is unreachable, unmarked and swept.
     - High
     - Rule added: the mark phase waits for enqueues that read their tail state before
       the audit began. Audit is not built yet.
     - Model run ``lifecycle_flush_audit``.

4. Free-Node Audit Cases
========================

The cases below were worked through for the audit side of the free-node manager before
its RTL was written, and B-4 when a later test found it. Cases BR-1 to BR-5 come from an
independent review of the changed plan (quiet marks and the registered stack grant). They
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Status
     - Coverage
   * - B-1
     - With the marks in a bitmap of their own, a node taken after the sweep has read its
       word's marks and before the sweep clears the word is released while allocated.
     - High
     - Fixed. Marks and used bits share one word, so a sweep step is one
       read-modify-write, and nodes held for allocation, taken in the last four clocks or
       with a mark still queued count as held.
     - Unit test ``bufm`` (audits under traffic, exact return count).
   * - B-2
     - A lost channel's ready list is dropped at the loss. Its nodes stay used and may be
       marked, so no sweep returns them.
     - Medium
     - Fixed. The ready list is kept, stays counted and is allocated after the rebuild.
     - Unit test ``bufm`` (stack loss, rebuild, exact free count). Top-level test
       ``stack_rebuild`` in builds S and D.
   * - B-3
     - During a rebuild a free of a node in a word the sweep has not reached is listed by
       the free and again by the sweep.
     - High
     - Fixed. A lost channel lists a free only in a word the sweep has passed. The sweep
       uses lane 1, so it sees a free of the same word on lane 0 in the same clock.
     - Unit test ``bufm`` (rebuild under traffic, exact free count).
   * - B-4
     - A node taken during an audit and freed in the next clock reaches the bitmap on
       lane 0 in the clock in which its own take mark leaves the mark queue on lane 1.
       Lane 1 sees the free first, so the mark finds the node free and is reported as a
       conflict. The audit then quarantines any queue whose recent walk marked that
       node. A walk or release mark that waits in the queue behind frees is overtaken
       in the same way.
     - Medium
     - Fixed. A take mark is quiet, and so is a mark whose node a free meets on entry
       or while it waits. A quiet mark sets its mark bit and reports no conflict.
     - Unit test ``bufm``, seeds 1 to 12 (audit with frees racing the marks). Assertion
       ``bufm_conflict_marked_free``.
   * - BR-1
     - A free that arrives with the walk mark of its node, or while that mark waits, is
       compared with the mark before the bitmap has judged it. A free refused as out of
       range or as a double free makes the mark quiet, and the conflict of a node on a
       queue's chain is not reported.
     - Low
     - Fixed for the range refusal. Only a free below the channel's fresh watermark
       makes a mark quiet. The double free stays a stated weakness (interface
       specification, section 11.4), because its verdict comes from the bitmap.
     - Unit test ``bufm``, seeds 1 to 12 (a range-refused free of the conflict node in
       its mark's clock). Without the watermark term seeds 1 to 4 fail with no conflict
       reported. The double free variant is not tested.
   * - BR-2
     - A free in its mark's own clock is never sent by the bench, so the rule that covers
       it is not exercised. Assertion ``bufm_conflict_marked_free`` reads the held bit a
       clock after the mark's port clock, when a free accepted with the mark has already
       cleared it.
     - Medium
     - Fixed. The bench places the free on a ready lane in its mark's clock, and the
       assertion registers the held bit in the mark's port clock.
     - Unit test ``bufm``, seeds 1 to 12 (35 to 54 frees in their mark's clock per seed).
       With the free check removed from the mark push, seeds 1 to 4 fail on the
       assertion.
   * - BR-3
     - A free that overtakes a waiting mark of its node occurs on a few seeds only,
       because frees are spread over 16 channels.
     - Low
     - Fixed in the bench. The marks of eight owned nodes of one channel are sent while
       frees of the same nodes hold both of its lanes, so six of them are freed while
       they wait. The bench requires the channel's freed flags to be set. Cover point
       ``chan_mark_freed_waiting`` counts the case.
     - Unit test ``bufm``, seeds 1 to 12. With the freed flags ignored, seeds 1 to 4
       fail on the assertion.
   * - BR-4
     - During an audit the bench's channel-choice check allows every leaked node of the
       chosen channel, from the start pulse on, whether or not the sweep has listed it.
     - Low
     - Fixed in the bench. The allowance counts only leaked nodes that the sweep has
       listed (``chan_sweep_push``) and that no slot has shown yet, so it is zero before
       the sweep.
     - Unit test ``bufm``, seeds 1 to 12. A ranking used one clock late fails seeds 1 to
       6 before the first audit. No mutant that differs only during an audit was run.
   * - BR-5
     - With the registered stack grant a channel's refill loop is one clock longer, so
       allocation from the link-memory stacks of a few channels is slower. A grant whose
       request lapses idles link memory for one clock.
     - Low
     - No fix. The ceiling of one link operation per clock is unchanged, and the
       few-channel rate is not a stated figure.
     - Unit test ``bufm_rate_d``, two channels with a six-clock link latency: 0.222
       allocations per clock, against 0.250 on the RTL before the registered grant.

5. Read Path Review
===================

The changed read path (one burst per data record, a queue and a tag table of 16 per
channel, 192 buffers in flight and 256 reorder slots) was reviewed in the same way before
its RTL was written. The reorder buffer and the in-flight limit were later doubled to 512
slots and 256 buffers after the build D measurement at 257 bytes. The findings are listed
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Coverage
   * - RP-1
     - The memory holds 16 bursts on a channel, six of them from pipe 0. Pipe 0's queue
       for that channel fills to 16, and the plan's rule (stop when the channel has 16
       outstanding and 16 queued) lets the next record through, so its burst has no
       queue entry.
     - High
     - Fixed in the plan text. Allocation stops when the queue of the next record's
       channel is full, whatever the table holds, which the RTL always did.
     - Unit test ``rd`` (blocked channel phase: the memory takes no AR on one channel,
       its queue fills to 16, allocation waits, and everything completes afterwards).
   * - RP-2
     - One queue of 64-byte frames in build S needs 0.3875 packets per clock. One
       dequeue operation per queue every 24.6 clocks with at most eight packets allows
       0.325, or 84 Gb/s. The read path changes nothing in that round trip.
     - High
     - None in the read path, which is idle in 74 % of clocks in this case. The round
       trip belongs to ``ctm_sch`` and the dequeue side of ``ctm_qm``. Fixed there by
       operations of up to 32 packets (SR-1).
     - Top-level test ``port_isolation`` in build S and ``make perf`` with
       ``+uc1_queues=1`` (build S, every size).
   * - RP-3
     - A 64-beat burst returns slowly. Its first slot drains and is reused by another
       packet, and a late SLVERR then marks every buffer of the burst, including the
       reused slot, so two packets end with an error EOP.
     - Medium
     - Fixed in the plan text. A beat is written and marked only in its own slot, which
       the RTL always did, so a reused slot is never marked by a former burst. One
       ErrReadResp is logged per burst.
     - Unit test ``rd`` (late error phase: one channel returns a 64-beat burst slowly and
       interleaved, the reorder buffer wraps, and beat 40 returns SLVERR).
   * - RP-4
     - The interface still read every buffer with its own burst and named reorder slots
       in the read ID, had no outcome for a response with an unknown ID, and the
       architecture listed 128 reorder slots.
     - Medium
     - Fixed. The interface specification gives the burst rule (section 3), the read ID
       ``{pipe, 3'b000, tag}``, interleaving across IDs and code 14 (section 2.4), and the
       architecture gives the burst rule and the reorder buffer size.
     - Top-level channel checker (read bursts over consecutive buffers of one node).
       Unit test ``rd`` (unknown ID phase).
   * - RP-5
     - At 64 bytes every buffer has three beats, so only banks 0 to 2 of the reorder
       buffer are written and it never accepts four beats per clock.
     - Low
     - Not changed. Three beats per clock is above the 2.33 a pipe needs, and the text
       now states it. Rotating the banks would also change the reorder buffer proof.
     - Unit test ``rd`` (3-beat buffers stream at 0.93 lines per clock). ``uc1_64`` in
       build S at line rate.
   * - RP-6
     - The reason given for one record per packet (an error must mark one packet) does
       not hold, because RRESP is per beat.
     - Low
     - Fixed. The reason is now the burst count and the beat budget: a burst over two
       64-byte packets still needs 18.5 bursts per channel, and three packets need 14.5
       beats per clock against 12.
     - None needed.
   * - RP-7
     - If a burst counted from its AR handshake, fifteen 8-buffer ARs waiting on
       ``arready`` could all be taken after the count had risen to 184, and the count
       would reach about 310.
     - Low
     - Fixed in the plan text. A burst counts from the clock its channel is granted, and
       the issue decision sees every grant up to the previous clock, which the RTL always
       did. An assertion checks the limit.
     - Unit test ``rd`` (burst phase reaches the limit of 256 and never passes it).
   * - RP-8
     - Both pipes present an AR to one channel while ``arready`` is low. The round robin
       between the pipes moves to the other pipe, so the AR payload changes while
       ``arvalid`` is high.
     - Low
     - Fixed in ``ctm_core``. A presented AR keeps the port until it is taken, and the
       pipes alternate at each handshake.
     - Assertion ``core_ar_stable`` in every top-level test of builds S and D.

6. Service Rate Review
======================

The service rate changes (architecture, section 5.1) let a dequeue operation take up to
32 packets and keep several operations in flight per pipe. Cases SR-1 to SR-4 were found
while the clocks of one service were measured, and SR-5 by a top-level test. Cases SV-1 to SV-5 come from an
independent review of the changed plan against the scheduling rules of the interface
specification, section 5, and were then checked against the RTL. Cases SR5-1 to SR5-5
come from an independent review of the changed plan and RTL for SR-5. The findings are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Coverage
   * - SR-1
     - One queue of 64-byte frames per port needs 0.3875 packets per clock. A service
       costs 20 clocks outside the executor and 1.3 inside per packet, so eight packets
       per service give 0.263 packets per clock (68 Gb/s).
     - High
     - Fixed. An operation takes up to 32 packets, and the default quantum then limits a
       service to 25 packets of 64 bytes, 0.48 packets per clock.
     - Top-level test ``port_isolation`` in build S. ``make perf`` with
       ``+uc1_queues=1`` in build S at every size.
   * - SR-2
     - With 32 packets the pause cap's release holds back ``(n - k) * 9,472`` bytes for
       ``n - k`` up to 31, which overflows the 17-bit release sum and releases bytes that
       are still to be sent.
     - High
     - Fixed. The table saturates at four packets, whose 37,888 bytes exceed any charge
       under the 32,704-byte cap, so nothing is released early.
     - Unit test ``sch`` (pause cap phase, at most 18,432 bytes after the pause) and the
       assertion ``cap_release_monotonic``.
   * - SR-3
     - A queue holding fewer packets than one operation takes is emptied by it and leaves
       the round with its remaining deficit, so a large quantum no longer means a larger
       share while the queue refills between operations.
     - Low
     - None. This is DWRR as specified: a queue that a service finds empty is not
       backlogged. The shaped-class phase of the unit test keeps its queues deeper than
       one operation, and measures over 10^6 clocks so that a cut turn of the 32 KiB
       quantum moves no share by more than 0.5 %.
     - Unit test ``sch`` (shaped class phase, shares within 0.22 %).
   * - SR-4
     - 64-byte frames to fresh queues need a head read for every operation. Eight op
       queue entries, which include the three lookup stages, cover about 10 clocks from
       acceptance to the executor, so one pipe takes 0.72 operations per clock against
       the 0.775 needed (95.8 to 96.9 Gb/s per port, ``spread_64``).
     - High
     - Fixed. The op queue has 16 entries and the dequeue tracks 32 operations in
       flight, so the executor is fed while the head reads return.
     - Top-level test ``spread_64`` in build S.
   * - SR-5
     - Queue B of a class is selected and handed the whole room at its issue (23,232
       bytes in ``dwrr_correction_left``). Queue A of the same class is selected two
       clocks later, before B's take reaches the room that selection reads, and is issued
       with 0 bytes. A's empty service keeps its turn, and its response puts A in front of
       B, so A's next packet leaves between two services of B's turn. Runs of B of 17 and
       14 packets were seen against a turn of at least 19.
     - Medium
     - Fixed. The room flag is registered from the room after each take, a class is not
       selected while two of its selections are not yet in the flag, and a service whose
       class has less than 9,472 bytes of room at issue is not issued and goes back to the
       front of its class list (architecture, section 5).
     - Unit test ``sch`` (cap hold phase, no service handed less than one packet, against
       42 of 197 services before the fix). Top-level test ``dwrr_turn_order``. Assertion
       ``cap_issue_has_room``.
   * - SV-1
     - The first packets of a 32-packet service leave egress before its response
       returns. If a correction were matched to the oldest answered operation on
       arrival, it would find no entry or another operation's entry, the wrong class
       would be released, and a class whose last charge is never released would stay
       held for ever.
     - High
     - Not present in the RTL, whose description was wrong. Corrections are counted
       first and matched to answered operations in issue order, so a correction waits
       for its own operation's entry. The architecture text now says so. Assertions
       ``cap_correction_owned`` and ``cap_no_stray_corrections`` check that every
       correction belongs to an operation issued and not yet released.
     - Unit test ``sch``, phase with one 32-packet service whose 32 corrections all
       return before its response. On a copy in which a correction that finds no
       answered operation is dropped, the phase fails with the class room held at 3,904
       bytes and the queue never served again.
   * - SV-2
     - 32 queues of one pipe each hold a backlog event that waits for its operation in
       flight, which fills the 32-entry event buffer. ``commit_ready_o`` is common to both
       pipes, so the commits of the other pipe stop as well.
     - Medium
     - Fixed. The buffer holds 32 + 8 entries, so held events never take the 8 entries
       kept for commits. Readiness stays common to both pipes. Assertion
       ``bl_held_within_tags`` checks that no more events are held than operations are
       tracked.
     - Unit test ``qm_deq``. Top-level ``backlog_events_32`` holds 17 events at once
       while an audit walk holds the executor. A pipe never has more than about 19
       operations in flight, so 32 held events cannot occur.
   * - SV-3
     - Ten services of one port are issued on consecutive clocks while the credit count
       is 1. If credits were taken only at the responses, the count would fall to -399.
     - Medium
     - Not present in the RTL. Each service reserves its handed deficit plus 640 wire
       bytes at its issue, and at most four services can start past the limit. The
       interface specification, section 5.3, describes the reservation and gives the
       MAC buffer bound of ``64 * PortCredit + 133,376`` bytes plus the corrections
       still to come.
     - Unit test ``sch`` (port credit phases, MAC holding checked against the bound).
   * - SV-4
     - A class shaper at 1 Gb/s with 8 backlogged queues of 64-byte frames issues 8
       services of 25 packets before any response charges it. ``T`` falls to about
       -16,800, and the class sends 3.2 % above its rate over 10^6 clocks (worked case,
       not run).
     - Medium
     - Fixed. A service reserves its handed deficit plus 32 packets of WireOverhead in the
       shapers of its class and port at issue, and its response replaces the reservation
       with the wire bytes it consumed. A shaper holds its class or port while one, two
       or three of its selections (by rate band) have not yet reached the count. The
       interface specification, section 5.4, gives the rules and the bounds, and section
       8 below the review of the change. Assertions ``arb_window_within_limit``,
       ``sch_window_meets_issue``, ``shaper_reserve_covers_charge`` and
       ``shaper_reserved_covers_return``.
     - Unit test ``sch``, phase of 8 queues of 64-byte frames per class at 1 and 10 Gb/s
       and a 99 Gb/s port of one-packet services to 64 queues, seeds 1 to 5. Errors over
       10^6 clocks are -0.08 %, 0.00 % and 0.00 %, and the lowest counts -2,686, -2,666
       and -1,951 bytes. With the shapers charged at the response, the same phase gave
       -0.9 % to +4.0 % at 1 Gb/s and counts down to -21,489. Top-level tests
       (``make perf``): ``shaper_many_queues`` +0.202 % (+4.6 % before the fix), and
       ``shaper`` +0.001 %, +0.001 % and +0.003 % at 1, 25 and 99 Gb/s.
   * - SV-5
     - The executor estimate gives a one-packet operation at least two clocks, but
       ``spread_64`` ran 0.72 one-packet operations per clock, at most 1.39 clocks each.
     - Low
     - Text corrected. The architecture, section 5.1, marks ``F`` and ``E`` as estimates
       that the measurement contradicts and drops the executor loads derived from them.
       The fit from two service sizes is not done and is listed as a known issue.
     - None.
   * - SR5-1
     - A held-back service H of queue A waits for a clock with no response in the list
       stage. When responses fill every clock until the response of the older service T
       of queue B that took the room, T's front push comes first and H lands ahead of
       it, so A is served inside B's turn.
     - Medium
     - Fixed. The cancel FIFO takes the list B port in the clock after the hold-back,
       and a response push that meets a non-empty cancel or defer FIFO waits in a
       four-entry defer FIFO, so T's front push lands after H's. Selection stops while
       either FIFO holds an entry, and a class with a deferred push is not moved to its
       next round. Assertions ``sch_no_front_push_over_cancel``,
       ``sch_cancel_one_per_class``, ``sch_defer_room`` and ``sch_defer_no_issue``.
     - Unit test ``sch``, phase of the cap hold classes beside 64 queues of 64-byte
       frames on port 1. On seeds 1 to 4, 9 and 11, 11 to 13 services are held back,
       84 to 118 response pushes are deferred, and none of the 58 turns of B is split.
       Before the fix the phase alone (``+cap_busy_only``, seed 1) split 7 of 58.
   * - SR5-2
     - 64-byte frames over many queues of one class keep the class's room near 9,472
       bytes, and every hold-back stops selection, so line rate in the RoCE case was
       not known.
     - Medium
     - Measured, no change. In build S the class never falls short of room, and in
       build D the ports are held near 45 Gb/s by the memory model, below the
       rate at which the room would limit the class. In build D about 0.02 services per
       clock and pipe are held back, each stopping selection for about one clock, and
       the ports carry 0.4 to 0.7 % less than without the change. The 100 Gb/s case with the
       build D memory latency cannot be run.
     - Top-level test ``spread_64`` with ``+one_class=3 +sch_stats +long``. Build S:
       100.00 Gb/s per port on the wire over 98,000 clocks, no hold-back. Build D:
       44.96 to 45.01 Gb/s against 45.25 offered, 1,987 and 1,807 hold-backs in 98,000
       clocks, and 1,988 and 1,809 clocks with selection stopped by them. The same run
       on the tree before the change carries 45.20 to 45.26 Gb/s against 45.33 offered,
       and 99.90 to 100.00 in build S over 8,000 clocks.
   * - SR5-3
     - The held-back service waits for a clock with no response, although only a list
       B push conflicts with it.
     - Low
     - Fixed with SR5-1. The cancel FIFO never waits, and the defer FIFO drains in
       clocks with no list B push from a response, whatever the other responses do.
     - As SR5-1, and the stall clocks of SR5-2.
   * - SR5-4
     - A held-back selection still moves the class round-robin pointer and the port
       alternation, and stays in the shaper selection windows.
     - Low
     - Specified as it is. The interface specification, section 5.3, now says that a
       held-back service counts as a selection of its port and class. Byte shares are
       unchanged because class balances are charged at responses.
     - None.
   * - SR5-5
     - The plan credits the first rule alone with keeping younger selections of the
       class out of the issue stages, and reads as if a class popped at most every
       other clock.
     - Low
     - Text corrected. The architecture, section 5, names the room flag for an older
       service selected three clocks earlier, and says that pops of one list, not of
       one class, are two clocks apart.
     - None.

7. Admission Pipeline Review
============================

The admission decision takes seven clocks since one prepare stage was added
(architecture, section 9.2). It was reviewed against the interface specification,
sections 4.2 to 4.10, and the architecture, section 9, by working requests, releases,
quarantines and flushes of one queue or group through every clock of the pipeline.

The charges of both lanes reach every later decision exactly. A request reads the sums
one clock after it arrives, the sums then hold every decision made four or more clocks
before the read, and the eight decision clocks in between are forwarded: four history
ages at clock 2, one at clock 3, the previous pair at clock 4 and the prepared outcomes
of the pairs decided in clocks 4 and 5. The RAMs return the old word on a read of the
word being written, so no charge is counted twice. Quarantine changes, group usage, node
credits and releases reach decisions at the clocks of the architecture's table in
section 9.3. XOFF follows a charge nine clocks after its request and a release six
clocks after it, which is within the interface's 16 clocks of the last beat. By that
table a flush returns the whole charge from three clocks after the quarantine, so the
required eight clocks hold with margin. Counter events and marks come from the same
verdict as the result, and all control state is reset.

The unit test ``adm`` covers these cases in five phases: "depth step" (one queue from
both pipes in every clock, an ECN step of one buffer and the reserved minimum crossed on
either lane behind a full pipeline), "headroom step" (the last packet that fits one
group's headroom on either lane), "quarantine toggle" (a change every two to six clocks
under load), "flush distance" (a flush eight clocks after the quarantine returns every
buffer) and "XOFF timing". The top-level tests ``admission``, ``ecn_rate``,
``top_headroom_xoff``, ``top_headroom_release_order``, ``top_lossless_many_queues``,
``counters`` and ``uc2_incast`` pass on the reviewed RTL in build S with seed 1. The
findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Case
     - Failing case
     - Severity
     - Status
     - Coverage
   * - AP-1
     - Both pipes end an admitted packet in every clock while the enqueue takes none.
       ``enq_ready_o`` is high with 16 of the 32 FIFO entries free, and the results of
       the requests of that clock and the seven before it are still to come, so the FIFO
       fills to exactly 32. With six clocks of latency it filled to 30. Nothing ties
       ``EnqReadyRoom`` to the admission latency, so one more stage would overflow it.
     - Low
     - Fixed. ``AdmLatency`` (7) in ``ctm_adm_pkg`` gives the clocks from a request to
       its result, and ``ctm_adm`` asserts it for both lanes. ``ctm_qm_enq`` derives
       the room as ``NumPipes x (AdmLatency + 1)``, still 16, and fails to elaborate
       when the room exceeds the FIFO depth.
     - Unit test ``qm_enq``, phase "enqueue room" (the FIFO fills to exactly 32 with
       no node offered). Assertions ``adm_fixed_latency`` and
       ``enq_fifo_no_overflow`` in every top-level test.
   * - AP-2
     - The DR-6 coverage gives XOFF 8 clocks after the first headroom charge, a figure
       of the six-clock pipeline. The decision is now one clock later and group usage is
       charged from the registered charge one clock after it.
     - Low
     - Fixed in the text. The DR-6 row gives the present figure, 10 clocks.
     - Top-level test ``top_headroom_xoff`` in build S, seed 1 (XOFF 10 clocks after
       the last beat of the first headroom charge). Unit test ``adm``, phase "XOFF
       timing" (9 clocks from the request).
   * - AP-3
     - The architecture, section 9.1, says the charge words can miss the charges of the
       last eight clocks. Its table in section 9.3 gives charges of requests with
       ``t <= e - 9``, so a release misses the requests of nine clocks.
     - Low
     - Fixed in the text. Section 9.1 says nine.
     - Unit test ``adm`` (every release split compared with the model).
   * - AP-4
     - The unit testbench takes every timing figure from the architecture's table, and
       its constants were changed in the commit that added the stage, so the bench
       accepts any latency. No phase checked the interface's 16-clock bound on XOFF.
       The model's comment still gives the former figures (quarantine changes up to
       ``t + 4``, charges up to ``t - 8``, group releases up to ``t``).
     - Low
     - Fixed for XOFF by the phase "XOFF timing", which checks 9 and 6 clocks against
       15 (16 from the last beat, which precedes the request or release by at least
       one clock). The comment is open.
     - Unit test ``adm``, phase "XOFF timing".
   * - AP-5
     - The stage was added for timing, but ``make synth`` last ran on a tree without it,
       so the stage estimate (about two 32-bit adder delays) and the ``ctm_adm`` path in
       the known issues belong to the former pipeline. By reading, the release lane's
       read-modify-write clock subtracts, compares and adds counter-width values and
       then encodes SECDED, which is above that estimate.
     - Low
     - Open. ``make synth`` is to be run on the present RTL.
     - None.

8. Shaper Charge Plan Review
============================

The plan to charge class and port shapers at issue (SV-4) reserves ``R = h + 32 *
WireOverhead`` bytes at each selection, returns ``R`` less the consumption at the
response, and holds a shaper while its recent selections are not yet in its count
(interface specification, section 5.4, and architecture, section 5.2). It was reviewed
against the rate target (1 to 100 Gb/s within 1 % over 10^6 clocks), the MAC bound of a
100 Gb/s port shaper, DWRR shares and the pause cap. The pause cap and the MAC bound
hold, because the reservation uses the deficit handed after the cap and the count still
charges every wire byte in the long run. The cases were worked by hand, and each was then
checked against the RTL and the ``sch`` unit test. They are listed in the following table
with the fixes made before the RTL, together with one case found while testing them.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Case
     - Failing case
     - Severity
     - Status
     - Coverage
   * - SR4-1
     - With both ports of a pipe backlogged, a port is selected every other clock, so a
       slow shaper held for four clocks is selected every sixth clock, 14.0 wire bytes
       per clock (43.0 Gb/s) with one 64-byte frame per service, against slow rates up to
       16 bytes per clock (49.15 Gb/s). A port shaper at 45 Gb/s with 64-byte frames
       offered at 46 Gb/s over its 4,096 queues carries 43.0 Gb/s until each queue holds
       two packets, about 44.3 Gb/s over the first 10^6 clocks.
     - Medium
     - Fixed in the plan. The sixth clock does not arise in the RTL, because the port
       choice takes the port not chosen last. The window limit was made three bands
       anyway, one selection below 2^19 rate units, two below 2^20 and three above, which
       also covers services that find their queue empty.
     - Unit test ``sch``, port at 45 Gb/s with one-packet services from 180 queues
       beside a backlogged port, from the first packet: -0.001 % over 10^6 clocks. The
       single-selection window gave the same result. A second phase keeps the other port
       ready in every clock and leaves one service in four with nothing to take (48-byte
       quantum, 64-byte frames): -0.017 % over 10^6 clocks, and -14.0 % with the
       single-selection window (mutant M56).
   * - SR4-2
     - A class below its shaper rate is held by its count after every selection whose
       ``R`` exceeds the count, and a held class gets no weight at a refill. A at 60 Gb/s
       carries 9,216-byte frames, one per queue, with a quantum of 32,768, so each
       service reserves 33,344 bytes against a count of at most 16,384 and consumes
       9,236. Beside an unshaped class B of equal weight, A is held about 5 % of the time
       and receives about 95 % of B's grants against 1:1 within 2 %.
     - Medium
     - Fixed. Each class bucket keeps the sum of its reservations in flight, and a refill
       withholds the weight only while the count plus that sum is negative.
     - Unit test ``sch``, that case under a 100 Gb/s port: shares 0.497 and 0.503 over
       10^6 clocks. Without the sum the shares were 0.452 and 0.548.
   * - SR4-3
     - A class held only by its window delays the refill while its balance is positive.
       With a slow class A at its burst and several queues backlogged, and B's balance
       spent, the port starts nothing in four of every five clocks (51.6 Gb/s with
       64-byte frames) until A's count falls below zero or its balance is spent.
     - Medium
     - Fixed. A class held only by its window does not delay the refill and still
       receives its weight.
     - Unit test ``sch``, a 20 Gb/s class of one-packet services beside an unshaped
       class of 1,500-byte frames that spends its weight in one service. The unshaped
       class starts 0.265 services per clock against 0.280 alone, while the shaped class
       takes 0.078. With the window delaying the refill it started 0.207.
   * - SR4-4
     - The overshoot bound assumes that ``R`` covers the consumption, but corrections are
       not in ``R``. A 32-packet service that uses its whole deficit and ends after the
       257-byte packets of a node whose 65-byte packets go to the next service returns
       about +32 bytes per 257-byte packet after its response.
     - Low
     - Fixed in the text. The bounds in the interface specification, section 5.4, add
       the corrections still to come.
     - None.
   * - SR4-5
     - The order of the clip to the burst and the other changes of a clock is not given.
       If the clip replaces the sum, a reservation landing one clock after a return lifted
       the count above the burst is lost. The first selection that sees a reservation is
       not given either, so the window length cannot be checked.
     - Low
     - Fixed. The interface specification, section 5.4, gives the update as ``T' =
       min(T, burst) + (T < burst ? rate : 0) - reserved + returned - corrections`` and
       states that the selection of clock ``s + 5`` is the first to see a reservation of
       clock ``s``. The RTL adds the events to the limited count.
     - Assertions ``sch_window_meets_issue`` and ``arb_window_within_limit``.
   * - SR4-6
     - A negative handed deficit gives a negative ``R``, which raises the count during
       the service's flight. A queue with a quantum of 256 whose corrections left it at
       -1,024 is handed -768, removes nothing and reserves -128 bytes.
     - Low
     - Not present in the RTL, which hands zero for a deficit of zero or less, so ``R``
       is at least 32 * WireOverhead. The interface specification, section 5.4, now says
       so.
     - Assertion ``shaper_reserve_covers_charge`` (``R`` at least the charge).
   * - SR4-7
     - Found while testing SR4-3. With SR4-2 and SR4-3 fixed, a 20 Gb/s class of
       one-packet services beside a class that starts a refill after every service is
       not held at most refills, gains 1,024 bytes at each and spends 80 per service. Its
       24-bit balance wrapped after about 20,000 clocks, and the class then lost 41 % of
       its rate over 10^5 clocks.
     - High
     - Fixed. A class gains weight at a refill only while its balance is below 32,768
       bytes. Assertion ``arb_balance_bounded`` checks that no balance comes near the end
       of its range.
     - Unit test ``sch``, the SR4-3 phase: the shaped class carries its rate within
       0.006 %, and the SR4-2 shares stay at 0.497 and 0.503.

9. Read Burst Review
====================

The plan for read bursts over several packets of one node in build D (architecture,
section 8.4, and interface specification, sections 3 and 9.1) was reviewed before its
RTL was written. The cases were worked under the memory model's beat interleave, in
which a read burst holds its slot until its last beat while the beats of up to 16 bursts
share the channel. Cases RB-9 to RB-17 were found afterwards by reading the RTL of the
open bursts of section 8.4, and only the unit benches named below were run for them. The
findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Coverage
   * - RB-1
     - Sharing bursts over packets of several buffers removes the headroom at 257 bytes.
       A 41-beat burst is held about 524 clocks under the interleave, and the pipe would
       need about 340 buffers in flight against 256. At 1,500 bytes the rate drops too.
     - High
     - Fixed. A record joins a burst only when it and every record already in the burst
       cover one buffer each, which holds for packets of up to 240 bytes. Packets of 257
       bytes and more are read exactly as before, and the one-packet figures of section
       8.2 of the architecture stand.
     - Unit tests ``rd`` and ``rd_d`` (every AR is matched against its records, and a
       record of two or more buffers never shares one). ``make perf`` in build D, seed 1:
       99.70 to 99.81 Gb/s per port at 257 bytes, 99.92 to 100.02 at 1,500 and 99.60
       to 99.89 at 9,216 (seeds 1 to 3).
   * - RB-2
     - The 64-byte bound of 84.8 % counts slots and beats only. Under the interleave a
       19-beat read is held 398 to 414 clocks, an 11-beat read about 375 and a 3-beat
       write 46 to 50. A buffer then lives about 366 clocks, a pipe holds about 238
       buffers in flight and about 40 in granted ARs, so the in-flight limit of 256 and
       the 512 reorder slots bind, and the reorder buffer is full in about 43 % of clocks.
     - Medium
     - Fixed in the text. The bound is about 73 Gb/s per port with 256 in flight and 512
       slots. With 1,024 slots it would be about 79 Gb/s, at about 1.1 Mbit more per
       pipe, which was not taken. A limit of two or four packets gives 69.9 or 67.4 %,
       so the limit stays at three.
     - ``uc1_64`` and ``uc1_65`` in build D with ``+long +perf_check +rd_stats``
       (``make perf``): 64.34 to 64.80 and 65.22 to 65.90 Gb/s per port, 88 to 90 % of
       the bound. About 184 buffers are in flight on average and the reorder buffer is
       full in at most 286 clocks, so neither binds. The channels hold 16 bursts in 50
       to 75 % of clocks, and a burst carries about 1.9 packets, not the 2.67 of a full
       node that the bound assumes (verification plan, section 8).
   * - RB-3
     - The open burst was closed only when the next record was allocated. A complete
       burst then waits behind a record whose channel queue is full or behind a full
       reorder buffer, and the hold did not run while a record waited.
     - Medium
     - Fixed, then replaced. The open burst closed in the first clock in which the head
       of the data FIFO was a record that did not join, whether or not that record could
       be allocated, because the burst's queue entry was reserved at its first buffer.
       The open bursts of section 8.4 of the architecture replaced that rule (case
       RB-11). A burst whose next record belongs to another node now leaves after its
       hold of ``ReadBurstHold`` clocks, and a record of its own node that does not join
       ends it at once (case RB-9). The hold counts clocks in which no buffer joins.
     - Unit tests ``rd`` and ``rd_d``, blocked close phase (the AR leaves within
       ``ReadBurstHold`` + 4 clocks of the next record while the other channel's queue
       is full, a bound of four clocks before the open bursts) and full reorder buffer
       phase (the burst leaves after the hold, without the record that waits).
   * - RB-4
     - Memories usually report an error for the whole transaction, on every beat. An
       error on a shared burst then marks up to three packets, against use case 4.
     - Medium
     - Accepted and specified. An error on a beat errors the packet whose bytes it
       carries, so an error on every beat of a shared burst errors each of its packets.
       Use case 4 is met for an error on the beats of one packet, and the whole-burst
       case is listed in the known issues.
     - Unit tests ``rd`` and ``rd_d``, error phases. Top-level tests ``slverr`` (first
       beat) and ``slverr_burst`` (every beat) in build D.
   * - RB-5
     - A shared burst reads beats that were never written. An external memory with
       uninitialized check bits can answer them with errors of its own.
     - Medium
     - Fixed. The interface specification requires buffer memory that is initialized or
       that reports read errors per beat without other effect, and the ReadBurst
       register sets the packets per burst (1 to 3 in build D, reset 3, read-only 1 in
       build S). The register is shadowed and taken when a burst opens.
     - Unit tests ``rd`` and ``rd_d``, sharing off phase (every AR covers one record),
       and ``csr`` (register map).
   * - RB-6
     - Tag 0 is reused after reset, so a beat of a burst from before the reset would be
       taken as data of a new burst.
     - Low
     - Specified. No beat of a burst issued before a reset may return after ``rst_ni``
       rises, which ``partner_rst_no`` provides by holding the memory in reset.
     - Unit tests ``rd`` and ``rd_d``, reset in a burst phase (the memory model drops its
       bursts in reset).
   * - RB-7
     - RLAST was checked on kept beats only, so an early RLAST on a dropped beat would
       go unnoticed.
     - Low
     - Fixed. Every taken beat that matches a table entry advances the entry's count and
       is checked for RLAST (assertion ``chan_r_last``).
     - Not covered by a test. The assertion stops the simulation, and no bench runs a
       phase that expects it to fire.
   * - RB-8
     - Found after the change by the top-level channel checker in build D (``uc1_mix``,
       ``stall``, ``node_boundary`` and 17 other tests). The part of a longer packet
       that fills one buffer of a new node is a record of one buffer, so it opened or
       joined a shared burst with the next packet, against the interface specification,
       section 3.
     - Medium
     - Fixed. A record carries whether it is a whole packet, and only whole packets of one
       buffer open a burst that others may join or join one.
     - Unit test ``rd_d``, shared phase, whose node runs hold such parts in one record of
       ten; the bench failed on the RTL before the fix. Top-level tests in build D.
   * - RB-9
     - A burst that could no longer grow waited its full hold of ``ReadBurstHold`` clocks:
       a one-buffer packet followed in its node by a packet of two or more buffers or by a
       packet that skips a slot, a record that frees its node, and the tail node of a
       queue that drains, which gets a release record. Such an AR left 48 clocks late, and
       because the reorder buffer drains in slot order, the later lines of both ports of
       the pipe waited with it. In ``uc1_mix`` about three in five small packets are
       followed in their node by a larger one.
     - Medium
     - Fixed for data records. A record of the node that does not join an open burst
       ends it, and a record that carries ``free_node`` ends the burst it opens or joins
       (the allocator's record now carries the flag). Open for release records, which
       do not enter the allocator, so the burst over the tail node of a queue that
       drains still leaves after its hold. Ending it there would cost a second 16-way
       node compare at the intake.
     - Unit test ``rd_d``, passed burst phase, four rounds: both bursts of a one-buffer
       packet and a three-buffer packet behind it leave within 7 clocks of the last
       record, the burst before a skipped slot within 5, and a shared burst whose
       second packet frees its node within 5 (bound 10 clocks each). On a copy of the
       RTL without the change the phase failed, with both bursts 49 clocks after the
       last record. The bench expects no join behind a record that frees its node.
       Top-level ``uc1_mix`` was not run after the change.
   * - RB-10
     - The hold adds latency at low load. A lone one-buffer packet waits 48 clocks
       before its AR (4 under the earlier rule), about 125 ns at 384 MHz, and while its
       slot is the oldest in the reorder buffer the lines of both ports of its pipe wait
       behind it. ``uc1_mix`` with one queue drained in 718 to 913 clocks against the
       limit of 1,000.
     - Medium
     - Open. The cost is stated in section 8.4 of the architecture. Ending the hold when
       the burst's slot is the oldest in the reorder buffer was not done, and RB-9
       removes the wait only for bursts whose node sees a later record.
     - None. No low-load latency test exists, so the wait itself is not checked (known
       issues).
   * - RB-11
     - The open bursts undid the fix of RB-3. The blocked close phase measures 49 clocks
       from the next record to the AR, and its bound, with that of the gap phase, was
       moved from 4 clocks to ``ReadBurstHold`` + 4 while the RB-3 row still gave the
       old fix.
     - Low
     - Accepted and recorded. A burst whose successor is a record of another node now
       leaves after its hold, because a later record of its node may still join it, and
       its queue room stays reserved meanwhile. The RB-3 row is amended.
     - Unit tests ``rd`` and ``rd_d``, blocked close phase, bound ``ReadBurstHold`` + 4
       clocks (49 clocks in ``rd_d``, 0 in ``rd``).
   * - RB-12
     - The allocation clock has long paths. The choice of the burst to evict is a
       serial search over 16 hold counts, and it feeds the pushed entry, the free entry,
       the allocation and the pops of the reorder buffer and the data FIFO. The node
       compare against 16 entries, the due choice, the channel room count and the 16:1
       multiplexer of the 86-bit entry to 16 channel queues sit in the same clock. The
       open bursts add about 10,600 bits of state per pipe.
     - Medium
     - Open. The path was not timed, because synthesis was not run after the change.
       The fixes of RB-9, RB-13 and RB-16 lengthen it further (the passing-record
       compare, the room test in the eviction and the round-robin due choice). Choosing
       the evicted and due entries one clock ahead from registered state is the
       intended remedy and was not made.
     - None. ``make synth`` was not run.
   * - RB-13
     - An eviction fired while the waiting record could not be allocated, because its
       channel queue or the reorder buffer had no room. With every entry open it pushed
       one joinable burst early in every clock the record waited, for no gain.
     - Low
     - Fixed. The eviction waits on the record's channel room and on the reorder
       buffer's allocation ready.
     - Unit test ``rd_d``, blocked record phase: 16 open bursts and a record for a full
       channel queue, and no AR in the 20 clocks that follow (none seen). On a copy of
       the RTL without the fix one burst left in that window and the phase failed.
   * - RB-14
     - With many active queues every record waits in an entry. In ``spread_64`` nearly
       every record opens a burst that no record joins, which holds a reorder slot and
       its queue room until a new record needs the entry.
     - Low
     - Open. ``spread_64`` was measured with the open bursts before the changes of
       RB-9, RB-13 and RB-16 (48.28 to 48.58 Gb/s per port, seeds 1 and 2, 63 % of the
       bursts evicted, 10.8 entries open on average, architecture section 8.3). Its
       latency and reorder occupancy were not compared with one open burst, and seed 3
       was not run.
     - ``spread_64`` in build D (``make perf``), seeds 1 and 2 only.
   * - RB-15
     - The sizing of the hold and of the entry count is not supported. Section 8.4
       sizes the hold by the operation round trip, but in ``uc1_64`` a queue takes one
       operation about every 89 clocks, longer than the hold, and 4.8 of the 16 entries
       are open on average there.
     - Medium
     - Open. ``ReadBurstHold`` and ``OpenBursts`` were not swept, so 48 clocks and 16
       entries are not shown to be the best choice. The sweep over holds of 16, 32, 48
       and 64 clocks and 8 or 16 entries on ``uc1_64``, ``uc1_65``, ``uc1_mix`` and
       ``spread_64`` was not run.
     - None.
   * - RB-16
     - The slot of a buffer behind a record end whose next record lies apart was
       proven nowhere: the formal harness gives the records of a burst consecutive
       slots, and the error phases use records back to back. No check bounded the life
       of an open burst. A due burst could also wait without limit, since due bursts
       left lowest entry first and a burst that reopens every clock in a low entry
       would always win.
     - Medium
     - Fixed in part. Due bursts leave in turn by a round-robin pointer, and the
       assertion ``rd_burst_leaves`` checks that an open burst leaves within
       ``ReadBurstHold`` + ``OpenBursts`` clocks of its last buffer. Open: the formal
       harness still uses consecutive slots, and neither a cover of a record end's slot
       wrapping past 511 nor a reset phase with interleaved nodes open was added.
     - Unit test ``rd_d``, joined error phase: two nodes interleaved record by record,
       with SLVERR or DECERR on a kept beat of the second and of the third record of a
       burst over records apart, and on every beat of the second. Each case logs one
       read error, and only the lines of that packet's buffer carry the error flag.
       ``rd_burst_leaves`` held in both unit benches.
   * - RB-17
     - The documents no longer matched the RTL: section 8.3 of the architecture and the
       results gave the figures of one open burst, the formal document (section 4.2)
       said a record joins the open burst, section 5 of the architecture said the slots
       of a burst are consecutive, and this table had no row for the change.
     - Low
     - Fixed in the architecture (sections 5, 8.3 and 8.4), the formal document
       (section 4.2) and this table. Open: the README results and the known issue of
       the verification plan that gives about 1.9 packets per burst still give the
       figures of one open burst.
     - Not applicable.

10. Containment Changes Review
==============================

Three containment changes were reviewed against the ownership and ordering rules
(architecture, section 6) by reading the RTL and the specification: the repair of a
free-bitmap word with a double-bit error by the audit (interface specification, sections
11.2 and 11.5), the wait list behind a full quarantine table (section 9.3), and the scrub
skip of link entries that are taken and not yet written (section 9.2). Cases that meet on
one state were worked through them: a release that frees a table entry in the clock of a
new cause, a waiting queue whose quarantine has not yet taken effect, port flushes and
audits while queues wait, a full wait list, a bitmap error with frees, checks and marks
in flight or during an audit's mark or sweep phase, errors in two channels, and reset.
Those showed no fault. The findings are listed in the following table. CR-2 to CR-5 were
fixed in the RTL after the review, and CR-1 is given by the specification as the RTL
behaves. Each case has a unit test phase. The phases for CR-2 to CR-5 were also run on
the RTL before the fixes, with assertion failures not stopping the simulation, and each
of them failed there.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Case
     - Failing case
     - Severity
     - Status
     - Coverage
   * - CR-1
     - Two words W1 and W2 of one channel have double-bit errors, and both are found
       before an audit. W1 is held in the channel's repair register and W2 is refused.
       The rebuild sweep repairs W1 and empties the register, then reads W2's error at
       W2's step, loads it, and ends the rebuild in a new loss (code 10), so every node
       that sweep listed leaves FreeNodes. With W2 below W1 the rebuild completes and the
       first later free of a W2 node loses the channel again. Sections 11.2 and 11.5 of
       the interface specification disagree on this case.
     - Medium
     - The specification (section 11.5) now gives the RTL's outcome, as read from the
       RTL: the second word is repaired by the next audit, after one more loss of the
       channel. The RTL is unchanged.
     - Unit test ``bufm_repair``, two phases with the second word above and below the
       first. Each checks the losses (code 10 with the word's first node), the rebuild
       count, FreeNodes against the model after each audit, and the peeks of both words
       after the second audit.
   * - CR-2
     - A port flush offers a flush operation for queue Q while Q's pipe holds it back,
       and a cause for Q arrives and waits in the wait list. In the next clock the
       offer is withdrawn without a take, which breaks the handshake rule that the
       assertions ``quar_ctl_held0/1`` and ``deq_ctl_stable`` check. No state is
       corrupted. The same pattern existed for a new table entry.
     - Low
     - Fixed. An offer of the flush engine stays until the pipe takes it, and only an
       offer not yet made, or the skip of a queue, uses the hold of the queue
       (assertions ``flush_offer_held0/1``).
     - Unit test ``ras``, held offers phase: a cause for the queue of a held flush op
       and of a held release op of a port flush, each taking an entry, and of a held
       flush op with the table full, which waits. The bench checks in every clock that
       an op shown and not taken stays unchanged. On the RTL before the fix all three
       ops were withdrawn.
   * - CR-3
     - A bitmap word with a double-bit error answers every scrub peek with all nodes
       used, so until the audit repairs it the link walker decodes entries of fresh and
       free nodes that were never written, logs false check-bit events and writes back
       corrected garbage into free entries.
     - Low
     - Fixed. The peek answer carries an error flag and shows no node used, and the
       link walker skips the word for the round (cover point
       ``scrub_bitmap_error_skip``, no assertion).
     - Unit tests ``ras`` (a scrub round over three words that answer with the error
       flag and every node used, none of whose nodes may be read) and ``bufm_repair``
       (peeks of each broken word). Both failed on the RTL before the fix, where the
       benches tied the missing flag low. The planned top-level test was not written.
   * - CR-4
     - With word W broken, a stray duplicate free of node N, which is linked to queue Y,
       is refused with code 2 but remembered as freed. The audit walk marks N, and the
       repair writes N free because a remembered free outranks a mark, so N is both
       linked and free. This needs a second fault (the stray free) first.
     - Low
     - Fixed. A loud mark of a node remembered as freed reports a conflict and clears
       the remembered free, so the repair keeps the node used and the audit quarantines
       the queue that reached it, as for a double free of a linked node in a good word
       (assertion ``repair_conflict_used``).
     - Unit test ``bufm_repair``, stray free phase: stray frees of two held nodes of the
       broken word, one before the audit and one after its start, then their marks.
       Both conflicts must be reported, FreeNodes must equal the nodes not held after
       the sweep, and no held node may be handed out when every free node is taken. On
       the RTL before the fix no conflict was reported, FreeNodes was two high and a
       held node was allocated.
   * - CR-5
     - An audit conflict for queue X that arrives in the clock after a QuarRelease write,
       or while the action queue is full, is dropped and counted as lost, so X is not
       quarantined until the next audit. This predates the wait list.
     - Low
     - Fixed. Conflicts wait in a four-entry queue in front of the action queue, and
       only a conflict that finds it full is counted as lost (assertion
       ``quar_conflict_kept``).
     - Unit test ``ras``, held conflicts phase: a conflict in the clock after a
       QuarRelease write, and one while the pipes take no op and eight quarantines fill
       the action queue. Both queues must be quarantined and LostEvents must not rise.
       On the RTL before the fix both conflicts were lost.

11. Port Credit and Write Error Review
======================================

The byte-based port credit rule (interface specification, sections 2.3 and 5.3) and the
write-error bits that replace the write-error table (section 6) were reviewed from their
plans and against the RTL of the scheduler, egress and the write path. The findings are
listed in the following table. CR-P1 and CR-P2 were fixed in the RTL after the review,
and the unit phase of each was also run on the RTL before its fix, where it failed. The
write-error findings are open and are carried in the known issues of the verification
plan.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Case
     - Failing case
     - Severity
     - Status
     - Coverage
   * - CR-P1
     - A packet cut short at egress, because its chain broke after its first record
       (a double-bit error in a link entry, for example), returned its correction from
       its nominal length ``cells * 256 - 16``, while the frame sent was shorter. The
       port balance kept the difference for good, 2,048 bytes for a 4,000-byte packet
       broken after its first node, so two such packets were enough to stop a port with
       PortCredit 50 (3,200 bytes) for good.
     - High
     - Fixed. Egress gives a cut-short packet the length it framed, 128 bytes for each
       line sent less the 16 of the header, on its last beat. The correction uses that
       length for both the port balance and the deficit of the queue, so a queue is
       charged the bytes it sent. A MAC counts the bytes it received for a frame that
       ends with the error bit set (interface specification, section 2.3).
     - Unit test ``egr``: the correction of every cut-short packet of the random phases
       is checked against the bytes the bench received for it. On the RTL before the fix
       the run failed with 94 mismatches. No top-level test breaks a chain with
       PortCredit nonzero and a sink that pulses from the bytes it receives.
   * - CR-P2
     - PortCredit written from nonzero to zero and back with traffic left a lasting
       offset, because consumption, corrections and pulses were counted only while
       PortCredit was nonzero. The consumption in the balance at the write of zero
       stayed there, and after the MAC had drained, a write of the old value found the
       balance at its limit with no pulse to come, so the port was never served again.
       Written nonzero while the MAC still held frames sent with PortCredit zero, the
       pulses of those frames took the balance below the bytes in use, and the MAC could
       be sent that much beyond its bound.
     - High
     - Fixed. The balance counts reservations, consumption, corrections and pulses
       whatever PortCredit holds, and PortCredit is used only by the gate. The balance
       saturates at the ends of its 24-bit range for a MAC that never pulses, and
       assertion ``arb_port_balance_bounded`` checks that it does not saturate while
       PortCredit is nonzero. Interface specification, section 5.3 gives the effect of a
       PortCredit write.
     - Unit test ``sch``, PortCredit write phase with PortCredit 20 and a MAC draining 16
       bytes per clock: a write of 0 with a backlog waiting, a write of 20 once the MAC
       has drained, then a write of 20 while the MAC holds about 300,000 bytes sent with
       PortCredit 0. Every frame must be served, the idle balance must equal the bytes
       the MAC has not returned, and no frame may reach the MAC while it holds more
       than the bound. On the RTL before the fix the port stopped with 200 frames
       waiting, and a frame reached the MAC while it held 458,570 bytes against a bound
       of 134,656.
   * - CR-P3
     - The MAC model of the ``sch`` unit bench returns pulses from the lengths the bench
       itself sent, so it cannot show a difference between what egress reports and what
       a MAC receives.
     - Low
     - Fixed in the testbench. The top-level MAC model returns one pulse per 64 wire
       bytes it has drained, carrying the rest, and so does the egress sink of the other
       top-level tests.
     - Top-level test ``mac_credit`` in builds S and D.
   * - WE-P1
     - Each copy of the write-error bits holds one 13-bit word per node in register-file
       tiles 64 bits wide, so build D places 256 tiles in each of 48 banks (12,288
       tiles, about 3.4 mm2) for 20.4 Mbit of data.
     - Medium
     - Open. Four nodes per 64-bit row, written with the tile's write mask, would need
       3,072 tiles. The RAM wrappers have no mask port yet.
     - None. The tile count is worked out from the tile picker and has not been
       synthesized.
   * - WE-P2
     - A packet with a failed write holds every commit for about seven clocks while its
       bit is set. If one of sixteen channels fails every write, about 6 % of 64-byte
       packets hold commits, and commits fall to about 1.0 packets per clock against the
       1.55 of line rate, so every pipe is held back by one failed channel.
     - Medium
     - Open. The set could start when the packet's last response returns, with a commit
       held only while its own set is unfinished.
     - None. No test runs a failed channel at line rate.
   * - WE-P3
     - The master copy of the write-error bits serves only the read of a set, which is
       rare, so a third of the storage could be saved by reading an egress copy.
     - Low
     - Open. The egress lookup would then wait one clock for each set of its pipe.
     - None.

12. Egress Flush Review
=======================

The rule by which the egress takes the first line of a packet in the flush clock of the
packet before (architecture, section 5) was reviewed from its plan and the requirements
alone, with the cases worked step by step. The first plan took only the first line of a
packet of more than one line there. The findings are listed in the following table.
EF-2 changed the RTL, and EF-1 and EF-3 were checked against the RTL, which already met
them. On the RTL before the change the unit phases at 129, 257 and 1,500 bytes, 129 and
64 bytes in turn, and 257, 64 and 64 bytes in turn failed, and those at 64 and 113 bytes
passed.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Case
     - Failing case
     - Severity
     - Status
     - Coverage
   * - EF-1
     - Packet A sends its flush beat in the clock in which the first line of packet B,
       of another queue and port, loads the packet fields. If A's length correction and
       admission release were made from those fields after its last beat leaves, they
       would carry B's queue, port and counts.
     - High
     - Not a fault of the RTL. Every beat in the output buffer carries its own packet's
       queue, port, buffer count, charge and length, and the returns are made from the
       beat that leaves. The plan now says so.
     - ``make unit T=egr``, whose random phases check every correction and release
       against the bench's model with mixed lengths and ``tready`` low at random.
   * - EF-2
     - A one-line packet after a packet with a flush was not taken in the flush clock,
       so 129 and 64-byte frames in turn took 4 clocks for 233 wire bytes, 112 % of
       the egress with both ports at line rate.
     - Medium
     - Fixed. A one-line packet is also taken in the flush clock (architecture,
       section 5).
     - ``make unit T=egr``, 129 and 64 bytes and 257, 64 and 64 bytes in turn.
   * - EF-3
     - B's poison bit might not be known when its first line is taken in A's flush
       clock, so B could leave without its error EOP.
     - Medium
     - Not a fault of the RTL. The bit is read when B's first record enters the record
       stage and is held with the record before any line of B is taken, as for packets
       that follow one without a flush.
     - ``make unit T=egr``, poisoned packets among mixed lengths.
   * - EF-4
     - The flush rule as written covered the only line of a one-line packet, which would
       give 64-byte frames two clocks.
     - Low
     - Text fixed (architecture, section 5).
     - ``make unit T=egr``, 64 bytes.
   * - EF-5
     - The clock count ``max(lines, beats)`` equals the line count, and it missed the
       clock that a release or marker record between packets takes.
     - Low
     - Text fixed (architecture, section 5).
     - None for the record clock. It is read from the RTL and not measured.
   * - EF-6
     - The worst load of the table (113 bytes) was not measured.
     - Low
     - Fixed. The unit bench measures 113 and 129 bytes.
     - ``make unit T=egr``.
   * - EF-7
     - The plan did not say which lines the flush clock takes, what they load, or that
       the take waits for room in the output buffer and the release queue.
     - Low
     - Text fixed.
     - ``make unit T=egr``, random phases with ``tready`` and free ready low at random.
