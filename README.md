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
- Scheduled streams start cut-through 12 cycles after their first ingress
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

    make lint test elab formal mutants MUTANTS_PENDING=dv/mutants/pending.txt

| target | what it runs |
| --- | --- |
| `make lint` | `verible-verilog-format --verify` on every SystemVerilog file of `rtl/`, then Verilator `-Wall` and slang on the large, small and formal builds, waivers in `rtl/lint/verilator.vlt` |
| `make test` | every unit testbench, every top-level test and the header check (`dv/run_tests.py`), with assertions on and random initial state |
| `make elab` | Yosys reads both product builds and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the 50 one-line faults of `dv/mutants/table.tsv`, each on a copy of the RTL against its unit testbench (`doc/mutants.rst`); with `MUTANTS_PENDING=FILE` the rows listed in FILE with their reason are left out |
| `make formal` | the SymbiYosys proofs of the buffer core, each task's result and CPU seconds in `build/formal/` (`doc/formal.rst`); `make formal-deep` runs the unsplit covers and the bounded rules to depth 24, outside CI |
| `make regress SEEDS=n` | the random tests of `dv/tests/regress.txt` on both builds with n seeds each, on `REGRESS_JOBS` cores (outside CI) |
| `make checker-faults` | planted faults that the bound checker must catch in top-level tests (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
| `make synth` | Yosys and OpenSTA on the large build at the slow corner, every distinct unit also timed alone against the port budgets of `syn/mtm_top.sdc` (outside CI) |
| `make coverage` | (outside CI in this version, see Known issues) the tests on counting builds, then lines, branch arms and the cover points of `doc/test_plan.rst` per unit and file (`dv/coverage/report.py`, exclusions in `dv/coverage/exclusions.txt`) |
| `make hotspot BIAS=b SEEDS=n` | the hot-spot test of bias b on n seeds, each seed's frame and byte ratio, with the ideal-buffer replay of its offered trace (outside CI) |
| `make pnr` | the OpenROAD flow on each unit from one config and SDC (`syn/pnr/`, `doc/layout.rst`): units under 40,000 cells at the large build's size, mtm_regs, mtm_pool, mtm_reserve and mtm_bankarray at the small build's (outside CI) |
| `make netlist-test` | the synthesized small build: X check after reset in Icarus and the smoke test of the top-level testbench in Verilator (outside CI) |

Lint, elab and the proof tasks (four at a time) run beside the test runner, and the command fails when any of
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
the large build unless stated. Targets come from the requirements. Where a
figure was not measured again on this version, the row names the commit or
version it comes from.

| figure | target | measured | make target (test) |
| --- | --- | --- | --- |
| scheduled latency, first ingress beat to first egress tvalid, gate open, all other ports at 100% best-effort load | at most 12 cycles | 12 cycles for all 1,000 frames | `make test` (latency) |
| latency variation over those 1,000 frames | 0 cycles | 0 cycles, as above | `make test` (latency) |
| scheduled latency with real gate lists, frames arriving with the gate open | at most 12 cycles, no variation | 12 cycles for all 185 frames (171 on the small build) | `make test` (latency_gated, latency_gated.small) |
| gate events against the time input 64 cycles earlier, 1,000 schedule cycles per port with steps and handovers | no error | no error in 1,682 open-gate and 7,997 held starts, 4,369 starts behind a busy egress, 239 steps (125 forward, 114 back) (earlier version, with F in the guard band) | `make test` (gate_schedule) |
| best-effort frames on the wire in a closed window, from the MAC model's line occupancy | none | none in 13,904 frames of gate_rate without F in the guard band (4,623 at the fast limit, 4,882 at the slow limit, 3,889 wandering with steps, 510 drain; commit a15b859); none in 18,977 frames of gate_schedule with F (earlier version) | `make test` (gate_rate, gate_schedule) |
| best effort after a long run of back-to-back frames at the slowest covered advance, then a list that closes best effort | resumes within one frame time of each opening | 200 frames of 1,522 bytes at 14.0 ns a cycle, then 30 best-effort frames judged on the wire, none in a closed window, each back at most 12 ns after its opening, on both builds (commit 9e980b9) | `make test` (gate_slow, gate_slow.small) |
| one gate instance, cells after synthesis | fewer than the 21,046 before | 17,360 cells (guard 3,088, executor 3,806, resolver 5,455), commit 9e980b9 | `make synth-gate` |
| uniform random best-effort load of 90%, 64 to 1,522 bytes, 200,000 cycles, pool enabled, ring at its reset size N | no loss | 6,942 of 6,942 frames delivered in 209,235 cycles, at most 47 of 64 pool segments held (commit 3e74faf allocation) | `make test` (uniform90) |
| the same on the small build | no loss | 3,496 of 3,496 frames delivered in 209,184 cycles, at most 24 of 32 pool segments held (commit 7c5ad35) | `make test` (uniform90.small) |
| hot-spot load, bias 8, hot output rotating every 5,000 cycles, 200,000 cycles per run, loss with the pool against loss without | at most 0.5 on every seed | 0.479, 0.412, 0.436, 0.439 and 0.434 of frames on seeds 1 to 5 (0.476, 0.422, 0.445, 0.455, 0.451 of bytes), 0.439 (0.449) on the test's own seed 100, on the one-bank allocation before the registered frontier. Seed 1 again with the registered frontier (commit 27c8e4c): 0.469 of frames, 0.474 of bytes | `make hotspot BIAS=8 SEEDS=5`, `make test` (hotspot8) |
| the same with bias 4 | at most 0.5 on every seed | 0.322, 0.283, 0.296, 0.320 and 0.332 of frames on seeds 1 to 5 (0.334, 0.287, 0.295, 0.329, 0.335 of bytes), 0.264 (0.264) on the test's own seed 99, on the one-bank allocation before the registered frontier | `make hotspot BIAS=4 SEEDS=5`, `make test` (hotspot4) |
| a frame whose data is in the buffer, MAC holding one beat for 30 to 61 cycles (30 to 45 on the small build), ring frames at R = N and R = N/2, stored unicast and cut-through scheduled frames | no errored mark, no underrun count | 0 failed of 128 trials per kind on the large build and of 64 on the small build, every other trial with a further one-cycle hold about 16 beats later; the two directed cases (beat 21 held 42 cycles at R = N, beat 20 held 37 cycles at R = N/2) pass on both builds | `make test` (stall_cases, stall_ring, stall_unicast, stall_sched and their .small rows) |
| a cut-through writer 5% behind line rate from beat 20, or pausing 80 cycles, to a MAC faster than line rate and to a line-rate MAC | last beat errored, one underrun count | 3 of 3 frames errored with one underrun each, on both builds; in the egress unit test 12 of 12 frames of writers at 3 and 2.2 cycles a word behind MACs that take in even cycles only, drop tready one cycle in three or pace at line rate | `make test` (underrun_rule, underrun_rule.small, unit_egress) |
| a scheduled writer ahead of line rate, MAC faster than line rate that holds one beat for two cycles | no errored mark, no underrun count | the 800-byte frame of `restart_lead` (beat 100 held two cycles) intact with its first beat 12 cycles after its first ingress beat and no mark, on both builds; `restart_lead_random`: 320 frames of 400 to 1,522 bytes from writers up to 4 cycles ahead of line rate and 320 frames behind MACs that drop tready at random, none marked, each as the model (small build 160 and 160) | `make test` (restart_lead, restart_lead_random and their .small rows) |
| scheduled requests of one cycle to a nearly full queue | each placed when it fits the room left by the accepted earlier requests | four requests of one cycle with 260 words free: the first two and the fourth placed, the third dropped, as the model. Random rounds: 514 requests, 207 placed (45 after a drop in their cycle, 14 filling the room exactly) and 307 dropped, all as the model (small build 495, 225, 46, 18, 270) | `make test` (sched_fit, sched_fit_random and their .small rows) |
| line-rate broadcast from one port, 200,000 cycles, ring at N and at N/2 | no loss, no underrun | 7,380 of 7,380 copies at N, 7,110 of 7,110 at N/2, no underrun (small build 3,297 and 3,479) (earlier version) | `make test` (ring_broadcast, ring_broadcast_half) |
| one-line RTL faults against the unit testbenches | every fault killed, at most two waived | 50 rows, none waived: 47 killed, m35 and m52 proved equivalent by sby, m31 proved equivalent by sby under the guard's own assertion LineBelowLimit (commit 10ad44f) | `make mutants` |
| buffer core proofs on the formal build, ring off and a one-bank ring | proved | 21 tasks pass, 1,069 CPU seconds (commit 10ad44f): bank owner of a write (WriteOwnBank) unbounded by k-induction, the other bank rules unbounded (pdr), words 12, value 13, order 13, segment rules 16 (15 with the one-bank ring), ring rules 16, write granted within 17 cycles to depth 24, every cover reached | `make formal` |
| line and branch coverage of the RTL, unit testbenches only | 90% | 98.7% of lines and 98.3% of branch arms (version before the one-bank segments); the whole suite not yet counted | `make coverage` |
| control outputs after reset, synthesized small build, from X in Icarus | every bit known | every s_axis_tready, m_axis_tvalid, pready, pslverr and gate_status bit known in the 204 cycles after reset, an APB read answered (RTL before the one-bank segments) | `make netlist-test` |
| planted faults that the bound checker must catch in top-level tests | every property fires | 26 rows of the first table, each by its own property (earlier version). Of the 15 ring and lending rows, 13 fire their own property, reads_doubled is caught by RingReadBeforeClear instead of ReadsApart and read_off_rotation is not caught (commit 0186b84). The six rows of the scheduled reservation and its pointers each fire their own property, same_cycle_overlap and no_room_check on the lines of the decision stage (commit ec4868b, those six rows) | `make checker-faults` |
| setup slack of the large build at 64 MHz, slow corner (1.08 V, 125 C), before placement | at least 3.125 ns | +1.565 ns, no negative slack, from `u_reserve/active_q` through the write frontier into the start check of an egress; the scheduled reservation's own paths +2.723 ns (`rsv_ptr_o` to `end_q`); every unit's own register-to-register paths inside the period; 1,066,387 cells, 35.83 mm2 (commit 32ed40c, the RTL of this version) | `make synth` |
| release of the synchronized reset, large build before placement, slow / fast corner | no negative slack | recovery +13.178 / +14.590 ns, removal +1.214 / +0.506 ns, to `s_axis_tready_o` +8.144 / +8.850 ns (maximum) and +0.803 / +0.226 ns (minimum), at all 87,588 reset pins through a buffer tree built for the timing run (commit 7081378) | `make synth` |
| mtm_gate_timebase laid out alone, large build | every net routed, no DRC violation, no negative slack | 7,804 cells, 164,368 um2 (die 629 x 629 um), 47.7% utilization, 7,788 of 7,788 nets routed, 0 DRC violations, setup +2.417 ns and hold +0.367 ns slow, setup +6.592 ns and hold +0.139 ns fast, `rst_ni` recovery +5.749 / +7.959 ns and removal +0.823 / +0.361 ns slow / fast (commit e0ebe55, the RTL of this version) | `make pnr UNIT=mtm_gate_timebase` |
| mtm_ingress laid out alone, large build | every net routed, no DRC violation, no negative slack | second attempt (`try2`: 30% utilization, density 0.50): 7,428 cells and 3 macros, 574,261 um2 (die 1,391 x 1,391 um), 31.6% utilization, 8,239 of 8,239 nets routed, 0 DRC violations, setup +1.722 ns and hold +0.198 ns slow, setup +2.536 ns and hold +0.113 ns fast, the worst setup path being `rst_ni` to `s_tready_o`; `rst_ni` recovery +5.303 / +7.811 ns and removal +0.959 / +0.413 ns slow / fast (the RTL of this version). The first attempt with the default settings stopped in global routing with 691 overflows | `make pnr UNIT=mtm_ingress FLOW_VARIANT=try2` |
| Murphi protocol models | no error | buffer model 18,720, 1,500,928 and 632,064 states in three configurations, pipeline model 1,541,928 states, no error (earlier version) | `make model` |
| `.ci/run` on a fresh clone with an empty HOME | about half an hour | 22 minutes on 8 cores (commit 10ad44f): the test runner with all 50 mutants 1,324 s wall and 8,139 CPU seconds, 146 passed, 0 failed; mutants 47 killed, 3 equivalent; `make formal` 21 tasks pass, 1,069 CPU seconds; about 9,300 CPU seconds in all | `.ci/run` |

## Known issues

- `make coverage` is not in CI. The coverage of the whole suite has not been
  measured on this version, so it is not known whether the lines, branch
  arms and the 68 cover points of the test plan meet their bar (the unit
  testbenches alone reach 98.7% and 98.3% on the version before the one-bank
  segments, with 43 of the 68 points).
- CI has not been measured on 2 cores. Its run on 8 cores took 22 minutes
  and about 9,300 CPU seconds, so 2 cores would need at least 78 minutes.
  An earlier run of 68 minutes, on a machine shared with a layout run and
  other builds, took 2.7 times the CPU seconds of the same tests.
- The guard band no longer keeps F (design review finding 37 fixed). The
  top-level gate checker no longer carries a gate-time busy count between frames, and
  frames queued behind another are judged on the MAC's line records. On
  the gate of this version (runs of `make test` on commit a15b859 and of
  the mutant runner on 4e8dc1f), gate_slow, gate_rate, gate_rate.small,
  gate_schedule.small and unit_gate (with 2,000,000 back-to-back frames at
  the slowest covered advance) pass. gate_schedule on the large build had
  not finished when this version was submitted, so its figures above are
  from the version with F.
- The start of a scheduled frame behind a busy egress is stated exactly only
  where the egress had read the frame's header and first word while the frame
  before it was on the wire. After the put-back of a best-effort frame read
  ahead the first beat can come up to 16 cycles later, and the gate checker
  allows that window. The scheduled latency is now 12 cycles, the
  requirement's limit, so such a put-back breaks the latency requirement
  (design review findings 52 and 63). The latency test keeps best-effort
  frames off the scheduled output and cannot show the case. Two designs of
  an exact rule (start at E + 8 after the last beat) were withdrawn: the
  first with the guard-band change of an earlier version, the second after
  design review finding 45 showed that it breaks the latency with a MAC that
  takes each beat when its first byte goes on the line. The latency test with
  such a MAC has not been written.
- The large build meets 64 MHz before placement with +1.565 ns of worst
  slack (`make synth`, commit 32ed40c), below the 3.125 ns margin that the
  summary asks for. The worst path runs from the reserve's context flags
  through the write frontier into the start check of an egress. Timed alone
  against the port budgets, every egress instance misses its input budget by
  up to 2.775 ns (`sched_rsv_ptr_i` through the put-back decision), and
  `mtm_reserve` misses its input budget by 1.562 ns and its input-to-output
  budget by 4.568 ns, both from `pool_held_i` through the best-effort
  reservation. The input figure misses the 1.462 ns that the reserve had
  before the same-cycle scheduled fit by 0.100 ns, on best-effort logic that
  is not changed. The same logic mapped together with other versions of the
  reserve gave between 1.344 and 1.771 ns. abc maps each unit for 70% of the
  period (`SYN_MAP_PS`).
- No test reads a counter around a refused scheduled frame (its count cycle
  is R + 2) or sweeps a best-effort query around the reservation cycle of a
  scheduled frame (design review findings 61 and 62).
- The buffer tree on the synchronized reset in `make synth` exists only in
  the timing run, with ideal wires and `sg13g2_buf_4` cells of at most 8
  loads. The tree that the flow builds in a unit layout is slower (about
  5.2 ns to the far flops of `mtm_ingress` against 0.4 ns), and the tree
  across the whole build is laid out nowhere.
- `make pnr` has closed two units, mtm_gate_timebase and mtm_ingress, both
  with the synchronized reset timed (mtm_ingress on this version's RTL at its
  second attempt, `FLOW_VARIANT=try2`, after the first stopped in global
  routing). The run of mtm_egress on this version's egress was
  stopped in detailed routing with 9,792 violations after the third
  iteration; at the end of global routing it had -0.087 ns of setup slack
  (`doc/layout.rst`). mtm_gate (with the registered `tx_start_i`),
  mtm_regs, mtm_pool, mtm_reserve and mtm_bankarray have not been laid out.
  The netlist tests (`make netlist-test`) have not been run on this version.
- The due count of Underrun restarts at a beat that the MAC held for two
  cycles or more. A MAC that holds beats that long is slower than line rate
  at that point, so a writer only slightly behind line rate can go unmarked
  behind such a MAC. Writers between line rate and 2.2 cycles a word have not
  been tested behind a MAC that paces at line rate.
- The specification does not yet give the cycle in which a scheduled data
  word is written after its ingress beat or the read-to-beat latency, the
  count cycle of an underrun, or whether the ring start rule counts issued
  or returned reads (design review findings 51, 55 and 57). A verifier
  cannot derive the underrun mark of a writer close to line rate from the
  text alone.
- No test decides a scheduled request in a cycle in which the release
  position of its queue moves (design review finding 48). The sched_fit
  tests decide requests only for queues whose egress is disabled.
- Two planted faults of the ring checker are not caught by their own
  property in `make checker-faults`: reads_doubled fires RingReadBeforeClear
  before ReadsApart, and read_off_rotation fires nothing in
  ring_broadcast.small. Six of the 15 ring and lending rows corrupt a
  checker input in the binding rather than a line of the RTL.
- m31 is proved equivalent only under the guard's own assertion
  LineBelowLimit, and m52 rests on the reader's assertion
  a_ring_state_active. Neither assertion is proved.
- The bounded proof tasks stay shallow (11 to 16 cycles for words, value,
  order and segment holders), which does not reach a continuation, a return
  or a segment release by the reader (first reached in steps 22 and 23).
  `make formal-deep` runs them to depth 24 outside CI and has not been run to
  the end; at the measured growth of about 2.4 times per step it would take
  days of CPU time.
- The hot-spot test sets the reference model's pool decisions to loose, and
  the test plan does not yet say what that leaves unchecked under
  contention.
- With the ring at N, uniform90 uses lent ring segments. A queue that holds
  a lent segment and stops draining keeps the ring refusing multicast frames
  until it has read past the segment, as the specification states.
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
- A reading of the RTL against the house style found faults that are not yet
  mended: the gate resolver's read and build steps are bare counters rather
  than named states, `mtm_gate` reaches `RegCommit` through its default arm,
  the small build's pool descriptor words (256 x 32) and the time base's
  delay line sit in flops behind the RAM wrapper, and there are repeated
  literals and blocks (write requests of the ingress, keep patterns, the
  gate's successor index, SRAM hookups), abbreviated names in the gate and
  sub-unit next-state logic written inside `always_ff`.
- `make regress SEEDS=10` has not completed a run, so no failing seed is known
  or excluded.
- The Murphi models keep two detour records per queue and pool segments of
  one bank in a formal-sized pool, and neither has ring segments lent to the
  pool (design review finding 41). They were not run on this version.
