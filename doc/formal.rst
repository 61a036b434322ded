Buffer core proofs
==================

The proofs run SymbiYosys on the formal build (``MTM_BUILD_FORMAL``), which
has 2 ports, 4 queues and 6 banks of 8 words: one fixed bank per queue and 2
pool banks, which form 2 pool segments of one bank each. Frames are at most 28
bytes. The harness ``mtm_formal_core`` contains the real ``mtm_reserve``,
``mtm_pool`` and ``mtm_bankarray``. One ``mtm_formal_ingress`` per port
drives the reservation and write ports from free inputs, and a reader model in
the harness stands for the egress read side. Yosys reads the RTL with
``SYNTHESIS`` defined, so the RTL's own concurrent assertions are not part of
the proofs.

The pool is enabled in every task, with the threshold fixed by the harness
parameter ``Threshold``. It is 0 in every task, so a best-effort frame that
finds its queue holding any word detours whenever a segment is free and the
queue has fewer than two detour records, and the placement reaches the pool
within a few cycles of reset. A threshold that changes during a proof is not
modelled.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Status
   * - Ring off, 2 pool segments of one bank
     - run, every task below
   * - Multicast ring of one bank, 1 pool segment of one bank
     - not run, because this version has no multicast ring

Ingress model
-------------

Each port has one scheduled and one best-effort write context and follows the
ingress rules of the interface specification:

* A scheduled request is valid for one cycle, only while the port has no
  scheduled frame in progress, and asks for 2 to 8 words.
* A best-effort request is held until it is acknowledged and is made only
  while the best-effort context is free. Its destination map is any nonzero
  map, so multicast requests are made and refused.
* The header is written first, then the data words in order, and a scheduled
  frame ends with its rewrite. A scheduled frame writes 1 to its reserved
  words less one data words, and a best-effort frame writes exactly its
  reservation.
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
     - no frame of the queue is being read

The harness records, for every bank word, the frame (context and sequence
number) and the word index of its last write and whether it has been read,
and a table of the reserved frames. Frame identities come from the ingress
model, positions come from the RTL's write commands. It also records the
holder of every pool segment, set when the reserve is granted the segment
that ``mtm_pool`` offers and cleared by a segment release or an idle-queue
return.

Properties
----------

Each property is an immediate assertion over registered history, so that
Yosys reads it. Bounded tasks run smtbmc with bitwuzla to the depth given,
which counts clock cycles from the reset cycle. ``banks_pdr`` runs abc pdr and
holds in every reachable state.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Properties
   * - ``words_bmc``
     - smtbmc bitwuzla
     - 11
     - A grant goes only to a reserved frame. A write never lands on a word
       that has not been read, and a rewrite lands on its own header. Every
       read finds the expected word of the expected frame, written and not yet
       read, also after a detour. The frontier lies between the release point
       and the reservation pointer, the reader never passes the frontier, and
       a queue never holds more than 8 words for its fixed segment and 8 for
       each pool segment it holds. An idle-queue return comes only while the
       queue is idle in a pool segment.
   * - ``value_bmc``
     - smtbmc bitwuzla
     - 12
     - One symbolic word, chosen at a free write, is read back exactly once, at
       its position in its frame and with its value (or the rewritten header),
       and its frame is not left before it is read.
   * - ``order_bmc``
     - smtbmc bitwuzla
     - 12
     - Of two symbolic reservations in one queue, the header of the earlier one
       is read first. Same-cycle scheduled reservations count in ascending port
       order.
   * - ``banks_pdr``
     - abc pdr
     - unbounded
     - At most one write per bank and cycle, no write to a bank read in the
       same cycle, and writes of one bank in one cycle are of one queue. Every
       write to a fixed bank is of a queue that owns the bank. A granted
       segment is the lowest segment that no queue holds.
   * - ``segs_bmc``
     - smtbmc bitwuzla
     - 16
     - A segment is granted only while no queue holds it. Every pool write
       lands in a segment held by the writer's best-effort queue, and every
       pool read is of a segment held by the reading queue. A segment is
       released, by the reader or by an idle-queue return, only by its holder
       and only when none of its words is unread.
   * - ``grant_bmc``
     - smtbmc bitwuzla
     - 24
     - A write request is granted by its 17th cycle (GrantBound 17).

The grant bound is 17 because a waiting write loses a cycle only to a grant
of the one older context of its bank, at most 9 writes (header, 7 data words
and the rewrite), or to a read of a word between the release point and the
waiting write, at most 7. A pool bank holds one segment of one queue, so the
same count applies to it. The grant proof uses no fairness assumption on the
reader, because every lost cycle is either a grant of an older write to the
same bank or a read of that bank, the reader reads only written words behind
the frontier, and the frontier stays at or behind the waiting write. An
egress that re-reads frames can read a bank for longer, so a harness with
re-reads should set ``ReadRun`` to the longest run of reads allowed on one
bank.

