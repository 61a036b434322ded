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
     - reset value, access type and field mask of every register, PSLVERR
       over the whole address space, POOL_CFG thresholds above 1023 refused,
       queue watermarks after one frame per port and their restart, large
       and small builds
   * - ``regs_traffic``
     - both watermarks of a port whose EGRESS_EN is clear against the words
       each frame reserves, a restart while words are held, a queue pushed
       above its threshold into two pool segments (POOL_STATUS and
       POOL_WATERMARK), peaks kept and segments returned after the drain,
       large and small builds
   * - ``regs_latency``
     - watermark reads and restarts swept in cycles around the reservation
       of a scheduled frame (cycle c0 + 1), both cycles at each boundary
       reached. A clear is swept across the frame_out increment of one
       frame. The cycle in which an event counts is not seen at the ports,
       so only a single turn from counted to cleared is checked there, and
       the same-cycle outcome is left to ``unit_regs``.
   * - ``counters_pool``
     - the pool filled one frame at a time by four ports to four disabled
       egress ports with POOL_CFG.THRESHOLD at 0, every placement and drop
       against a hand calculation, pool_full until the fixed segments are
       full and be_full with the pool disabled, large and small builds
   * - ``reset_regs``
     - reset in the middle of traffic with pool segments held, an APB read
       and a beat on every port in the first cycle out of reset, the pool
       and watermark registers and EGRESS_EN at their reset values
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
   * - ``pool_regs``
     - POOL_CFG reset value, field masks and refused partial writes
   * - ``pool_threshold``
     - design review case 17: a 382-word frame below the threshold with 328
       fixed words free takes a pool segment, and is dropped as be_full with
       the pool disabled
   * - ``pool_room``
     - design review case 1: a queue back from a detour with unread words in
       both segments gets a frame that fits its capacity but not its 138 free
       fixed words. It is dropped as pool_full while every other segment is
       held and takes a new segment once two are free.
   * - ``pool_idle``
     - an idle queue in a pool segment, once with the continuation open at
       the segment end, gives its segment back, shown by taking every segment
       of the pool afterwards
   * - ``pool_release``
     - a pool segment released while the crossing frame of another queue
       takes a new segment, arrival swept over 560 cycles in 10 steps
   * - ``pool_c3``, ``pool_c5``, ``pool_c6``, ``pool_c7``
     - Murphi counterexamples C3, C5, C6 and C7 on full segments (see below)
   * - ``pool_room.ring``, ``pool_idle.ring``, ``pool_c5.ring``
     - the same tests with the ring at its reset size R = N. The queues
       that take segments have their egress disabled, so the ring lends them
       nothing and detours have 24 segments in the large build and 12 in the
       small build. ``pool_c6`` runs with the ring off only, because its
       probed queue reads with its egress enabled and an empty ring lends it
       a claimed segment, so the pool is never full there. The other pool
       tests take at most four segments and run with the ring off only.
   * - ``hotspot4``, ``hotspot8``
     - the hot-spot workload of Switch Architecture with Banked Multi-port
       Memory, section 4.2, with bias 4 and 8, the same traffic with the pool
       disabled and enabled: loss with the pool at most half the loss without.
       Both passes run with the ring at its reset size R = N.
   * - ``ring_order``
     - unicast and multicast frames from several sources to shared
       destinations, every frame in reservation order at each egress
   * - ``ring_dest_drop``
     - destinations dropped from a multicast frame because the egress is
       disabled, the queue is full or above the occupancy limit, each counted
       as mc_drop at its egress and matched to a hand count
   * - ``ring_desc``
     - at R = N and R = N/2 the ring filled behind two stalled destinations
       by one long frame and minimum frames, once exactly and once to 16
       words short of full: the first refused frame, ring_drop, frame_in,
       RING_WATERMARK and DESC_WATERMARK against the figures of the
       specification. Then one stalled destination holds back the release of
       every newer frame, and the descriptor index wraps.
   * - ``ring_off``
     - RING_CFG.SIZE = 0: every multicast frame dropped whole and counted,
       every pool segment usable by detours
   * - ``ring_size``
     - size changes refused with PSLVERR while the ring holds a frame or a
       reference or its banks are held, taken when free, RING_STATUS, and 40
       size writes under unicast traffic
   * - ``ring_broadcast``, ``ring_broadcast_half``
     - a line-rate broadcast from one port for 200,000 cycles at R = N and
       R = N/2: every copy delivered, no underrun
   * - ``ring_retry``
     - in each round all ports but one end a multicast frame to one group in
       the same cycle, so every request but the first meets a pending
       reference or a request in the pipeline and is retried. A unicast frame
       into the group and a multicast frame to an overlapping group follow
       from each port, and the last port sends unicast frames elsewhere.
       Order at every egress, frame_in per port, no ring_drop or mc_drop, at
       both ring sizes, two rounds of each with every egress MAC stalled.
   * - ``ring_resize``
     - multicast bursts under 40% unicast load, with the ring size changed
       between bursts through every transition of N, N/2 and 0. Every write
       taken while POOL_WATERMARK shows that no claimed segment was granted,
       RING_STATUS after each change, bursts at size 0 counted exactly as
       ring_drop, every other copy delivered.
   * - ``ring_detour``
     - one queue with a unicast detour and references: a reference fills its
       pool segment, the next one returns the queue to its fixed segment,
       a unicast frame follows there, another detours above a threshold of 0,
       and a reference and a frame follow in the second segment. Order at the
       egress, POOL_STATUS after each step, no drop.
   * - ``ring_lend``
     - the ring at N lends its segments to enabled queues while it is empty:
       with every other segment held and a descriptor in use a crossing frame
       is dropped as pool_full, with the ring empty it takes the lowest
       claimed segment (POOL_STATUS, RING_STATUS.LENT), a multicast frame
       then finds no ring room (ring_drop) and stops the lending, so a second
       queue is refused a claimed segment, and a multicast frame is stored
       again once the first queue has drained
   * - ``ring_review5``
     - design review case 5: two broadcast sources and long unicast frames to
       one destination, no staging_full and every port reserving in each
       window of 7,500 cycles

