Mutation testing
================

The mutants are deliberate test bugs. Each one changes a single line of a
unit's RTL in a scratch copy of ``rtl/`` and ``dv/``, never in the product,
and ``make mutants`` expects the unit testbench named for it to fail. The
lines were drawn once with ``shuf``, and every fault comes from a fixed list
of operators. The table of mutants, ``dv/mutants/table.tsv``, was committed
before any mutant was run.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Test
   * - ``mtm_bankarray``
     - ``mtm_bankarray.sv`` and the RAM wrappers ``mtm_sram_sp.sv`` and
       ``mtm_sram_2p.sv``
     - ``unit_bankarray``, or ``unit_ingress`` for ``mtm_sram_2p.sv``
   * - ``mtm_egress``
     - ``mtm_egress*.sv``
     - ``unit_egress``
   * - ``mtm_gate``
     - ``mtm_gate*.sv``
     - ``unit_gate``
   * - ``mtm_ingress``
     - ``mtm_ingress*.sv``
     - ``unit_ingress``
   * - ``mtm_pool``
     - ``mtm_pool.sv``
     - ``unit_pool``
   * - ``mtm_regs``
     - ``mtm_regs*.sv``
     - ``unit_regs``
   * - ``mtm_reserve``
     - ``mtm_reserve*.sv``
     - ``unit_reserve``

A row names the unit's own testbench. The bankarray testbench does not
build ``mtm_sram_2p.sv``, so a fault there is run against the smallest unit
testbench that does.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads the unit files and keeps the lines on which an
operator applies. It leaves out comments, blank lines, module headers and
port lists, declarations, assertion macros, code under ``ifdef`` (the
synthesis macro branches and the simulation-only check logic), loop headers
and the generate conditions of elaboration checks. A loop header only
unrolls the lines below it, and a bound past the array would index outside
it, which the language leaves undefined.

A line is control when it holds a condition, a case, a conditional
operator, a compare or a logical operator, or when it assigns a valid,
ready, enable, state, grant or similar handshake signal. Every other line is
data. The script draws two control and two data lines per unit, and the
last line of each class goes to the unit with the most candidates of that
class (``mtm_gate`` for control, ``mtm_egress`` for data), 15 of each in
all. ``shuf`` takes a fixed random source, 1 MiB of repeated ``montuno``
lines (the bytes of ``yes montuno | head -c 1M``), so the draw can be
repeated.

Each line takes the first operator of this list that applies to it, at its
first place on the line.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - ``eq``
     - ``==`` to ``!=``
   * - ``ne``
     - ``!=`` to ``==``
   * - ``and``
     - ``&&`` to ``||``
   * - ``or``
     - ``||`` to ``&&``
   * - ``compare``
     - ``<`` to ``<=``, ``>`` to ``>=``, ``<=`` to ``<``, ``>=`` to ``>``
       (a non-blocking assignment is not a compare)
   * - ``not``
     - a logical negation dropped
   * - ``plus_one``, ``minus_one``
     - ``+ 1`` or ``- 1`` to ``+ 0`` or ``- 0``, outside index and cast
       widths
   * - ``ternary``
     - the two arms of a conditional operator swapped
   * - ``const``
     - ``1'b1`` to ``1'b0`` or back
   * - ``index``
     - a constant bit index, or an index ``N-1``, off by one
   * - ``stuck``
     - the right-hand side of an assignment replaced by ``'0``, except for
       an enum variable

Each row of the table gives the id, unit, file, line, class, operator, the
old text, the new text and the test. Rows are only added to the table, with
``draw.py --add UNIT CLASS COUNT``, which draws among the lines that the
table never held. A row leaves the table only when it does not build or its
line is gone, and a comment in the table takes its place.

Second draw
~~~~~~~~~~~

