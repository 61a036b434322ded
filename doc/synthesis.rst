Synthesis and timing
====================

``make synth`` maps the large build to the IHP SG13G2 standard cells with
Yosys and times it with OpenSTA at 64 MHz, setup at the slow corner
(1.08 V, 125 C) and the release of the synchronized reset at the slow and
the fast corner (1.32 V, -40 C for the cells, -55 C for the macros). Each
bank is the kit's one-port 512 x 32 macro, and the other RAMs go to the
nearest kit macros through the wrappers ``mtm_sram_sp`` and
``mtm_sram_2p``. The results are those of the whole large build, with every
unit instance in place.

Flow
----

The flow has six steps, all run by ``make synth``.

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
files, the clock and the mapping target. Every netlist is also kept under the
key of its RTLIL as above, which is looked up when the sources of a unit
changed but its elaborated logic did not (a package change that the unit does
not use). A later run takes an unchanged unit from there, so only changed units
are mapped again. Remove the folder for a run from scratch.

ABC maps every module for a target delay of 10.938 ns, 70% of the period
(``SYN_MAP_PS`` in ``syn/synth.mk``), with a ``sg13g2_buf_4`` driving every
module input and 6 fF on every output. A unit is mapped alone, with its inputs
arriving at the clock edge and its outputs due at the next one, so a target of
the whole period would leave nothing for the logic of the units on either side
of a path that crosses units. OpenSTA still times the netlist at 15.625 ns. The
script is::

    strash; &get -n; &dch -f; &nf -D 10938; &put;
    buffer -p; upsize -D 10938; dnsize -D 10938; stime -p

The stock script of the Yosys ``abc`` pass also runs ``&fraig -x``,
``scorr``, ``dc2`` and ``dretime``. These passes are left out because with
them the mapping of ``mtm_reserve`` did not finish within an hour. Which of
them takes the time has not been measured.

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
the cycle at both corners, with the loads of the netlist. It does not cover
the wire delay of a tree that spans the die, the tree that a layout builds
(which follows placement and uses the cells that repair chooses), or clock skew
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

The figures of this section are from ``make synth`` on commit 32ed40c. Only
``mtm_reserve`` was mapped, in 184 s, and every other unit netlist was taken
from the cache. Synthesis took 348 s and OpenSTA 344 s on a shared machine.
Cells are standard cells without the macros, and the area includes the macros.
The timing is before placement, with an ideal clock and no wire load, so it
leaves out wires, clock skew and the buffering that placement adds.

Cells and area
~~~~~~~~~~~~~~

.. list-table:: Cells and area by unit (``make synth``)
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Macros
     - Macro area (um2)
     - Area (um2)
   * - ``mtm_bankarray``
     - 1
     - 237,141
     - 128
     - 10,204,147
     - 12,604,100
   * - ``mtm_egress``
     - 16
     - 187,633
     - 0
     - 0
     - 3,097,488
   * - ``mtm_gate``
     - 16
     - 277,689
     - 48
     - 2,525,802
     - 6,604,406
   * - ``mtm_gate_timebase``
     - 1
     - 5,494
     - 0
     - 0
     - 132,810
   * - ``mtm_ingress``
     - 16
     - 63,088
     - 48
     - 7,444,905
     - 8,668,606
   * - ``mtm_pool``
     - 1
     - 60,319
     - 1
     - 150,650
     - 1,077,715
   * - ``mtm_regs``
     - 1
     - 75,031
     - 0
     - 0
     - 1,244,134
   * - ``mtm_reserve``
     - 1
     - 159,989
     - 0
     - 0
     - 2,398,187
   * - ``mtm_reset_sync``
     - 1
     - 3
     - 0
     - 0
     - 105
   * - ``mtm_top`` glue
     - 1
     - 0
     - 0
     - 0
     - 0
   * - total
     -
     - 1,066,387
     - 225
     - 20,325,504
     - 35,827,551

