Synthesis and timing
====================

``make synth`` maps the large build to the IHP SG13G2 standard cells with
Yosys and times it with OpenSTA at 64 MHz, setup at the slow corner
(1.08 V, 125 C) and the release of the synchronized reset at the slow and
the fast corner (1.32 V, -40 C for the cells, -55 C for the macros). Each bank is the kit's one-port 512 x 32 macro, and the other RAMs
go to the nearest kit macros through the wrappers ``mtm_sram_sp`` and
``mtm_sram_2p``. The results are those of the whole large build, with
every unit instance in place.

Flow
----

The flow has four steps, all run by ``make synth``.

.. list-table::
   :header-rows: 1

   * - Step
     - Script
     - Result
   * - Read
     - ``syn/synth_read.tcl``
     - The large build read once with ``read_slang``, processes converted,
       written as RTLIL
   * - Units
     - ``syn/synth_units.py``, ``syn/synth.tcl``
     - One Yosys run for each unit instance below the top, ``SYN_JOBS``
       (3) at a time, each giving a mapped netlist
   * - Join
     - ``syn/synth_join.tcl``
     - The glue logic of ``mtm_top`` mapped with every unit as a black box,
       then joined with the unit netlists, cell statistics
   * - Timing
     - ``syn/sta.tcl``, ``syn/reset_tree.tcl``, ``syn/mtm_top.sdc``
     - OpenSTA on the joined netlist with the cell and macro Liberty files of
       both corners, after a buffer tree is put on the synchronized reset,
       with the worst path of each pair of units and the reset release
   * - Budgets
     - ``syn/sta_units.py``, ``syn/sta_unit.tcl``, ``syn/reset_tree.tcl``,
       ``syn/mtm_top.sdc``
     - OpenSTA on each distinct unit netlist alone, with the same
       constraints, for the paths from its inputs (``rst_ni`` included) to
       its registers, from its registers to its outputs and from its inputs
       to its outputs, and the release of its ``rst_ni`` at both corners
   * - Summary
     - ``syn/report.py``
     - ``$(BUILD_DIR)/syn/summary.txt`` and the checks below, which make
       ``make synth`` fail when one of them fails

``make synth-sta`` runs the timing, budget and summary steps again on the last
netlists, for a change of constraints.

The summary fails when the worst slack of the whole build is below 20% of the
period (3.125 ns), when a unit run alone has a path with negative slack, when
a reset pin that the synchronized reset reaches has no recovery or no removal
check, when a recovery, removal or reset-to-output path of the build or of a
unit alone has negative slack at either corner, or when a report is missing
or cannot be parsed.

``syn/synth_units.py --only REGEX`` maps only the unit instances whose path
matches into the cache, so that a later ``make synth`` takes them from there.
The source part of a cache key is taken before any mapping starts, and only
while every source file is older than the RTLIL of the read step. A source
edited after the read gives no source key, and the netlist is kept under the
key of its RTLIL alone.

Slang keeps every instance as its own module, so a unit run sees the
parameters of its own instance (the 16 egress and gate instances differ in
their port number). A unit is flattened except for its sub-units
(``mtm_reserve_be``, ``mtm_egress_reader``, ``mtm_gate_guard`` and the
like), which keep their own hierarchy so that each ABC run stays small.
Logic is not optimized across a unit or sub-unit boundary.

Instances whose RTLIL agrees once the instance path is taken out of the
module names and Yosys's numbered names are renumbered are mapped once,
and the netlist is copied with the names changed (the 16 ingress
instances). The copy has the same logic, though a separate mapping of each
instance can differ from it in a few cells because ABC sees the cells in
another order. A unit netlist is also kept in ``$(BUILD_DIR)/syn_cache``.
Its key covers the source files of the unit's modules, the packages, the
include files and ``mtm_top.sv`` (which sets the parameters), the instance
path, the unit script, ``syn/map.tcl``, the Yosys version, the Liberty
files and the clock. Every netlist is also kept under the key of its RTLIL
as above, which is looked up when the sources of a unit changed but its
elaborated logic did not (a package change that the unit does not use). A
later run takes an unchanged unit from there, so only changed units are
mapped again. Remove the folder for a run from scratch.

