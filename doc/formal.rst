==================================
Cradock-TM Formal Verification
==================================

1. Proofs
=========

Three harnesses carry formal proofs run by SymbiYosys. The free-node manager
(``ctm_bufm``) must conserve nodes. The reorder buffer of the read path (``ctm_rd_rob``)
must return every buffer's data in allocation order. The read channels
(``ctm_rd_chan``) in front of the reorder buffer must keep exactly the beats of the
packets that a shared read burst carries, each in its own slot. Each proof runs on a
small configuration of the unchanged RTL, read through ``read_slang`` with
``SYNTHESIS`` defined. A harness module instantiates the units, drives every input from
free variables that obey the input contract, and states the properties as clocked
assertions of one expression each. The same harness runs in Verilator under random
stimulus, where the properties with temporal structure are also written as concurrent
SVA.

The proofs and their results are listed in the following table. The times were
measured in one run of ``make formal`` (``scripts/formal.sh``) on an eight-core machine
shared with other jobs, four runs at a time, on the RTL of commit ``10bbcae``, which has
one link-memory stack port. With the two stack ports of the present RTL, the
``ctm_bufm`` tasks at depth 22 took 1,673 s (``link``) and 1,141 s (``local``), one task
at a time on a shared machine, and the depth-20 tasks were not timed alone. The
last three rows are the unbounded attempts of section 2.6, which are not tasks of
``make formal``. The whole run took 360 s of wall time, within the aim of ten minutes
on eight cores.

===============================  ==========  ==============  ===========  =========  =======  =======
Proof (task)                     Unit        Engine          Mode         Depth      Time     Result
===============================  ==========  ==============  ===========  =========  =======  =======
``bufm_conserve_link``           ctm_bufm    abc bmc3        bounded      20         244 s    PASS
``bufm_conserve_local``          ctm_bufm    abc bmc3        bounded      20         255 s    PASS
``bufm_conserve_race``           ctm_bufm    smtbmc yices    bounded      12         9 s      PASS
``bufm_conserve_cover``          ctm_bufm    smtbmc yices    cover        20         212 s    PASS
``bufm_conserve_local_cover``    ctm_bufm    smtbmc yices    cover        20         219 s    PASS
``rd_rob_order_prove``           ctm_rd_rob  smtbmc yices    k-induction  k = 3      45 s     PASS
``rd_rob_order_cover``           ctm_rd_rob  smtbmc yices    cover        24         6 s      PASS
``rd_rob_burst_prove``           rd_chan,    smtbmc          k-induction  k = 2      147 s    PASS
                                 rd_rob      bitwuzla
``rd_rob_burst_cover``           rd_chan,    smtbmc yices    cover        20         57 s     PASS
                                 rd_rob
``bufm_conserve_local``, pdr     ctm_bufm    abc pdr         prove        unbounded  1,807 s  TIMEOUT
``bufm_conserve_local``, k-ind.  ctm_bufm    smtbmc yices    k-induction  k = 8      32 s     FAIL
``bufm_conserve_local``, k-ind.  ctm_bufm    smtbmc yices    k-induction  k = 6      228 s    FAIL
===============================  ==========  ==============  ===========  =========  =======  =======

On the RTL with the changes of section 2.7, ``make formal`` with ``FORMAL_ONLY=bufm``
ran the five ``ctm_bufm`` tasks and the harness simulation two at a time on the shared
machine, and all six passed: ``bufm_conserve_link`` in 621 s, ``bufm_conserve_local``
in 695 s, ``bufm_conserve_race`` in 30 s, ``bufm_conserve_cover`` in 462 s,
``bufm_conserve_local_cover`` in 511 s and ``sim_bufm`` in 221 s. The machine carried
other jobs, so these times are not comparable with those of the table.

The two read path proofs are unbounded. The free-node proof is bounded: it holds for
every input sequence of 20 clocks from reset, in both builds of the free stacks, and
says nothing past that depth. Within that depth the audit marks, sweeps and returns a
leaked node, and the on-chip stack fills, pops and is lost, but a link-memory refill,
the loss of a stack in link memory and the rebuild of a lost channel lie beyond it
(section 6) and are checked only in simulation (section 2.5). The simulation found a
free node kept out of a rebuild by a stray audit mark past that depth, which is fixed
(section 2.7).
``bufm_conserve_race`` checks every assertion at a shorter depth with the other engine.
No unbounded attempt closed, and an undecided or failed proof counts as a failure, so
the free-node proof stays bounded.