The first 30 rows were drawn from the RTL of commit 969bc82, before the
multicast ring, the lending of ring segments, the split of the egress and the
trim of the guard band. Rows m34 to m53 cover the code added or changed since
then. ``draw.py --since 969bc82 20`` keeps the candidate lines of every unit
that ``git diff -U0 969bc82..HEAD`` reports as added or changed, leaves out
the lines the table already holds, and draws 10 control and 10 data lines
with the same ``shuf`` source. The draw was made on commit d4f97e5, and the
rows were committed before any of them was run.

``--skip`` leaves out the lines of ``mtm_gate_guard.sv``, ``mtm_reserve.sv``,
``mtm_reserve_be.sv`` and ``mtm_pool.sv``, which were being changed on other
branches at the time of the draw, so that the rows keep their text. The
remaining candidates were 92 lines of the new ring reader
``mtm_egress_ring.sv``, 40 of ``mtm_egress_reader.sv``, 29 of
``mtm_regs.sv``, 4 of ``mtm_bankarray.sv``, 2 each of ``mtm_egress_out.sv``
and ``mtm_egress_runs.sv`` and 1 of ``mtm_reserve_age.sv``. The draw gave
16 rows to ``mtm_egress_ring.sv``, 3 to ``mtm_regs.sv`` and 1 to
``mtm_bankarray.sv``. No row of the second draw lies in a file that
another branch was changing.

Rows that left the table
~~~~~~~~~~~~~~~~~~~~~~~~

Three rows of the first draw assigned ``'0`` to an enum variable, which
Verilator refuses (``ENUMVALUE``): m14 (``mtm_gate_exec.sv`` line 137), m25
and m26 (``mtm_regs.sv`` lines 155 and 147). The ``stuck`` operator was then
changed to skip enum variables, and a compare on a continuation line was
counted as control. None of the other rows changed with this. Rows m31 (gate,
data), m32 and m33 (regs, data) were added in their place. The first 30 rows
come from ``draw.py`` as committed with the table.

Running the mutants
-------------------

The mutants are run by the test runner, ``dv/run_tests.py --mutants DIR``,
with ``MUTANTS_DIR`` (default ``$(BUILD_DIR)/mutants``) as the scratch and
log folder. The unit builds and unit tests of the runner are the unfaulted
base. A unit test must pass, or each mutant of that test ends in an error.
``make mutants`` alone runs the unit tests and the mutants on
``MUTANTS_JOBS`` cores (default 2) through ``dv/mutants/run.py``, which also
takes a list of mutant ids. When ``make`` has both ``test`` and ``mutants``
as goals, as in CI, the runner of ``make test`` takes on the mutants, so
each unit is built once and one pool of cores serves tests and mutants.

Each mutant starts as soon as its unit build is linked, beside the unfaulted
run. It copies ``rtl/`` and ``dv/``, replaces the old text on the line
nearest the given one that holds it exactly once (the RTL moves on after the
draw, and a row whose text is gone from its file ends in an error), and
builds and runs the test with the copy's own ``dv/run_tests.py`` functions,
so flags, plusargs and pass lines are those of ``make test``. The build
starts from a copy of the unit's objects. Generated files equal to the
unchanged ones keep their time stamps, so only the code that the fault
changed is compiled again. Each mutant takes one core. A run that passes
takes as long as the unfaulted one, so on a loaded machine the wall-clock
limit of a run (1,800 s by default) can be raised with
``MUTANTS_TIMEOUT`` for ``make mutants`` alone.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - killed
     - the test failed through a testbench check, an assertion or the
       testbench's cycle watchdog (a ``%Fatal`` or ``%Error`` line in the log)
   * - survived
     - the test passed
   * - equivalent
     - the test passed and ``eqy`` with ``dv/mutants/eqy/<id>.eqy``, or
       ``sby`` with ``dv/mutants/sby/<id>.sby``, proves the mutated RTL
       equivalent to the product
   * - waived
     - the test passed and ``dv/mutants/waivers.txt`` gives a reason (at
       most two rows)
   * - error
     - the mutant did not build, its line did not hold the old text, the
       run hit the wall-clock time-out or ended without a check in the log