ABC runs this script on every module, with the target delay of one clock
period, a ``sg13g2_buf_4`` driving every module input and 6 fF on every
output::

    strash; &get -n; &dch -f; &nf -D 15625; &put;
    buffer -p; upsize -D 15625; dnsize -D 15625; stime -p

The stock script of the Yosys ``abc`` pass also runs ``&fraig -x``,
``scorr``, ``dc2`` and ``dretime``. With it, the mapping of ``mtm_reserve``
had not finished after about an hour and was stopped, so these passes are
left out. Which of them took the time was not measured.

The cells ``sg13g2_lgcp_1``, ``sg13g2_slgcp_1``, ``sg13g2_sighold`` and
``sg13g2_dfrbp_2`` are not used.

Constraints
-----------

``syn/mtm_top.sdc`` is the one constraint file of the block. It serves
``make synth`` for the whole build and for each unit alone, and the layout of
each unit.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk_i``
     - 15.625 ns, ideal before placement
   * - Input delay, every input but ``clk_i``
     - 6.250 ns maximum (40% of the period), 0.100 ns minimum
   * - Output delay, every output
     - 6.250 ns maximum (40% of the period), -0.200 ns minimum (0.200 ns of
       hold in the neighbour)
   * - Input driver
     - ``sg13g2_buf_4``
   * - Output load
     - 6 fF

The maximum delays give the neighbouring block 40% of the cycle for its
clock-to-output or setup time and the wire. A unit therefore has 60% of the
cycle (9.375 ns, less the setup time of the capturing flop) for a path from one
of its inputs to a register or from a register to one of its outputs, and 20%
for a path from an input straight to an output. A path between two units
meets both budgets when each unit, timed alone, shows no negative slack. Hold
is not checked before placement, except for the reset release below.

Reset release
~~~~~~~~~~~~~

``mtm_reset_sync`` releases the reset on a clock edge. The release must
reach every reset pin within that cycle, and so must ``s_axis_tready_o``,
which ``mtm_ingress`` drives from the synchronized reset. In the netlist the
synchronized reset is one unbuffered net on each level of the hierarchy,
so ``syn/reset_tree.tcl`` first puts a buffer tree on it in OpenSTA and
then times recovery and removal at every reset pin, and the paths from the
reset to outputs against the output delays, at both corners. OpenSTA's
recovery and removal checks are on (``sta_recovery_removal_checks_enabled``),
and every sequential cell of the library with a reset pin has recovery and
removal arcs in both Liberty files. The summary counts the reset pins that
the tree reaches and fails if one of them has no recovery or no removal
check.

.. list-table:: What the reset check assumes
   :header-rows: 1

   * - Item
     - Assumption
   * - Tree cell
     - ``sg13g2_buf_4``
   * - Loads
     - at most 8 on a net of the tree, the library's default maximum
       fanout
   * - Structure
     - one tree for each net of the hierarchy, and one for each net that
       the reset reaches through a buffer or an inverter; a net inside a
       unit or sub-unit with more than one load is buffered down to one
       buffer at its port, so each level of hierarchy adds a buffer; the
       synchronizer's output drives up to 8 buffers; loads are grouped in
       netlist order, not by place
   * - Wires
     - none: no wire capacitance or resistance
   * - Clock
     - ideal: the synchronizer and every reset pin see the edge at the same
       time

The tree exists in the timing run only, and the netlist that ``make synth``
writes has none. The check therefore shows that a tree of real cells fits in
the cycle at both corners, with the loads of the netlist. It does not cover the wire
delay of a tree that spans the die, the tree that a layout builds (which
follows placement and uses the cells that repair chooses), or clock skew
between the synchronizer and a reset pin, which decides the removal check
once the clock is propagated. No flow lays out the whole build. Each unit
layout (``make pnr``) times its own reset tree with wires, from ``rst_ni``
with the input delays of the constraints.

A unit timed alone has a tree of the same kind from its ``rst_ni`` port.
``rst_ni`` is also one of its inputs for the input budgets, so a path from
it to a register or an output must meet them like any other. The
synchronizer's own ``rst_ni`` is the asynchronous reset and is not timed.