The bounded depth was 22 clocks on an earlier RTL of ``ctm_bufm``. On the present RTL
each further clock of depth takes two to three times as long as the one before. In one
run at depth 22 on the same shared machine, ``bufm_conserve_link`` passed after
2,014 s, ``bufm_conserve_local`` had finished step 19 after 467 s and step 20 after
1,209 s when it was stopped at 2,350 s, and ``bufm_conserve_cover`` at depth 23 passed
after 1,237 s. ``make formal`` must finish within ten minutes on eight
cores, so both tasks run to depth 20, and ``bufm_conserve_cover`` runs to depth 20
without the refill and loss covers, which are first reached at step 21.

2. Free-node conservation
=========================

2.1 Configuration
-----------------

The proof reads ``ctm_pkg`` and ``ctm_bufm_pkg`` with the constants of
``formal/sizes.txt`` replaced, and ``formal/ctm_cfg_pkg_formal.sv`` as the
configuration package. The copies are generated by ``scripts/formal.sh`` from the
packages in ``rtl/`` at every run. The sizes are compared with build S in the
following table.

======================  ===========  =========
Constant                Build S      Proof
======================  ===========  =========
Channels                16           2
Nodes per channel       512          4
Free cache entries      32           8
Spill mark              16           2
Refill mark             4            1
Ready list entries      4            2
Audit mark queue        8            2
Bitmap word             64 bits      2 bits
======================  ===========  =========

Two bitmap words per channel keep the word addressing, the read-modify-write
forwarding and the two-lane XOR copies in the proof, and the two-entry mark queue
overflows within the depth. The unit is proven in two builds of its free stacks. In
``bufm_conserve_local`` the on-chip stack holds every node of the channel, as in build
S, and link memory is never used. In ``bufm_conserve_link`` the unit has no on-chip
stack (``LocalDepth`` 0), so every spill and refill goes through link memory, as past
the on-chip stack in build D.

2.2 Environment
---------------

The harness ``ctm_bufm_formal`` drives the unit as listed in the following table.

========================  ========================================================
Input                     Driven by the harness
========================  ========================================================
``alloc_take_i``          Free choice, masked to the shown slots
``free_valid_i``          Free choice, masked by ``free_ready_o`` and never for a
                          leaked tracked node
``free_node_i``           Any node, so frees of allocated nodes, double frees and
                          frees of never-used nodes all occur
``chan_busy_i``           Free choice each clock
``lnk_req_ready_i``       Free choice on each stack port while that port's response
                          queue has room
``lnk_rsp_valid_i``       Free choice on each stack port while a read of that port is
                          outstanding
``lnk_rsp_i``             Next field read from an eight-entry abstract link memory
                          at acceptance, ``err_double`` free
``audit_start_i``         Free choice while no audit runs
``audit_mark_valid_i``    Free choice on all four ports, any node
``audit_sweep_i``         Free choice once the marks of the audit are complete
========================  ========================================================

The abstract link memory starts with arbitrary contents, applies a write at
acceptance and returns read responses in order, up to two outstanding, after any
delay. A free is offered only while ``free_ready_o`` is high. That is the same to the
unit as a sender that holds its free until ready, because ``free_ready_o`` is a
register.

The double-error flag of the on-chip stack's decoder is cut to a free variable
(``cutpoint``), so any pop may discard the channel's lists, while the stack RAM and
its SECDED code are kept. The harness keeps its own copy of each on-chip stack and
checks that every good pop returns the entry pushed at that position.

The audit follows the contract of the audit walk. An audit starts only while
``audit_busy_o`` is low. The tracked node, when it is held in the clock of the start,
must be marked in a later clock before the sweep may be requested, unless it is freed
or dropped first. Nodes taken after the start are marked by the unit itself. Marks of
any other node, free or not, may come at any time. A held tracked node may be dropped
by its holder at any clock, as a flush leaves the nodes behind a broken link. It is then
leaked, is never freed again, and must come back through the sweep.

2.3 Properties
--------------

One node, chosen freely at reset and held after, is followed through every place a
free node can be: the fresh region above the watermark, the cache, the on-chip stack,
a pop of it in flight, the stack in link memory (walked from the stack top for the
stack depth), the allocation checks in the bitmap pipeline, the ready list, the two
allocation slots and the sweep's return word. The harness also knows whether the
tracked node is held, leaked, or on its way through the free check. The properties
are listed in the following table.