The bound checker ``dv/formal/mtm_core_checker.sv`` runs in every top-level
test with the formal properties written as concurrent assertions.

Pool decisions
--------------

The reference model applies the placement rules to every best-effort queue.
The cycle of a reservation is not seen at the ports, so each frame gets a
decision window. It opens in the cycle after the last ingress beat and closes
4N + 32 cycles after the port's earlier frames could have been copied out at
half a word a cycle. The release position lies between the end of the last frame
whose last beat was taken 8 cycles earlier and the end of the frame after
the one on the port. A disabled egress is taken to read nothing past the
header of its head frame. The model tries every release position, pool
setting and free-segment count that the window allows. A frame is placed for
certain, dropped for certain with its cause, or free, and a free decision
leaves its queue unknown until the queue has drained. Frames of two ports
whose windows meet make their queue unknown as well.

Frames placed for certain must arrive, and frames dropped for certain must
not. At the end every ingress port must be able to assign its missing
best-effort frames to staging_full, pool_full and be_full so that each
frame's counter is one its decision allows. The directed pool tests space
their frames so that each decision is exact and compare it with a hand
calculation. Under the random loads of ``uniform90`` and the hot-spot tests
the write contention breaks the windows, so only the counts are checked there.

Ring decisions
--------------

The model checks the ring at the level of frames. Every copy must leave its
destination intact and in its flow's order, rounds separated by their
decisions must leave every egress in order, and two multicast frames sent at
two common egress ports must leave both in the same order, because a
multicast frame takes its place in every accepted queue in the cycle of its
decision. DESC_WATERMARK must never exceed the ring words divided by the 17
words of a minimum frame (481 in the large build, 240 in the small build).

The descriptor table holds 512 (256) entries, more than the 481 (240)
minimum frames that fill a ring of N banks, so in the product builds a
frame always finds the ring full before the descriptors run out. The
descriptor-full branch of the reservation rules is reached only in
``unit_reserve`` and ``unit_pool``, whose models fill the table directly.
The room rule for a reference is reached only together with the reference
limit: a queue below 1024 words of occupancy always has at least one fixed
word free, because every unreleased fixed word lies between its release and
reservation positions. ``ring_dest_drop`` therefore meets both causes in the
same frame.

The protocol model's counterexamples are scaled to 1024-word segments as
follows. C3 uses 768 fixed words, a detour of 1023 words, a frame that
returns across the end of the fixed segment and a 382-word frame with 261
fixed words free. C5 cannot occur in one queue, because a 382-word frame never
crosses two segment ends, so every port ends a frame in one cycle and each of
the requests in consecutive cycles needs a new segment. C6 sweeps a 17-word
request with 10 fixed words free and no segment free across the release of a
382-word frame. C7 sweeps a request across the idle-queue return, with a
second queue taking a new segment two cycles later.
