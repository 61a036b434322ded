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
| gate events against the time input 64 cycles earlier, 1,000 schedule cycles per port, 225 steps (121 forward, 104 back) and handovers | no error | no error in 7,905 held starts and 1,843 open-gate starts | `make test` (gate_schedule) |
| the same on the small build | no error | no error in 4,037 held starts and 877 open-gate starts, 233 steps | `make test` (gate_schedule.small) |
| best-effort frames on the wire in a closed window, 100% best-effort load on every port | none | none in 19,635 frames checked (9,982 on the small build) | `make test` (gate_schedule) |
| uniform random best-effort load of 90%, 64 to 1,522 bytes, 200,000 cycles | no loss | 720 of 6,961 frames dropped (be_full), 10.3% (known issue) | `make test` (uniform90) |
| the same on the small build | no loss | 333 of 3,452 frames dropped (be_full), 9.6% (known issue) | `make test` (uniform90.small) |
| buffer core proofs on the formal build | proved | bank rules proved unbounded (pdr), no word lost or duplicated to depth 11 and 14, reservation order to depth 15, write granted within 17 cycles to depth 24 | `make formal` |
| synthesis of the large build with the IHP SG13G2 cells and macros, OpenSTA at the slow corner (1.08 V, 125 C), 64 MHz, before placement | no negative slack | worst slack +0.029 ns (gate list check from its list RAM), WNS 0, TNS 0 | `make synth` |
| cells and area | | 708,402 cells, 224 macros (20.17 mm2), 30.06 mm2 in all | `make synth` |
| Murphi protocol models | no error | buffer model 18,720, 1,500,928 and 632,064 states in three configurations, pipeline model 1,541,928 states, no error | `make model` |

### Synthesis

Cells by unit from `make synth` (large build, slow corner library):

| unit | instances | cells | macros | area (mm2) |
| --- | --- | --- | --- | --- |
| mtm_bankarray | 1 | 158,663 | 128 | 11.80 |
| mtm_gate | 16 | 273,945 | 48 | 6.47 |
| mtm_ingress | 16 | 61,677 | 48 | 8.56 |
| mtm_egress | 16 | 66,047 | 0 | 1.10 |
| mtm_reserve | 1 | 78,728 | 0 | 0.97 |
| mtm_regs | 1 | 63,385 | 0 | 1.02 |
| mtm_gate_timebase | 1 | 5,954 | 0 | 0.13 |

The figures come from synthesis with an ideal clock and no wire load, so they
are optimistic for the crossbars, which spread over about 10 mm2 of bank
macros. The only timing exceptions are a false path from `rst_ni`, which is
asserted asynchronously and released by the reset synchronizer, and, before
placement only, a false path through the unbuffered synchronized reset net.

## Known issues

- Pool segments, detours and the multicast ring are not built. A best-effort
  frame with more than one destination is dropped (ring_drop), pool_full reads
  0, and the hot-spot, pool and multicast tests of `doc/test_plan.rst` do not
  exist yet.
- Without pool segments each best-effort queue holds 1,024 words, and the
  90% uniform load test loses about 10% of its frames to full queues
  (uniform90 and uniform90.small fail and are listed in
  `dv/tests/known_failures.txt`). At 100% load with one input per output,
  0.17% of best-effort frames are dropped for the same reason (latency test).
- The guard band counts wire time in nominal nanoseconds. When the time input
  runs faster than nominal, a frame ends later in gate time than W(L) says
  (by the rate error times the wire time, 1.2 ns for a 1,522-byte frame at
  100 ppm). The gate tests keep a guard entry before scheduled windows.
- The formal proofs replace the egress with a reader model, and all but the
  bank rules are bounded at shallow depths (11 to 24 cycles). An unbounded
  grant proof did not converge in 25 minutes and is not run. The checker that
  carries the same properties into the top-level tests has not yet been shown
  to fire on a planted fault.
- The Murphi message model was not run with every feature on at once (it
  passes 17 million states in five minutes), nor with best-effort unicast to
  two outputs with the pool on.
- Coverage, mutation testing and place and route are not run yet.
- The gate list check path has 0.029 ns of slack before placement, and 18
  other gate paths have more than 40 logic levels with 1.1 to 4.5 ns of slack.
- `rtl/mtm_egress.sv` has about 650 lines of logic, past the 600-line split
  guideline.