==============================  ==========================================================
Assertion                       Statement
==============================  ==========================================================
``bufm_node_once``              The tracked node is in exactly one place, or in none
                                while its channel has lost its lists and not yet
                                listed it again
``bufm_take_unowned``           A node is never taken while held
``bufm_good_free_0``, ``_1``    A free of a held node is accepted
``bufm_bad_free_0``, ``_1``     A free of a node that is not allocated is refused with
                                ``ErrDoubleFree`` or ``ErrNodeRange`` and changes no
                                list
``bufm_check_never_fails``      No allocation check finds its node set
``bufm_inflight_counted``       Every channel's check count equals the checks in its
                                bitmap pipeline
``bufm_chan_listed``            Every channel's free count equals cache + on-chip stack
                                + pop in flight + link-memory stack + ready + checks +
                                fresh nodes, less the checks in flight on a lost channel
``bufm_free_total``             ``free_nodes_o`` equals the channel counts plus the
                                shown slots of the clock before
``bufm_slots_differ``           The two slots never show one node
``bufm_local_data``             A good pop of the on-chip stack returns the node pushed
                                at that position
==============================  ==========================================================

A tracked node that is held when the sweep reads its word and is not marked would be
returned while held, and ``bufm_node_once`` would count it twice. A leaked node that the
sweep misses stays leaked, and one that it returns twice is counted twice. The counts
and the single place of every node together make ``free_nodes_o`` equal to the number
of free nodes in every clock, including the clocks of a sweep.

The cover tasks reach the following, within the bounded depth: a stray free checked
after its node was taken at step 10, a double free in one clock at step 14, a leaked node
returned by the sweep at step 16, a spill to link memory at step 18, the tracked node on
the link-memory stack at step 19, and the loss of the on-chip stack at step 19. A
link-memory refill and the loss of a stack in link memory are first reached at step 21,
past the bounded depth, so the cover task leaves them out.

2.4 Take during a free's check
------------------------------

A shown node may be taken while a stray free of it is in the three-clock check
pipeline. The unit keeps the nodes taken in the last three clocks in its held list, so
such a free is refused with ``ErrDoubleFree``. Before that change
``bufm_conserve_race`` failed a ``bufm_bad_free`` assertion at step 9, with the take
unrestricted.

2.5 Simulation
--------------

``tb_bufm_formal`` runs six instances of the harness without the on-chip stack side by
side, each for 200,000 clocks from a random sequence of its own. Every run makes random
takes, frees of held nodes in random order, bad frees aimed mostly at the tracked node,
and link-memory errors after the first quarter. An audit marks every held node before
its sweep, and now and then the tracked node is dropped by its holder. The plain run
(seed 1) loses a stack with a chance of one in 400 per port and clock and starts an
audit every 2,000 clocks on average. The five stray runs (seeds 1 to 5) lose stacks four
times and audit ten times as often. They also send marks of nodes that are no longer
held, half of them of the tracked node, on each mark port with a chance of one in 16
per clock of the marking and sweeping phases, and a mark on every port in the reset
clock, as the environment of section 2.2 allows. A stray run passes only when at least
one rebuild step reads a free node whose mark is still queued. The results are given in
the following table, measured with two stack ports (``make formal``, ``sim_bufm``), with
no assertion failing in any run.

======  ======  ===========  ======  ======  ========  ======  ========  ===========  ==========
Run     Seed    Allocations  Audits  Stray   Returned  Losses  Rebuilds  Tracked      Rebuild
                                     marks                               node leaked  steps over
                                                                         and          a marked
                                                                         returned     free node
======  ======  ===========  ======  ======  ========  ======  ========  ===========  ==========
Plain   1       92,158       108     0       62        3       3         50           0
Stray   1       96,779       877     4,531   108       11      11        73           3
Stray   2       96,582       817     4,354   93        15      14        50           2
Stray   3       96,951       881     4,864   77        6       5         60           2
Stray   4       96,097       875     4,645   98        12      11        62           2
Stray   5       96,267       895     4,690   115       14      14        69           2
======  ======  ===========  ======  ======  ========  ======  ========  ===========  ==========

States after a rebuild, a refill, a loss or a second allocation lie past the proof depth
and are checked only in simulation.

2.6 Unbounded attempts
----------------------