A survivor that is neither equivalent nor waived, an error, or a test that
fails without a mutant makes the target fail. A build error or a time-out
is never counted as a kill.

Results
-------

The table below is from one run of ``make mutants`` on 2 cores of a shared
machine, and the figures after it are from the same run, which includes the
unit builds and unit tests that the mutants start from. The Line column
gives the line of the draw. On this version of the RTL every row found its
old text, most of them further down their file (m27, for example, on line
354 of ``mtm_reserve.sv``), and none left the table.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Line
     - Old
     - New
     - Test
     - Result
   * - m01
     - bankarray
     - ``mtm_sram_sp.sv`` 84
     - ``if (req_i && we_i) begin``
     - ``if (req_i || we_i) begin``
     - ``unit_bankarray``
     - killed, testbench check
   * - m02
     - bankarray
     - ``mtm_bankarray.sv`` 65
     - ``assign rd_busy_o[b] = bank_read;``
     - ``assign rd_busy_o[b] = '0;``
     - ``unit_bankarray``
     - killed, testbench check
   * - m03
     - bankarray
     - ``mtm_sram_2p.sv`` 143
     - ``rd_data_q <= mem_q[rd_addr_i];``
     - ``rd_data_q <= '0;``
     - ``unit_ingress``
     - killed, testbench check
   * - m04
     - bankarray
     - ``mtm_sram_sp.sv`` 85
     - ``mem_q[addr_i] <= wdata_i;``
     - ``mem_q[addr_i] <= '0;``
     - ``unit_bankarray``
     - killed, testbench check
   * - m05
     - egress
     - ``mtm_egress_reader.sv`` 246
     - ``age: head_match ? age_inc(head_status_i.age) : AgeMax``
     - ``age: head_match ? AgeMax : age_inc(head_status_i.age)``
     - ``unit_egress``
     - killed, testbench check
   * - m06
     - egress
     - ``mtm_egress.sv`` 107
     - ``assign put_back = head_alone && (head.cls == ClassScheduled) && (head.age >= DecideAge) &&``
     - ``assign put_back = head_alone && (head.cls != ClassScheduled) && (head.age >= DecideAge) &&``
     - ``unit_egress``
     - killed, testbench check
   * - m07
     - egress
     - ``mtm_egress_reader.sv`` 181
     - ``rd_known_d = rd_known_q;``
     - ``rd_known_d = '0;``
     - ``unit_egress``
     - killed, cycle watchdog
   * - m08
     - egress
     - ``mtm_egress_fifo.sv`` 50
     - ``rd_ptr_q <= ptr_inc(rd_ptr_q);``
     - ``rd_ptr_q <= '0;``
     - ``unit_egress``
     - killed, testbench check
   * - m09
     - egress
     - ``mtm_egress.sv`` 208
     - ``pace_words = (scaled >> 8) + 1'b1;``
     - ``pace_words = (scaled >> 8) + 1'b0;``
     - ``unit_egress``
     - killed, testbench check
   * - m10
     - gate
     - ``mtm_gate.sv`` 98
     - ``assign take_req = cfg_req_i.valid && mine && !served_q && (reg_state_q == RegIdle);``
     - ``assign take_req = cfg_req_i.valid && mine && !served_q && (reg_state_q != RegIdle);``
     - ``unit_gate``
     - killed, testbench check
   * - m11
     - gate
     - ``mtm_gate.sv`` 143
     - ``commit_refuse = check_refuse;``
     - ``commit_refuse = '0;``
     - ``unit_gate``
     - killed, testbench check
   * - m12
     - gate
     - ``mtm_gate_exec.sv`` 104
     - ``fetched.close_gap = fetch_close_q;``
     - ``fetched.close_gap = '0;``
     - ``unit_gate``
     - killed, testbench check
   * - m13
     - gate
     - ``mtm_gate.sv`` 154
     - ``pend_due_q <= 1'b0;``
     - ``pend_due_q <= 1'b1;``
     - ``unit_gate``
     - killed, assertion ``DueOnlyPending``
   * - m15
     - ingress
     - ``mtm_ingress.sv`` 213
     - ``assign first_new = '{dest: dest_port, words: sched_words, itime: itime_i};``
     - ``assign first_new = '0;``
     - ``unit_ingress``
     - killed, assertion ``SchedLastWithinReservation``
   * - m16
     - ingress
     - ``mtm_ingress_ctfifo.sv`` 58
     - ``((head_count_q + head_count_t'(inflight_q)) < head_count_t'(HeadDepth));``
     - ``((head_count_q + head_count_t'(inflight_q)) <= head_count_t'(HeadDepth));``
     - ``unit_ingress``
     - killed, assertion ``CtFifoHeadRoom``
   * - m17
     - ingress
     - ``mtm_ingress.sv`` 313
     - ``sched_rsp_due_q <= 1'b0;``
     - ``sched_rsp_due_q <= 1'b1;``
     - ``unit_ingress``
     - killed, assertion ``SchedRspOnTime``
   * - m18
     - ingress
     - ``mtm_ingress_staging.sv`` 327
     - ``reads_left_q <= reads_left_d;``
     - ``reads_left_q <= '0;``
     - ``unit_ingress``
     - killed, cycle watchdog
   * - m19
     - pool
     - ``mtm_pool.sv`` 90
     - ``if (grant_i && grant_port_i == port_t'(p)) begin``
     - ``if (grant_i && grant_port_i != port_t'(p)) begin``
     - ``unit_pool``
     - killed, testbench check
   * - m20
     - pool
     - ``mtm_pool.sv`` 123
     - ``assign free_valid_o = free_found;``
     - ``assign free_valid_o = '0;``
     - ``unit_pool``
     - killed, testbench check
   * - m21
     - pool
     - ``mtm_pool.sv`` 89
     - ``held_d[p] = held_q[p];``
     - ``held_d[p] = '0;``
     - ``unit_pool``
     - killed, testbench check
   * - m22
     - pool
     - ``mtm_pool.sv`` 67
     - ``link_d  = link_q;``
     - ``link_d  = '0;``
     - ``unit_pool``
     - killed, testbench check
   * - m23
     - regs
     - ``mtm_regs.sv`` 164
     - ``end else if ((queue_addr.region == QueueRegion) && (int'(queue_addr.index) < NumQueues)) begin``
     - ``end else if ((queue_addr.region != QueueRegion) && (int'(queue_addr.index) < NumQueues)) begin``
     - ``unit_regs``
     - killed, testbench check
   * - m24
     - regs
     - ``mtm_regs.sv`` 156
     - ``end else if (paddr_i == AddrPoolCfg) begin``
     - ``end else if (paddr_i != AddrPoolCfg) begin``
     - ``unit_regs``
     - killed, testbench check
   * - m27
     - reserve
     - ``mtm_reserve.sv`` 268
     - ``wr_cmd_o[p] = wr_grant[p] ? wr_place[p] : '0;``
     - ``wr_cmd_o[p] = wr_grant[p] ? '0 : wr_place[p];``
     - ``unit_reserve``
     - killed, testbench check
   * - m28
     - reserve
     - ``mtm_reserve.sv`` 238
     - ``wr_vpos[p] = wr_req_i[p].rewrite ? base_q[wr_ctx[p]] : next_q[wr_ctx[p]];``
     - ``wr_vpos[p] = wr_req_i[p].rewrite ? next_q[wr_ctx[p]] : base_q[wr_ctx[p]];``
     - ``unit_reserve``
     - killed, assertion ``BestEffortWordPlaced``
   * - m29
     - reserve
     - ``mtm_reserve_be.sv`` 254
     - ``place_next.offset = offset_t'(check_q.words);``
     - ``place_next.offset = '0;``
     - ``unit_reserve``
     - killed, assertion ``PoolOffsetNeverZero``
   * - m30
     - reserve
     - ``mtm_reserve.sv`` 244
     - ``wr_place[p] = run_place(wr_queue[p], '0, wr_vpos[p]);``
     - ``wr_place[p] = '0;``
     - ``unit_reserve``
     - killed, testbench check
   * - m31
     - gate
     - ``mtm_gate_guard.sv`` 271
     - ``line_d = LineFar;``
     - ``line_d = '0;``
     - ``unit_gate``
     - waived in this run, since proved equivalent by sby under
       ``LineBelowLimit`` (see Equivalence proofs)
   * - m32
     - regs
     - ``mtm_regs.sv`` 194
     - ``assign pool_cfg_wdata = pool_cfg_word_t'(pwdata_i);``
     - ``assign pool_cfg_wdata = '0;``
     - ``unit_regs``
     - killed, testbench check
   * - m33
     - regs
     - ``mtm_regs.sv`` 248
     - ``pool_cfg_d   = pool_cfg_q;``
     - ``pool_cfg_d   = '0;``
     - ``unit_regs``
     - killed, testbench check

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Make target
   * - mutants killed, waived, survived, in error
     - 29, 1, 0, 0 of 30
     - ``make mutants``
   * - kills by a testbench check, an RTL assertion, a cycle watchdog
     - 21, 6, 2
     - ``make mutants``
   * - wall time on 2 cores of a machine loaded about 2.5 times over
     - 40 min 3 s
     - ``make mutants``
   * - CPU time (user and system, all processes)
     - 2,405 s, of which 958 s build and run the seven unit testbenches,
       the share that ``make test`` pays when both are goals
     - ``make mutants``

Rows of the second draw
~~~~~~~~~~~~~~~~~~~~~~~

m34 and m36 were run first, by ``dv/mutants/run.py`` and by its
``run_mutant`` function on the same unit builds. The other 18 rows were run
in one call of the test runner on 2 cores, the call that ``make mutants``
makes with the rows named, with the wall-clock limit of a run raised from
1,800 s to 7,200 s::

    python3 dv/run_tests.py --only '^(unit_egress|unit_regs)$' --jobs 2 \
      --timeout 7200 --build-dir build/test --mutants build/mutants \
      --mutant-ids m35 m37 m38 ... m53

Both unfaulted runs passed. The unfaulted ``unit_egress`` run took 343,734
cycles and 393 CPU seconds (1,002 s of wall time on the loaded machine), and
a mutant that survives runs as long. Of the 20 rows, 17 are killed (7 by a
testbench check, 9 by an RTL assertion, 1 by a cycle watchdog). m35 survives
and is proved equivalent (see Equivalence proofs), and m53 survived with a
gap in the unit test. m52 was stopped while its copy was being compiled, so
it was not run against its test in this call. Both were run again after the
test was extended (see Survivor). No row is waived.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Make target
   * - rows of the second draw killed, equivalent, survived, not run to the end
     - 17, 1, 1, 1 of 20 (m34 and m36 in the first run)
     - ``make mutants``
   * - kills by a testbench check, an RTL assertion, a cycle watchdog
     - 7, 9, 1
     - ``make mutants``
   * - wall time of the call for 18 rows on 2 cores of a loaded machine
     - 5,749 s
     - ``make mutants``
   * - CPU time of the call (user and system, all processes), with both
       unit builds, both unfaulted runs and the proof of m35
     - 4,621 s
     - ``make mutants``

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Line
     - Old
     - New
     - Test
     - Result
   * - m34
     - egress
     - ``mtm_egress_ring.sv`` 108
     - ``assign want_hdr = active_q && !hdr_issued_q && complete;``
     - ``assign want_hdr = active_q || !hdr_issued_q && complete;``
     - ``unit_egress``
     - killed, assertion ``a_ring_in_ring_state``
   * - m35
     - egress
     - ``mtm_egress_ring.sv`` 174
     - ``next_valid_d = 1'b0;``
     - ``next_valid_d = 1'b1;``
     - ``unit_egress``
     - survived, proved equivalent by sby
   * - m36
     - bankarray
     - ``mtm_bankarray.sv`` 55
     - ``wr_hit[b][w] = write_cmd[w].en && (write_cmd[w].bank == bank_t'(b));``
     - ``wr_hit[b][w] = write_cmd[w].en && (write_cmd[w].bank != bank_t'(b));``
     - ``unit_bankarray``
     - killed, assertion ``OneWritePerBank``
   * - m37
     - egress
     - ``mtm_egress_ring.sv`` 147
     - ``next_valid_d = next_valid_q;``
     - ``next_valid_d = '0;``
     - ``unit_egress``
     - killed, testbench check (ring stream, a written frame waited 21 cycles)
   * - m38
     - egress
     - ``mtm_egress_ring.sv`` 131
     - ``assign chain = done && next_valid_q && !hold_i;``
     - ``assign chain = done || next_valid_q && !hold_i;``
     - ``unit_egress``
     - killed, assertion ``a_ring_chain_on_ref``
   * - m39
     - regs
     - ``mtm_regs.sv`` 239
     - ``((target == TargetPoolCfg) && threshold_invalid) ||``
     - ``((target != TargetPoolCfg) && threshold_invalid) ||``
     - ``unit_regs``
     - killed, testbench check (write refused)
   * - m40
     - egress
     - ``mtm_egress_ring.sv`` 194
     - ``if (!rst_ni) begin``
     - ``if (rst_ni) begin``
     - ``unit_egress``
     - killed, assertion ``a_ring_state_active``
   * - m41
     - egress
     - ``mtm_egress_ring.sv`` 170
     - ``desc_clear_d.valid = active_q && drop_i;``
     - ``desc_clear_d.valid = active_q || drop_i;``
     - ``unit_egress``
     - killed, assertion ``a_ring_clear_active``
   * - m42
     - regs
     - ``mtm_regs.sv`` 238
     - ``((target == TargetStream) && len_invalid) ||``
     - ``((target != TargetStream) && len_invalid) ||``
     - ``unit_regs``
     - killed, testbench check (write not refused)
   * - m43
     - egress
     - ``mtm_egress_ring.sv`` 105
     - ``assign words_now = hdr_back_i ? data_words(hdr.len_bytes) : words_q;``
     - ``assign words_now = hdr_back_i ? words_q : data_words(hdr.len_bytes);``
     - ``unit_egress``
     - killed, assertion ``a_ring_within_frame``
   * - m44
     - egress
     - ``mtm_egress_ring.sv`` 148
     - ``next_ref_d = next_ref_q;``
     - ``next_ref_d = '0;``
     - ``unit_egress``
     - killed, assertion ``a_ring_chain_on_ref``
   * - m45
     - egress
     - ``mtm_egress_ring.sv`` 187
     - ``peek_sent_d = 1'b0;``
     - ``peek_sent_d = 1'b1;``
     - ``unit_egress``
     - killed, testbench check (ring stream, a written frame waited 21 cycles)
   * - m46
     - egress
     - ``mtm_egress_ring.sv`` 232
     - ``assign peek_o = peek;``
     - ``assign peek_o = '0;``
     - ``unit_egress``
     - killed, testbench check (ring stream, a written frame waited 21 cycles)
   * - m47
     - regs
     - ``mtm_regs.sv`` 534
     - ``ring_status_q <= ring_status_d;``
     - ``ring_status_q <= '0;``
     - ``unit_regs``
     - killed, testbench check (register read)
   * - m48
     - egress
     - ``mtm_egress_ring.sv`` 233
     - ``assign chain_o = chain;``
     - ``assign chain_o = '0;``
     - ``unit_egress``
     - killed, assertion ``a_ring_in_ring_state``
   * - m49
     - egress
     - ``mtm_egress_ring.sv`` 165
     - ``active_d = 1'b0;``
     - ``active_d = 1'b1;``
     - ``unit_egress``
     - killed, assertion ``a_ring_in_ring_state``
   * - m50
     - egress
     - ``mtm_egress_ring.sv`` 182
     - ``desc_d = desc_t'(entry.desc);``
     - ``desc_d = '0;``
     - ``unit_egress``
     - killed, testbench check (descriptor of a clear)
   * - m51
     - egress
     - ``mtm_egress_ring.sv`` 92
     - ``assign offer_next = ring_offer(ring_size_i, phase_q + PhaseNext, port_t'(Port));``
     - ``assign offer_next = '0;``
     - ``unit_egress``
     - killed, cycle watchdog (``drain`` stuck)
   * - m52
     - egress
     - ``mtm_egress_ring.sv`` 201
     - ``known_q <= 1'b0;``
     - ``known_q <= 1'b1;``
     - ``unit_egress``
     - survived, proved equivalent by sby (later run, see Survivor)
   * - m53
     - egress
     - ``mtm_egress_ring.sv`` 93
     - ``assign offer_after = ring_offer(ring_size_i, phase_q + PhaseAfter, port_t'(Port));``
     - ``assign offer_after = '0;``
     - ``unit_egress``
     - survived, not equivalent, and killed by a testbench check (start
       cycle of a ring frame) once the test was extended (see below)

Survivor
~~~~~~~~

m53 survived the run above and is not equivalent. It drops the offer of the
cycle after next, which the ring reader compares with the bank of its next
word when the next cycle has no offer. With the ring at N, every cycle has
an offer and the line is never used. At N/2 the mutated reader holds a ready
frame back until a cycle with an offer, so the start moves by a cycle. In
that run the ring stream at 8 ring banks had at most 5 cycles between frames
instead of 4, within the 10 cycles that the test allows. By the reader's
logic the fault can also start a frame out of step with the rotation, when
the decision falls in a cycle without an offer, the next word lies in bank 0
and the reader has missed an offer before the start. The test checked the
alignment of every start, but it had no stimulus that made the reader miss
an offer before a start at N/2, and it did not check that a ready frame
starts in the first cycle its rule allows.

The unit test now closes the gap with two checks and one sequence.

* For the ring frame at the head of an idle egress, the testbench finds the
  first cycle in which the rule of the interface specification (section Ring
  frames) allows the decision, from the reads it has seen and its own model
  of the rotation: at least 4 data words read, and the next offer naming the
  bank of the next word unless 12 words are read. The first beat must come
  exactly three cycles later, at both ring sizes.
* Once its header is read, a frame whose words alone fill the buffer must
  take every offer of the bank of its next word while fewer than 16 of its
  words are read.
* The missed-offer sequence runs at both ring sizes. It completes 16 frames
  around the slot of their header on an idle egress, then stalls the reads
  of 16 frames behind a held MAC and lets them resume at every phase of the
  rotation. The sequence fails unless some of the stalled frames hold
  between 4 and 11 words when the MAC is released, and in the run below all
  16 did at both sizes.

The run fails unless every ring frame that is sent has its start checked.

The unfaulted test passed with the new checks: 587 ring frames, 585 starts
in the first allowed cycle, 4,332 reads checked in their slot and 349,575
cycles in all. m52 and m53 were then run again in one call of the test
runner on 2 cores::

    python3 dv/run_tests.py --only '^unit_egress$' --jobs 2 --timeout 7200 \
      --build-dir build/test --mutants build/mutants --mutant-ids m53 m52

The unfaulted run passed again. m53 is killed by the testbench check of the
start cycle in the first ring test at 8 ring banks. The frame had 10 words
read in the first cycle that allowed its decision (phase 12), and its first
beat came in cycle 250,741 instead of 250,740. m52 survived, because its
reset value of ``known_q`` never reaches an output, and the runner then
proved it equivalent again (see Equivalence proofs). Both rows have left
``dv/mutants/pending.txt``, which now holds no row.

Equivalence proofs
------------------

A survivor is proved equivalent in one of two ways. An ``eqy``
configuration, ``dv/mutants/eqy/<id>.eqy``, splits the product and the
mutated copy at the nets they share and proves each partition alone. A
SymbiYosys proof, ``dv/mutants/sby/<id>.sby``, runs k-induction
(``smtbmc`` with Bitwuzla) on a sequential miter,
``dv/mutants/sby/<id>_miter.sv``. For the miter the runner copies ``rtl/``
twice, as ``gold`` and ``gate``, applies the fault to ``gate`` and renames
the faulted module there with the suffix ``_mutant``, so that both copies
can be read into one design. The miter holds reset in the first cycle,
drives both copies from the same free inputs, and asserts in every later
cycle that their outputs and their registers are equal. A register or an
output that the fault may change while it is unused is compared only under
the condition given in the table below. Comparing the registers makes an
induction step of one cycle enough, so each proof ends in a few seconds to a
few minutes.

.. list-table::
   :header-rows: 1

   * - Id
     - Miter
     - Compared only
     - Assumption
     - Result
   * - m31
     - two ``mtm_gate_guard``
     - everything always
     - ``LineBelowLimit`` of the product copy
     - proved at induction depth 8 in 60 CPU seconds; without the
       assumption a difference 9 cycles after reset (88 CPU seconds)
   * - m35
     - two ``mtm_egress_ring``
     - ``next_valid_q`` while a frame is active
     - none
     - proved at induction depth 4 in 2 CPU seconds, and again by the
       runner after the survivor's run; without the condition a
       difference 2 cycles after reset
   * - m52
     - two ``mtm_egress_ring``
     - ``known_q`` and ``ready_o`` while a frame is active
     - none
     - proved at induction depth 4 in 3 CPU seconds, and again by the
       runner after the survivor's run; without the condition a
       difference 1 cycle after reset

Each configuration also holds a ``loose`` task (``sby -f <id>.sby
loose``), a bounded check from reset of the same miter built with
``MTM_MITER_LOOSE``, which drops the condition or the assumption. Every
loose task fails, so each condition is needed and the fault reaches the
compared signals. The CPU seconds in the table are those of ``sby`` and its
solvers, measured on the proof step of ``dv/mutants/run.py`` alone.

m31 sets the line-rate count of ``mtm_gate_guard`` to zero where the
product saturates it at ``LineFar``. ``eqy`` with the ``sat`` strategy on
the guard alone (``dv/mutants/unproved/m31.eqy``, kept outside
``dv/mutants/eqy/`` so that the runner does not take it) proves 223 of the
224 partitions and fails on ``line_d``, whose partition takes ``line_q`` and
the frame start as free inputs. The product guard asserts
``LineBelowLimit``, that ``line_q`` never holds ``LineFar``. The saturation
branch loads ``LineFar`` into ``line_q``, so it is taken only in a run that
fires this assertion one cycle later. The miter of m31 takes
``LineBelowLimit`` of the product copy as an assumption, and under it sby
proves the two guards equivalent. The proof therefore holds only as far as
the design's own invariant holds. The invariant is checked by its assertion
in every simulation and is not proved here. The argument for it is that the
count reaches ``LineFar`` only when about ten maximum frames are started
ahead of the wire, while a port starts a frame only after the previous one
has left. Without the assumption, the bounded check finds a difference 9
cycles after reset, with a frame start in every cycle. m31 held the only
waiver of the first draw, which this proof replaces.

m35 sets ``next_valid_q`` when a frame is done or flushed, where the product
clears it. Only ``chain_o`` reads the bit, through ``done``, which needs an
active frame, and every entry of a frame clears the bit in both copies. The
mutated bit therefore differs only while the ring reader is idle.

m52 resets ``known_q`` to one. Every entry of a frame clears it, so it
differs only before the first ring frame after reset, while no frame is
active. In that time ``ready_o`` differs too. The egress reader takes
``ready_o`` only in its ring state, which it asserts is held only while a
frame is active (``a_ring_state_active``), so the difference never leaves
the reader. The proof of m52 covers the ring reader, and the step from its
outputs to the reader's rests on that assertion.

Waivers
-------

``dv/mutants/waivers.txt`` holds no row. A waiver gives the reason why no
test can find a surviving mutant, and at most two rows may be waived.
