Layout
======

``make pnr`` takes the units of Montuno-TM one at a time through the stock
OpenROAD flow (OpenROAD-flow-scripts, platform ``ihp-sg13g2``) to a routed
layout, and ``make netlist-test`` simulates the synthesized netlist. Both
run outside CI. The large build has about 1.07 million cells and 225 SRAM
macros (``make synth``), so it is laid out unit by unit from one
configuration and one constraint file. Layout results are written outside
the repository.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make pnr UNIT=mtm_gate``
     - the flow on one unit, then ``syn/pnr/report.py`` on the variant run;
       fails if the flow fails, a report is missing or the unit is not
       closed (Results)
   * - ``make pnr``
     - the flow on every unit in turn (a failed unit does not stop the
       next), then the report of all units; fails if any flow fails, a
       report is missing or a unit is not closed
   * - ``make pnr-report [UNIT=...]``
     - the report of finished runs only, every variant found or
       ``FLOW_VARIANT`` alone; fails as ``make pnr`` does
   * - ``make netlist-test``
     - ``netlist-xcheck`` and ``netlist-smoke`` on the netlist of
       ``netlist-synth`` (below)

Variables of ``make pnr``:

.. list-table::
   :header-rows: 1

   * - Variable
     - Meaning
   * - ``UNIT``
     - ``mtm_gate_timebase``, ``mtm_gate``, ``mtm_ingress``,
       ``mtm_egress``, ``mtm_regs``, ``mtm_pool``, ``mtm_reserve`` or
       ``mtm_bankarray``
   * - ``SIZE``
     - ``large`` or ``small`` (``+define+MTM_BUILD_SMALL``); by default
       ``small`` for the four units past 40,000 cells, ``large`` for the
       others
   * - ``FLOW_VARIANT``
     - ``base`` for the first attempt, ``try2`` for the second (its
       settings are in ``syn/pnr/config.mk``)
   * - ``PNR_RUNS``
     - folder of the runs, ``../pnr_runs`` beside the work tree by
       default; each unit has ``PNR_RUNS/<unit>`` with the flow's
       ``logs``, ``reports``, ``results`` and ``objects`` and the make
       log ``flow.log`` (``flow_try2.log`` for the second attempt)

Flow and configuration
----------------------

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``syn/pnr/config.mk``
     - the ORFS design configuration; the unit and size are chosen by
       ``UNIT`` and ``SIZE``
   * - ``syn/mtm_top.sdc``
     - the constraints, shared with ``make synth``
   * - ``syn/pnr/pdn.tcl``
     - the power grid, with the grid over the SRAM macros
   * - ``syn/pnr/final_checks.tcl``
     - run by the flow after its final report: worst setup and hold path
       at each corner with recovery and removal counted, worst recovery,
       removal and ``rst_ni``-to-output path at each corner, routed nets,
       cells, macros and area, in ``reports/.../mtm_final.rpt``
   * - ``syn/pnr/report.py``
     - reads ``mtm_final.rpt`` and the detailed router's metrics
       (``logs/.../5_2_route.json``) of each unit and variant and prints
       one row each with the reset figures below it; a missing report, a
       missing or unparsed line or a run that is not closed fails it
   * - ``syn/pnr/pnr.mk``
     - the make targets

The configuration reads the file list of the large build with the Yosys
slang front end (``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``),
with ``DESIGN_NAME`` set to the unit and ``-DMTM_BUILD_SMALL`` for the
small size. ``mtm_gate`` and ``mtm_egress`` are laid out as the instance of
port 0 (``VERILOG_TOP_PARAMS = Port 0``). Timing is at the corners
``slow`` (1.08 V, 125 C) and ``fast`` (1.32 V, -40 C for the cells,
-55 C for the macros), with the Liberty files, LEF and GDS of the five kit
macros that ``rtl/mtm_sram_sp.sv`` and ``rtl/mtm_sram_2p.sv`` select:

