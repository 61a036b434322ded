Test plan
=========

Every test is self-checking, runs on a fixed seed with assertions on and from
random initial state (``+verilator+rand+reset+2``), and is started by
``make test`` through ``dv/run_tests.py``. Expected values come from the
transaction-level reference model in ``dv/tb``, which is written from the
specification, or from each unit testbench's own model. A test list entry
``name build plusargs`` in ``dv/tests/top/*.txt`` adds a top-level run.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``unit_reserve``
     - reservations against a cycle model: same-cycle scheduled requests,
       room refusal, round-robin best-effort pipeline with forwarding, bank
       collisions (older write wins, reads win), frontier and head status,
       no write from the release position on
   * - ``unit_ingress``
     - header, data and rewrite sequences of both classes, every drop cause,
       truncation, a scheduled frame waiting behind its port's previous one,
       64 staged minimum frames with the copy-out held
   * - ``unit_egress``
     - exact cut-through start for 2- and 3-cycle second words, refusal of a
       slow writer, put-back under a closed gate, start at a window's
       opening, underrun at the port, errored marking and skip, header
       re-read
   * - ``unit_gate``
     - gate states every cycle against the time input 64 cycles earlier over
       about 535 steps and 11 handovers, guard band answers, commit refusals,
       cancel, worst-case resolver time
   * - ``unit_bankarray``
     - random reads and writes against an array model, two-cycle read latency
   * - ``unit_regs``
     - APB timing, reset values, PSLVERR cases, counter clear against
       increment, gate window forwarding

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``smoke``
     - a few frames of each class to several ports, large and small builds
   * - ``latency``
     - 1,000 scheduled frames with the arrival phase swept, every other port
       at 100% best-effort load: latency exactly 11 cycles
   * - ``uniform90``
     - 90% uniform best-effort load, 64 to 1,522 bytes, 200,000 cycles, no
       loss allowed
   * - ``errors``
     - every row of the Errors table, PSLVERR cases
   * - ``backpressure``
     - random egress backpressure with mixed traffic
   * - ``reset``
     - three resets under full load on all ports, a transfer on every port
       and an APB access in the first cycle after reset
   * - ``review``
     - design-review cases 2, 3, 13 and 15 (staging order, errored frame
       reached after completion, converging scheduled frames, rewrite behind
       a full queue)
   * - ``counters``
     - every counter of this version driven by its own cause, clears
   * - ``registers``
     - reset value and access type of every register, PSLVERR over the whole
       address space
   * - ``header_map``
     - addresses of ``sw/mtm_regs.h`` against the register tables
   * - ``gate_schedule``
     - 1,000 schedule cycles per port with a rate-corrected time base, steps
       both ways and handovers: every held scheduled start exact, no
       best-effort frame on the wire in a closed window
   * - ``gate_step_back``, ``gate_edge``, ``gate_handover``,
       ``gate_too_long``, ``gate_commit``, ``gate_cancel``
     - a backward step across an event, frames ending as their gate closes,
       handover cases of the design review, too-long drop, base margin,
       cancel
   * - ``latency_gated``
     - scheduled latency with real gate lists: 11 cycles with the gate open,
       start at g + 8 after a closed gate

The bound checker ``dv/formal/mtm_core_checker.sv`` runs in every top-level
test with the formal properties written as concurrent assertions.

Planned tests
-------------

These tests belong to features that are not in this version.

.. list-table::
   :header-rows: 1

   * - Test
     - What it will check
   * - ``hotspot``
     - the hot-spot workload of Switch Architecture with Banked Multi-port
       Memory, section 4.2, with bias 4 and 8, pool on and off
   * - ``pool_threshold``
     - a queue at 68% of its fixed words takes a pool segment for a frame
       that does not fit (design review case 17)
   * - ``pool_release``
     - a pool bank released while another writer's reservation reaches into
       the next bank
   * - ``multicast``
     - merge order at each destination, per-destination drops, descriptor
       exhaustion, ring off, line-rate broadcast for 200,000 cycles