Two unbounded proofs of ``bufm_conserve_local`` were tried at the sizes of section 2.1
with at most 30 minutes of solver time each, on a machine shared with other jobs.

``abc pdr`` (mode ``prove``) was stopped by the timeout after 1,807 s. It proved three
of the twelve assertions for every depth: ``bufm_slots_differ`` at frame 8,
``bufm_inflight_counted`` at frame 14 and ``bufm_local_data``, whose frames converged.
The other nine were still open when the frames reached 21, and each new frame took
longer than the one before.

k-induction with ``smtbmc yices`` passed its base case and failed the induction step
in every run, at depth 4 in the first run and at depth 8 in the four after it. The
first counterexample failed ``bufm_free_total`` from a start state in which a channel
counted seven free nodes of its four, and the registered list changes of ``ctm_bufm``
did not match the channel counts. Three helper assertions of one expression each were
then added in turn, and every run moved the counterexample on. They are listed in the
following table.

==========================  ===========================================================
Helper assertion            Statement
==========================  ===========================================================
``bufm_inv_total_delta``    The listed total changes from the clock before by exactly
                            the registered takes, gains, failed checks and losses
``bufm_inv_chan_bound``     No channel's lists, summed without wrapping, hold more than
                            its nodes (two more while it is lost, for the checks then
                            in flight), and every list count is within its size
``bufm_inv_no_link``        With an on-chip stack that holds a whole channel, there is
                            no link-memory request, refill or stack entry
==========================  ===========================================================

With all three, the last counterexample (32 s) fails ``bufm_inv_chan_bound``. A sweep
of channel 0 returns nodes that are already on its free lists, so its free count
reaches five of its four nodes. The start state's bitmap words disagree with the lists,
which no assertion on counts can exclude. The induction needs, for each of the eight
nodes, an invariant that ties its place in the lists to the XOR of the two bitmap
copies, their write forwarding over four clocks and the SECDED code of every replica.
The harness follows one tracked node and states no such invariant. The helper
assertions were not kept in the harness, because they were checked only to depth 8,
not to the depth of the bounded proof.

A second k-induction attempt wrote those per-node invariants. It ran
``bufm_conserve_local`` with ``smtbmc yices`` at depth 6 (five clocks of induction,
because a clocked assertion samples the clock before) on the RTL of commit
``10bbcae``, in which ``rtl/bufm`` last changed in ``3c38d52``. Helper assertions of
one expression each were added in turn over eighteen runs and about an hour of work,
each removing the counterexample of the run before. They are listed in the following
table. Every one held in the harness simulation of both builds (200,000 clocks, seed 1,
with one rebuild in the build without the on-chip stack), and the base case passed in
every run.

========================  ==============================================================
Helper assertion          Statement
========================  ==============================================================
``bufm_help_ram``         The two replicas of each bitmap copy are equal and hold good
                          SECDED codes. The true word is the XOR of both copies, each
                          taken from the write of this clock when it has one.
``bufm_help_chan``        List bounds of every channel (cache, fresh mark, ready list
                          and checks, on-chip stack), one check per pipeline stage, a
                          lost channel with its fresh mark at the top and, outside a
                          rebuild, empty lists, the frees in flight equal to the free
                          operations in the bitmap pipeline, the cache bound of
                          ``chan_outstanding_bound``, every read in the bitmap pipeline
                          equal to the stored word unless a write of the history
                          overtakes it, the newest history write of a word stored, and
                          the on-chip stack RAM with its write register and bypass
                          equal to the harness copy
``bufm_help_nodes``       Every node of every channel is listed free (fresh region,
                          cache, on-chip stack and its pop, link-memory stack, sweep
                          return word, check in the pipeline) or held checked (ready
                          list, slot, taken in the last four clocks), never twice and
                          never both. A listed node's used bit is clear and a held
                          node's set. A node with a clear used bit is listed, unless its
                          channel is lost and the rebuild has not passed its word. The
                          tracked node has its used bit set exactly while it is held,
                          leaked or checked and no good free of it is in flight.
``bufm_help_sweep``       The sweep counters agree with the one sweep operation in the
                          pipeline, a rebuild runs only in a sweep of a lost channel,
                          and no return word is left outside a sweep
``bufm_help_reset``       While the bitmap is cleared after reset, every channel is
                          empty, both clears are at one row, the rows below it are
                          zero, and no node is shown, held or leaked