.. list-table::
   :header-rows: 1

   * - Macro
     - Size (um)
     - Selected for
   * - ``RM_IHPSG13_1P_512x32_c2_bm_bist``
     - 416.64 x 191.34
     - ``mtm_sram_sp`` of 512 x 32 (buffer banks)
   * - ``RM_IHPSG13_1P_64x64_c2_bm_bist``
     - 784.48 x 64.36
     - ``mtm_sram_sp`` of 64 x 64 (ingress descriptors)
   * - ``RM_IHPSG13_2P_1024x32_c2_bm_bist``
     - 685.49 x 385.37
     - ``mtm_sram_2p`` of 1024 x 32 (ingress staging)
   * - ``RM_IHPSG13_2P_512x32_c2_bm_bist``
     - 685.49 x 219.77
     - ``mtm_sram_2p`` of 512 x 32 (cut-through FIFO, pool descriptors)
   * - ``RM_IHPSG13_2P_64x32_c2``
     - 702.83 x 74.87
     - ``mtm_sram_2p`` of 64 x 32 (gate lists, close times)

Other RAMs of the RTL (the delay line of ``mtm_gate_timebase``, 64 words
wide of another width) are flops; none is over the flow's limit of 4,096
bits (``SYNTH_MEMORY_MAX_BITS``), which would stop synthesis.

.. list-table:: Flow settings (``syn/pnr/config.mk``)
   :header-rows: 1

   * - Setting
     - Value
     - Why
   * - ``CORE_UTILIZATION``
     - 40
     - the core is sized from the cell and macro area; macros are placed
       by the flow (``rtl_macro_placer``)
   * - ``PLACE_DENSITY``
     - 0.60
     -
   * - ``CORE_MARGIN``
     - 20 um
     - the power ring sits 20 um inside the die
   * - ``MACRO_PLACE_HALO``
     - 40 um
     - room for pins and the macro grid's stripes beside a macro (the first
       attempt of ``mtm_ingress`` with 20 um stopped in global routing on
       input nets that crossed between macros and the die edge)
   * - ``HOLD_SLACK_MARGIN``
     - 0.2 ns
     - hold repair aims 0.2 ns above zero
   * - ``TNS_END_PERCENT``
     - 100
     - setup repair works on every violating endpoint
   * - ``NUM_CORES``
     - 3 (2 on the command line where two units ran side by side)
     - the machine is shared
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``, ``SETUP_SLACK_MARGIN``
     - 30, 0.50 and 0.3 ns in ``try2``
     - the second attempt of a unit that missed: shorter wires and setup
       repair past zero
   * - ``SKIP_INCREMENTAL_REPAIR``
     - 1 on the command line where needed
     - for a unit whose global route stops on DRT-9419 after a far-missed
       clock

Power grid
~~~~~~~~~~

``syn/pnr/pdn.tcl`` keeps the platform's grid for the standard cells (a
TopMetal1 and TopMetal2 ring, Metal1 rails, TopMetal1 and TopMetal2 stripes
every 75.6 um) and adds a grid over every macro. The macro supply pins
``VDD!``, ``VDDARRAY!`` and ``VSS!`` are vertical Metal4 bars, ``VDD!``
over the periphery and ``VDDARRAY!`` over the array; ``VDD!`` and
``VDDARRAY!`` join the net ``VDD`` and ``VSS!`` the net ``VSS``. Pairs of
horizontal Metal5 stripes (1.8 um wide, 4.2 um apart, every 12 um) cross the
bars of both parts of even the lowest macro (64.36 um) and are joined to
the core grid's TopMetal1 stripes above them.

Constraints
-----------

``syn/mtm_top.sdc`` serves ``make synth`` (``mtm_top``) and every unit of
``make pnr``: every design has the ports ``clk_i`` and ``rst_ni``. The
budgets are named variables at the top of the file.

.. list-table::
   :header-rows: 1

   * - Item
     - Variable
     - Value
   * - Clock ``clk_i``
     - ``clk_period``
     - 15.625 ns (64 MHz)
   * - Maximum input delay, every input but ``clk_i``
     - ``in_max_pct``
     - 40% of the period, 6.250 ns
   * - Minimum input delay, every input but ``clk_i``
     - ``in_min``
     - 0.100 ns
   * - Maximum output delay, every output
     - ``out_max_pct``
     - 40% of the period, 6.250 ns
   * - Minimum output delay, every output
     - ``out_hold``
     - -0.200 ns: a hold requirement of 0.2 ns at the neighbour
   * - Input driver
     - ``in_cell``
     - ``sg13g2_buf_4``
   * - Output load
     - ``out_load``
     - 6 fF