Two runs of abc pdr were made on all the bank and segment rules with the pool
in the build, and each was stopped after 21 minutes. The first ran plain
``pdr``, and the second ran ``scorr`` and ``dc2`` before ``pdr``. Both proved
the rules now in ``banks_pdr``, and the rule that a segment is granted only
while no queue holds it, within a few minutes. Both left the four
segment-holder rules of each port undecided. Those rules are therefore split
off into the bounded ``segs_bmc``. A later pdr run of the bank rules with the
grant rule alone among the pool rules proved the others but had not decided
the grant rule after 18 minutes, so that rule moved to ``segs_bmc`` as well.
That run proved every rule now in ``banks_pdr``. The following run of
``make formal-banks_pdr`` proved all of them except ``WriteOwnBank`` of port
0, which it had not decided when it was stopped after 30 minutes, so
``banks_pdr`` and ``make formal`` do not pass reliably within the budget.

Depth
^^^^^

The ``reach`` task (depth 26) shows how deep a frame-level sequence through
the pool lies. It covers these events, first reached in the step given. Step 0
is the reset cycle, so an event in step n lies within a bounded proof of depth
n + 1 or more.

.. list-table::
   :header-rows: 1

   * - Cover
     - Step
   * - tracked word read back
     - 7
   * - reader leaves the fixed segment for a detour
     - 9
   * - word written again after it was read
     - 9
   * - pool word read
     - 10
   * - second tracked header read after the first
     - 10
   * - write waiting 7 cycles (with ``GrantBound`` 8)
     - 11
   * - idle-queue return
     - 13
   * - segment granted again after a release
     - 14
   * - continuation to the next segment followed
     - 22
   * - continuation to the fixed segment followed
     - 22
   * - segment released by the reader
     - 23
   * - segment released while a write of its queue lands in the next segment
       (``ReleaseBesideWrite``)
     - 23

A best-effort frame detours, and its words are read from the pool, within the
depth of every bounded task. An idle-queue return and a second grant of a
released segment lie within ``segs_bmc`` (16). The reader following a
continuation, to the next segment or back to the fixed segment, needs a depth
of 23, and a segment released by the reader a depth of 24, so only
``grant_bmc`` (24) reaches them. The words, value, order and segment-holder
rules are therefore not proved through a continuation or a return. In these
tasks the solver time of a step roughly doubles with each step past the
tenth, and the depths were chosen to keep ``make formal`` near its budget of
20 minutes on 2 cores. The wall time on a shared machine is not stable, so it
is not given here. Reads across continuations and returns are checked by the
top-level checker below, in simulation only.

A run of ``segs_bmc`` to depth 24 was stopped in step 16, after the first 16
steps had passed.

Ring configurations
^^^^^^^^^^^^^^^^^^^

The requirements ask for every proof to run twice, with the multicast ring
off and with a one-bank ring. This version has no multicast ring, so only the
ring-off configuration runs, and both pool banks serve best-effort detours.
The cover ``ReleaseBesideWrite`` of ``reach`` shows that a pool segment can
be released while a write of a later frame of its queue lands in the segment
that continues it (Design review, finding 10). The one-bank-ring
configuration is not run.

Running
-------

``make -j2 formal`` runs every task and fails when a proof fails or is
undecided. ``make formal-<task>`` runs one task. ``reach`` checks that the
covers are reachable. ``make formal-faults`` copies the RTL for each row of
``faults.txt``, applies its one-line fault and expects the named task to fail.
A task still running after 30 minutes counts as not caught.

The planted faults are deliberate test bugs. The table gives the run of
``make formal-faults`` with the step of the first failing assertion. The rows
of ``banks_pdr`` and ``segs_bmc`` were run again, by name with
``dv/formal/run_faults.py``, after ``GrantFreeSegment`` moved to
``segs_bmc``, and the table gives that run.

.. list-table::
   :header-rows: 1

   * - Fault
     - Task
     - Change
     - Result
   * - ``frontier_ignores_writer``
     - ``words_bmc``
     - ``mtm_reserve``: the frontier is the reservation pointer, ignoring
       outstanding writes
     - fails, ``ReadWrittenWord`` in step 3
   * - ``sched_order_reversed``
     - ``order_bmc``
     - ``mtm_reserve_sched``: same-cycle scheduled reservations placed in
       descending port order
     - fails, ``SecondAfterFirst`` in step 4
   * - ``write_beside_read``
     - ``banks_pdr``
     - ``mtm_reserve_arb``: a write granted on a bank that is being read
     - fails, ``NoWriteOnReadBank`` in step 5
   * - ``both_writers_lose``
     - ``grant_bmc``
     - ``mtm_reserve_arb``: both colliding writes lose, whatever their age
     - fails, ``GrantInBound`` in step 20
   * - ``read_wrong_row``
     - ``value_bmc``
     - ``mtm_bankarray``: a read addresses the write row
     - fails, ``TrackedValue`` in step 8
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
     - not caught: the task passes at depth 11
   * - ``seg_offered_held``
     - ``segs_bmc``
     - ``mtm_pool``: segment 0 offered while it is held
     - fails, ``GrantFreeSegment`` in step 11
   * - ``seg_highest_free``
     - ``banks_pdr``
     - ``mtm_pool``: the highest free segment offered
     - fails, ``GrantLowestSegment`` in step 6
   * - ``detour_wrong_seg``
     - ``segs_bmc``
     - ``mtm_reserve_be``: a detour writes to the other segment than the one
       granted
     - fails, ``WriteOwnSegment`` in step 7
   * - ``record_wrong_seg``
     - ``segs_bmc``
     - ``mtm_reserve_be``: a detour record names the other segment
     - fails, ``ReadOwnSegment`` in step 10
   * - ``idle_return_busy``
     - ``segs_bmc``
     - ``mtm_reserve_be``: an idle-queue return without the release point at
       the reservation pointer
     - fails, ``IdleSegFreedEmpty`` in step 9