Timing exceptions
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Exception
     - File
     - Reason
   * - ``set_false_path -from [get_ports rst_ni] -through
       [get_pins u_reset_sync/rst_ni]``
     - ``syn/mtm_top.sdc``, ``mtm_top`` only
     - The reset at the top's ``rst_ni`` is asserted asynchronously and has
       no timing relation to ``clk_i``. It reaches only the two flops of
       ``mtm_reset_sync``, whose second stage resolves a release near the
       clock edge. The synchronizer's output is timed.
   * - ``set_false_path -from [get_ports rst_ni]``
     - ``syn/sta_unit.tcl``, ``mtm_reset_sync`` timed alone only
     - The same asynchronous input, seen at the synchronizer's own port.

There is no multicycle path, and no other exception.

Results
-------

The release of the synchronized reset was timed by ``make synth`` on the RTL
of commit e0ebe55 (``SYN_JOBS=2``) and again on commit 7081378 with the same
slacks. The tree reached 87,556 reset pins (87,588 on 7081378), every
one with a recovery and a removal check, through 12,880 buffers, at most 11
on a path (to ``u_reserve/u_be``). Every output path of the reset ends at an
``s_axis_tready_o`` bit.

.. list-table:: Release of the synchronized reset, slack in ns (``make synth``)
   :header-rows: 1

   * - Corner
     - Recovery
     - Removal
     - To ``s_axis_tready_o``, maximum
     - To ``s_axis_tready_o``, minimum
   * - slow
     - +13.178
     - +1.214
     - +8.144
     - +0.803
   * - fast
     - +14.590
     - +0.506
     - +8.850
     - +0.226

Timed alone, every unit's ``rst_ni`` meets its recovery and removal checks
at both corners, the closest being removal at the fast corner in
``mtm_egress`` (+0.310 ns). The path from ``rst_ni`` to ``s_tready_o`` of
``mtm_ingress`` has +2.618 ns at the slow corner against the maximum delays
and +0.074 ns at the fast corner against the minimum delays.

``make synth`` on commit 7081378 mapped 1,044,953 cells in 35.30 mm2 (439 s
of synthesis with the unit cache of an earlier run, 549 s of OpenSTA) and
fails on the same four checks as before. Two paths now miss the clock. The
ring reader of the egress counts the word that moves to the output register
in the same cycle as gone, which chains the frontier, the start check and
the output register's load into its read decision. The scheduled reservation
checks each request against the room left by the accepted earlier requests
of its cycle in four group steps.

.. list-table:: Worst pairs of units, commit 7081378 (``make synth``)
   :header-rows: 1

   * - From
     - To
     - Slack (ns)
     - Levels
     - Startpoint, endpoint
   * - ``mtm_reserve``
     - ``mtm_egress``
     - -3.465
     - 75
     - ``dest_q[94]``, reader ``data_run_o[4]`` of ``g_egress[4]``
   * - ``mtm_ingress``
     - ``mtm_reserve``
     - -2.365
     - 74
     - ``sched_rsv_req_o[11]`` of ``g_ingress[3]``, ``rsv_ptr_o[280]``
   * - ``mtm_reserve``
     - ``mtm_reserve``
     - -2.312
     - 73
     - ``rsv_ptr_o[532]``, ``rsv_ptr_o[280]``
   * - port
     - ``mtm_egress``
     - -2.188
     - 45
     - ``m_axis_tready_i[4]``, reader ``data_run_o[4]`` of ``g_egress[4]``
   * - ``mtm_egress``
     - ``mtm_reserve``
     - -2.169
     - 72
     - reader ``sched_release_o[1]`` of ``g_egress[3]``, ``rsv_ptr_o[280]``
   * - ``mtm_egress``
     - ``mtm_egress``
     - -2.052
     - 65
     - reader ``desc_rd_q`` of ``g_egress[4]``, reader ``data_run_o[4]``

