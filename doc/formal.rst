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
within a few cycles of reset. A threshold that is free in every cycle leaves
a symbolic product in the reserve and made the bounded proofs about ten times
slower, so it is not used.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Status
   * - Ring off, 2 pool segments of one bank
     - run, every task below
   * - One pool bank per segment with the multicast ring on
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

Bounded tasks run smtbmc with bitwuzla to the depth given, counted in clock
cycles from reset. Each property is an immediate assertion over registered
history, so that Yosys reads it.

.. list-table::
   :header-rows: 1

   * - Task
     - Depth
     - Properties
   * - ``words_bmc``
     - WORDS_DEPTH
     - A grant goes only to a reserved frame. A write never lands on a word
       that has not been read, and a rewrite lands on its own header. Every
       read finds the expected word of the expected frame, written and not yet
       read, also across detours, continuations and returns. The frontier lies
       between the release point and the reservation pointer, the reader never
       passes the frontier, and a queue never holds more than 8 words for its
       fixed segment and 8 for each pool segment it holds. An idle-queue return
       comes only while the queue is idle in a pool segment.
   * - ``value_bmc``
     - VALUE_DEPTH
     - One symbolic word, chosen at a free write, is read back exactly once, at
       its position in its frame and with its value (or the rewritten header),
       and its frame is not left before it is read.
   * - ``order_bmc``
     - ORDER_DEPTH
     - Of two symbolic reservations in one queue, the header of the earlier one
       is read first. Same-cycle scheduled reservations count in ascending port
       order.
   * - ``banks_bmc``
     - BANKS_DEPTH
     - At most one write per bank and cycle, no write to a bank read in the
       same cycle, and writes of one bank in one cycle are of one queue. Every
       write lands in a fixed bank of its own queue or in a pool segment held
       by its best-effort queue, and every pool read is of a segment held by
       the reading queue. A segment is granted only while no queue holds it,
       and it is the lowest such segment. A segment is released, by the reader
       or by an idle-queue return, only by its holder and only when none of
       its words is unread.
   * - ``grant_bmc``
     - GRANT_DEPTH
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

BANKS_NOTE

The ``reach`` task (depth 26) covers these events, first reached at the
cycle given:

.. list-table::
   :header-rows: 1

   * - Cover
     - Cycle
   * - tracked word read back
     - 7
   * - word written again after it was read
     - 9
   * - second tracked header read after the first
     - 10
   * - pool word read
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

DEPTH_NOTE

Running
-------

``make formal`` runs every task and fails when a proof fails or is undecided.
``make formal-faults`` copies the RTL for each row of ``faults.txt``, applies
its one-line fault and expects the named task to fail. ``reach`` checks that
the covers are reachable.

FORMAL_FAULTS

Top-level checker
-----------------

``mtm_core_checker`` carries the same properties as concurrent assertions in
terms of the signals between the ingress, reserve, bank array and egress, and
``mtm_core_bind.sv`` binds it into ``mtm_top`` in every top-level test of the
large and small builds. It keeps a shadow of every bank word, held from its
write until the release point passes it, and compares every read word with
the shadow two cycles after the read command. Words of scheduled queues are
released by the release vpos, words of a best-effort fixed segment by the
fixed count that the egress reports, and a pool segment is released whole
when the egress or an idle-queue return releases it.

A pool bank belongs to the best-effort queue that holds its segment. The
checker learns the holder from the grants between ``mtm_reserve`` and
``mtm_pool``, and the destination of each port's best-effort writes from its
last accepted reservation. A pool write must go to a segment held by the
writer's destination queue, a pool read to a segment held by the reading
port's best-effort queue, and a grant to a segment that no queue holds. A
segment must be released by its holder with every written word read, except
a segment that held a frame dropped as too long, whose data words the egress
skips unread.

``make checker-faults`` shows that each assertion can fire. For each row of
``checker_faults.txt`` it copies the RTL and testbench, replaces one line,
builds the small-build testbench with the options of ``dv/run_tests.py`` and
runs the named top-level test. The row passes when the test prints the named
assertion of ``u_core_checker``. The runs raise the Verilator and testbench
error limits, so that every assertion of the failing cycle is printed, and
they compile the generated C++ without optimization. The unfaulted copy is
built and run first, and its tests must pass with the checker silent.

The table gives the run of ``make checker-faults CHECKER_COMMIT=40ae296``.
The RTL of that commit was used because the tree did not build while the pool
unit was being added. Cycles count from time zero, reset included. In every
row the named assertion fired in the first cycle in which any assertion
fired. The unfaulted ``smoke.small`` and ``review.small`` passed with the
checker silent.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Fault
     - Test
     - Result
   * - ``WriteOnlyGranted``
     - ``mtm_reserve_arb``: the grant ignores ``live_i``
     - ``smoke.small``
     - fires at cycle 12, with ``OneWritePerBank`` in the same cycle
   * - ``NoWriteOnReadBank``
     - ``mtm_bankarray``: ``rd_busy_o`` held low
     - ``smoke.small``
     - fires at cycle 174
   * - ``OneWritePerBank``
     - ``mtm_reserve_arb``: a younger write never loses its bank
     - ``review.small``
     - fires at cycle 20332
   * - ``GrantInBound``
     - ``mtm_bankarray``: bank 2(N + 2) always reported read
     - ``review.small``
     - fires at cycle 28613
   * - ``ReadValue``
     - ``mtm_bankarray``: the read crossbar selects the neighbouring bank
     - ``smoke.small``
     - fires at cycle 176
   * - ``ReadHeldWord``
     - ``mtm_reserve_age``: ``older_o`` inverted
     - ``review.small``
     - fires at cycle 20333
   * - ``WriteOnFreeWord``
     - ``mtm_reserve_sched``: same-cycle reservations all placed at the
       reservation position
     - ``review.small``
     - fires at cycle 20333
   * - ``RewriteOnHeldHeader``
     - ``mtm_reserve``: a rewrite goes to the next word instead of the header
     - ``smoke.small``
     - fires at cycle 457
   * - ``WriteOwnClassBank``
     - ``mtm_reserve``: every write placed in the scheduled queue
     - ``smoke.small``
     - fires at cycle 172
   * - ``RoomBound``
     - ``mtm_reserve_sched``: scheduled reservations accepted without room
     - ``review.small``
     - fires at cycle 25671
   * - ``FrontierBehindRsvPtr``
     - ``mtm_reserve_sched``: the reservation position advanced one word short
     - ``smoke.small``
     - fires at cycle 458
   * - ``RsvPtrForward``
     - ``mtm_reserve_sched``: an idle scheduled queue's reservation position
       falls back to its release position
     - ``smoke.small``
     - fires at cycle 244
   * - ``ReleaseForward``
     - ``mtm_egress``: the release position one word behind the header
     - ``smoke.small``
     - fires at cycle 175

Every assertion of the checker fired through a one-line fault. The faults in
``mtm_reserve`` and ``mtm_egress`` name lines of the version without pool
segments. A row whose line is no longer found once fails the target, so such a
row must be moved to the new line before the target passes again.