The budgets assume that a flop of the neighbouring block on the same clock
drives or samples each port. The maximum delays give the neighbour 40% of
the cycle for its clock-to-output or setup time and the wire; the minimum
input delay is its fastest launch, and the minimum output delay requires
every output to hold for 0.2 ns after the clock edge. The clock at the
ports is ideal, so the clock tree's insertion delay inside a unit counts
against the input hold checks, which hold repair covers.

A unit's ``rst_ni`` stands for the output of ``mtm_reset_sync``, which
releases the reset on a clock edge. It has the input delays and driver of
the other inputs, and its release is timed like a data input: recovery and
removal at every reset pin of the unit, through the reset tree that the
flow buffers, and the paths from ``rst_ni`` to outputs (``mtm_ingress``
drives ``s_axis_tready_o`` from it). The maximum input delay leaves 40% of
the cycle to the synchronizer and the reset wiring outside the unit.
OpenSTA's recovery and removal checks are on
(``sta_recovery_removal_checks_enabled``); the sequential cells of the IHP
SG13G2 library that have a reset pin carry recovery and removal arcs.

The unit budgets are not a split of the period between neighbours: two
units at 40% each leave 60% of the cycle on each side of a unit-to-unit
path. A unit that meets them does not by itself meet the paths between
units; those are timed whole by ``make synth`` on ``mtm_top``.

Before this version the budgets were 30% of the period and there were no
minimum delays.

.. list-table:: Timing exceptions
   :header-rows: 1

   * - Exception
     - Reason
   * - ``set_false_path -from [get_ports rst_ni] -through
       [get_pins u_reset_sync/rst_ni]``
     - Applies in ``mtm_top`` only, where the pin exists. The reset at the
       top's ``rst_ni`` is asserted asynchronously and has no timing
       relation to ``clk_i``; it reaches only the two flops of
       ``mtm_reset_sync``, whose second stage resolves a release near the
       clock edge. The synchronizer's output is timed. No unit laid out
       contains the synchronizer, so the exception does not apply there.

Sizes
-----

A unit under 40,000 cells is laid out at the size it has in the large
build, and a unit past it at the small build's size. The RTL has no size
between the small build and the formal build: ``mtm_pkg`` sets every size
from ``MTM_BUILD_SMALL`` or ``MTM_BUILD_FORMAL``, and no unit has a size
parameter of its own. The formal build (two ports, six banks of 8 words) is
not used: it also turns the kit macros off in the RAM wrappers, so it would
lay out flop arrays that the product never has.

.. list-table:: Sizes laid out (cells from the mapping of ``make synth``,
   large build, and of ``make netlist-test``, small build)
   :header-rows: 1

   * - Unit
     - Cells, large build
     - Cells, small build
     - Size laid out
     - Macros
   * - ``mtm_gate_timebase``
     - 5,499
     - 5,499
     - large
     - none
   * - ``mtm_gate``
     - 21,304 (one of 16)
     - 21,220 (one of 8)
     - large, port 0
     - 3 ``RM_IHPSG13_2P_64x32_c2``
   * - ``mtm_ingress``
     - 4,235 (one of 16)
     - 3,662 (one of 8, earlier version)
     - large
     - 1 each of ``1P_64x64``, ``2P_1024x32``, ``2P_512x32``
   * - ``mtm_egress``
     - 10,541 (one of 16)
     - 9,850 (one of 8)
     - large, port 0
     - none
   * - ``mtm_regs``
     - 73,727
     - 39,725
     - small
     - none
   * - ``mtm_pool``
     - 52,693
     - 21,428
     - small
     - none: the 256 x 32 descriptor words of the small build are flops
   * - ``mtm_reserve``
     - 127,019
     - 42,677
     - small, the smallest size with the product's logic
     - none
   * - ``mtm_bankarray``
     - 237,409
     - 64,451
     - small, 64 banks, the smallest bank count of a product build
     - 64 ``1P_512x32``

Results
-------

