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
- Pool segments of two banks lent to best-effort queues by separated
  allocation (threshold 70% by default, in 1/1024 steps), with up to four
  detour records per queue, release as the read position leaves a segment
  and return of idle queues to their fixed segment.
- Best-effort multicast stored once in a ring of N or N/2 pool banks (or
  none), with one reference word per accepted destination written by the
  reserve, descriptors (512 in the large build) freed in order, per-destination drops and a fixed
  read rotation that keeps every reader at line rate.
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

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the large, small and formal builds, waivers in `rtl/lint/verilator.vlt` |
| `make test` | every unit testbench, every top-level test and the header check (`dv/run_tests.py`), with assertions on and random initial state |
| `make elab` | Yosys reads both product builds and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the 30 one-line faults of `dv/mutants/table.tsv`, each on a copy of the RTL against its unit testbench (`doc/mutants.rst`) |
| `make formal` | the SymbiYosys proofs of the buffer core (`doc/formal.rst`, outside CI) |
| `make checker-faults` | planted faults that the bound checker must catch in top-level tests (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
| `make synth` | Yosys and OpenSTA on the large build at the slow corner (outside CI) |

Lint, elab and the mutants run beside the test runner, and the command fails
when any of them fails. The runner builds each testbench once and starts the
longest chains of build and run first, ordered by the wall seconds of an
earlier run in `dv/tests/run_seconds.txt`. A test that is not listed there is
started early. The runner, `python3 dv/run_tests.py`, takes these options:

| option | effect |
| --- | --- |
| `--only REGEX` | runs the tests whose names match |
| `--jobs N` | cores for builds and runs together, all cores by default |
| `--build-dir DIR` | build and log folder, `MTM_BUILD_DIR` or else `build/test` |
| `--timeout SECONDS` | wall time after which a run fails, 1800 by default |

The specification is `doc/interface.rst`, the design review is
`doc/design_review.rst` and the protocol models are described in
`doc/protocol_model.rst`.

## Measured results

All figures are cycle counts or counts of events from the named target on
the large build unless stated. Targets come from the requirements.

| figure | target | measured | make target (test) |
| --- | --- | --- | --- |
| scheduled latency, first ingress beat to first egress tvalid, gate open, all other ports at 100% best-effort load | at most 12 cycles | 11 cycles for all 1,000 frames (952 with the second beat after 2 cycles, 48 after 3) | `make test` (latency) |
| latency variation over those 1,000 frames | 0 cycles | 0 cycles | `make test` (latency) |
| scheduled latency with real gate lists, frames arriving with the gate open | 11 cycles, no variation | 11 cycles for all 174 frames | `make test` (latency_gated) |
| gate events against the time input 64 cycles earlier, 1,000 schedule cycles per port with steps and handovers | no error | no error in 7,423 held starts, 1,881 open-gate starts and 4,811 starts behind a busy egress, 240 steps (121 forward, 119 back) | `make test` (gate_schedule) |
| the same on the small build | no error | no error in 3,745 held starts and 925 open-gate starts, 235 steps (124 forward, 111 back) | `make test` (gate_schedule.small) |
| best-effort frames on the wire in a closed window, from the MAC model's line occupancy, 100% best-effort load | none | none in 19,049 frames (9,535 on the small build), 9,162 of them judged at the covered rate because this time base runs up to 4% fast | `make test` (gate_schedule) |
| the same with no guard entries, time input at +244 ppm, at the slowest advance, then wandering with steps | none | none in 13,057 frames (4,573 fast, 4,345 slow, 3,718 wandering, 421 drain); 6,020 on the small build | `make test` (gate_rate, gate_rate.small) |
| uniform random best-effort load of 90%, 64 to 1,522 bytes, 200,000 cycles, pool enabled | no loss | 6,936 of 6,936 frames delivered in 210,546 cycles | `make test` (uniform90) |
| the same on the small build | no loss | 3,421 of 3,421 frames delivered in 207,512 cycles | `make test` (uniform90.small) |
| hot-spot load, bias 4, hot output rotating every 5,000 cycles, 80,000 cycles per run, loss with the pool against loss without | at most 0.5 | 5.46% against 18.58% of frames, ratio 0.294 (0.290 by bytes) | `make test` (hotspot4) |
| the same with bias 8 | at most 0.5 | 14.11% against 27.67% of frames, ratio 0.510 (0.491 by bytes), missed | `make test` (hotspot8) |
| one-line RTL faults against the unit testbenches | every fault killed, at most two waived | 29 of 30 killed (21 by a testbench check, 6 by an RTL assertion, 2 by a testbench cycle watchdog), 1 waived (m31), none survived | `make mutants` |
| buffer core proofs on the formal build, ring off | proved | words 11, value 12, order 12, segment holders 16 cycles deep, write granted within 17 cycles to depth 24, every cover reached; bank rules unbounded (pdr) undecided on one rule after 30 minutes | `make formal` |
| Murphi protocol models | no error | buffer model 18,720, 1,500,928 and 632,064 states in three configurations, pipeline model 1,541,928 states, no error | `make model` |

## Known issues

- The multicast ring is not in this version. A best-effort frame with more
  than one destination is dropped and counted (ring_drop), and the ring
  registers, ring watermarks and per-destination multicast drop counters do
  not exist yet.
- The hot-spot ratio at bias 8 is 0.510 against a target of at most 0.5
  (hotspot8, listed in `dv/tests/known_failures.txt`). It was 0.572 with two
  detour records per queue. The design review (finding 29) puts the limit in
  the total storage.
- `make formal` fails: the unbounded proof of the bank rules (banks_pdr)
  leaves one of its nine rules undecided after 30 minutes. The bounded proofs
  are shallow (11 to 24 cycles), no bounded task reaches a pool continuation
  and a return, the planted fault fixed_without_room is not caught at depth
  11, and only the ring-off configuration exists. The harness reader reports
  a queue idle whenever no frame is being read, which is weaker than the
  specification.
- `make checker-faults` fails on three pool rows: the bound checker did not
  fire on seg_released_early (SegFreedEmpty) or idle_return_busy
  (IdleSegFreedEmpty), and fixed_without_room fired WriteOnFreeWord instead
  of RoomBound.
- The guard band's F count (gate time) grows ahead of the wire when the time
  input runs slow for a long stretch of back-to-back frames, about 12 ms after
  60 s at -200 ppm, which then holds best effort back for as long when a list
  with a close becomes active (design review finding 37, not fixed).
- `make synth` was not rerun on this version. The last complete run, on the
  version before pool segments, gave 708,402 cells and 224 macros with no
  negative slack at the slow corner before placement; a run on this version
  was stopped in ABC on mtm_reserve before it finished.
- The Murphi message model keeps two detour records per queue and was not
  run with every feature on at once (it passes 17 million states in five
  minutes), nor with best-effort unicast to two outputs with the pool on.
- Coverage and place and route are not run yet.
- The mutant waiver m31 rests on reading the code, not on an eqy proof.
- The specification does not state in which cycle a scheduled frame waiting
  behind a busy egress starts once the egress is free. The gate checker
  allows 16 cycles, and the next opening when the gate closes within them.
- `.ci/run` took 15 minutes 55 seconds on an otherwise idle 8-core machine
  (test runner 955 s of wall time and 4,175 CPU seconds, the mutants beside
  it 934 s and 1,641 CPU seconds), against the ten minutes that CI aims at.
