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
- Pool segments of one bank lent to best-effort queues by separated
  allocation (threshold 70% by default, in 1/1024 steps), with up to four
  detour records per queue, release as the read position leaves a segment
  and return of idle queues to their fixed segment.
- Best-effort multicast stored once in a ring of N or N/2 pool banks (or
  none), with one reference word per accepted destination written by the
  reserve, descriptors (512 in the large build) freed in order,
  per-destination drops and a fixed read rotation that keeps every reader at
  line rate. While the ring holds no frame its segments are lent to
  best-effort queues whose egress is enabled, after every other segment.
- Bank arbitration with reads first and the oldest reservation next, and a
  write frontier per queue that the egress never passes.
- Per-port gate lists of 64 entries with a shadow list, handover at a cycle
  boundary, step resolution within the gate's fixed delay, and a guard band
  that models the wire and covers a time input up to 244 ppm fast.
- Frame checks, per-port drop and error counters, watermarks, stream table,
  pool and ring settings and gate windows over APB4, and a C register header
  (`sw/mtm_regs.h`).

## Use

The test command, which CI runs, is

    make lint test elab mutants
    make -j3 formal

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the large, small and formal builds, waivers in `rtl/lint/verilator.vlt` |
| `make test` | every unit testbench, every top-level test and the header check (`dv/run_tests.py`), with assertions on and random initial state |
| `make elab` | Yosys reads both product builds and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the 50 one-line faults of `dv/mutants/table.tsv`, each on a copy of the RTL against its unit testbench (`doc/mutants.rst`) |
| `make formal` | the SymbiYosys proofs of the buffer core, each task's result and CPU seconds in `build/formal/` (`doc/formal.rst`) |
| `make regress SEEDS=n` | the random tests of `dv/tests/regress.txt` on both builds with n seeds each, on `REGRESS_JOBS` cores (outside CI) |
| `make checker-faults` | planted faults that the bound checker must catch in top-level tests (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
| `make synth` | Yosys and OpenSTA on the large build at the slow corner (outside CI) |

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

A failing seeded run prints the runner command that repeats it alone and the
simulator command line of its build.

The specification is `doc/interface.rst` and the design review is
`doc/design_review.rst`. The protocol models, proofs, mutants, synthesis and
test plan are described in `doc/protocol_model.rst`, `doc/formal.rst`,
`doc/mutants.rst`, `doc/synthesis.rst` and `doc/test_plan.rst`.

## Measured results

All figures are cycle counts or counts of events from the named target on
the large build unless stated. Targets come from the requirements.

| figure | target | measured | make target (test) |
| --- | --- | --- | --- |
| scheduled latency, first ingress beat to first egress tvalid, gate open, all other ports at 100% best-effort load | at most 12 cycles | 11 cycles for all 1,000 frames (952 with the second beat after 2 cycles, 48 after 3) | `make test` (latency) |
| latency variation over those 1,000 frames | 0 cycles | 0 cycles | `make test` (latency) |
| scheduled latency with real gate lists, frames arriving with the gate open | 11 cycles, no variation | 11 cycles for all 188 frames | `make test` (latency_gated) |
| gate events against the time input 64 cycles earlier, 1,000 schedule cycles per port with steps and handovers | no error | no error in 1,682 open-gate and 7,997 held starts, 4,369 starts behind a busy egress, 239 steps (125 forward, 114 back) | `make test` (gate_schedule) |
| the same on the small build | no error | no error in 1,045 open-gate and 3,489 held starts, 2,532 starts behind a busy egress, 230 steps (101 forward, 129 back) | `make test` (gate_schedule.small) |
| best-effort frames on the wire in a closed window, from the MAC model's line occupancy, 100% best-effort load | none | none in 18,977 frames, 9,308 of them judged at the covered rate because this time base runs up to 4% fast | `make test` (gate_schedule) |
| the same with no guard entries, time input at +244 ppm, at the slowest advance, then wandering with steps | none | none in 13,264 frames (4,602 fast, 4,471 slow, 3,751 wandering, 440 drain); none in 5,804 on the small build | `make test` (gate_rate, gate_rate.small) |
| uniform random best-effort load of 90%, 64 to 1,522 bytes, 200,000 cycles, pool enabled, ring at its reset size N | no loss | 7,008 of 7,009 frames delivered in 207,028 cycles, one dropped as be_full, at most 38 of 64 pool segments held, missed | `make test` (uniform90) |
| the same on the small build | no loss | not run on this version (3,451 of 3,451 with pool segments of two banks) | `make test` (uniform90.small) |
| hot-spot load, bias 4, hot output rotating every 5,000 cycles, 80,000 cycles per run, loss with the pool against loss without | at most 0.5 | 4.30% against 18.39% of frames, ratio 0.234 (0.225 by bytes) | `make test` (hotspot4) |
| the same with bias 8 | at most 0.5 | 13.17% against 27.35% of frames, ratio 0.482 (0.461 by bytes) | `make test` (hotspot8) |
| the same with bias 8, 200,000 cycles per run | at most 0.5 | 13.54% against 26.88% of frames, ratio 0.504 (0.464 by bytes), missed | `make test` build of hotspot8, run with `+cycles=200000` |
| line-rate broadcast from one port, 200,000 cycles, ring at N and at N/2 | no loss, no underrun | 7,380 of 7,380 copies at N, 7,110 of 7,110 at N/2, no underrun (small build 3,297 and 3,479) | `make test` (ring_broadcast, ring_broadcast_half) |
| one-line RTL faults against the unit testbenches | every fault killed, at most two waived | 29 of 30 killed, 1 waived (m31), none survived | `make mutants` |
| buffer core proofs on the formal build, ring off and a one-bank ring | proved | all 19 tasks pass (nine in each configuration and the lending covers): words 11, value 12, order 12, segment holders 16 (15 with the ring), ring rules 16, bank owner of a write 20 cycles deep, the other bank rules unbounded (pdr), write granted within 17 cycles to depth 24, every cover reached, both lending pairs of finding 41 reached at step 12 | `make formal` |
| planted faults that the bound checker must catch in top-level tests | every property fires | 26 rows of the earlier table, each fired by its own property; the 15 new rows not run to the end | `make checker-faults` |
| setup slack of the large build at 64 MHz, slow corner (1.08 V, 125 C), before placement | no negative slack | worst slack +0.955 ns (reserve frontier into the egress reader), no negative slack; 1,066,000 cells and 225 macros, 35.44 mm2 of which 20.33 mm2 macros | `make synth` |
| Murphi protocol models | no error | buffer model 18,720, 1,500,928 and 632,064 states in three configurations, pipeline model 1,541,928 states, no error | `make model` |
| `.ci/run` on a fresh clone with an empty HOME | about 10 minutes | passed in 22 min 58 s (test runner 1,377 s of wall time, 8,503 CPU seconds with the mutants), with another CI run on the same machine for its first ten minutes | `.ci/run` |

## Known issues

- The hot-spot ratio at bias 8 is 0.504 over 200,000 cycles against a
  target of at most 0.5 (hotspot8, listed in `dv/tests/known_failures.txt`).
  Over the 80,000 cycles of the current test it is 0.482. With pool segments
  of two banks it was 0.572 with two detour records per queue and 0.507 with
  four over 80,000 cycles. The design review (finding 29) puts the limit in
  the total storage.
- regs_meet_mc_egress fails on both builds (listed in
  `dv/tests/known_failures.txt`). The frame_in counter places the decision of
  a multicast frame 7 cycles after its last ingress beat, but an `EGRESS_EN`
  write with its access phase 6 cycles after the last beat does not change
  the decision, and one at 5 does. The `RING_CFG` sweep of regs_ring_meet
  turns between 3 and 4 cycles, which under the Ring size rules places the
  decision at 6. Either frame_in is counted a cycle late or the decision uses
  the `EGRESS_EN` value of the cycle before; the ports do not tell which.
- uniform90 drops one frame of 7,009 as be_full with pool segments of one
  bank. A be_full drop with free segments means that the queue had all four
  detour records in use and too few fixed free words. Segment ends come twice
  as often as with two-bank segments, and a queue below its threshold returns
  to its fixed segment at each of them, so a queue runs through its detour
  records faster.
- With the ring at N, uniform90 uses lent ring segments (38 of 64 segments
  held at most). A queue that holds a lent
  segment and stops draining keeps the ring refusing multicast frames until
  it has read past the segment, as the specification states.
- `make formal` passes, but takes about 39 minutes on 2 cores against the 20
  that it aims at. The owner rule of a write (WriteOwnBank) is proved only to
  depth 20, since abc pdr left it undecided; the other bank rules are
  unbounded. The bounded tasks are shallow (11 to 24 cycles), no words,
  value, order or segment task reaches a continuation and a return, and the
  fault fixed_without_room is caught only in the one-bank-ring segment task.
  The read rotation is proved on the harness reader, as mtm_egress_ring is
  not in the formal build, and the harness reader takes a ring frame's
  length from its own table and never puts a frame back.
- The checker-fault table holds 41 rows. The 15 new ones (the lending case
  of WriteOwnSegment and ReadOwnSegment and a row for every assertion of the
  ring checker) have not been run to the end, so none is shown to fire, and
  six of them corrupt a checker input in the binding rather than a line of
  the RTL. The core checker now tells a ring frame's writes by the ring
  reservation position, and that change has been simulated only in the
  top-level tests of the large and small builds listed for this version, not
  in a checker-fault run. The last complete run (26 rows) predates the
  AND-OR frontier of the reserve, which keeps the behaviour.
- Descriptor exhaustion cannot occur in the product builds, because a full
  ring of minimum frames needs at most 481 of the 512 descriptors at R = N
  (240 of 256 in the small build), so the descriptor-full branch is reached only in the pool
  and reserve unit tests.
- The reference model predicts the answer to a `RING_CFG` write of another
  size only where its decision windows show that no descriptor is in use and
  no segment held, or that a descriptor was in use. Writes that meet a
  multicast frame inside its window, and growth of the ring while queues hold
  segments, are left open (68 of 112 answers in regs_ring_meet.small).
- The specification does not state in which cycle a scheduled frame waiting
  behind a busy egress starts once the egress is free; the gate checker
  allows 16 cycles, and the next opening when the gate closes within them.
- The read-ahead bound of a stalled MAC is checked one way only: a ring frame
  of 18 data words must keep its descriptor while its MACs hold the first
  beat (ring_readahead). The block frees one of 17 data words in that case,
  which the rule allows but does not require.
- The guard band's F count (gate time) grows ahead of the wire when the time
  input runs slow for a long stretch of back-to-back frames, about 12 ms after
  60 s at -200 ppm, which then holds best effort back for as long when a list
  with a close becomes active (design review finding 37, not fixed).
- The synthesis figures are before placement (ideal clock, no wire load, hold
  not checked), and the worst path keeps 0.955 ns.
- The Murphi message model keeps two detour records per queue, and neither
  model has ring segments lent to the pool (design review finding 41). The
  message model was not run with every feature on at once (it passes 17
  million states in five minutes), nor with best-effort unicast to two
  outputs with the pool on.
- Coverage and place and route are not run yet.
- The mutant waiver m31 rests on reading the code, not on an eqy proof.
- `.ci/run` took 22 minutes 58 seconds on a machine shared with another CI run for its first ten minutes (8,503 CPU seconds for the test runner with the mutants, of which the two top-level builds take about 1,650), against the ten minutes that CI aims at. The test runner now builds each unit once for both the tests and the mutants and verilates without gate optimization, but no run on an idle machine was made against the ten minutes that CI aims at.