.. list-table:: Cells and area by module (``make synth``)
   :header-rows: 1

   * - Unit
     - Module
     - Instances
     - Cells
     - Area (um2)
   * - ``mtm_bankarray``
     - ``mtm_bankarray``
     - 1
     - 237,141
     - 12,604,100
   * - ``mtm_egress``
     - ``mtm_egress``
     - 16
     - 12,057
     - 208,968
   * - ``mtm_egress``
     - ``mtm_egress_fifo``
     - 16
     - 22,496
     - 684,565
   * - ``mtm_egress``
     - ``mtm_egress_out``
     - 16
     - 7,242
     - 147,285
   * - ``mtm_egress``
     - ``mtm_egress_reader``
     - 16
     - 50,754
     - 662,944
   * - ``mtm_egress``
     - ``mtm_egress_ring``
     - 16
     - 10,151
     - 165,032
   * - ``mtm_egress``
     - ``mtm_egress_runs``
     - 16
     - 84,933
     - 1,228,695
   * - ``mtm_gate``
     - ``mtm_gate``
     - 16
     - 50,789
     - 850,661
   * - ``mtm_gate``
     - ``mtm_gate_check``
     - 16
     - 27,010
     - 411,335
   * - ``mtm_gate``
     - ``mtm_gate_exec``
     - 16
     - 60,570
     - 826,733
   * - ``mtm_gate``
     - ``mtm_gate_guard``
     - 16
     - 49,464
     - 658,253
   * - ``mtm_gate``
     - ``mtm_gate_resolve``
     - 16
     - 87,344
     - 1,307,003
   * - ``mtm_gate``
     - ``mtm_gate_store``
     - 16
     - 2,512
     - 2,550,420
   * - ``mtm_gate_timebase``
     - ``mtm_gate_timebase``
     - 1
     - 5,494
     - 132,810
   * - ``mtm_ingress``
     - ``mtm_ingress``
     - 16
     - 25,312
     - 562,018
   * - ``mtm_ingress``
     - ``mtm_ingress_ctfifo``
     - 16
     - 14,384
     - 2,661,544
   * - ``mtm_ingress``
     - ``mtm_ingress_staging``
     - 16
     - 23,392
     - 5,445,044
   * - ``mtm_pool``
     - ``mtm_pool``
     - 1
     - 60,319
     - 1,077,715
   * - ``mtm_regs``
     - ``mtm_regs``
     - 1
     - 75,031
     - 1,244,134
   * - ``mtm_reserve``
     - ``mtm_reserve``
     - 1
     - 24,033
     - 472,491
   * - ``mtm_reserve``
     - ``mtm_reserve_age``
     - 1
     - 7,310
     - 147,113
   * - ``mtm_reserve``
     - ``mtm_reserve_arb``
     - 1
     - 8,998
     - 139,268
   * - ``mtm_reserve``
     - ``mtm_reserve_be``
     - 1
     - 34,927
     - 615,302
   * - ``mtm_reserve``
     - ``mtm_reserve_frontier``
     - 1
     - 36,304
     - 398,002
   * - ``mtm_reserve``
     - ``mtm_reserve_sched``
     - 1
     - 48,417
     - 626,011
   * - ``mtm_reset_sync``
     - ``mtm_reset_sync``
     - 1
     - 3
     - 105
   * - ``mtm_top`` glue
     - ``mtm_top``
     - 1
     - 0
     - 0

.. list-table:: Macros (``make synth``)
   :header-rows: 1

   * - Macro
     - Count
     - Area each (um2)
     - Area (um2)
     - Used for
   * - ``RM_IHPSG13_1P_512x32_c2_bm_bist``
     - 128
     - 79719.90
     - 10,204,147
     - buffer banks
   * - ``RM_IHPSG13_1P_64x64_c2_bm_bist``
     - 16
     - 50489.13
     - 807,826
     - ingress descriptors
   * - ``RM_IHPSG13_2P_1024x32_c2_bm_bist``
     - 16
     - 264167.28
     - 4,226,677
     - ingress staging
   * - ``RM_IHPSG13_2P_512x32_c2_bm_bist``
     - 17
     - 150650.14
     - 2,561,052
     - ingress cut-through FIFOs, pool descriptor words
   * - ``RM_IHPSG13_2P_64x32_c2``
     - 48
     - 52620.88
     - 2,525,802
     - gate lists and close times

