# Montuno-TM

Montuno-TM is the shared-buffer manager and egress gate scheduler of a 16-port
1 Gb/s time-sensitive Ethernet switch, written in SystemVerilog for IHP SG13G2
at 64 MHz. Frames are written once into 128 single-port SRAM banks of 512 x 32
(256 KiB). Scheduled streams pass cut-through with a fixed latency, best-effort
frames are stored whole, and every egress port runs its own cyclic gate list
against a stepped time base.

```
   ingress N x AXI4-Stream                       APB4        time (ns, frac)
            |                                     |                |
  +---------v-----------+   stream table   +------v-----+   +------v-----------+
  | mtm_ingress x N     |<-----------------| mtm_regs   |   | mtm_gate_timebase|
  | checks, staging,    |                  | counters   |   | delay P = 64     |
  | cut-through FIFO    |                  +------+-----+   +------+-----------+
  +----+-----------+----+                         | gate window    |
       | reserve   | write                        |                |
  +----v-----------v----+  +-------------+ +------v----------------v--+
  | mtm_reserve         |<>| mtm_pool    | | mtm_gate x N             |
  | vpos pointers, age  |  | segments,   | | lists, executor, step    |
  | matrix, arbiter,    |  | ring,       | | resolver, guard band     |
  | frontier, references|  | descriptors | +------------+-------------+
  +----+----------------+  +-------------+              | gate states, fits
       | bank commands                                  |
  +----v----------------+   read data     +-------------v-------------+
  | mtm_bankarray       |---------------->| mtm_egress x N            |
  | 128 banks, write    |<----------------| read pointers, start      |
  | and read crossbars  |   reads         | rules, egress FIFO        |
  +---------------------+                 +-------------+-------------+
                                                        |
                                             egress N x AXI4-Stream
```

## Features

- Large build (16 ports, 128 banks) and small build (8 ports, 64 banks) from
  one package, `rtl/mtm_pkg.sv`, and a 2-port formal build of the buffer core.
- Per output a scheduled queue and a best-effort queue, each on two fixed
  banks striped word by word, with virtual positions for every comparison.
- Scheduled streams start cut-through 11 cycles after their first ingress
  beat, refused when the writer falls behind line rate, with a 512-word
  cut-through FIFO per port.
- Best-effort frames stored whole in a 1024-word staging RAM per port and
  reserved at their exact length.
- Pool segments of one bank (512 words) lent to best-effort queues by
  separated allocation (threshold 70% by default, in 1/1024 steps), with up
  to eight detour records per queue, release as the read position leaves a
  segment and return of idle queues to their fixed segment.
- Best-effort multicast stored once in a ring of N or N/2 pool banks (or
  none), with one reference word per accepted destination written by the
  reserve, descriptors (512 in the large build) freed in order,
  per-destination drops and a fixed read rotation that keeps every reader at
  line rate. While the ring holds no frame its segments are lent to
  best-effort queues whose egress is enabled, after every other segment.
- Bank arbitration with reads first and the oldest reservation next, and a
  write frontier per queue that the egress never passes, registered ahead of
  the egress reader.
- Per-port gate lists of 64 entries with a shadow list, handover at a cycle
  boundary, step resolution within the gate's fixed delay, and a guard band
  that models the wire and covers a time input up to 244 ppm fast.
- Frame checks, per-port drop and error counters, watermarks, stream table,
  pool and ring settings and gate windows over APB4, and a C register header
  (`sw/mtm_regs.h`).

## Use

The test command, which CI runs, is

    make lint test elab mutants MUTANTS_PENDING=dv/mutants/pending.txt