``bufm_help_frees``       The frees of the tracked node in the input register and the
                          bitmap pipeline are exactly the good and bad frees the
                          harness follows
``bufm_help_audit``       The harness's audit phase agrees with the unit's audit and
                          with the channels' sweeps
``bufm_help_no_link``     With an on-chip stack that holds a whole channel, no link
                          request, response or refill is pending
========================  ==============================================================

The induction step still failed, and the last counterexample (228 s) fails
``bufm_help_nodes``. Channel 1 is lost and its rebuild sweep has passed word 0, in
which node 1 is free and in no list. The sweep counted a node with an audit mark still
queued as held, and node 1 had a stray mark queued when its word was read, so the
rebuild did not list it. That state was reachable, and the RTL is now changed so that a
rebuild lists such a node (section 2.7). The attempt was not repeated on the changed
RTL. Apart from that state, the audit's mark path of the tracked node is
not yet stated (its mark in the bitmap word, which reads as zero while the word is
stale, in the mark queue, in a mark operation in the pipeline or in the registered mark
input), nor are the repair of a broken word and the mark queue's lost flag. The helper
assertions were not kept in the harness, because the induction does not close and they
slow the bounded proof, which checks every assertion at every step.

2.7 Stray mark during a rebuild
-------------------------------

A sweep step keeps every node of its word with an audit mark still queued from release,
because the mark bit of a held node may not yet be written. The rebuild of a lost
channel used the same mask, so a free node with a stray mark queued when its word was
read was taken as held and was not listed. A stray mark is a mark of a node that is no
longer held, because its holder freed it after the walk read it. The node then stayed
out of every list of the working channel, and FreeNodes one low, until the channel was
lost again. On the RTL before the fix, ``bufm_node_once`` failed in the stray runs of
section 2.5 with seeds 1, 3, 4 and 5, at clocks 111,119, 166,349, 94,853 and 116,699.
With seed 2 the only such rebuild step met a node other than the tracked one, which no
assertion follows. These figures were taken with the error limit raised so that every
run went on after its first failure.

The rebuild now lists every node of the word whose used bit is clear and that is not
held for allocation, whatever marks are queued. The queued marks still keep their nodes
from release, so a node held by a queue is never returned and a leaked node without a
mark still is. A rebuild cannot list a node held by a queue, because the allocation
check sets the used bit before the node is shown. The repair of a broken word still
writes the nodes with a queued mark as used, because the stored word is unknown there.

Two other assertions failed in the same runs on the RTL before the change. Neither
concerns the free lists. ``chan_mark_lost`` of the mark queue failed in the first clock
after reset in the plain run and in the stray runs with seeds 2 and 4. The assertion
compared the loss flag with the overflow of the clock before, which was the reset clock.
The queue takes and refuses nothing in reset, and the marks of that clock, sent by the
harness or by the unit's own take marks from registers not yet reset, could exceed the
room that the queue's unreset count showed. The assertion now starts one clock after
reset. The earlier copy of the bench stopped on it with seeds 1 and 5 for the same
reason, because its stray marks followed the harness's audit phase, which is random
before reset.

``bufm_conflict_marked_free`` of ``ctm_bufm`` failed in all five stray runs, first at
clocks 7,375, 173,559, 16,357, 447 and 4,838 (seeds 1 to 5). The three failures traced
(seed 1 at clock 7,375 and two of seed 3 in earlier versions of the bench) were correct
conflicts. The assertion's model of held nodes cleared a node only when its free was
accepted. A node dropped by its holder therefore stayed held in the model after a sweep
released it, and a later mark of it, which the unit rightly reports, was taken as a mark
of a held node. A mark that reaches the bitmap after the sweep has released its node
reports the same conflict, even when it was sent while the model still counted the
node held. The model now clears a node when a sweep releases it, and accepts a conflict
of a node that a sweep of the same audit released. A mark sent during a sweep can also
report its conflict in the first clocks of the next audit, so the nodes accepted in the
audit before stay accepted for ``FreeCheckDelay + NumChannels + 4`` clocks after a start.

3. Reorder buffer ordering
==========================

3.1 Configuration
-----------------