``make pnr-report`` prints one row for each unit and flow variant that has
finished; the figures of the table below come from it and name
``make pnr``. A unit closes when every signal net is routed, the detailed
router reports no DRC violation, no worst setup or hold slack at the slow
or fast corner is negative (recovery and removal counted) and recovery and
removal are timed at both corners. ``make pnr`` and ``make pnr-report``
fail for a unit that does not close.

.. list-table:: Routed units (``make pnr``)
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Macros
     - Area (um2), utilization
     - Nets routed
     - DRC
     - Setup slow / fast (ns)
     - Hold slow / fast (ns)
   * - ``mtm_gate_timebase``
     - large
     - 7,804
     - 0
     - 164,368 (die 629 x 629 um), 47.7%
     - 7,788 of 7,788
     - 0
     - +2.417 / +6.592
     - +0.367 / +0.139
   * - ``mtm_ingress``
     - large
     - 7,428
     - 3
     - 574,261 (die 1,391 x 1,391 um), 31.6%
     - 8,239 of 8,239
     - 0
     - +1.722 / +2.536
     - +0.198 / +0.113

.. list-table:: Release of ``rst_ni`` in the routed units, slack in ns
   (``make pnr``)
   :header-rows: 1

   * - Unit
     - Corner
     - Recovery
     - Removal
     - To an output, maximum / minimum
   * - ``mtm_gate_timebase``
     - slow
     - +5.749
     - +0.823
     - no such path
   * - ``mtm_gate_timebase``
     - fast
     - +7.959
     - +0.361
     - no such path
   * - ``mtm_ingress``
     - slow
     - +5.303
     - +0.959
     - +1.722 / +1.264
   * - ``mtm_ingress``
     - fast
     - +7.811
     - +0.413
     - +2.536 / +0.466

``mtm_gate_timebase`` was laid out from commit e0ebe55, whose RTL of that
unit is that of this version, with the default settings, in 74 minutes on 8
shared cores. ``mtm_ingress`` was laid out from the RTL of this version with
the ``try2`` settings (``FLOW_VARIANT=try2``). Its first attempt with the
default settings stopped in global routing with GRT-0116 and 691
overflows, 619 of them on Metal4 and Metal5, at 41% utilization after
placement. The second attempt took about 25 minutes with 3 cores. The worst
setup path of ``mtm_ingress`` at both corners is ``rst_ni`` to ``s_tready_o``
through the reset's buffer tree.

The first attempt of ``mtm_ingress`` in an earlier version (20 um halo)
stopped in global routing with GRT-0116 and 4,316 overflows, nearly all on
input nets such as ``stream_cfg_i`` in tiles of no capacity between the
macros and the die edge. The 40 um halo of the second attempt is now the
default. The first attempt of ``mtm_gate`` with the registered
``tx_start_i`` has not been run to the end.

The earlier state of ``mtm_gate``, before ``tx_start_i`` was registered, is
kept below. It is not a figure of ``make pnr``.

.. list-table:: State at the end of global routing, from the flow's
   metrics (``logs/.../5_1_grt.json``), not figures of ``make pnr``
   :header-rows: 1

   * - Unit
     - Instances
     - Utilization
     - Worst setup slack
     - Worst hold slack
   * - ``mtm_gate``, large, port 0, input ``tx_start_i`` not registered
     - 25,851, 3 macros
     - 37.8%
     - -0.065 ns (slow, 3 endpoints, total -0.160 ns)
     - +0.201 ns

   * - ``mtm_egress``, large, port 0
     - 17,366
     - 44.9%
     - -0.087 ns (slow, 8 endpoints, total -0.310 ns)
     - +0.203 ns

The setup miss of ``mtm_gate`` was the path from the input ``tx_start_i[24]`` to
``u_guard.line_q[7]`` (``mtm_gate_guard``), 16.58 ns against 16.52 ns
required at the slow corner, with four ``sg13g2_dlygate4sd3_1`` cells from
hold repair on the shared part of the input's cone. The gate now registers
``tx_start_i`` at its input.

The detailed router of ``mtm_egress`` still had 9,792 violations after its
third iteration, about three and a half hours into the run, and the run was
stopped there. The unit has not been routed.

Not run yet: ``mtm_regs``, ``mtm_pool``, ``mtm_reserve`` and
``mtm_bankarray``.