| target | what it runs |
| --- | --- |
| `make lint` | `verible-verilog-format --verify` on every SystemVerilog file of `rtl/`, then Verilator `-Wall` and slang on the large, small and formal builds, waivers in `rtl/lint/verilator.vlt` |
| `make test` | every unit testbench, every top-level test and the header check (`dv/run_tests.py`), with assertions on and random initial state |
| `make elab` | Yosys reads both product builds and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the 50 one-line faults of `dv/mutants/table.tsv`, each on a copy of the RTL against its unit testbench (`doc/mutants.rst`); with `MUTANTS_PENDING=FILE` the rows listed in FILE with their reason are left out |
| `make formal` | the SymbiYosys proofs of the buffer core, each task's result and CPU seconds in `build/formal/` (`doc/formal.rst`, outside CI in this version) |
| `make regress SEEDS=n` | the random tests of `dv/tests/regress.txt` on both builds with n seeds each, on `REGRESS_JOBS` cores (outside CI) |
| `make checker-faults` | planted faults that the bound checker must catch in top-level tests (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
| `make synth` | Yosys and OpenSTA on the large build at the slow corner, every distinct unit also timed alone against the port budgets of `syn/mtm_top.sdc` (outside CI) |
| `make coverage` | (outside CI in this version) the tests on counting builds, then lines, branch arms and the cover points of `doc/test_plan.rst` per unit and file (`dv/coverage/report.py`, exclusions in `dv/coverage/exclusions.txt`) |
| `make hotspot BIAS=b SEEDS=n` | the hot-spot test of bias b on n seeds, each seed's frame and byte ratio, with the ideal-buffer replay of its offered trace (outside CI) |
| `make pnr` | the OpenROAD flow on each unit from one config and SDC (`syn/pnr/`, `doc/layout.rst`): units under 40,000 cells at the large build's size, mtm_regs, mtm_pool, mtm_reserve and mtm_bankarray at the small build's (outside CI) |
| `make netlist-test` | the synthesized small build: X check after reset in Icarus and the smoke test of the top-level testbench in Verilator (outside CI) |

Lint and elab run beside the test runner, and the command fails when any of
them fails. With `test` and `mutants` both named, the test runner also runs
the mutants on its own unit builds, so every unit is built once. The runner
builds each testbench once and starts the longest chains of build and run
first, ordered by the wall seconds of an earlier run in
`dv/tests/run_seconds.txt`. A test that is not listed there is started early.
The runner, `python3 dv/run_tests.py`, takes these options:

| option | effect |
| --- | --- |
| `--only REGEX` | runs the tests whose names match |
| `--jobs N` | cores for builds and runs together, all cores by default |
| `--build-dir DIR` | build and log folder, `MTM_BUILD_DIR` or else `build/test` |
| `--timeout SECONDS` | wall time after which a run fails, 1800 by default |
| `--mutants DIR` | also runs the mutants of `dv/mutants/table.tsv` on the unit builds |
| `--seeds N` | runs only the tests of `dv/tests/regress.txt`, each on both builds with seeds 1001 to 1000 + N, named `test@seed` |
| `--seed-start SEED` | the first seed of `--seeds` |
| `--coverage` | builds with line, branch and cover-point counting, one count file beside each run's log |

A failing seeded run prints the runner command that repeats it alone and the
simulator command line of its build.

The specification is `doc/interface.rst` and the design review is
`doc/design_review.rst`. The protocol models, proofs, mutants, synthesis and
test plan are described in `doc/protocol_model.rst`, `doc/formal.rst`,
`doc/mutants.rst`, `doc/synthesis.rst` and `doc/test_plan.rst`, the hot-spot
loss in `doc/hotspot.rst` and the unit layouts in `doc/layout.rst`.

## Measured results

All figures are cycle counts or counts of events from the named target on
the large build unless stated. Targets come from the requirements. This
version changed the pool allocation (one-bank segments, eight detour
records), registered the write frontier ahead of the egress reader and added
tests. Rows marked "earlier version" were measured on the version before
these changes and were not measured again in full.

| figure | target | measured | make target (test) |
| --- | --- | --- | --- |
| scheduled latency, first ingress beat to first egress tvalid, gate open, all other ports at 100% best-effort load | at most 12 cycles | 11 cycles for all 1,000 frames (952 with the second beat after 2 cycles, 48 after 3), on the allocation of this version before the registered frontier was merged | `make test` (latency) |
| latency variation over those 1,000 frames | 0 cycles | 0 cycles, as above | `make test` (latency) |
| scheduled latency with real gate lists, frames arriving with the gate open | 11 cycles, no variation | 11 cycles for all 188 frames (earlier version) | `make test` (latency_gated) |
| gate events against the time input 64 cycles earlier, 1,000 schedule cycles per port with steps and handovers | no error | no error in 1,682 open-gate and 7,997 held starts, 4,369 starts behind a busy egress, 239 steps (125 forward, 114 back) (earlier version) | `make test` (gate_schedule) |
| the same on the small build | no error | no error in 1,045 open-gate and 3,489 held starts, 2,532 starts behind a busy egress, 230 steps (101 forward, 129 back) (earlier version) | `make test` (gate_schedule.small) |
| best-effort frames on the wire in a closed window, from the MAC model's line occupancy, 100% best-effort load | none | none in 18,977 frames, 9,308 of them judged at the covered rate because this time base runs up to 4% fast (earlier version) | `make test` (gate_schedule) |
| the same with no guard entries, time input at +244 ppm, at the slowest advance, then wandering with steps | none | none in 13,264 frames (4,602 fast, 4,471 slow, 3,751 wandering, 440 drain); none in 5,804 on the small build (earlier version) | `make test` (gate_rate, gate_rate.small) |
| uniform random best-effort load of 90%, 64 to 1,522 bytes, 200,000 cycles, pool enabled, ring at its reset size N | no loss | 6,942 of 6,942 frames delivered in 209,235 cycles, at most 47 of 64 pool segments held, on the allocation of this version before the registered frontier was merged | `make test` (uniform90) |
| the same on the small build | no loss | 3,496 of 3,496 frames delivered in 209,184 cycles, at most 24 of 32 pool segments held | `make test` (uniform90.small) |
| hot-spot load, bias 8, hot output rotating every 5,000 cycles, 200,000 cycles per run, loss with the pool against loss without | at most 0.5 on every seed | 0.479, 0.412, 0.436, 0.439 and 0.434 of frames on seeds 1 to 5 (0.476, 0.422, 0.445, 0.455, 0.451 of bytes), 0.439 (0.449) on the test's own seed 100 | `make hotspot BIAS=8 SEEDS=5`, `make test` (hotspot8) |
| the same with bias 4 | at most 0.5 on every seed | 0.322, 0.283, 0.296, 0.320 and 0.332 of frames on seeds 1 to 5 (0.334, 0.287, 0.295, 0.329, 0.335 of bytes), 0.264 (0.264) on the test's own seed 99 | `make hotspot BIAS=4 SEEDS=5`, `make test` (hotspot4) |
| line-rate broadcast from one port, 200,000 cycles, ring at N and at N/2 | no loss, no underrun | 7,380 of 7,380 copies at N, 7,110 of 7,110 at N/2, no underrun (small build 3,297 and 3,479) (earlier version) | `make test` (ring_broadcast, ring_broadcast_half) |
| one-line RTL faults against the unit testbenches | every fault killed, at most two waived | 30 rows of the first draw: 29 killed, 1 waived (m31), earlier version. 20 rows of the second draw: m34 and m36 killed, the other 18 not yet run to the end | `make mutants` |
| buffer core proofs on the formal build, ring off and a one-bank ring | proved | 15 of the 19 tasks pass on the version before the one-bank segments, 1,746 CPU seconds: bank owner of a write (WriteOwnBank) unbounded by k-induction, the other bank rules unbounded (pdr), words 11, value 12, order 12, ring rules 16, write granted within 17 cycles to depth 24, covers reached. words_bmc_ring1, segs_bmc, segs_bmc_ring1 and reach_ring1 were not run again | `make formal` |
| line and branch coverage of the RTL, unit testbenches only | 90% | 98.7% of lines and 98.3% of branch arms, on the version before the one-bank segments; the top-level tests not yet counted | `make coverage` |
| control outputs after reset, synthesized small build, from X in Icarus | every bit known | every s_axis_tready, m_axis_tvalid, pready, pslverr and gate_status bit known in the 204 cycles after reset, an APB read answered, on the RTL before the one-bank segments | `make netlist-test` |
| planted faults that the bound checker must catch in top-level tests | every property fires | 26 rows of the earlier table, each fired by its own property (earlier version); the 15 new rows not run to the end | `make checker-faults` |
| setup slack of the large build at 64 MHz, slow corner (1.08 V, 125 C), before placement | no negative slack, at least 3.125 ns | +0.955 ns with 30% port delays (earlier version); not measured on this version | `make synth` |
| Murphi protocol models | no error | buffer model 18,720, 1,500,928 and 632,064 states in three configurations, pipeline model 1,541,928 states, no error (earlier version) | `make model` |
| `.ci/run` on a fresh clone with an empty HOME | about half an hour | not measured on this version; the earlier version passed in 22 min 58 s on a shared machine (8,503 CPU seconds for the test runner with its mutants) | `.ci/run` |

## Known issues

- `make coverage` and `make formal` are not in CI in this version. The
  coverage of the whole suite has not been measured (the unit testbenches
  alone reach 98.7% of lines and 98.3% of branch arms on the version before
  the one-bank segments, and 43 of the 68 cover points are reached there,
  while the other 25 have not been counted in a top-level run), and four proof tasks (words_bmc_ring1, segs_bmc,
  segs_bmc_ring1, reach_ring1) have not been run on this version, whose
  reserve finds a detour record through a one-hot select. Both were to join
  CI only after a passing run. From the measured CPU seconds, the test
  runner with coverage and mutants (about 11,400) and `make formal` (about
  3,600) would take about 2 hours on 2 cores, over the 120-minute limit.
- The bounded proof tasks stay shallow (11 to 16 cycles for words, value,
  order and segment holders), because each step costs about twice the one
  before, and none of them reaches a continuation and a return.
- Design review finding 37 is not fixed: the guard band's F count (gate
  time) grows ahead of the wire when the time input runs slow for a long
  stretch of back-to-back frames, about 12 ms after 60 s at -200 ppm, which
  then holds best effort back for as long when a list with a close becomes
  active. A build with the limit of the finding, which let the guard drop F,
  made gate_rate report best-effort frames in closed windows at its slowest
  advance and was withdrawn, together with a change of the start of a
  scheduled frame behind a busy egress and a narrowing of the gate
  arithmetic (21,046 to 17,350 cells for one gate instance), whose top-level
  gate tests had not run.