``ctm_rd`` takes its sizes from ``ctm_pkg`` and ``ctm_rd_pkg`` (512 slots, 16
channels, 256-bit beats, a 1,024-record queue), which are too large to prove. The
reorder buffer is parameterized, so it is proven alone at four slots, two channel
heads, a one-bit beat, two-bit tags and the three-line output queue of the read
path. Its own input contract is the environment. A one-bit beat is enough because the
beat data of the tracked buffer is free: a beat that is misplaced or taken from
another buffer differs for some choice.

3.2 Environment
---------------

The harness ``ctm_rd_rob_order`` allocates a slot whenever it chooses and the buffer
is ready, with any last beat and tag. Two channel heads each hold one beat until the
reorder buffer pops it. Every beat of an allocated buffer is offered exactly once, in
any order and on either channel, and no beat is offered for a slot that is not
allocated. Lines are popped at any time they are shown.

3.3 Properties
--------------

At any allocation the harness may pick that buffer as the tracked one. It records the
slot, the tag, the last beat and a free data word for each of its eight beats, feeds
those words into the channel heads for its beats, and counts the buffers allocated
before it whose last line has not left. When that count reaches zero, the next lines
popped are the tracked buffer's. The properties are listed in the following table.

==========================  ======================================================
Assertion                   Statement
==========================  ======================================================
``rob_tracked_data``        Each line of the tracked buffer carries its beats in
                            place, and zero past its last beat
``rob_tracked_framing``     Its lines carry its tag, the OR of its beats' error
                            flags, and ``buf_last`` on its last line only
``rob_slot_not_reused``     A slot is never allocated while a beat of its last
                            buffer is still to arrive
``rob_live_bound``          At most 8 buffers are between allocation and last line
``rob_no_line_when_empty``  No line is shown when no buffer is live
==========================  ======================================================

Because the tracked buffer's lines follow exactly the lines of the buffers allocated
before it, lines leave in allocation order. Five helper assertions (``rob_inv_*``)
make the proof inductive. They place every beat of a slot in exactly one of: not
offered, in a channel head, in the bank write stage, or arrived. An arrived beat of the
tracked buffer is held in its bank as the SECDED code of its data word, so the decoder
on the drain side returns the word with no error flag. They also count the
buffers between allocation and last line as ring slots plus buffer ends in the output
queue and drain stage, pair every first line with its second, and place the tracked
buffer's data, tag, error flag and lines. Two changes to a copy of the RTL were run
against the proof, and with either one it no longer passes: draining a slot once its
first four beats have arrived, and zeroing the last beat of a line.

3.4 Simulation
--------------

``tb_rd_rob_order`` runs the harness for 200,000 clocks, tracking a new buffer as soon
as the previous one has left. With seed 1 it popped 32,082 lines and checked 1,108
tracked buffers, with no assertion failing.

4. Shared read bursts
=====================

4.1 Configuration
-----------------

In build D a read burst may carry up to three one-buffer packets of one node, and
``ctm_rd_chan`` drops the beats between them before the skid buffer (architecture,
section 8.4). The harness ``ctm_rd_rob_burst`` proves the read channels and the
reorder buffer together, connected as ``ctm_rd`` connects them. Both units take their
sizes from the packages, so the generated copies of ``ctm_pkg`` and ``ctm_rd_pkg``
carry the values of ``formal/sizes.txt``, which are compared with build D in the
following table.

========================  ===========  =========
Constant                  Build D      Proof
========================  ===========  =========
Channels                  16           2
Reorder slots             512          4
Beat width                256 bits     1 bit
Bursts per channel table  16           2
Channel burst queue       16           2
Records per burst         3            3
Skid buffer               2 beats      2 beats
========================  ===========  =========

With four slots a burst of one record holds at most four buffers. A shared burst holds
up to three packets, as in build D. A one-bit beat is enough for the reason given in
section 3.1.

4.2 Environment
---------------

The harness takes the place of the slot allocator of ``ctm_rd`` and of the memory, as
listed in the following table.

========================  ========================================================
Input                     Driven by the harness
========================  ========================================================
Slot allocation           One buffer per clock while the reorder buffer is ready,
                          in record order. The inner buffers of a record are read
                          whole, and the last beat of its final buffer is free.
Burst forming             One burst is open at a time. A record joins it by free
                          choice when it takes the next buffer of the same node,
                          it and every record already in the burst hold one
                          buffer, and the burst holds fewer than three records.
                          The queue entry carries the record ends, and each end
                          names the reorder slot right after the record's own,
                          so the records of a burst have consecutive slots.
Burst queue push          Any clock after the burst's last record is whole, while
                          the channel's queue has room
