Buffer core proofs
==================

The proofs run SymbiYosys on the formal build (``MTM_BUILD_FORMAL``), which
has 2 ports, 4 queues and 6 banks of 8 words: one fixed bank per queue and 2
pool banks, which form 2 pool segments of one bank each. Frames are at most 28
bytes, and the descriptor table holds 8 descriptors. The harness
``mtm_formal_core`` contains the real ``mtm_reserve``, ``mtm_pool`` and
``mtm_bankarray``. One ``mtm_formal_ingress`` per port drives the reservation
and write ports from free inputs, and a reader model in the harness stands for
the egress read side. Yosys reads the RTL with ``SYNTHESIS`` defined, so the
RTL's own concurrent assertions are not part of the proofs.

The pool is enabled in every task, with the threshold fixed by the harness
parameter ``Threshold``. It is 0 in every task, so a best-effort frame that
finds its queue holding any word detours whenever a segment is free and the
queue has fewer than two detour records, and the placement reaches the pool
within a few cycles of reset. A threshold that changes during a proof is not
modelled.

Configurations
--------------

Every task runs in two configurations, chosen by the harness parameter
``RingSize``. The harness requests that ring size once after reset and holds
the request until ``mtm_pool`` has taken it, which it does in the first cycles
because the ring is empty. The task names of the one-bank ring end in
``_ring1``.

.. list-table::
   :header-rows: 1

   * - Configuration
     - ``RingSize``
     - Ring banks
     - Pool segments for detours
   * - Ring off
     - 0
     - none
     - 2 (banks 4 and 5)
   * - One-bank ring (R = N/2 = 1)
     - 1
     - bank 5
     - 1 (bank 4), and bank 5 lent while the ring holds no frame (see
       Lending of the ring segments)

With the ring off every multicast request is dropped as ``ring_drop``. With
the one-bank ring a multicast frame is stored in the ring's 8 words, its references
go to the best-effort queues of the accepted destinations, and the reader
follows them into the ring.

Ingress model
-------------

Each port has one scheduled and one best-effort write context and follows the
ingress rules of the interface specification:

* A scheduled request is valid for one cycle, only while the port has no
  scheduled frame in progress, and asks for 2 to 8 words.
* A best-effort request is held until it is acknowledged and is made only
  while the best-effort context is free. Its destination map is any nonzero
  map, so multicast requests are made in both configurations.
* The header is written first, then the data words in order, and a scheduled
  frame ends with its rewrite. A scheduled frame writes 1 to its reserved
  words less one data words, and a best-effort frame, unicast or multicast,
  writes exactly its reservation.
* A scheduled header may be presented in the response cycle before the answer
  is known and is withdrawn when the reservation fails.
* A port presents at most one write a cycle, the scheduled context first, and
  holds it until it is granted. Data values and pacing are free.

Reader model
------------

The egress is replaced by a reader per queue that reads each word once, in
queue order, one read per egress port and cycle, with the read command
registered as in the egress. It reads a word only while it lies before the
frontier and within the frame, leaves a frame once its length is final (the
rewrite has been granted, or at once for best effort) and all its used words
are read, and then moves its release point to the next header. The release
point is the header of the frame being read. Re-reads after a put-back,
skipped and dropped frames, the gate and the cut-through start rule are not
modelled. They only delay the release point or repeat reads behind it.

A best-effort reader follows detours as the interface specification places
them. It keeps the place of its read position and of its release point, which
is the fixed count in the fixed segment or a segment and offset in the pool.
In the fixed segment it goes to word 0 of a detour record's segment when its
read position reaches the record's leave point. At the end of a pool segment
it follows the segment's continuation from ``mtm_pool``, to word 0 of the next
segment or to the return count of its detour in the fixed segment, and it
waits while the continuation is open. Each move takes one cycle in which the
queue is not read. An idle-queue return from the reserve moves both places to
the return count in the fixed segment.

A best-effort reader that meets a reference at a frame boundary reads it as
one queue word and then reads the ring frame it names, from the header on,
once the frame is complete by the ring frontier of ``mtm_reserve``. It reads
a ring word only in a cycle in which the rotation of the interface
specification (``ring_offer`` of ``mtm_pkg``) offers its egress the word's
bank, counted for the cycle in which the command reaches the bank. In the
cycle after the read of the frame's last word it clears its bit in the
frame's descriptor (``desc_clear`` of ``mtm_pool``), and in that cycle its
release point passes the reference. The reader takes the ring position,
descriptor and length of the frame from the harness tables, so a wrong
reference word is found by the reference rule, not by the reader.

The reader's release report is registered with its release point:

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``seg_free``, ``seg``
     - one cycle after the release point leaves a pool segment, except at an
       idle-queue return
   * - ``retire``
     - with ``seg_free`` when the release point went to the fixed segment
   * - ``fixed_release``
     - the fixed count at the release point, or the return count of its
       detour while the release point is in the pool
   * - ``be_idle``
     - no frame of the queue is being read, neither from the queue nor from
       the ring

The harness records, for every bank word, the frame (context and sequence
number) and the word index of its last write, whether it is a reference, and
which readers still have to read it: the queue's reader, or every accepted
destination of a ring word. A table of the reserved frames holds, for a
multicast frame, its accepted destinations, ring position and descriptor,
taken from the ring allocation of the decision in the cycle before the
ingress sees the answer. Frame identities come from the ingress model,
positions come from the RTL's write commands. The harness also records the
holder of every pool segment, set when the reserve is granted the segment
that ``mtm_pool`` offers and cleared by a segment release or an idle-queue
return, and it keeps its own descriptor table, allocated, cleared and freed
as the interface specification describes (section Multicast ring,
Descriptors).

Properties
----------

Each property is an immediate assertion over registered history, so that
Yosys reads it. Bounded tasks run smtbmc with bitwuzla to the depth given,
which counts clock cycles from the reset cycle. The pdr tasks run abc pdr, and
the ind tasks run k-induction with smtbmc and bitwuzla, and both hold in every
reachable state. The harness parameter ``Check`` selects the property groups
of a task.