Setup and recovery
~~~~~~~~~~~~~~~~~~

.. list-table:: Setup and recovery of the whole build, 15.625 ns (``make synth``)
   :header-rows: 1

   * - Result
     - Value (ns)
   * - Worst negative slack, slow and fast corner
     - 0.000
   * - Total negative slack, slow and fast corner
     - 0.000
   * - Worst slack, slow and fast corner
     - 1.565
   * - Worst slack between registers, slow corner
     - 1.565

The ten worst paths start at the active flag of the scheduled context of
ingress port 0 (``u_reserve/active_q[16]_reg``) and end in the reader of
``g_egress[3]`` or ``g_egress[10]``, at ``be_idle_o_reg`` or a run register
``data_run_o``, with 1.565 ns to 1.871 ns of slack in 57 to 61 levels. They
cross the frontier logic into the start check of the egress (Frontier path).
Of the 57 levels of the worst path, 12 lie in ``mtm_reserve_frontier`` and 45
in the egress. The worst path inside the reserve is the scheduled decision,
from the reservation positions through ``mtm_reserve_sched`` to the end
position of a new context, with 2.723 ns.

.. list-table:: Worst path into each unit (``make synth``)
   :header-rows: 1

   * - To unit
     - Slack (ns)
     - Levels
     - From unit
     - Startpoint
     - Endpoint
   * - ``mtm_egress``
     - 1.565
     - 57
     - ``mtm_reserve``
     - ``u_reserve/active_q[16]_reg``
     - ``g_egress[3].u_egress/u_reader/be_idle_o_reg``
   * - ``mtm_reserve``
     - 2.431
     - 51
     - ``mtm_pool``
     - ``u_pool/owned_q[1]_reg``
     - ``u_reserve/be_word_q[246]_reg``
   * - ``mtm_pool``
     - 2.731
     - 57
     - ``mtm_pool``
     - ``u_pool/owned_q[1]_reg``
     - ``u_pool/link_o[312]_reg``
   * - ``mtm_gate``
     - 3.238
     - 24
     - ``mtm_gate``
     - ``g_gate[9].u_gate/u_store/g_list[0].u_list.g_kit_64x32.u_macro``
     - ``g_gate[9].u_gate/u_check/info_o[9]_reg``
   * - ``mtm_ingress``
     - 3.577
     - 13
     - ports
     - ``s_axis_tuser_i[17]``
     - ``g_ingress[0].u_ingress/wait_first_q[17]_reg``
   * - ``mtm_regs``
     - 3.822
     - 16
     - ports
     - ``paddr_i[10]``
     - ``u_regs/g_port[3].g_ing[9].u_counter.count_o[21]_reg``
   * - ``mtm_gate_timebase``
     - 4.448
     - 13
     - ports
     - ``time_ns_i[8]``
     - ``u_gate_timebase/in_high_next_q[55]_reg``
   * - ``mtm_bankarray``
     - 5.870
     - 31
     - ``mtm_ingress``
     - ``g_ingress[7].u_ingress/sched_req_q[35]_reg``
     - ``u_bankarray/g_bank[14].u_sram.g_kit.u_macro``
   * - outputs
     - 8.144
     - 5
     - ``mtm_reset_sync``
     - ``u_reset_sync/rst_no_reg``
     - ``s_axis_tready_o[15]``
   * - ``mtm_reset_sync``
     - 15.193
     - 0
     - ``mtm_reset_sync``
     - ``u_reset_sync/sync_q[0]_reg``
     - ``u_reset_sync/rst_no_reg``