``issue_grant_i``         Free choice while the channel requests
``ar_ready_i``            Free choice
``r_valid_i``, ``r_i``    A beat of any outstanding burst of the channel, in the
                          burst's own order, so bursts interleave beat by beat. The
                          response code is free on every beat. A beat may instead
                          carry an ID that names no outstanding burst.
Line pop                  Free choice while a line is shown
========================  ========================================================

The ReadBurst register, the hold count and the several open bursts of ``ctm_rd`` are
not modelled. The choice of when to close a burst is free, which covers every close
those rules make. ``ctm_rd`` also joins records whose reorder slots lie apart, because
records of other nodes take slots between them (architecture, section 8.4). The slot of
a buffer behind a record end that does not follow the record's last slot is checked by
the unit bench only, not by this harness. The
harness keeps its own record of every burst from the queue push to its last beat: the
first slot, the number of buffers, the last beat of each buffer, and a map of the kept
beats still owed. Beat ``k`` of a burst belongs to buffer ``k[5:3]`` and is kept when
its index is at most that buffer's last beat. The record does not read the record ends
of the queue entry, so the channel's keep test is checked against an independent one.

4.3 Properties
--------------

A buffer is followed from its allocation as in section 3.3, and the memory returns
free data words for its kept beats. The properties are listed in the following table.

============================  ==========================================================
Assertion                     Statement
============================  ==========================================================
``burst_keep``                A channel pushes a taken beat into its skid buffer exactly
                              when the harness's record calls it kept, with the
                              record's slot and beat index. Beats after the end of a
                              packet inside a shared burst and beats of unknown IDs
                              are never pushed.
``burst_done``                A channel signals a buffer done exactly at the buffer's
                              last kept beat, with its slot
``burst_ar``                  An AR covers the burst from the first beat of its first
                              record to the last beat of its last record, at the
                              address of its first buffer, with a tag that has no burst
                              outstanding
``burst_beat_place``          Every kept beat of an allocated buffer is in exactly one
                              place: owed by the memory, in a skid buffer, in the bank
                              write stage, or arrived. A beat past a buffer's last
                              beat, and every beat of a slot outside the ring, is in
                              no place but arrived.
``burst_write_kept``          Every bank write goes to a slot in the ring, at a beat not
                              past its buffer's last beat and not yet arrived
``burst_slot_free``           A slot is allocated only while none of its beats is owed,
                              waiting in a skid buffer or being written
``burst_tracked_data``,       As ``rob_tracked_data`` and ``rob_tracked_framing``, so
``burst_tracked_framing``     the followed buffer's lines leave in record order, with
                              its tag and the OR of its kept beats' error responses
``burst_live_bound``,         As ``rob_live_bound`` and ``rob_no_line_when_empty``
``burst_no_line_when_empty``
============================  ==========================================================

Together they state the following for shared bursts. Data leaves in
record order (``burst_tracked_data``). No slot is used twice (``burst_slot_free`` and
``burst_beat_place``). Every kept beat reaches its slot, because it is pushed with that
slot and is never lost or doubled on its way (``burst_keep`` and
``burst_beat_place``). A dropped beat never writes a slot (``burst_keep`` and
``burst_write_kept``). That includes a beat between packets whose slot has drained and
been allocated again, which the cover task reaches. An error response on a dropped beat
marks no buffer, and one on a kept beat marks only its own buffer.

Seven helper assertions (``burst_inv_*``) make the proof inductive. Four repeat the
reorder buffer invariants of section 3.3, with the skid buffer entries in place of the
channel heads. ``burst_inv_shapes`` keeps every owed burst well formed and its map of
owed beats equal to the one its buffers, last beats and next beat position give.
``burst_inv_bursts`` places every buffer with kept beats still owed in the ring, with
its own last beat, and ends the open burst at the next slot to allocate.
``burst_inv_chan`` ties each channel's burst queue, address register, table of
outstanding bursts and skid pointers to the harness's record.

4.4 Proof and simulation
------------------------