Reading the results
~~~~~~~~~~~~~~~~~~~

``make pnr-report PNR_RUNS=<folder> [UNIT=<unit>]`` prints the figures of
every finished unit and variant, and fails naming the report it misses. A
run started before ``syn/pnr/final_checks.tcl`` was part of the
configuration has no ``mtm_final.rpt``; ``make pnr-final UNIT=<unit>`` runs
the flow's final report step again with it, then prints the row.

Netlist simulation
------------------

``make netlist-test`` runs two simulations of one synthesized netlist, the
small build (8 ports, 64 banks), which is the smallest product build and
simulates within a CI-like budget; the large build's netlist is twice its
size. The full top-level testbench uses classes, queues and unpacked
structures that Icarus does not compile, so Icarus runs a bench of its own
and Verilator runs the testbench.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``netlist-synth``
     - the small build mapped to the IHP SG13G2 cells (slow corner) and
       kit macros by the scripts of ``make synth`` (``syn/synth_read.tcl``,
       ``syn/synth_units.py``, ``syn/synth.tcl``, ``syn/synth_join.tcl``)
       into ``$(BUILD_DIR)/netlist/syn/mtm_top/mtm_top.v``, 451,455 cells
       and no macro other than those of ``make synth``'s wrappers
   * - ``netlist-xcheck``
     - Icarus (``iverilog -g2012 -gno-specify``) on the netlist with the
       kit's cell models (``libs.ref/sg13g2_stdcell/verilog``,
       ``sg13g2_stdcell.v`` and ``sg13g2_udp.v``) and the RAM models of
       ``dv/netlist/sram_models.v``; bench ``dv/netlist/tb_xcheck.v``
   * - ``netlist-smoke``
     - Verilator on ``dv/tb/tb_top.sv`` with ``+test=smoke`` against the
       same netlist, its cells written as logic from their Liberty
       functions (``dv/netlist/logic.tcl``), and the same RAM models; the
       checker binds of the RTL tests are left out, as the netlist has no
       internal signals to bind to

``dv/netlist/sram_models.v`` models the five kit macros from their port
lists, not from the kit's models: a port with ``MEN`` high writes ``DIN``
under the bit mask when ``WEN`` is high and registers the addressed row on
``DOUT`` when ``REN`` is high, and ``DOUT`` holds otherwise. The array
starts unknown.

The X check starts with every flop and RAM row at X and every input at a
known idle value (no stream beat, no APB access, every ``m_axis_tready``
high, the time input counting). It holds ``rst_ni`` low for 16 cycles,
releases it, and in each of the next 200 cycles checks that every bit of
``s_axis_tready``, ``m_axis_tvalid``, ``pready``, ``pslverr`` and the gate
states that each ``mtm_gate`` hands to its egress (``gate_status`` in
``mtm_top``, 32 bits) is 0 or 1. It then makes an APB read of the ID
register, checks ``pready``, ``pslverr`` and ``prdata`` as well, and checks
four more idle cycles. It prints ``PASS`` only when no bit was unknown, and
the target fails otherwise.

.. list-table:: Results (``make netlist-test``, small build)
   :header-rows: 1

   * - Run
     - Result
   * - ``netlist-synth``
     - 451,455 cells; ``mtm_bankarray`` 64,451, ``mtm_regs`` 39,725,
       ``mtm_reserve`` 42,677 with its sub-units, ``mtm_pool`` 21,428, each
       ``mtm_gate`` about 21,200, each ``mtm_egress`` about 9,850, each
       ``mtm_ingress`` 3,662, ``mtm_gate_timebase`` 5,499
   * - ``netlist-xcheck``
     - passed: every control output bit known in each of the 204 checked
       cycles after reset; the APB read of the ID register answered
       ``0x4d544d01`` with ``pslverr`` 0. The Icarus build of the netlist
       took about an hour and 3.4 GB on the loaded machine.
   * - ``netlist-smoke``
     - not finished: the verilation of the 451,455-cell netlist with the
       testbench had not ended after more than an hour (4.5 GB) when it was
       ended from outside the run; two later verilations without gate
       optimization were ended the same way

The smoke test on the netlist is therefore not yet a measured result.