.. list-table:: Worst path of each pair of units, ten worst pairs (``make synth``)
   :header-rows: 1

   * - From unit
     - To unit
     - Slack (ns)
     - Levels
     - Startpoint
     - Endpoint
   * - ``mtm_reserve``
     - ``mtm_egress``
     - 1.565
     - 57
     - ``u_reserve/active_q[16]_reg``
     - ``g_egress[3].u_egress/u_reader/be_idle_o_reg``
   * - ports
     - ``mtm_egress``
     - 2.096
     - 29
     - ``m_axis_tready_i[3]``
     - ``g_egress[3].u_egress/u_reader/be_idle_o_reg``
   * - ``mtm_egress``
     - ``mtm_egress``
     - 2.233
     - 49
     - ``g_egress[3].u_egress/u_reader/desc_rd_q_reg``
     - ``g_egress[3].u_egress/u_reader/be_idle_o_reg``
   * - ``mtm_pool``
     - ``mtm_reserve``
     - 2.431
     - 51
     - ``u_pool/owned_q[1]_reg``
     - ``u_reserve/be_word_q[246]_reg``
   * - ``mtm_reserve``
     - ``mtm_reserve``
     - 2.723
     - 54
     - ``u_reserve/rsv_ptr_o[410]_reg``
     - ``u_reserve/end_q[527]_reg``
   * - ``mtm_pool``
     - ``mtm_pool``
     - 2.731
     - 57
     - ``u_pool/owned_q[1]_reg``
     - ``u_pool/link_o[312]_reg``
   * - ``mtm_gate``
     - ``mtm_gate``
     - 3.238
     - 24
     - ``g_gate[9].u_gate/u_store/g_list[0].u_list.g_kit_64x32.u_macro``
     - ``g_gate[9].u_gate/u_check/info_o[9]_reg``
   * - ports
     - ``mtm_ingress``
     - 3.577
     - 13
     - ``s_axis_tuser_i[17]``
     - ``g_ingress[0].u_ingress/wait_first_q[17]_reg``
   * - ``mtm_bankarray``
     - ``mtm_egress``
     - 3.634
     - 44
     - ``u_bankarray/rd_data_o[130]_reg``
     - ``g_egress[4].u_egress/u_reader/u_runs/data_run_o[4]_reg``
   * - ports
     - ``mtm_regs``
     - 3.822
     - 16
     - ``paddr_i[10]``
     - ``u_regs/g_port[3].g_ing[9].u_counter.count_o[21]_reg``

Release of the synchronized reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer tree of the timing run reached 91,750 reset pins, every one with a
recovery and a removal check, through 13,480 ``sg13g2_buf_4``. The worst
recovery path ends at a flop of ``u_reserve/u_be`` after 11 buffers, and the
worst removal path at a frontier register of ``g_egress[0]`` after 4. Every
output path of the reset ends at an ``s_axis_tready_o`` bit.

.. list-table:: Release of the synchronized reset, slack in ns (``make synth``)
   :header-rows: 1

   * - Corner
     - Recovery
     - Removal
     - To ``s_axis_tready_o``, maximum
     - To ``s_axis_tready_o``, minimum
   * - slow
     - 13.169
     - 1.214
     - 8.144
     - 0.803
   * - fast
     - 14.586
     - 0.506
     - 8.850
     - 0.226

Timed alone, the ``rst_ni`` of every unit meets its recovery and removal checks
at both corners. Only ``mtm_ingress`` has a path from ``rst_ni`` to an output
(``s_tready_o``).

