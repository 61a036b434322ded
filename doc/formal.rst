Buffer core proofs
==================

The proofs run SymbiYosys on the formal build (``MTM_BUILD_FORMAL``), which
has 2 ports, 4 queues, 6 banks of 8 words with one fixed bank per queue, and
frames of at most 28 bytes. The harness ``mtm_formal_core`` contains the real
``mtm_reserve`` and ``mtm_bankarray``. One ``mtm_formal_ingress`` per port
drives the reservation and write ports from free inputs, and a reader model in
the harness stands for the egress read side. Yosys reads the RTL with
``SYNTHESIS`` defined, so the RTL's own concurrent assertions are not part of
the proofs.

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

The harness records, for every bank word, the frame (context and sequence
number) and the word index of its last write and whether it has been read,
and a table of the reserved frames. Frame identities come from the ingress
model, positions come from the RTL's write commands.

Properties
----------

Bounded tasks run smtbmc with bitwuzla to the depth given, counted in clock
cycles from reset. The unbounded task runs abc pdr.

.. list-table::
   :header-rows: 1

   * - Task
     - Depth
     - Properties
   * - ``words_bmc``
     - 11
     - A grant goes only to a reserved frame. A write never lands on a word
       that has not been read, and a rewrite lands on its own header. Every
       read finds the expected word of the expected frame, written and not yet
       read. The frontier lies between the release point and the reservation
       pointer, which are at most 8 words apart, and the reader never passes
       the frontier.
   * - ``value_bmc``
     - 14
     - One symbolic word, chosen at a free write, is read back exactly once, at
       its position in its frame and with its value (or the rewritten header),
       and its frame is not left before it is read.
   * - ``order_bmc``
     - 15
     - Of two symbolic reservations in one queue, the header of the earlier one
       is read first. Same-cycle scheduled reservations count in ascending port
       order.
   * - ``banks_pdr``
     - unbounded
     - At most one write per bank and cycle, no write to a bank read in the
       same cycle, and every write lands in a bank of its own queue.
   * - ``grant_bmc``
     - 24
     - A write request is granted by its 17th cycle (GrantBound 17).

The grant bound is 17 because a waiting write loses a cycle only to a grant
of the one older context of its bank, at most 9 writes (header, 7 data words
and the rewrite), or to a read of a word between the release point and the
waiting write, at most 7. The same property as ``grant_pdr`` (abc pdr) does not
close and is not part of ``make formal``. The ``reach`` task covers a tracked
word read back, a word written again after it was read, the second tracked
header read and a long wait, so the bounded depths reach word reuse.

A bank is freed only when empty is not proved, because this version has no
pool banks to free. The bank tables of the harness are sized by ``NumBanks``,
so pool banks can be added to the placement and to ``WriteOwnBank``.

The grant proof uses no fairness assumption on the reader, because every lost
cycle is either a grant of an older write to the same bank or a read of that
bank, the reader reads only written words behind the frontier, and the
frontier stays at or behind the waiting write. An egress that re-reads frames
can read a bank for longer, so a build with pool banks or re-reads should set
``ReadRun`` to the longest run of reads allowed on one bank.

Running
-------

``make formal`` runs every task and fails when a proof fails or is undecided.
``make formal-faults`` copies the RTL for each row of ``faults.txt``, applies
its one-line fault and expects the named task to fail. ``reach`` checks that
the covers are reachable.

Top-level checker
-----------------

``mtm_core_checker`` carries the same properties as concurrent assertions in
terms of the signals between the ingress, reserve, bank array and egress, and
``mtm_core_bind.sv`` binds it into ``mtm_top`` in every top-level test of the
large and small builds. It keeps a shadow of every bank word, held from its
write until the release point passes it, and compares every read word with
the shadow two cycles after the read command.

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