On commit 3fdb19e, with the greedy reservation but before the ring read
change, the worst slack was -2.365 ns and the reserve-to-egress pair had
+0.905 ns. Timed alone, ``mtm_egress`` misses its input budget by 5.614 ns
(``sched_frontier_i`` into the reader's run logic, 2.633 ns on 3fdb19e),
``mtm_reserve`` its input budget by 8.320 ns (``sched_rsv_req_i`` to the
reservation pointer) and its through budget by 4.609 ns (``pool_held_i`` to
``pool_link_o``).

The figures below are from an earlier run. ``make synth`` ran from scratch on
commit 61fcedf with the port budgets above, while the synchronized reset was
still cut, in 2,857 s of synthesis and 486 s of OpenSTA on a loaded machine.
That commit's egress also registered the scheduled reservation pointer, which
has since been withdrawn (Egress port budgets), so the egress input figure
below is better than this version's by the difference given there. The
target fails on four checks.

.. list-table:: Whole build at commit 61fcedf (``make synth``)
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Macros
     - Area (um2)
   * - ``mtm_bankarray``
     - 1
     - 237,141
     - 128
     - 12,604,100
   * - ``mtm_egress``
     - 16
     - 186,351
     - 0
     - 3,094,965
   * - ``mtm_gate``
     - 16
     - 277,689
     - 48
     - 6,604,406
   * - ``mtm_gate_timebase``
     - 1
     - 5,494
     - 0
     - 132,810
   * - ``mtm_ingress``
     - 16
     - 59,184
     - 48
     - 8,567,792
   * - ``mtm_pool``
     - 1
     - 60,319
     - 1
     - 1,077,715
   * - ``mtm_regs``
     - 1
     - 75,031
     - 0
     - 1,244,134
   * - ``mtm_reserve``
     - 1
     - 141,946
     - 0
     - 1,988,538
   * - total
     -
     - 1,043,158
     - 225
     - 35,314,564

.. list-table:: Worst path of each pair of units, ten worst pairs, commit
   61fcedf (``make synth``)
   :header-rows: 1

   * - From
     - To
     - Slack (ns)
     - Levels
     - Startpoint, endpoint
   * - ``mtm_reserve``
     - ``mtm_egress``
     - 1.042
     - 62
     - ``dest_q[111]``, reader ``data_run_o[4]`` of ``g_egress[8]``
   * - ``mtm_pool``
     - ``mtm_reserve``
     - 1.961
     - 58
     - ``owned_q[1]``, ``be_word_q[263]``
   * - ``mtm_pool``
     - ``mtm_pool``
     - 1.963
     - 60
     - ``owned_q[1]``, ``link_o[312]``
   * - port
     - ``mtm_egress``
     - 2.017
     - 34
     - ``m_axis_tready_i[8]``, reader ``data_run_o[4]``
   * - ``mtm_egress``
     - ``mtm_egress``
     - 2.310
     - 50
     - ``desc_rd_q``, reader ``data_run_o[4]``
   * - ``mtm_gate``
     - ``mtm_gate``
     - 3.238
     - 24
     - list RAM of ``g_gate[9]``, ``u_check/info_o[9]``
   * - port
     - ``mtm_ingress``
     - 3.257
     - 13
     - ``s_axis_tuser_i[17]``, ``sched_rsv_req_o[8]``
   * - ``mtm_bankarray``
     - ``mtm_egress``
     - 3.749
     - 43
     - ``rd_data_o[130]``, reader ``data_run_o[4]``
   * - port
     - ``mtm_regs``
     - 3.822
     - 16
     - ``paddr_i[10]``, a counter of ``g_port[3]``
   * - ``mtm_reserve``
     - ``mtm_pool``
     - 3.974
     - 49
     - ``dest_q[5]``, ``status_o[6]``

The worst slack is +1.042 ns, below the 3.125 ns that the target asks for,
with no negative slack. The path leaves the reserve's destination register,
crosses the frontier selection and ends in the egress reader's run logic
through the start check, which uses the frontier of its own cycle. Timed
alone against the port budgets, three units miss: ``mtm_egress`` input by
1.976 ns (``rd_data_i`` into the reader's run logic), ``mtm_reserve`` input
by 1.462 ns and through by 4.717 ns (both from ``pool_held_i``, the second to
``pool_link_o``). Every other unit meets its budgets, the closest being the
``mtm_bankarray`` through path (``rd_cmd_i`` to ``rd_busy_o``) at +0.440 ns.

The figures below are from ``make synth`` on the previous version, before
the egress registered the frontier, with every port delay at 30% of the
period (4.688 ns) and no budget or slack check. They are kept for reference.
Cells are standard cells without the macros, and the area includes the
macros. The timing is before placement, with an ideal clock and no wire
load, so it leaves out wires, clock skew and the buffering that placement
adds.

.. list-table:: Cells and area by unit (``make synth``)
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Macros
     - Area (um2)
   * - ``mtm_bankarray``
     - 1
     - 237,409
     - 128
     - 12,606,763
   * - ``mtm_egress``
     - 16
     - 168,658
     - 0
     - 2,669,073
   * - ``mtm_gate``
     - 16
     - 340,864
     - 48
     - 7,473,986
   * - ``mtm_gate_timebase``
     - 1
     - 5,499
     - 0
     - 132,961
   * - ``mtm_ingress``
     - 16
     - 60,128
     - 48
     - 8,584,895
   * - ``mtm_pool``
     - 1
     - 52,693
     - 1
     - 988,968
   * - ``mtm_regs``
     - 1
     - 73,727
     - 0
     - 1,231,166
   * - ``mtm_reserve``
     - 1
     - 127,019
     - 0
     - 1,749,473
   * - ``mtm_reset_sync``
     - 1
     - 3
     - 0
     - 105
   * - Total
     -
     - 1,066,000
     - 225
     - 35,437,391

.. list-table:: Macros (``make synth``)
   :header-rows: 1

   * - Macro
     - Count
     - Area (um2)
     - Used for
   * - ``RM_IHPSG13_1P_512x32_c2_bm_bist``
     - 128
     - 10,204,147
     - buffer banks
   * - ``RM_IHPSG13_1P_64x64_c2_bm_bist``
     - 16
     - 807,826
     - ingress descriptors
   * - ``RM_IHPSG13_2P_1024x32_c2_bm_bist``
     - 16
     - 4,226,677
     - ingress staging
   * - ``RM_IHPSG13_2P_512x32_c2_bm_bist``
     - 17
     - 2,561,052
     - ingress cut-through FIFOs, pool descriptor words
   * - ``RM_IHPSG13_2P_64x32_c2``
     - 48
     - 2,525,802
     - gate lists and close times
   * - Total
     - 225
     - 20,325,504
     -

.. list-table:: Timing at the slow corner, 15.625 ns (``make synth``)
   :header-rows: 1

   * - Result
     - Value
   * - Worst negative slack
     - 0.000 ns
   * - Total negative slack
     - 0.000 ns
   * - Worst slack
     - 0.955 ns

The run that gave these figures mapped ``mtm_bankarray``, ``mtm_reserve``
and ``mtm_regs`` and took the 36 other unit netlists from the cache, in
1,035 s of synthesis and 442 s of OpenSTA with three Yosys runs at a time
on a loaded machine. A second run took every unit from the cache and gave
the same figures. A run from scratch on an earlier version took
3,172 s, most of it in ``mtm_reserve`` (2,698 s) and ``mtm_bankarray``
(2,047 s).

.. list-table:: Worst setup paths (``make synth``)
   :header-rows: 1

   * - Slack (ns)
     - Levels
     - Startpoint
     - Endpoint
   * - 0.955
     - 59
     - ``u_reserve/dest_q[70]_reg``
     - ``g_egress[14].u_egress/u_reader/u_runs/data_run_o[28]_reg``
   * - 0.961
     - 60
     - ``u_reserve/dest_q[70]_reg``
     - ``g_egress[14].u_egress/u_reader/u_runs/data_run_o[33]_reg``
   * - 1.029
     - 63
     - ``u_reserve/dest_q[71]_reg``
     - ``g_egress[10].u_egress/u_reader/u_runs/data_run_o[28]_reg``
   * - 1.036
     - 64
     - ``u_reserve/dest_q[71]_reg``
     - ``g_egress[10].u_egress/u_reader/u_runs/data_run_o[33]_reg``
   * - 1.070
     - 59
     - ``u_reserve/dest_q[71]_reg``
     - ``g_egress[9].u_egress/u_reader/u_runs/data_run_o[28]_reg``
   * - 1.071
     - 59
     - ``u_reserve/dest_q[70]_reg``
     - ``g_egress[14].u_egress/u_reader/u_runs/data_run_o[11]_reg``
   * - 1.076
     - 60
     - ``u_reserve/dest_q[71]_reg``
     - ``g_egress[9].u_egress/u_reader/u_runs/data_run_o[33]_reg``
   * - 1.077
     - 60
     - ``u_reserve/dest_q[70]_reg``
     - ``g_egress[14].u_egress/u_reader/u_runs/data_run_o[0]_reg``
   * - 1.077
     - 60
     - ``u_reserve/dest_q[70]_reg``
     - ``g_egress[14].u_egress/u_reader/u_runs/data_run_o[1]_reg``
   * - 1.077
     - 60
     - ``u_reserve/dest_q[70]_reg``
     - ``g_egress[14].u_egress/u_reader/u_runs/data_run_o[2]_reg``

.. list-table:: Worst path into each unit (``make synth``)
   :header-rows: 1

   * - To unit
     - Slack (ns)
     - Levels
     - Startpoint
   * - ``mtm_egress``
     - 0.955
     - 59
     - ``u_reserve/dest_q[70]_reg``
   * - ``mtm_gate``
     - 2.981
     - 29
     - ``m_axis_tready_i[10]``
   * - ``mtm_pool``
     - 4.026
     - 50
     - ``u_reserve/dest_q[51]_reg``
   * - ``mtm_reserve``
     - 4.451
     - 47
     - ``u_pool/held_o[24]_reg``
   * - ``mtm_ingress``
     - 5.445
     - 12
     - ``s_axis_tuser_i[17]``
   * - ``mtm_bankarray``
     - 5.501
     - 32
     - ``g_ingress[5].u_ingress/sched_req_q[35]_reg``
   * - ``mtm_regs``
     - 5.943
     - 16
     - ``paddr_i[14]``
   * - ``mtm_gate_timebase``
     - 6.013
     - 13
     - ``time_ns_i[8]``
   * - outputs
     - 10.617
     - 0
     - ``g_egress[0].u_egress/u_out/m_tvalid_o_reg``
   * - ``mtm_reset_sync``
     - 15.193
     - 0
     - ``u_reset_sync/sync_q[0]_reg``

Frontier path
-------------

The first ``make synth`` with the multicast ring failed by 14.713 ns (total
negative slack -70,405.664 ns, 1,084,935 cells), and every failing endpoint
lay on a path through ``u_reserve/frontier_o``. The path started at a
destination flop of ``mtm_reserve``, left the unit after 19.74 ns through
the frontier logic and took another 10.4 ns through the reader, the ring
reader and the run logic of ``mtm_egress``, in 135 levels. The frontier loop
indexed each queue by the queue of every entry in turn, which synthesizes
to a serial chain of read-modify-write multiplexers over the 48 entries.

The frontier of each queue was then written as one AND-OR over the entries,
which kept the behaviour and added no cycle. The frontier left ``mtm_reserve``
after 4.43 ns, and the worst path was the same route with 0.955 ns of slack in
59 levels, from ``u_reserve/dest_q[70]_reg`` to
``g_egress[14].u_egress/u_reader/u_runs/data_run_o[28]_reg``, of which about
10.2 ns lay in ``mtm_egress``. With the budgets above that path exceeds the
input budget of ``mtm_egress`` by about 0.8 ns, and the whole route would
cross millimetres of wire after placement.

Each egress now takes the frontiers of its two queues, the ring frontier and
the head writer of its scheduled queue into registers, and its reader works
from those. The path from ``mtm_reserve`` then ends at these registers, so
the reserve's search for the oldest entry and the reader's logic fall in two
separate cycles. The reader sees a write one cycle later, which the interface
specification states in the section Write path. The start check of a
scheduled frame still uses the frontier of its own cycle, so its rule is
unchanged. With the frontier and the head writer equally late, an open header
always comes back while its writer is the head writer, so the header re-read
of the reader was removed and is now an assertion.

Egress port budgets
-------------------

Timed alone against the port budgets of ``syn/mtm_top.sdc``, every egress
instance missed its input budget. The worst path ran from
``sched_rsv_ptr_i`` through the decision to put back a best-effort frame for
a waiting scheduled frame, which steers the read position, the release
position, the descriptor queue and the run logic in the same cycle.

A register on the scheduled reservation pointer, taken as the frontiers are,
was tried and withdrawn. It cut the path, but a scheduled frame due behind a
best-effort frame on the wire then started 6 cycles after the last beat
instead of 1 in the egress unit test, because the put-back decision came a
cycle later. The egress of this version has no such register, so its worst
input path is the one in the Without column below.

The figures below come from the steps of ``make synth`` run for the 16
egress instances only: the read step, ``syn/synth_units.py --only egress``
and ``syn/sta_units.py`` with ``syn/sta_unit.tcl``. Each instance was mapped
on its own. The full ``make synth`` has not been run on this version.

.. list-table:: Worst slack of the egress instances alone, without and with
   the withdrawn register (steps of ``make synth``)
   :header-rows: 1

   * - Budget
     - Without (ns)
     - With (ns)
   * - Input to register
     - -2.713 (``g_egress[7]``, ``sched_rsv_ptr_i[3]`` to
       ``u_reader/be_idle_o_reg``)
     - -1.748 (``g_egress[10]``, ``rd_data_i[0]`` to
       ``u_reader/u_runs/data_run_o[23]_reg``)
   * - Register to output
     - 7.124
     - 7.121
   * - Input to output
     - 1.770 (``m_tready_i`` to ``tx_start_o``)
     - 1.837 (``m_tready_i`` to ``tx_start_o``)

The path from ``m_axis_tready_i`` to the gate's ``tx_start_i`` passes
through the egress in at most 1.288 ns, 8.2% of the period, within the 20%
that the budgets leave for a path from an input straight to an output.

With the register the path from ``sched_rsv_ptr_i`` ended at
``sched_rsv_ptr_q`` with 9.174 ns of slack, and the paths below were left
with less than 20% of the period (3.125 ns) of slack. They are paths of this
version too. Every one of them but the last misses the input budget. They
end at the run logic of the reader
(``u_reader/u_runs``), after the returned word, the ring reader, the
put-back decision or the start check, and none of them has been cut yet.

.. list-table:: Egress input paths left under 20% of the period, worst
   instance (steps of ``make synth``)
   :header-rows: 1

   * - Input
     - Slack (ns)
     - Instance
     - Endpoint
   * - ``rd_data_i``
     - -1.748
     - ``g_egress[10]``
     - ``u_reader/u_runs/data_run_o[23]_reg``
   * - ``sched_frontier_i``
     - -1.166
     - ``g_egress[1]``
     - ``u_reader/u_runs/data_run_o[2]_reg``
   * - ``ring_size_i``
     - -0.902
     - ``g_egress[10]``
     - ``u_reader/u_runs/data_run_o[23]_reg``
   * - ``gate_status_i``
     - -0.742
     - ``g_egress[10]``
     - ``u_reader/u_runs/data_run_o[23]_reg``
   * - ``enable_i``
     - -0.685
     - ``g_egress[10]``
     - ``u_reader/u_runs/data_run_o[23]_reg``
   * - ``be_detour_i``
     - -0.632
     - ``g_egress[9]``
     - ``u_reader/u_runs/data_run_o[2]_reg``
   * - ``link_i``
     - -0.119
     - ``g_egress[9]``
     - ``u_reader/u_runs/data_run_o[2]_reg``
   * - ``m_axis_tready_i`` (``m_tready_i``)
     - 2.008
     - ``g_egress[1]``
     - ``u_reader/u_runs/data_run_o[2]_reg``