.. list-table:: Release of ``rst_ni`` in each unit alone, worst instance, slack in ns (``make synth``)
   :header-rows: 1

   * - Unit
     - Corner
     - Recovery
     - Removal
     - To output, maximum
     - To output, minimum
   * - ``mtm_bankarray``
     - slow
     - 8.778
     - 0.636
     - none
     - none
   * - ``mtm_bankarray``
     - fast
     - 9.128
     - 0.318
     - none
     - none
   * - ``mtm_egress``
     - slow
     - 7.790
     - 0.616
     - none
     - none
   * - ``mtm_egress``
     - fast
     - 8.706
     - 0.310
     - none
     - none
   * - ``mtm_gate``
     - slow
     - 8.086
     - 0.659
     - none
     - none
   * - ``mtm_gate``
     - fast
     - 8.833
     - 0.328
     - none
     - none
   * - ``mtm_gate_timebase``
     - slow
     - 8.608
     - 0.786
     - none
     - none
   * - ``mtm_gate_timebase``
     - fast
     - 9.056
     - 0.381
     - none
     - none
   * - ``mtm_ingress``
     - slow
     - 8.247
     - 0.643
     - 2.618
     - 0.312
   * - ``mtm_ingress``
     - fast
     - 8.900
     - 0.321
     - 2.909
     - 0.074
   * - ``mtm_pool``
     - slow
     - 8.429
     - 0.951
     - none
     - none
   * - ``mtm_pool``
     - fast
     - 8.980
     - 0.451
     - none
     - none
   * - ``mtm_regs``
     - slow
     - 8.412
     - 0.958
     - none
     - none
   * - ``mtm_regs``
     - fast
     - 8.973
     - 0.454
     - none
     - none
   * - ``mtm_reserve``
     - slow
     - 7.635
     - 0.929
     - none
     - none
   * - ``mtm_reserve``
     - fast
     - 8.642
     - 0.442
     - none
     - none

Port budgets
~~~~~~~~~~~~

Each distinct unit netlist is timed alone against the port budgets of the
constraints (39 of the 54 instances). The table gives the worst path of each
kind and unit, over its instances. ``mtm_gate``, ``mtm_gate_timebase``,
``mtm_regs`` and ``mtm_reset_sync`` have no timed path from an input straight to
an output, and ``mtm_reset_sync`` has none from an input to a register because
its ``rst_ni`` is not timed.