Every fault but ``fixed_without_room`` makes its task fail. That fault lets a
frame into the fixed segment without room. That happens only when the fixed
segment lacks room and the queue cannot detour, because no pool segment is
free or the queue already has two detour records. No word rule is broken
within depth 11 with the fault in place, so ``words_bmc`` passes.
``seg_offered_held`` was also run against a ``banks_pdr`` that still held
``GrantFreeSegment``, and pdr had not decided it after 13 minutes.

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
The checker takes the highest accepted destination of a multicast frame as
the destination of its writes, because a ring frame cannot be told from a
unicast frame at these signals. A ring write into a segment lent to that
queue is therefore not caught by ``WriteOwnSegment``, and only
``WriteOnFreeWord`` catches it, when it lands on an unread word.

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
bugs and never part of the product. The target copies the RTL and testbench
once and plants every row's line in the copy behind a select, so that the
copy holds the old line and each planted line of that place, and row k is
active only with the plusarg ``+fault_row=k`` (k counts the rows of the table
from 1). A continuous assignment or an if condition selects between
right-hand sides or conditions, and a statement between whole statements.
Without the plusarg no row is active. The copy is built once with the options
of ``dv/run_tests.py``, with the generated C++ compiled without optimization.
Each test of the rows is run first without a fault and must pass with every
assertion silent. Each row then runs its test with its row selected, and
passes when the test prints the named assertion of ``u_core_checker``. The
runs raise the Verilator and testbench error limits, so that every assertion
of the failing cycle is printed. ``CHECKER_FAULTS`` runs the named rows in
the order given, ``CHECKER_PARALLEL=2`` runs two tests at a time, and
``CHECKER_SEPARATE=1`` builds one copy with only the row's line replaced for
each row instead, which takes a full build per row.

The table gives the run of ``make checker-faults CHECKER_COMMIT=73fbf1f
CHECKER_PARALLEL=2``, on the version with the multicast ring and lent ring
segments, which passed. An earlier run of the same rows on commit 496de4c gave
the same cycles. Cycles count from time zero, reset
included. The unfaulted tests ``smoke.small``, ``review.small``,
``pool_threshold.small``, ``pool_room.small``, ``pool_release.small``,
``pool_idle.small``, ``ring_order.small``, ``ring_desc.small``,
``ring_broadcast.small`` and ``ring_broadcast_half.small`` passed with every
assertion silent. The run on 496de4c held one more row, for the lent-segment case of
``WriteOwnSegment`` (the ring room ignoring a lent segment, in
``ring_lend.small``). ``ring_lend.small`` failed without any fault on that
version, with the pool holding one segment fewer than the model allows, and
the row was not caught, so it was withdrawn and the lent-segment case is not
shown to fire.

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
     - ``same_cycle_overlap``, ``mtm_reserve_sched``: same-cycle reservations
       all placed at the reservation position
     - ``review.small``
     - fires at cycle 20333
   * - ``RewriteOnHeldHeader``
     - ``rewrite_at_next``, ``mtm_reserve``: a rewrite goes to the next word
       instead of the header
     - ``smoke.small``
     - fires at cycle 457
   * - ``WriteOwnClassBank``
     - ``sched_in_be_bank``, ``mtm_reserve``: a scheduled word placed in the
       best-effort queue of its destination
     - ``smoke.small``
     - fires at cycle 243
   * - ``RoomBound``
     - ``no_room_check``, ``mtm_reserve_sched``: scheduled reservations
       accepted without room
     - ``review.small``
     - fires at cycle 25671
   * - ``FrontierBehindRsvPtr``
     - ``rsv_ptr_short``, ``mtm_reserve_sched``: the reservation position
       advanced one word short
     - ``smoke.small``
     - fires at cycle 458
   * - ``RsvPtrForward``
     - ``rsv_ptr_back``, ``mtm_reserve_sched``: an idle scheduled queue's
       reservation position falls back to its release position
     - ``smoke.small``
     - fires at cycle 244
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


Every row fires its named assertion. In most rows an assertion of the RTL
itself fires in the same cycle or earlier, and the test log of each row names
the first one. The last column names the first checker assertion printed when
it is not the row's own, in the same cycle or before it. The rows of the
ring and the references (``ring_without_room`` to ``ref_never_loses``) are
new in this version.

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