.. list-table::
   :header-rows: 1

   * - Group
     - Properties
   * - ``words``
     - A scheduled request is answered two cycles after it is made. A grant
       goes only to a reserved frame. A write never lands on a word
       that has not been read by every reader it waits for, and a rewrite
       lands on its own header. A reference is written only when its queue
       expects one, and on a read word. Every read finds the expected word of
       the expected frame, written and not yet read by that reader, also after
       a detour and in the ring. A reference is read only in a queue that its
       frame accepted. The frontier lies between the release point and the
       reservation pointer, and the reader never passes the frontier. An
       idle-queue return comes only while the queue is idle in a pool
       segment.
   * - ``value``
     - One symbolic word, chosen at a free write, is read back with its value
       (or the rewritten header) at its position in its frame, exactly once,
       or once by each destination for a ring word, and its frame is not left
       before it is read.
   * - ``order``
     - Of two symbolic reservations in one queue, the header of the earlier
       one is read first. For a multicast frame the queue is that of one of
       its accepted destinations and its header is the ring frame's header.
       Same-cycle scheduled reservations count in ascending port order.
   * - ``banks``
     - At most one write per bank and cycle, references included, no write or
       reference on a bank read in the same cycle, and writes of one bank in
       one cycle are of one queue. A granted segment is the lowest segment
       that no queue holds.
   * - ``own``
     - Every write to a fixed bank is of a queue that owns the bank
       (``WriteOwnBank``), with the lemmas of Unbounded bank rules.
   * - ``segs``
     - A segment is granted only while no queue holds it, and one that the
       ring claims only under the lending rule (see Lending of the ring
       segments). Every pool write that is not of a ring frame lands in a
       segment held by the writer's best-effort queue, and every pool read
       that is not of a ring frame is of a segment held by the reading queue.
       A segment is released, by the reader or by an idle-queue return, only
       by its holder and only when none of its words is unread. A queue never holds more than 8
       words for its fixed segment and 8 for each pool segment it holds
       (``RoomBound``, also in ``words``).
   * - ``grant``
     - A write request is granted, and a reference is written, by its 17th
       cycle (``GrantBound`` 17).
   * - ``ring``
     - The ring reservation and release positions equal those of the harness
       descriptor table in every cycle, so a ring frame is freed exactly when
       every accepted destination has cleared its bit and every older frame
       is freed. Descriptors are allocated in circular order, and every
       multicast answer has its allocation. No queue holds a segment that the
       ring claims when a descriptor is allocated. Each reference word holds
       its frame's ring position and descriptor and lies in its queue's fixed
       bank or in a segment that its queue holds. Every word of a multicast
       frame lands in a ring bank, and a ring bank is written for a ring
       frame only while a descriptor is in use. A ring word that a destination has still to
       read lies between the ring release and reservation positions. A clear
       is of a bit that is set, and each destination clears its frames in
       decision order. No two reads meet in one bank, so ring reads under the
       rotation never meet another reader.

Results
-------