- The specification does not state in which cycle a scheduled frame waiting
  behind a busy egress starts once the egress is free. The gate checker
  allows 16 cycles, and the next opening when the gate closes within them.
- With the ring at N, uniform90 uses lent ring segments. A queue that holds
  a lent segment and stops draining keeps the ring refusing multicast frames
  until it has read past the segment, as the specification states.
- The checker-fault table holds 41 rows. The 15 new ones (the lending case
  of WriteOwnSegment and ReadOwnSegment and a row for every assertion of the
  ring checker) have not been run to the end, so none is shown to fire, and
  six of them corrupt a checker input in the binding rather than a line of
  the RTL. The last complete run (26 rows) predates this version.
- The reference model predicts the answer to a `RING_CFG` write of another
  size only where its decision windows settle it, and leaves the rest open
  (68 of 112 answers in regs_ring_meet.small).
- The read-ahead bound of a stalled MAC is checked one way only: a ring frame
  of 18 data words must keep its descriptor while its MACs hold the first
  beat (ring_readahead). The block frees one of 17 data words in that case,
  which the rule allows but does not require.
- Descriptor exhaustion cannot occur in the product builds, because a full
  ring of minimum frames needs at most 481 of the 512 descriptors at R = N
  (240 of 256 in the small build), so the descriptor-full branch is reached
  only in the pool and reserve unit tests.
- `make synth` has not been run to the end on this version or with the
  shared unit constraints (port delays of 40% of the period, minimum and
  maximum). The last whole-build figure, +0.955 ns before placement with 30%
  port delays, is from the previous version. One egress instance timed alone
  against the constraints misses its input budget by 3.489 ns on the path
  from `sched_rsv_ptr_i` through the put-back and release logic, and the
  path from `m_axis_tready_i` to the gate is expected to keep less than 20%
  of the period. The reserve's frontier is now registered ahead of the
  egress reader, but its slack has not been measured.
- `make pnr` has a config, a constraint file and a report script for every
  unit, but no unit has been routed to the end: the layouts of mtm_gate_timebase
  and mtm_gate stopped in detailed routing on a loaded machine. The netlist
  tests (`make netlist-test`) have not been run to the end.
- The hot-spot seeds of the table and uniform90 were run on the allocation
  of this version before the registered frontier of the egress was merged.
- `make regress SEEDS=10` has not completed a run, so no failing seed is known
  or excluded.
- The Murphi models keep two detour records per queue and pool segments of
  one bank in a formal-sized pool, and neither has ring segments lent to the
  pool (design review finding 41). They were not run on this version.