.. list-table:: Port budgets of each unit alone, worst instance (``make synth``)
   :header-rows: 1

   * - Unit
     - Paths
     - Slack (ns)
     - Levels
     - Instance
     - Startpoint
     - Endpoint
   * - ``mtm_bankarray``
     - input to register
     - 6.211
     - 10
     - ``u_bankarray``
     - ``rd_cmd_i[235]``
     - ``g_bank[67].u_sram.g_kit.u_macro``
   * - ``mtm_bankarray``
     - register to output
     - 9.108
     - 0
     - ``u_bankarray``
     - ``rd_data_o[0]_reg``
     - ``rd_data_o[0]``
   * - ``mtm_bankarray``
     - input to output
     - 0.440
     - 10
     - ``u_bankarray``
     - ``rd_cmd_i[235]``
     - ``rd_busy_o[67]``
   * - ``mtm_egress``
     - input to register
     - -2.775
     - 47
     - ``g_egress[4].u_egress``
     - ``sched_rsv_ptr_i[5]``
     - ``u_reader/u_runs/data_run_o[4]_reg``
   * - ``mtm_egress``
     - register to output
     - 6.677
     - 12
     - ``g_egress[4].u_egress``
     - ``u_out/tx_start_o[13]_reg``
     - ``tx_start_o[11]``
   * - ``mtm_egress``
     - input to output
     - 2.000
     - 5
     - ``g_egress[6].u_egress``
     - ``m_tready_i``
     - ``tx_start_o[24]``
   * - ``mtm_gate``
     - input to register
     - 5.398
     - 18
     - ``g_gate[7].u_gate``
     - ``tb_i[621]``
     - ``u_check/info_o[5]_reg``
   * - ``mtm_gate``
     - register to output
     - 9.080
     - 1
     - ``g_gate[0].u_gate``
     - ``u_guard/_5610_``
     - ``status_o[2]``
   * - ``mtm_gate_timebase``
     - input to register
     - 4.615
     - 18
     - ``u_gate_timebase``
     - ``time_frac_i[1]``
     - ``step_time_q[31]_reg``
   * - ``mtm_gate_timebase``
     - register to output
     - 6.376
     - 11
     - ``u_gate_timebase``
     - ``tb_o[653]_reg``
     - ``tb_o[465]``
   * - ``mtm_ingress``
     - input to register
     - 3.577
     - 13
     - ``g_ingress[0].u_ingress``
     - ``s_tuser_i[17]``
     - ``wait_first_q[17]_reg``
   * - ``mtm_ingress``
     - register to output
     - 7.999
     - 3
     - ``g_ingress[0].u_ingress``
     - ``sched_req_q[35]_reg``
     - ``wr_req_o[10]``
   * - ``mtm_ingress``
     - input to output
     - 2.618
     - 3
     - ``g_ingress[0].u_ingress``
     - ``rst_ni``
     - ``s_tready_o``
   * - ``mtm_pool``
     - input to register
     - 2.773
     - 29
     - ``u_pool``
     - ``read_evt_i[278]``
     - ``status_o[6]_reg``
   * - ``mtm_pool``
     - register to output
     - 1.420
     - 28
     - ``u_pool``
     - ``owned_q[1]_reg``
     - ``free_seg_o[0]``
   * - ``mtm_pool``
     - input to output
     - 2.476
     - 5
     - ``u_pool``
     - ``ring_size_req_i[0]``
     - ``ring_size_rsp_o[0]``
   * - ``mtm_regs``
     - input to register
     - 3.822
     - 16
     - ``u_regs``
     - ``paddr_i[10]``
     - ``g_port[3].g_ing[9].u_counter.count_o[21]_reg``
   * - ``mtm_regs``
     - register to output
     - 9.016
     - 0
     - ``u_regs``
     - ``gate_req_o[49]_reg``
     - ``gate_req_o[49]``
   * - ``mtm_reserve``
     - input to register
     - -1.562
     - 49
     - ``u_reserve``
     - ``pool_held_i[22]``
     - ``be_word_q[246]_reg``
   * - ``mtm_reserve``
     - register to output
     - 1.450
     - 32
     - ``u_reserve``
     - ``u_be/commit_dest_o[2]_reg``
     - ``pool_link_o[6]``
   * - ``mtm_reserve``
     - input to output
     - -4.568
     - 35
     - ``u_reserve``
     - ``pool_held_i[22]``
     - ``pool_link_o[6]``
   * - ``mtm_reset_sync``
     - register to output
     - 9.121
     - 0
     - ``u_reset_sync``
     - ``rst_no_reg``
     - ``rst_no``

Failing checks
~~~~~~~~~~~~~~

``make synth`` fails on four checks. No path of the whole build has negative
slack at either corner, and every reset check passes.

.. list-table:: Failing checks (``make synth``)
   :header-rows: 1

   * - Check
     - Result
     - Path
   * - Worst slack of the whole build at least 3.125 ns
     - 1.565 ns
     - ``u_reserve/active_q[16]_reg`` to
       ``g_egress[3].u_egress/u_reader/be_idle_o_reg``
   * - ``mtm_egress`` alone, input to register
     - exceeded by 2.775 ns
     - ``g_egress[4]``, ``sched_rsv_ptr_i[5]`` to
       ``u_reader/u_runs/data_run_o[4]_reg``
   * - ``mtm_reserve`` alone, input to register
     - exceeded by 1.562 ns
     - ``pool_held_i[22]`` to ``be_word_q[246]_reg``
   * - ``mtm_reserve`` alone, input to output
     - exceeded by 4.568 ns
     - ``pool_held_i[22]`` to ``pool_link_o[6]``