``make formal`` runs every task below and fails when a proof fails or is
undecided. Each task is one make target (``make formal-<task>``), and
``make -j2 formal`` runs two tasks at a time, starting with the longest.
Every task writes its result and the CPU seconds of sby and its solvers (user
and system, from the shell's ``time``) to ``build/formal/<task>.result``, and
the target prints them all with their sum at the end.

The table gives the tasks of one run of ``make -j2 formal`` on this version,
longest first. The machine was shared with other jobs, with a load of 5 to 9
on its 8 cores, so the wall times were up to 1.7 times the CPU times and are
not given. A scheduled frame is written from the second cycle after its
request, a cycle later than before the reserve registered the scheduled
requests, so the words, value and order tasks run one step deeper than they
did then, to reach the same frames (see Depth).

.. list-table::
   :header-rows: 1

   * - Task
     - Group
     - Engine
     - Depth
     - Result
     - CPU seconds
   * - ``words_bmc_ring1``
     - ``words``
     - smtbmc bitwuzla
     - 12
     - passes
     - 157
   * - ``reach_far_ring1``
     - covers from step 22
     - smtbmc bitwuzla (cover, skip 22)
     - 24
     - every cover reached
     - 139
   * - ``reach_far``
     - covers from step 22
     - smtbmc bitwuzla (cover, skip 22)
     - 26
     - every cover reached
     - 98
   * - ``segs_bmc``
     - ``segs``
     - smtbmc bitwuzla
     - 16
     - passes
     - 91
   * - ``words_bmc``
     - ``words``
     - smtbmc bitwuzla
     - 12
     - passes
     - 89
   * - ``segs_bmc_ring1``
     - ``segs``
     - smtbmc bitwuzla
     - 15
     - passes
     - 83
   * - ``value_bmc_ring1``
     - ``value``
     - smtbmc bitwuzla
     - 13
     - passes
     - 73
   * - ``reach_near_ring1``
     - covers
     - smtbmc bitwuzla (cover)
     - 24
     - every cover reached
     - 62
   * - ``grant_bmc_ring1``
     - ``grant``
     - smtbmc bitwuzla
     - 24
     - passes
     - 59
   * - ``value_bmc``
     - ``value``
     - smtbmc bitwuzla
     - 13
     - passes
     - 49
   * - ``ring_bmc_ring1``
     - ``ring``
     - smtbmc bitwuzla
     - 16
     - passes
     - 45
   * - ``grant_bmc``
     - ``grant``
     - smtbmc bitwuzla
     - 24
     - passes
     - 42
   * - ``reach_near``
     - covers
     - smtbmc bitwuzla (cover)
     - 26
     - every cover reached
     - 30
   * - ``order_bmc_ring1``
     - ``order``
     - smtbmc bitwuzla
     - 13
     - passes
     - 26
   * - ``banks_pdr_ring1``
     - ``banks``
     - abc pdr
     - unbounded
     - passes
     - 23
   * - ``order_bmc``
     - ``order``
     - smtbmc bitwuzla
     - 13
     - passes
     - 22
   * - ``own_ind_ring1``
     - ``own``
     - smtbmc bitwuzla (k-induction)
     - unbounded (k = 8)
     - passes
     - 20
   * - ``lend_ring1``
     - lending covers
     - smtbmc bitwuzla (cover)
     - 24
     - every cover reached
     - 17
   * - ``ring_bmc``
     - ``ring``
     - smtbmc bitwuzla
     - 16
     - passes
     - 17
   * - ``own_ind``
     - ``own``
     - smtbmc bitwuzla (k-induction)
     - unbounded (k = 8)
     - passes
     - 16
   * - ``banks_pdr``
     - ``banks``
     - abc pdr
     - unbounded
     - passes
     - 11

Every task passes, and together they take 1,171 CPU seconds. Packed longest
first on two free cores, the busier core has about 591 CPU seconds to run
(10 minutes), and on four cores about 298 seconds. The whole run took 12.5
minutes of wall time, within the two-hour limit of a CI run on two cores and
less than half of the half hour that CI aims at for every check together.

The covers are split in two groups, so that the deep ones skip the early
steps. ``reach_near`` and ``reach_near_ring1`` (``Covers`` 2) cover the events
up to step 15 from the reset cycle on and end when the last is reached.
``reach_far`` and ``reach_far_ring1`` (``Covers`` 3) cover the continuations
followed and the segment released by the reader, with the cover checks of
steps 0 to 21 skipped (sby option ``skip 22``). The unsplit tasks ``reach``
and ``reach_ring1`` (``Covers`` 0) check every cover in every step, which
gives the first step of each event (see Depth). Their last steps, in which
the solver shows that the deep events cannot yet occur, took most of their
time, and ``make formal-reach_ring1`` took 299 CPU seconds against 201
for its two halves. The unsplit tasks run in ``make formal-deep``, outside
CI. ``make formal-reach`` took 138 CPU seconds, against 128 for its two
halves.

The cost of a bounded task is set by its last steps, each of which takes
about two to two and a half times the one before it. In ``segs_bmc`` steps 13,
14 and 15 took 14, 26 and 50 seconds of wall time in the run above, more than
half of the task. Other engines were tried on ``ring_bmc`` and
``words_bmc`` with only the engine changed. On ``ring_bmc`` abc bmc3 and
smtbmc with yices took a quarter and a sixth less CPU time than bitwuzla, and
smtbmc ``--nopresat`` the same, while ``--syn`` and btormc were slower. On
``words_bmc`` abc bmc3 and yices fell far behind bitwuzla: bmc3 had spent 186
seconds in its step 8, and yices more than 5 minutes in its step 7, where
bitwuzla finishes all 11 steps in about 230 seconds. bitwuzla therefore stays
the engine of every bounded and cover task.

The grant bound is 17 because a waiting write loses a cycle only to a grant
of the one older context of its bank, at most 9 writes (header, 7 data words
and the rewrite), or to a read of a word between the release point and the
waiting write, at most 7. A pool bank holds one segment of one queue, so the
same count applies to it. The grant proof uses no fairness assumption on the
reader, because every lost cycle is either a grant of an older write to the
same bank or a read of that bank, the reader reads only written words behind
the frontier, and the frontier stays at or behind the waiting write. The ring
bank is shared by the ring frames of both ports and read by both egresses,
but a ring frame is read only once it is complete, so the reads that can
delay a ring write are those of the complete frames in the other ring words,
and the one-bank-ring task holds the same bound. An egress that re-reads
frames can read a bank for longer, so a harness with re-reads should set
``ReadRun`` to the longest run of reads allowed on one bank.

Unbounded bank rules
^^^^^^^^^^^^^^^^^^^^

``banks_pdr`` proves every bank rule but ``WriteOwnBank`` in both
configurations, without a helper invariant. abc pdr did not decide
``WriteOwnBank`` of port 0 within 30 minutes before the ring, nor within 10
minutes on the ring version, so the rule runs in a task of its own,
``own_ind``, which proves it by k-induction over 8 steps. The rule is not
inductive alone, because a write's bank comes from state of ``mtm_reserve``
(the destination of each write context and the place of the next best-effort
word) while the rule compares it with the ingress model's destination. The
``own`` group therefore also asserts these lemmas, which hierarchical
references in the harness read:

.. list-table::
   :header-rows: 1

   * - Lemma
     - Holds
   * - ``OwnSchedDest``
     - While the ingress model writes a scheduled frame (header, data or
       rewrite), the reserve's scheduled context of the port is active and
       holds the model's destination.
   * - ``OwnDecideFree``
     - While the reserve decides the model's scheduled request, the reserve's
       scheduled context of the port is inactive.
   * - ``OwnSpecDest``
     - In the cycle of a scheduled answer, an active context that is not done
       holds the requested destination.
   * - ``OwnSchedIdle``
     - While the model's scheduled context is idle, the reserve's is inactive
       or done.
   * - ``OwnBestEffortIdle``
     - While the model's best-effort context is idle or requesting, the
       reserve's is inactive.
   * - ``OwnBestEffortDest``, ``OwnBestEffortWaitDest``
     - While the model writes a best-effort frame that is not a ring frame,
       or waits for its answer with the context already active, the context
       holds the model's destination.
   * - ``OwnNextBank``
     - The bank of the next best-effort word is a pool bank, or, outside the
       ring, a fixed bank of the context's destination queue.
   * - ``OwnHeldSched``, ``OwnHeldBestEffort``
     - A write held by the model for a grant is valid, is of the frame that
       the model is writing, carries that frame's destination, and is a
       rewrite exactly when the scheduled context is in its rewrite.

The lemmas are proved together with ``WriteOwnBank``, by the base case to
depth 8 and the induction step over 8 steps, in both configurations. Five
earlier attempts failed in the induction step on states that no run reaches.
At 4 steps, a held scheduled write stood beside an idle context, and a
best-effort decision for another destination was in flight in the reserve.
At 8 steps the decision in flight was gone, and a scheduled context was left
active while the model was idle, a ring word was placed outside the ring, and
a held best-effort write was marked as a rewrite. Each of these states is
excluded by a lemma above, except the decision in flight, which the longer
induction covers. The lemmas speak
of the harness's ingress model, so they have no counterpart in the top-level
checker, which carries ``WriteOwnBank`` as ``WriteOwnClassBank``.

Depth
^^^^^

The ``reach`` tasks show how deep a frame-level sequence lies. They cover
these events, first reached in the step given by ``make formal-reach`` and
``make formal-reach_ring1`` on this version. The split cover tasks of
``make formal`` reached each event in the same step. Step 0 is the reset cycle, so
an event in step n lies within a bounded proof of depth n + 1 or more. The
continuation to the next segment and a release beside a write in the next
segment need two segments outside the ring, so they are covered with the ring
off only.

.. list-table::
   :header-rows: 1

   * - Cover
     - Step, ring off
     - Step, one-bank ring
   * - tracked word read back
     - 8
     - 8
   * - reader leaves the fixed segment for a detour
     - 9
     - 8
   * - pool word read
     - 10
     - 9
   * - word written again after it was read
     - 11
     - 11
   * - second tracked header read after the first
     - 11
     - 11
   * - write waiting 7 cycles (with ``GrantBound`` 8)
     - 12
     - 12
   * - idle-queue return
     - 13
     - 13
   * - segment granted again after a release
     - 14
     - 14
   * - continuation to the next segment followed
     - 22
     - not run
   * - continuation to the fixed segment followed
     - 22
     - 22
   * - segment released by the reader
     - 23
     - 23
   * - segment released while a write of its queue lands in the segment that
       continues it (``ReleaseBesideWrite``)
     - 23
     - not run
   * - reference written
     - not run
     - 6
   * - ring word read by egress 0
     - not run
     - 9
   * - second ring frame allocated
     - not run
     - 10
   * - descriptor bit cleared by egress 1
     - not run
     - 11
   * - descriptor bit cleared by egress 0
     - not run
     - 12
   * - ring frame freed
     - not run
     - 13
   * - ring frame allocated past the first 8 ring words
     - not run
     - 15

In the one-bank ring the first reference is written in step 6, the first
ring word is read in step 9, the first clear comes in step 11 and the first
ring frame is freed in step 13. The words, value and order tasks of the one-bank ring therefore check ring
reads, and their clears from step 11, but not a ring frame freed and its words
written again. ``ring_bmc_ring1`` (16) reaches the free of a frame, a second
ring frame and the ring position past its first 8 words. A best-effort frame
detours, and its words are read from the pool, within the depth of every
bounded task in both configurations. An idle-queue return and a second grant
of a released segment lie within the segment tasks. The reader following a
continuation, to the next segment or back to the fixed segment, and a segment
released by the reader lie deeper than every task but the grant tasks, so the
words, value, order and segment-holder rules are not proved through a
continuation or a return. The covers show that depth 24 (step 23 and the
reset cycle) reaches a detour, a continuation followed to the fixed segment
(``ReturnFollowed``, step 22), with the ring off also one followed to the next
segment (``NextSegmentFollowed``, step 22), and a segment released by the
reader (``SegmentReleased``, step 23), in both configurations.

``make formal-deep`` runs these four groups to depth 24, outside CI, in the
tasks ``words_deep``, ``value_deep``, ``order_deep`` and ``segs_deep`` and
their ``_ring1`` versions. The tasks of ``make formal`` keep their depths. The
deep tasks have not been run to the end. Each step past the tenth takes about
two to two and a half times the one before it (see Results), so the eight
steps from step 16 to step 23 multiply the time of the last step by several
hundred, and a deep task is expected to take days of CPU time. That is far
beyond CI, which has about half an hour for every check together. An
unbounded proof of these groups was not attempted in this version. k-induction
would need lemmas for the harness's word, frame and reader tables, as the own
lemmas do for a few registers, and abc pdr had not decided the ``ring`` rules
in 12 minutes on an earlier version. Reads across continuations and returns
are checked by the top-level checkers, in simulation only.

``segs_bmc_ring1`` runs to depth 15, one step less than ``segs_bmc``, because
its step 15 alone took more than 5 minutes. A run to depth 16 was stopped in
step 15, after the first 15 steps had passed.

Running
-------

``make -j2 formal`` runs every task, two at a time, ``make formal-<task>`` runs
one task, and ``make -j2 formal-deep`` runs the deep tasks.
``make formal-faults`` copies the RTL for each row of ``faults.txt``, applies
its one-line fault and expects the named task to fail. A task still running
after 30 minutes counts as not caught.

The planted faults are deliberate test bugs. The table gives the step of the
first failing assertion of each row.

.. list-table::
   :header-rows: 1

   * - Fault
     - Task
     - Change
     - Result
   * - ``frontier_ignores_writer``
     - ``words_bmc``
     - ``mtm_reserve``: the frontier is the reservation pointer, ignoring outstanding writes
     - fails, ``ReadWrittenWord`` in step 4
   * - ``sched_order_reversed``
     - ``order_bmc``
     - ``mtm_reserve_sched``: same-cycle scheduled reservations placed in descending port order
     - fails, ``SecondAfterFirst`` in step 6
   * - ``write_beside_read``
     - ``banks_pdr``
     - ``mtm_reserve_arb``: a write granted on a bank that is being read
     - fails, ``NoWriteOnReadBank`` in step 6
   * - ``both_writers_lose``
     - ``grant_bmc``
     - ``mtm_reserve_arb``: both colliding writes lose, whatever their age
     - fails, ``GrantInBound`` in step 21
   * - ``read_wrong_row``
     - ``value_bmc``
     - ``mtm_bankarray``: a read addresses the write row
     - fails, ``TrackedValue`` in step 9
   * - ``detour_leave_late``
     - ``words_bmc``
     - ``mtm_reserve_be``: a detour record's leave point one word late
     - fails, ``ReadWrittenWord`` in step 10
   * - ``idle_return_in_fixed``
     - ``words_bmc``
     - ``mtm_reserve_be``: an idle-queue return also in the fixed segment
     - fails, ``IdleReturnWhenIdle`` in step 2
   * - ``fixed_without_room``
     - ``words_bmc``
     - ``mtm_reserve_be``: a frame placed in the fixed segment without room
     - not caught: the task passes
   * - ``seg_offered_held``
     - ``segs_bmc``
     - ``mtm_pool``: a held segment offered
     - fails, ``GrantFreeSegment`` in step 11
   * - ``seg_highest_free``
     - ``banks_pdr``
     - ``mtm_pool``: the highest free segment offered
     - fails, ``GrantLowestSegment`` in step 8
   * - ``detour_wrong_seg``
     - ``segs_bmc``
     - ``mtm_reserve_be``: a detour writes to the other segment than the one granted
     - fails, ``WriteOwnSegment`` in step 7
   * - ``record_wrong_seg``
     - ``segs_bmc``
     - ``mtm_reserve_be``: a detour record names the other segment
     - fails, ``ReadOwnSegment`` in step 10
   * - ``idle_return_busy``
     - ``segs_bmc``
     - ``mtm_reserve_be``: an idle-queue return without the release point at the reservation pointer
     - fails, ``IdleSegFreedEmpty`` in step 9
   * - ``desc_bit_kept``
     - ``ring_bmc_ring1``
     - ``mtm_pool``: a descriptor bit is not cleared by the egress's clear
     - fails, ``RingReleaseExact`` in step 14
   * - ``ring_freed_unread``
     - ``ring_bmc_ring1``
     - ``mtm_pool``: the oldest ring frame is freed whatever its bitmap
     - fails, ``RingReleaseExact`` in step 8
   * - ``ring_release_far``
     - ``ring_bmc_ring1``
     - ``mtm_pool``: a free moves the ring release position one word too far
     - fails, ``RingReleaseExact`` in step 14
   * - ``ring_seg_granted``
     - ``segs_bmc_ring1``
     - ``mtm_pool``: a segment that the ring claims is offered
     - fails, ``GrantOutsideRing`` in step 11
   * - ``ref_wrong_vpos``
     - ``ring_bmc_ring1``
     - ``mtm_reserve_be``: a reference names the ring word after its frame's header
     - fails, ``RefWordRight`` in step 6
   * - ``offer_every_cycle``
     - ``ring_bmc_ring1``
     - ``mtm_pkg``: the half-size rotation offers its bank to every egress in every cycle
     - fails, ``ReadsApart`` in step 9
   * - ``fixed_without_room_ring1``
     - ``segs_bmc_ring1``
     - the same fault, against the segment rules of the one-bank ring
     - fails, ``RoomBound`` in step 12
   * - ``sched_answer_early``
     - ``words_bmc``
     - ``mtm_reserve_sched``: the scheduled answer given in the cycle after the request
     - fails, ``SchedAnswerInTime`` in step 3

The rows were run on this version, all but ``sched_answer_early`` in one run
of ``make formal-faults`` (386 CPU seconds) and that row by name with
``dv/formal/run_faults.py``. Because scheduled frames are written a cycle
later, the rows that need a scheduled frame fail one or two steps later than
on the version before, and ``seg_highest_free`` fails in step 8 instead of 6.
``ring_freed_unread`` plants its fault in the line of ``mtm_pool`` that frees
the oldest ring frame, which tests ``ring_holds`` where it once tested the
descriptors in use. ``sched_answer_early`` gives the scheduled answer in the
cycle in which the reserve decides, and ``SchedAnswerInTime`` catches it.

The fault ``fixed_without_room`` lets a frame into the fixed segment without
room, which matters only when the fixed segment lacks room and the queue
cannot detour. With the ring off no rule of ``words_bmc`` is broken within
depth 12. With the one-bank ring a single segment serves detours,
and ``RoomBound`` of ``segs_bmc_ring1`` fails in step 12, when a queue is
given more words than its fixed segment and its held segments hold, so the
row ``fixed_without_room_ring1`` catches it. ``desc_bit_kept`` and
``ring_release_far`` first fail in step 14, within ``ring_bmc_ring1`` (16) but
beyond the words, value and order tasks of the one-bank ring.

Lending of the ring segments
----------------------------

While the ring holds no frame, ``mtm_pool`` grants the segments that the ring
claims to best-effort queues, after every other segment, and a multicast frame
finds no room while a queue holds one of them. The proofs take this as
follows, in the one-bank ring, where the claimed segment is segment 1:

* ``GrantOutsideRing`` (``segs``): a claimed segment is granted only while no
  descriptor is in use, no descriptor is allocated in the same cycle, and
  lending is not stopped by a multicast frame refused while a claimed segment
  is held.
* ``RingAllocNoLent`` (``ring``): no queue holds a claimed segment when a
  descriptor is allocated.
* ``RingBankOnlyRing`` (``ring``): a ring bank is written for a ring frame
  only while a descriptor is in use, and otherwise only while none is.
* The segment rules of ``segs`` hold for every write and read that is not of
  a ring frame, whatever bank it lands in, so a lent segment is checked like
  any other held segment.

Together these rules say that no bank is held by two queues, or by a queue and
the ring, at once. The cover task ``lend_ring1`` (parameter ``Covers`` 1)
reaches the two adjacent-cycle cases of the interlock:

.. list-table::
   :header-rows: 1

   * - Cover
     - Step
   * - claimed segment granted in one cycle, multicast frame decided (allocated
       or refused) in the next (``LendThenMulticast``)
     - 12
   * - descriptor allocated in one cycle, continuation of a detour decided in
       the next (``AllocThenContinuation``)
     - 12

Ring checker
------------

``mtm_ring_checker`` carries the ring rules of the proofs as concurrent
assertions, and ``mtm_core_bind.sv`` binds it into ``mtm_top`` beside
``mtm_core_checker`` in every top-level test of the large and small builds. It
keeps its own descriptor table from ``ring_alloc``, ``desc_next`` and the
egresses' ``desc_clear``, frees the oldest descriptor in the cycle after its
bitmap empties, and records for every ring word which egresses have read it
since its last write. The destination of a ring frame's writes is learnt as in
``mtm_core_checker``: the answer in the cycle after an allocation is the ring
frame's.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
     - Proof twin
   * - ``RingRsvExact``, ``RingReleaseExact``
     - The ring reservation and release positions equal those of the
       checker's descriptor table.
     - the same names, ``ring``
   * - ``DescInOrder``
     - A decision allocates the next descriptor in circular order, and it is
       free.
     - ``DescInOrder``, ``ring``
   * - ``GrantOutsideRing``
     - A segment that the ring claims is granted only while no descriptor is
       in use and none is allocated in the same cycle.
     - ``GrantOutsideRing``, ``segs``
   * - ``RefWordRight``
     - A reference word holds the ring position and descriptor of its frame.
     - ``RefWordRight``, ``ring``
   * - ``RefInBound``
     - A reference is written within ``RefBound`` cycles of its decision.
     - ``RefInBound``, ``grant``
   * - ``RingWriteInRing``, ``RingBankOnlyRing``
     - Every word of a multicast frame lands in a ring bank, and a ring bank
       is written for a ring frame only while a descriptor is in use, and
       otherwise only while none is.
     - the same names, ``ring``
   * - ``ClearOfSetBit``, ``ClearInOrder``
     - An egress clears only a bit that is set, and its clears come in
       decision order.
     - the same names, ``ring``
   * - ``RingReadBeforeClear``
     - An egress clears a frame only when it has read every word of it,
       counting the read that reaches the bank in the cycle of the clear. A
       frame dropped as too long is exempt.
     - ``RingFreedRead`` and ``ReadWrittenWord``, ``ring`` and ``words``
   * - ``RingReadOffered``
     - A ring read takes the bank that the rotation offers its egress. A read
       of a ring bank while the ring holds no frame is of a lent segment and
       is not bound to the rotation.
     - the reader model reads only offered banks
   * - ``ReadsApart``
     - No two reads meet in one bank.
     - ``ReadsApart``, ``ring``

The egress may read a ring frame's words again after a put-back before the
frame starts, so the checker does not require each word to be read exactly
once, as the proof does for its reader, which never puts a frame back.

The checker was run in the ring tests ``ring_order``, ``ring_desc``,
``ring_size``, ``ring_dest_drop``, ``ring_review5`` and
``ring_broadcast_half`` of the small build on commit 1d2d68d, before lending,
and every test passed with the checker silent. A first version fired
``RingReadBeforeClear`` in each of the four tests it was run in, because it did not count the read of
the last word, which reaches its bank in the cycle of the clear. The lending
conditions of ``GrantOutsideRing`` and ``RingBankOnlyRing`` were added later.
Planted faults for every assertion of this checker are rows of the table
below.

Top-level checker
-----------------

``mtm_core_checker`` carries the same properties as concurrent assertions in
terms of the signals between the ingress, reserve, pool, bank array and
egress, and ``mtm_core_bind.sv`` binds it into ``mtm_top`` in every top-level
test of the large and small builds. It keeps a shadow of every bank word, held
from its write until the release point passes it, and compares every read word
with the shadow two cycles after the read command. Words of scheduled queues
are released by the release vpos, words of a best-effort fixed segment by the
fixed count that the egress reports, and a pool segment is released whole
when the egress or an idle-queue return releases it. Ring words are released
by the ring release position, which is the ring reservation position less the
ring occupancy that the pool reports.

A pool bank belongs to the best-effort queue that holds its segment, a lent
ring segment included. The checker learns the holder from the grants between
``mtm_reserve`` and ``mtm_pool``, and the destination of each port's
best-effort writes from its last accepted reservation. A pool write must go to
a segment held by the writer's destination queue, or to a ring bank whose
segment no queue holds. A pool read must go to a segment held by the reading
port's best-effort queue, unless it reads a ring bank whose segment no queue
holds. A grant must name a segment that no queue holds. A segment must be
released by its holder with every written word read, except a segment that
held a frame dropped as too long, whose data words the egress skips unread.
A ring frame is told from a unicast frame by the ring reservation position,
which moves in the cycle of the ring frame's answer, as ``mtm_ring_checker``
learns its ring writers. The writes of a ring frame must go to ring banks
that no queue holds, and the pool writes of a unicast frame to a segment held
by its destination's queue. A ring write into a segment lent to any queue,
one of the frame's destinations included, fires ``WriteOwnSegment``.

The reserve writes a multicast reference into each destination's best-effort
queue through a writer of its own. The reference properties check these
writes apart from the ingress writes. A reference must go to a free word of
its own queue (``RefWriteOnFreeWord``, ``RefWriteOwnQueue``), never to a bank
read in the same cycle (``RefNoWriteOnReadBank``) and never to a bank that an
ingress write or another reference uses in the same cycle
(``RefOneWritePerBank``). Two references meet on one bank only if one of them
lies outside its queue, so that part of ``RefOneWritePerBank`` can fire only
together with ``RefWriteOwnQueue``, and its row lets a reference meet an
ingress write.
The bank helpers ``pool_bank`` and ``seg_of_bank`` are in package
``mtm_check_pkg``, which the proofs import as well.

Planted checker faults
^^^^^^^^^^^^^^^^^^^^^^

``make checker-faults`` shows that each assertion can fire. Each row of
``checker_faults.txt`` names one line of the RTL, the line that replaces it,
an assertion and a small-build top-level test. The rows are deliberate test
bugs and never part of the product. Six rows of the ring checker plant their
line in ``mtm_core_bind.sv`` instead, in the connection of one checker input
(the words of a ring allocation, the next descriptor index or the read
commands). These show that the assertion compares what it is given, but not
that a fault of the RTL reaches it. The target copies the RTL and testbench
once and plants every row's line in the copy behind a select, so that the
copy holds the old line and each planted line of that place, and row k is
active only with the plusarg ``+fault_row=k`` (k counts the rows of the table
from 1). A continuous assignment or an if condition selects between
right-hand sides or conditions, a port connection between values, and a
statement between whole statements.
Without the plusarg no row is active. The copy is built once with the options
of ``dv/run_tests.py``, with the generated C++ compiled without optimization.
Each test of the rows is run first without a fault and must pass with every
assertion silent. Each row then runs its test with its row selected, and
passes when the test prints the named assertion of ``u_core_checker`` or
``u_ring_checker``. The
runs raise the Verilator and testbench error limits, so that every assertion
of the failing cycle is printed. ``CHECKER_FAULTS`` runs the named rows in
the order given, ``CHECKER_PARALLEL=2`` runs two tests at a time, and
``CHECKER_SEPARATE=1`` builds one copy with only the row's line replaced for
each row instead, which takes a full build per row.

The table gives the run of ``make checker-faults CHECKER_COMMIT=73fbf1f
CHECKER_PARALLEL=2``, on the version with the multicast ring and lent ring
segments, which passed. The rows from ``lent_ring_write`` on were run on
commit 0186b84 with ``CHECKER_FAULTS`` naming them, and two of them are not
caught by their own assertion. An earlier run of the same rows on commit 496de4c gave
the same cycles. The six rows of the scheduled reservation and its writes
(``same_cycle_overlap``, ``rewrite_at_next``, ``sched_in_be_bank``,
``no_room_check``, ``rsv_ptr_short`` and ``rsv_ptr_back``) were run again on
this version, in which the reserve registers the scheduled requests, with
``CHECKER_FAULTS`` naming them, and the table gives that run.
``same_cycle_overlap`` and ``no_room_check`` now plant the same faults in the
decision stage, which takes the registered word sums and room limits. Cycles count from time zero, reset
included. The unfaulted tests ``smoke.small``, ``review.small``,
``pool_threshold.small``, ``pool_room.small``, ``pool_release.small``,
``pool_idle.small``, ``ring_order.small``, ``ring_desc.small``,
``ring_broadcast.small`` and ``ring_broadcast_half.small`` passed with every
assertion silent. The run on 496de4c held one more row, for the lent-segment case of
``WriteOwnSegment`` (the ring room ignoring a lent segment, in
``ring_lend.small``). ``ring_lend.small`` failed without any fault on that
version, with the pool holding one segment fewer than the model allows, and
the row was not caught, so it was withdrawn. It is back in the table, and
fires on commit 0186b84, where ``ring_lend.small`` passes.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Row and planted fault
     - Test
     - Result
   * - ``WriteOnlyGranted``
     - ``grant_without_request``, ``mtm_reserve_arb``: a write is granted
       without a live request
     - ``smoke.small``
     - fires at cycle 13, ``OneWritePerBank`` printed first
   * - ``NoWriteOnReadBank``
     - ``write_beside_read``, ``mtm_bankarray``: ``rd_busy_o`` held low
     - ``smoke.small``
     - fires at cycle 174
   * - ``OneWritePerBank``
     - ``no_write_loser``, ``mtm_reserve_arb``: a younger write never loses its
       bank
     - ``review.small``
     - fires at cycle 20332
   * - ``GrantInBound``
     - ``bank_always_read``, ``mtm_bankarray``: bank 2(N + 2) always reported
       read
     - ``review.small``
     - fires at cycle 28613
   * - ``ReadValue``
     - ``read_sibling_bank``, ``mtm_bankarray``: the read crossbar selects the
       neighbouring bank
     - ``smoke.small``
     - fires at cycle 176
   * - ``ReadHeldWord``
     - ``age_inverted``, ``mtm_reserve_age``: ``older_o`` inverted
     - ``review.small``
     - fires at cycle 20333
   * - ``WriteOnFreeWord``
     - ``same_cycle_overlap``, ``mtm_reserve_sched``: the end of each
       same-cycle reservation computed from its own words alone
     - ``review.small``
     - fires at cycle 31361, ``GrantInBound`` printed first
   * - ``RewriteOnHeldHeader``
     - ``rewrite_at_next``, ``mtm_reserve``: a rewrite goes to the next word
       instead of the header
     - ``smoke.small``
     - fires at cycle 459
   * - ``WriteOwnClassBank``
     - ``sched_in_be_bank``, ``mtm_reserve``: a scheduled word placed in the
       best-effort queue of its destination
     - ``smoke.small``
     - fires at cycle 244
   * - ``RoomBound``
     - ``no_room_check``, ``mtm_reserve_sched``: scheduled reservations
       accepted without room
     - ``review.small``
     - fires at cycle 25724
   * - ``FrontierBehindRsvPtr``
     - ``rsv_ptr_short``, ``mtm_reserve_sched``: the reservation position
       advanced one word short
     - ``smoke.small``
     - fires at cycle 460
   * - ``RsvPtrForward``
     - ``rsv_ptr_back``, ``mtm_reserve_sched``: an idle scheduled queue's
       reservation position falls back to its release position
     - ``smoke.small``
     - fires at cycle 245
   * - ``ReleaseForward``
     - ``release_behind_header``, ``mtm_egress_reader``: the release position
       one word behind the header
     - ``smoke.small``
     - fires at cycle 175
   * - ``WriteOwnSegment``
     - ``detour_wrong_seg``, ``mtm_reserve_be``: a detour writes to the other
       segment than the one granted
     - ``pool_threshold.small``
     - fires at cycle 3632
   * - ``ReadOwnSegment``
     - ``record_wrong_seg``, ``mtm_reserve_be``: a detour record names the
       other segment
     - ``pool_threshold.small``
     - fires at cycle 5953, ``ReadHeldWord`` printed first
   * - ``GrantFreeSegment``
     - ``seg_offered_held``, ``mtm_pool``: a held segment offered as free
     - ``pool_room.small``
     - fires at cycle 9038
   * - ``SegFreedEmpty``
     - ``seg_released_linked``, ``mtm_egress_runs``: a pool segment released
       once its continuation is set, before the release position reaches its
       end
     - ``pool_release.small``
     - fires at cycle 4641
   * - ``IdleSegFreedEmpty``
     - ``idle_return_busy``, ``mtm_reserve_be``: the pool told of an idle
       return whenever the queue stands in a pool segment and no ingress writes
       to it
     - ``pool_idle.small``
     - fires at cycle 2856
   * - ``RoomBound``
     - ``fixed_without_room``, ``mtm_reserve_be``: a best-effort frame placed
       in the fixed segment without room
     - ``pool_threshold.small``
     - fires at cycle 4479
   * - ``WriteOnFreeWord``
     - ``ring_without_room``, ``mtm_pool``: the ring room is the whole ring,
       whatever its occupancy
     - ``ring_desc.small``
     - fires at cycle 10298
   * - ``WriteOwnSegment``
     - ``ring_header_outside``, ``mtm_reserve``: a ring frame's header placed
       as if the ring had N banks
     - ``ring_broadcast_half.small``
     - fires at cycle 625
   * - ``ReadHeldWord``
     - ``ring_cleared_at_start``, ``mtm_egress_ring``: the descriptor bit
       cleared from the first beat on, before the last read
     - ``ring_broadcast.small``
     - fires at cycle 1005
   * - ``RefWriteOnFreeWord``
     - ``ref_behind_frame``, ``mtm_reserve_be``: a reference in the fixed
       segment placed one word behind its position
     - ``ring_order.small``
     - fires at cycle 229, ``ReadHeldWord`` printed first
   * - ``RefWriteOwnQueue``
     - ``ref_in_next_queue``, ``mtm_reserve``: a reference written at the place
       computed for the next port's queue
     - ``ring_order.small``
     - fires at cycle 146
   * - ``RefNoWriteOnReadBank``
     - ``ref_ignores_read``, ``mtm_reserve_arb``: a reference writer ignores a
       read of its bank
     - ``ring_order.small``
     - fires at cycle 150
   * - ``RefOneWritePerBank``
     - ``ref_never_loses``, ``mtm_reserve_arb``: a reference writer never loses
       its bank to an older write
     - ``ring_order.small``
     - fires at cycle 151
   * - ``WriteOwnSegment``
     - ``lent_ring_write``, ``mtm_pool``: the ring room ignores a lent segment, so a ring frame is written into it
     - ``ring_lend.small``
     - fires at cycle 22556
   * - ``ReadOwnSegment``
     - ``lent_ring_read``, ``mtm_pool``: the same fault, the ring frame read from the lent segment
     - ``ring_lend.small``
     - fires at cycle 22613
   * - ``GrantOutsideRing``
     - ``claimed_granted_in_use``, ``mtm_pool``: a claimed segment offered as free while the ring holds a frame
     - ``ring_lend.small``
     - fires at cycle 20655
   * - ``RingBankOnlyRing``
     - ``claimed_written_in_use``, ``mtm_pool``: the same fault, a unicast frame written into a ring bank
     - ``ring_lend.small``
     - fires at cycle 20657
   * - ``RingWriteInRing``
     - ``ring_write_outside``, ``mtm_reserve``: a ring frame placed as if the ring had N banks
     - ``ring_broadcast_half.small``
     - fires at cycle 625
   * - ``RingReadBeforeClear``
     - ``ring_clear_unread``, ``mtm_egress_ring``: the descriptor bit cleared from the first beat on
     - ``ring_broadcast.small``
     - fires at cycle 997
   * - ``ClearOfSetBit``
     - ``ring_clear_twice``, ``mtm_egress_ring``: the same fault, the bit cleared again at the last read
     - ``ring_broadcast.small``
     - fires at cycle 998
   * - ``ClearInOrder``
     - ``ring_clear_behind``, ``mtm_egress_ring``: the same fault, the second clear behind a newer frame
     - ``ring_broadcast.small``
     - fires at cycle 1005
   * - ``RefInBound``
     - ``ref_never_written``, ``mtm_reserve``: a reference command never issued
     - ``ring_order.small``
     - fires at cycle 6274
   * - ``RingRsvExact``
     - ``alloc_words_short``, ``binding``: the allocation one word short
     - ``ring_desc.small``
     - fires at cycle 835
   * - ``RingReleaseExact``
     - ``alloc_words_long``, ``binding``: the allocation one word long
     - ``ring_desc.small``
     - fires at cycle 11385
   * - ``DescInOrder``
     - ``desc_skipped``, ``binding``: the next descriptor index one ahead
     - ``ring_order.small``
     - fires at cycle 145
   * - ``RefWordRight``
     - ``ref_other_desc``, ``binding``: the same input, the reference expected with the next index
     - ``ring_order.small``
     - fires at cycle 146
   * - ``RingReadOffered``
     - ``read_off_rotation``, ``binding``: port 0 reads seen one bank over
     - ``ring_broadcast.small``
     - not caught: no assertion fires
   * - ``ReadsApart``
     - ``reads_doubled``, ``binding``: the reads of port 0 seen on port 1 as well
     - ``ring_broadcast.small``
     - not caught: RingReadBeforeClear fires first and ReadsApart never


Every row of the earlier table fires its named assertion. In most rows an assertion of the RTL
itself fires in the same cycle or earlier, and the test log of each row names
the first one. The last column names the first checker assertion printed when
it is not the row's own, in the same cycle or before it. The rows of the
ring and the references (``ring_without_room`` to ``ref_never_loses``) came
with the multicast ring. The rows from ``lent_ring_write`` on are new. Their
run (``make checker-faults CHECKER_COMMIT=0338dba CHECKER_PARALLEL=2``) was
started but had not reached the rows when this version was committed, so
none of them is shown to fire yet. Its base runs of ``pool_idle.small``,
``pool_room.small``, ``pool_threshold.small``, ``pool_release.small``,
``review.small``, ``ring_broadcast.small`` and ``ring_broadcast_half.small``
passed with every assertion silent, the new attribution of ring writes in
``WriteOwnSegment`` included.

Four rows of the earlier table were moved, because their lines no longer
reached the assertion:

* ``sched_in_be_bank`` replaces a row that gave every write the scheduled
  queue. Best-effort words take their bank from a register that the reserve
  fills when the word before is granted, so that line changes only the
  scheduled placement, which already uses the scheduled queue, and
  ``smoke.small`` passed with the checker silent.
* ``seg_released_linked`` replaces a row that ended the release run one word
  early. That fault acts only when a frame ends exactly one word before the
  end of a linked segment, which ``pool_release.small`` was not shown to
  reach.
* ``idle_return_busy`` plants its line where the reserve reports an idle
  return to the pool, so the pool frees the segment whatever the return
  condition. The earlier row dropped only the condition that the release
  position equals the reservation position, and ``pool_idle.small`` passed
  with the checker silent. The egress reports ``be_idle`` only while no
  best-effort frame waits, and with no write and no reservation outstanding
  the queue then holds no unread word. A fault in that condition alone is
  caught by ``segs_bmc`` only, whose reader model reports ``be_idle`` more
  often (see Running).
* ``fixed_without_room`` runs ``pool_threshold.small``, in which a frame meets
  a full fixed segment with the pool disabled and no pool segment held, so
  the room bound of the queue is one segment. In ``pool_room.small`` the
  queue held pool segments, and ``WriteOnFreeWord`` fired instead.

``seg_offered_held`` and ``ring_without_room`` plant the same faults as
before in the lines that the lending pool rewrote. Two reference rows needed
a second choice. A row that let references ignore the bank reads of the
egress passed ``ring_broadcast.small`` with the checker silent, because there
the queues hold only references, which are read once a frame, so
``ref_ignores_read`` runs ``ring_order.small``, in which references meet
unicast frames of their queues. A row in which a reference writer never made
another writer lose passed ``ring_order.small`` with the checker silent, and
``ref_never_loses``, in which a reference writer never loses to an older
writer, replaces it.

The rows ran on one build with the row select. ``CHECKER_SEPARATE=1`` was not
run to the end on this version, because each of its copies needs a full
build of the testbench, which took more than 25 minutes a row on the shared
machine.