``rd_rob_burst_prove`` is a k-induction at depth 2 with ``smtbmc bitwuzla``. A clocked
assertion samples its expression in the clock before, so depth 2 is one clock of
induction over the sampled values. With ``smtbmc yices`` the induction step of the same
harness did not finish in 12 minutes, and the run was stopped. ``rd_rob_burst_cover``
reaches the following within 20 clocks: a beat of an unknown ID taken at step 2, the AR
of a three-packet burst at step 7, a dropped beat with an error response at step 8, an
errored line of the followed buffer at step 11, a slot allocated again while its former
burst still owes dropped beats of it at step 11, the last line of a followed buffer read
by a shared burst at step 12, an error response on a kept beat of a later packet of a
shared burst at step 15, and a dropped beat between the second and third packets of a
three-packet burst at step 17.

A fault was planted by hand on a copy of the RTL, outside the repository, and the proof
was run on it with ``FORMAL_RTL`` pointing at the copy. In ``ctm_rd_chan`` the keep test
was left out of the skid buffer push (``beat_push = r_hit``), so every beat of a shared
burst enters the skid buffer. ``rd_rob_burst_prove`` ended UNKNOWN, a failure of
``make formal``: its base case of two clocks passed and the induction step failed
``burst_keep`` and ``burst_done``. A bounded check of the same harness on the copy
(``smtbmc yices``, depth 12) failed ``burst_keep`` at step 8 from reset, on a dropped
beat of a shared burst.

``tb_rd_rob_burst`` runs the harness for 200,000 clocks with random allocation, joins,
closes, grants, interleaved returns, error responses on one beat in 16 and an unknown
ID on one beat in 64. With seed 1 it popped 41,026 lines, checked 1,295 followed
buffers, and issued 2,576 shared bursts (468 of three packets). It dropped 10,584 beats,
allocated 1,250 slots again while their former burst still owed dropped beats of them,
and took 2,705 beats of unknown IDs, with no assertion failing.

5. Running
==========

``make formal`` runs ``scripts/formal.sh``. The script copies ``formal/`` into
``build_formal/tree``, generates the small packages, runs every task of every
``.sby`` file below ``formal/`` and every harness simulation, at most half as many at
once as the machine has cores, and prints one line per run followed by the totals.
Runs start longest first, by the expected seconds that each ``.sby`` file gives per
task in a comment line (``# expect prove 300``). A harness simulation counts 60 s.
A run passes only on the sby status PASS (or ``TEST PASSED`` with no assertion
failure for a simulation). FAIL, UNKNOWN, ERROR and a timeout are failures, so an
undecided proof fails ``make formal``, and so does a task whose solver is not
installed. ``rd_rob_burst_prove`` needs ``bitwuzla`` beside ``yices-smt2``. The
following variables change a run.

====================  =============================  ================================
Variable              Default                        Effect
====================  =============================  ================================
``BUILD_FORMAL``      ``build_formal``               Work folder of every run
``FORMAL_ONLY``       empty                          Runs only names containing it
``FORMAL_JOBS``       half the cores                 Runs at once
``FORMAL_TIMEOUT``    3600                           Seconds before a run fails
``FORMAL_RTL``        ``rtl``                        RTL tree to read
====================  =============================  ================================

An output line reads as follows::

  bufm_conserve_local        PASS     engine=abc_bmc3         mode=bmc    depth=20            255s

6. Not covered
==============

The free-node proof stops at 20 clocks. A link-memory refill and the loss of a stack in
link memory (first reached at step 21), the rebuild sweep of a lost channel, the states
after them, most states after the loss of the on-chip stack (step 19), the states after
a node's second allocation, and every state that needs a longer history lie beyond
that depth. Only simulation reaches them (section 2.5, and the top-level tests with the
node checker). A rebuild sweep can only start after a loss and must pass both bitmap
words of the channel, and each further clock of depth takes two to three times as long
as the one before (section 1), so the rebuild is out of reach of bounded checking. The
unbounded attempts of section 2.6 proved three of the twelve assertions and left the
others open. The error event queue of ``ctm_bufm`` and the error reports of
``ctm_rd_rob`` and ``ctm_rd_chan`` (unknown IDs) are not checked.

Of the read path, the reorder buffer and the read channels are proven. The slot
allocator and burst forming of ``ctm_rd`` are replaced by the harness, which follows
their rules but not the ReadBurst limit or the hold count, so the closing of bursts,
AR issue, the in-flight limit, the record queue and the release of lines behind their
records are covered by the unit testbench only. A burst of one record is proven up to
four buffers, the ring of the proof. The read path proofs are safety properties: a kept
beat is never lost, doubled or misplaced, but that the memory's last beat of a buffer
arrives, and so that its lines leave, is not proven.