The worst slack of the whole build is positive but below the 20% of the period
that ``make synth`` requires. It lies on the path from the active flag of a
scheduled context in the reserve through the frontier logic into the start
check of an egress (Frontier path).

The egress misses its input budget in every one of its 16 instances, by
0.682 ns to 2.775 ns, always on a path from ``sched_rsv_ptr_i`` (Egress port
budgets). In the whole build this input comes from a register of the reserve
(``rsv_ptr_o``), and no path from the reserve into an egress has less than
1.565 ns.

The reserve misses its input budget on the path from ``pool_held_i`` through
``mtm_reserve_be`` to the register that holds the bank and row of a port's
next best-effort write (``be_word_q``), loaded when a best-effort frame is
placed. The path takes 10.7 ns in 49 levels inside the unit, against the
9.375 ns, less setup, that the budget leaves. In the whole build it starts at
the pool's ``owned_q`` register and meets the clock with 2.431 ns.

The reserve's through budget is missed by the path from ``pool_held_i``
through ``mtm_reserve_be`` to ``pool_link_o``, which takes 7.7 ns in 35 levels
against the 3.125 ns that the budget allows. In the whole build it is part of
the path from the pool's ``owned_q`` register through ``mtm_reserve_be`` back
to the pool's ``link_o`` register, which has 2.731 ns.

The scheduled requests are decided in the cycle after they reach the reserve.
``mtm_reserve_sched`` registers the requests of cycle R with the context-free
flags and the release positions of that cycle, and with everything that
follows from the requests alone (the words of each pattern of accepted
requests ahead of a port, and the limit of the queue position for each). In R
+ 1 the three port groups compare the reservation positions of R + 1, which
include every frame reserved before R, with those limits, and the response
reaches the ingress in R + 2 (interface specification, section Write path).
The path from ``sched_rsv_req_i`` therefore ends at a limit register, with
7.135 ns of slack from an ingress register in the whole build. The decision
has 2.723 ns, from the reservation positions to the end position of a new
context (``u_reserve/rsv_ptr_o[410]_reg`` to ``u_reserve/end_q[527]_reg``).

Frontier path
-------------

The write frontier of each queue is one AND-OR over the entries of
``mtm_reserve_frontier``, so that no entry waits on the entries before it.
Each egress takes the frontiers of its two queues, the ring frontier and the
head writer of its scheduled queue into registers, and its reader works from
those. The reserve's search for the oldest write and the reader's logic
therefore lie in separate cycles, and the reader sees a write one cycle later,
as the interface specification states in the section Write path.

The search takes the queue of each entry and the pairs of entries that share a
queue from registers (a one-hot destination for each context and an equality
flag for each pair of contexts of one class), not from the destinations. A
context takes a new destination only when it is created, which happens only
while it is free or in its done cycle. Its registers are loaded in every such
cycle from the destination offered for it, whether it is created or not, so
the created flags, which come late from the reservation decisions, stay off
the register inputs.

The start check of a scheduled frame uses the frontier of its own cycle, as
the specification requires. Its path leaves the active flag of a context in
the reserve, crosses the frontier logic (12 levels, 3.3 ns) and the start
check and ends in the reader. It is the worst path of the whole build, with
1.565 ns of slack in 57 levels (``u_reserve/active_q[16]_reg`` to
``g_egress[3].u_egress/u_reader/be_idle_o_reg``).

Because the frontier and the head writer arrive equally late, an open header
read behind the frontier always comes back while its frame is still the head
writer. The reader does not read such a header again, and an assertion checks
the case.

Egress port budgets
-------------------

The worst input path of every egress runs from ``sched_rsv_ptr_i`` through the
decision to put back a best-effort frame for a waiting scheduled frame. That
decision steers the read position, the release position, the descriptor queue
and the run logic of the reader in the same cycle.

The scheduled reservation pointer is not taken into a register as the
frontiers are. A register would move the put-back decision a cycle later, and a
scheduled frame due behind a best-effort frame would then start later than the
specification allows.
