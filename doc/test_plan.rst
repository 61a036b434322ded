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
       room refusal, later requests of a cycle placed after a refused one
       (a directed case and 300 random rounds against a greedy fit),
       round-robin best-effort pipeline with forwarding, bank
       collisions (older write wins, reads win), frontier and head status,
       no write from the release position on
   * - ``unit_ingress``
     - header, data and rewrite sequences of both classes, every drop cause,
       truncation, a scheduled frame waiting behind its port's previous one,
       a refused 1-beat frame followed after 0 to 3 idle cycles by two more
       frames, a refused waiting frame with the next frame arriving in the
       release cycle and the 3 cycles after it, 64 staged minimum frames with
       the copy-out held
   * - ``unit_egress``
     - exact cut-through start for 2- and 3-cycle second words, refusal of
       writers at one word every 4 cycles (sent intact later, not marked),
       put-back under a closed gate, start at a window's
       opening, underrun at the port, errored marking and skip, an open
       header read once while its writer ends, ring frames started in the
       first cycle the read rotation allows at both ring sizes, also after
       offers missed behind a held MAC, and every ring read in its slot,
       MAC stalls of 30 to 61 cycles on ring, unicast and scheduled frames
       at both ring sizes with one- and two-cycle holds after them, ring
       frames started from a full buffer at every gate phase, a random MAC,
       slow writers behind MACs that hold beats for one cycle (marked), a
       two-cycle hold behind a line-rate writer (not marked), and an 800-byte
       frame and 40 random frames whose writer runs ahead of line rate behind
       a MAC that takes every beat at once but one, held two cycles (not
       marked)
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
       at 100% best-effort load: latency exactly 12 cycles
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
       reached. A frame_out clear is swept across the cycle t in which the
       last beat is first presented: 1 with the clear's access phase up to
       t - 1, 0 from t on, both cycles reached.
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
     - addresses, fields, shifts, reset values, table sizes, queue numbers,
       counter indices and RING_CFG size encodings of ``sw/mtm_regs.h``
       against the tables of the specification
   * - ``regs_meet_enable``, ``regs_meet_stream``, ``regs_meet_length``
     - an INGRESS_EN or STREAM write swept from 4 cycles before to 3 cycles
       after a first beat: the frame uses the value before the write when
       the access phase is in the cycle of the first beat or later, and
       frame_in, bad_stream and truncated follow, large and small builds
   * - ``regs_meet_egress``
     - an EGRESS_EN clear swept across the start of a best-effort frame: no
       first beat later than W + 1 for an access phase in W, a started frame
       completes, the start in W + 1 reached, and with a fixed start delay
       the turn between held and started at exactly the decision cycle,
       large and small builds
   * - ``regs_meet_mc_egress``
     - an EGRESS_EN write swept across the decision of a multicast frame to
       two ports, once clearing and once setting the bit of one destination.
       The decision cycle y is placed from the first frame_in read that
       includes the frame, in three phases of back-to-back reads. A write
       with its access phase up to y - 1 decides the destination (dropped and
       counted in mc_drop after a clear, accepted after a set), a later one
       does not, and an accepted destination disabled after y is sent once it
       is enabled again, large and small builds
   * - ``regs_clear_runt``
     - a runt clear swept across the tlast t of a best-effort runt with the
       counter above 0: 1 with the access phase up to t + 1, 0 from t + 2
   * - ``regs_same_cycle``
     - the three first-beat sweeps and the runt clear sweep in one run
   * - ``counters_cases``
     - an errored scheduled frame that also underruns (ct_errored and
       underrun both counted), scheduled runts behind a waiting frame
       (sched_full against the frames missing)
   * - ``sched_fit``
     - scheduled queue 5 held by its EGRESS_EN bit with 764 of 1,024 words
       reserved, then first beats of ports 0 to 3 in one cycle on streams of
       78, 163, 81 and 17 words: ports 0, 1 and 3 placed, port 2 dropped and
       counted once in its sched_full. QUEUE_WATERMARK after the cycle, the
       order and bytes at the egress, frame_in and frame_out against a hand
       count, large and small builds
   * - ``sched_fit_random``
     - 40 rounds on a random queue held by its EGRESS_EN bit and filled to 8
       to 420 words short of full, then two cycles of first beats from 2 to 8
       ports on streams of random maximum length, some sized to take exactly
       the room left. The reference model decides each request in ascending
       port order against the room that the accepted earlier requests leave.
       QUEUE_WATERMARK after each cycle, sched_full per port and round, order
       and bytes at the egress, large and small builds
   * - ``counters_ring``
     - multicast frames against a count of every counter of every port after
       each step: the ingress checks (fcs_error, runt, oversize, bad_tkeep,
       bad_dest twice, INGRESS_EN clear) ahead of the ring, ring_drop with
       the ring off, with no room in a full half ring and ahead of a disabled
       destination, mc_drop at a destination disabled in EGRESS_EN, at the
       reference limit with room in its pool segment, and without room at
       the limit, a frame dropped at every destination counted only in
       mc_drop. QUEUE_WATERMARK reaches 1024 at the limit, RING_WATERMARK
       and DESC_WATERMARK equal the words and descriptors of the full ring,
       large and small builds
   * - ``regs_ring_marks``
     - RING_WATERMARK and DESC_WATERMARK restarts, each read back at once,
       swept over 4 phases across the reservation of a multicast frame: every
       read shows the occupancy before or after the frame, never the older
       peak, and turns once, not before the last ingress beat
   * - ``regs_ring_meet``
     - a RING_CFG write of SIZE 0 or 1 swept over 17 cycles across the
       decision of a multicast frame with one destination stalled: either
       taken with the frame decided under the new size (ring_drop for SIZE
       0), or refused with the frame accepted under SIZE 2, one turn over the
       sweep and both outcomes reached
   * - ``regs_ring_status``
     - RING_STATUS read every other cycle across one multicast frame at each
       size: SIZE in force, CHANGE equal to EMPTY with no pool segment held,
       EMPTY falls once and rises once within the bounds of the decision and
       the first beats, and stays 1 with the ring off
   * - ``reset_ring``
     - reset with RING_CFG at SIZE 1, multicast frames held in the ring by a
       stalled port and a multicast frame starting on every port in the first
       cycle out of reset: RING_CFG, RING_STATUS, both ring watermarks and the
       pool registers at their reset values in the first APB access, then
       multicast and unicast frames delivered at the reset size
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
     - scheduled latency with real gate lists: 12 cycles with the gate open,
       start at g + 8 after a closed gate
   * - ``pool_regs``
     - POOL_CFG reset value, field masks and refused partial writes
   * - ``pool_threshold``
     - design review case 17: a 382-word frame below the threshold with 328
       fixed words free takes a pool segment, and is dropped as be_full with
       the pool disabled
   * - ``pool_room``
     - design review case 1: a queue back from a detour with unread words in
       both segments holds 1146 words of 1536 and gets a frame that fits its
       capacity but not its 8 free fixed words. It is dropped as pool_full
       while every other segment is held, and detours once the last holder
       has drained and given its segments back.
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
       nothing and detours have 48 segments in the large build and 24 in the
       small build. ``pool_c6`` runs with the ring off only, because its
       probed queue reads with its egress enabled and an empty ring lends it
       a claimed segment, so the pool is never full there. The other pool
       tests take at most four segments and run with the ring off only.
   * - ``hotspot4``, ``hotspot8``
     - the hot-spot workload of Switch Architecture with Banked Multi-port
       Memory, section 4.2, with bias 4 and 8, 200,000 cycles at 100% input
       load per pass, the same traffic with the pool disabled and enabled:
       loss with the pool at most half the loss without, in frames. Both
       passes run with the ring at its reset size R = N. The drop counters
       and POOL_STATUS are read throughout, which places each lost frame
       under its cause (see Hot-spot loss)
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
       with every other segment held and a descriptor in use a frame of a
       stalled spare queue, above its threshold and too long for its fixed
       free words, is dropped as pool_full, with the ring empty a crossing
       frame of a holder takes the lowest claimed segment (POOL_STATUS,
       RING_STATUS.LENT), a multicast frame then finds no ring room
       (ring_drop) and stops the lending, so the spare queue is refused a
       claimed segment again, and a multicast frame is stored again once the
       holder has drained
   * - ``ring_readahead``
     - a multicast frame of 18 data words to two ports whose MACs hold its
       first beat keeps RING_STATUS.EMPTY at 0, because an egress reads at
       most 17 data words beyond the last beat its MAC has taken, and a frame
       of 17 data words is reported, large and small builds
   * - ``ring_ack_order``
     - two rounds of four multicast frames to one pair of ports. The first
       frame of a round ends two cycles ahead of the others and is
       acknowledged alone, the others wait behind its pending references and
       must be acknowledged in round-robin order from the port after it, so
       both destinations send the frames of ports 3, 0, 1, 2 and then of
       ports 1, 2, 4, 0, large and small builds
   * - ``ring_review5``
     - design review case 5: two broadcast sources and long unicast frames to
       one destination, no staging_full and every port reserving in each
       window of 7,500 cycles
   * - ``stall_cases``
     - a 1,200-byte multicast frame from port 0 to ports 1 and 2, stored
       whole, to MACs that take a beat in every cycle. The MAC of port 1
       holds beat 21 for 42 cycles at R = N and beat 20 for 37 cycles at
       R = N/2. Both copies arrive intact, with no beat after its due cycle
       of Underrun, no errored mark and no underrun count, large and small
       builds.
   * - ``stall_ring``, ``stall_unicast``, ``stall_sched``
     - the stall of ``stall_cases`` swept over 2N consecutive lengths from 30
       cycles at both ring sizes, once at the beat of the cases and once at
       eight other beats on other ports, every other trial with a further
       one-cycle hold about 16 beats later, for ring frames, stored unicast
       frames and scheduled frames cut through from a line-rate writer with
       the gate open
   * - ``underrun_rule``
     - the model's due count against hand-worked traces (a beat held many
       cycles, a held first beat, a late beat then held, one-cycle holds that
       leave the count running, a two-cycle hold that restarts it), cut-through and ring frames to a
       MAC faster than line rate without a late beat, and scheduled frames
       whose writer falls 5% behind line rate from beat 20 or pauses for 80
       cycles, each sent errored with one underrun count
   * - ``restart_lead``
     - an 800-byte scheduled frame whose ingress beats come up to 4 cycles
       before their line-rate cycles, to a MAC that takes every beat when it
       is presented except beat 100, held two cycles. The frame arrives
       intact with its first beat 12 cycles after its first ingress beat, no
       errored mark and no underrun count, large and small builds.
   * - ``restart_lead_random``
     - 20 rounds of one scheduled frame of 400 to 1,522 bytes from every
       ingress port, with an ingress delay that wanders between 0 and 4
       cycles ahead of line rate and one beat per frame held two cycles,
       then 20 rounds of line-rate writers to MACs that drop
       ``m_axis_tready_i`` at random. Every frame is checked against the
       model, none errored or counted as underrun.

Registers and counters
----------------------

Every register of the specification is listed with the top-level tests that
check it. ``registers`` covers the reset value, access type, field mask and
partial-strobe refusal of each one, so the table names the tests that check
its behaviour.

.. list-table::
   :header-rows: 1

   * - Register
     - Behaviour checked by
   * - ID, BUILD
     - ``registers``, ``header_map``
   * - INGRESS_EN
     - ``regs_meet_enable``, ``counters_ring``
   * - EGRESS_EN
     - ``regs_meet_egress``, ``regs_meet_mc_egress``, ``regs_traffic``, ``counters_ring``,
       ``reset_regs``
   * - POOL_CFG
     - ``pool_regs``, ``counters_pool``, ``pool_threshold``
   * - POOL_STATUS, POOL_WATERMARK
     - ``regs_traffic``, ``counters_pool``, ``reset_regs``, ``counters_ring``
   * - RING_CFG
     - ``ring_size``, ``regs_ring_meet``, ``reset_ring``. The reference model
       predicts the answer of every RING_CFG write of another size from the
       Ring size rules where its decision windows place the descriptors and
       segments in use, and checks the rest at the end of the test against
       the copies sent. A write with a partial ``pstrb_i`` must be refused
       without wait states (``registers``).
   * - RING_STATUS
     - ``regs_ring_status``, ``ring_size``, ``counters_ring``, ``reset_ring``.
       Every RING_STATUS read in every test fails on CHANGE without EMPTY,
       on EMPTY or CHANGE at 0 or LENT at 1 where the model knows that no
       descriptor is in use and no segment held, and, at the end of the test,
       on EMPTY at 1 in a cycle in which a descriptor was in use.
   * - RING_WATERMARK, DESC_WATERMARK
     - ``counters_ring``, ``regs_ring_marks``, ``ring_desc``, ``reset_ring``
   * - STREAM
     - ``regs_meet_stream``, ``regs_meet_length``
   * - QUEUE_WATERMARK
     - ``regs_traffic``, ``regs_latency``, ``counters_pool``,
       ``counters_ring``
   * - gate window registers
     - the gate tests

.. list-table::
   :header-rows: 1

   * - Counter
     - Driven by its cause and compared in
   * - reset_discard
     - ``registers``, ``counters``, ``reset``, ``reset_regs``, ``reset_ring``
   * - truncated
     - ``counters``, ``regs_meet_length``
   * - ring_drop
     - ``counters_ring`` (ring off, no ring room), ``regs_ring_meet``,
       ``ring_off``, ``ring_desc``
   * - pool_full, be_full
     - ``counters_pool``
   * - sched_full
     - ``counters_cases``
   * - bad_stream
     - ``counters``, ``regs_meet_stream``
   * - bad_dest, bad_tkeep, oversize, runt, fcs_error
     - ``counters``, ``counters_ring``, ``regs_clear_runt``
   * - staging_full
     - ``counters``
   * - frame_in, frame_out
     - every test through the reference model, ``counters_ring`` exactly,
       ``regs_latency`` for a frame_out clear
   * - too_long
     - the gate tests
   * - underrun, ct_errored, ct_skipped
     - ``counters``, ``counters_cases``, underrun also ``stall_cases``, the
       stall sweeps and ``underrun_rule``
   * - mc_drop
     - ``counters_ring``, ``ring_dest_drop``

The following are not checked at the top level. Saturation needs 2\ :sup:`32`
events of one counter, which is out of reach in simulation. ``unit_regs``
checks it on a narrow instance of the counter. A multicast frame dropped for want of a descriptor cannot occur
in the product builds, because the descriptor table covers a full ring of
minimum frames. A destination without room for its reference always has an
occupancy of at least 1024 words, the reference limit, so that cause is only
driven together with the limit. The count cycles of reset_discard, bad_dest,
bad_stream, sched_full, staging_full and ct_errored are not swept against a
clear. The count cycles of the other counters are not tied to a port event.
The register tests compare no RING_STATUS bit above EMPTY, so a LENT bit is
left to the ring tests. Outside ``ring_size`` and ``regs_ring_meet``, a refused
RING_CFG write of a new size is taken as the DUT answers it, because the model
does not follow the descriptors in use.

The bound checker ``dv/formal/mtm_core_checker.sv`` runs in every top-level
test with the formal properties written as concurrent assertions.

Pool decisions
--------------

The reference model applies the placement rules to every best-effort queue.
It takes the number of pool segments and their banks from the package
constants of the build, so the same rules serve segments of F banks and
segments of one bank.
The cycle of a reservation is not seen at the ports, so each frame gets a
decision window. It opens in the cycle after the last ingress beat and closes
4N + 32 cycles after the port's earlier frames could have been copied out at
half a word a cycle. The release position lies between the end of the last frame
whose last beat was taken 8 cycles earlier and the header of the first frame
not yet presented. The frame that its egress presents counts as passed only
when its data words are at most 17 more than the beats its MAC has taken,
the read-ahead bound of a stalled MAC. A lent segment counts as free for a
queue whose ``EGRESS_EN`` bit is set in every cycle of the window, as not free
where the bit is clear in every cycle, and as either otherwise. A queue whose frames are not all
decided for certain holds at most the segments it held before and one for
each later frame that may have taken one. The model tries every release
position, pool setting and free-segment count that the window allows. A frame is placed for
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

The hot-spot tests set the model loose (``strict`` cleared), so every frame
may be placed or dropped under either cause. This leaves unchecked under
contention: which segment takes a frame (fixed, detour, continuation or
return), the threshold comparison, the detour record limit, the lowest free
segment, the cause of each drop with the pool enabled, and every decision
that turns on the exact release position or the free-segment count. Only the
per-port sums of staging_full, pool_full and be_full against the missing
frames remain from the exact rules, and POOL_STATUS is checked against the
model's loose bounds.

Some outcomes do not depend on the order of decisions, and the model checks
them in every loose run without multicast traffic (``check_room``):

* A queue holding U words has at least 1024 - U fixed free words, because
  every fixed word not released lies between its release and reservation
  positions. A frame of W words with U + W <= 1024 is therefore placed in
  every state of the queue, in its fixed segment, a pool segment or across
  both. A lost frame for which this holds with U at its upper bound must be
  counted as staging_full.
* With the pool disabled the queue never leaves its fixed segment, so a frame
  is placed exactly when U + W <= 1024. A frame that is sent must fit with U
  at its lower bound, and a drop can only count as staging_full or be_full.

The bounds use only what the ports show. A frame is decided after its last
ingress beat and before its first egress beat. Its port's frames are decided
in arrival order, so the decision of a port's k-th frame is bounded by the
first counter sample in which frame_in, be_full, pool_full and staging_full
together, less the later lost frames of the port that staging may have
dropped, reach k. The egress reads frames in reservation order, so the frames
sent ahead of a frame at its egress were reserved before it. A frame is
surely held while its egress has not presented the frame ahead of it, and
may be held until 8 cycles after its last beat has left. The bound on the
read-ahead is the same as the model's.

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

The protocol model's counterexamples are scaled to fixed segments of 1024
words and pool segments of 512 words as follows. C3 uses 768 fixed words, a
detour of 511 words that leaves the last word of its segment open, and a
frame that starts on that word and returns across the end of the fixed
segment. D then finds 261 fixed words free and U = 793 of C = 1536, below the
threshold, and detours because it does not fit the fixed free words. C5 runs
across queues. Every port ends a frame in the same cycle, so the requests are
decided in consecutive cycles and each takes a new segment, the even queues
by a detour from 781 fixed words and the odd queues by crossing the end of
their pool segment with 252 words, more than their 243 fixed free words. C5
can also occur in one queue, because a 382-word detour followed at once by a
382-word frame from a second port crosses the end of the new segment, so the
queue takes two segments in consecutive requests. No test runs that form. C6
sweeps a 17-word request with 10 fixed words free and no segment free across
the release of a 382-word frame. C7 sweeps a request across the idle-queue
return, with a second queue taking a new segment two cycles later.

Coverage
--------

``make coverage`` builds every testbench with line, branch and cover-point
counting (Verilator ``--coverage-line --coverage-user``), runs the whole test
list and merges the counts of every run with ``dv/coverage/report.py``. With
``make test coverage`` the test builds themselves count, so every testbench is
built once. The report lists lines and branch arms of ``rtl/`` per file and per
unit, the lines and arms not reached, and the count of every cover point below.
The requirement is 90% of the lines and 90% of the branch arms, and every cover
point reached. The report fails below either figure, on a cover point that is
not reached or not found, on a file of the large build (other than a package)
without any counted point, and on an exclusion that is refused or matches
nothing.

A point is counted over every instance and every build, so a line of
``mtm_pool`` reached in ``unit_pool`` or in any top-level test counts once. A
line is covered when a block or branch arm that spans it was entered, as
``verilator_coverage`` counts it, and the lines of cover properties are left
out. The RAM wrappers form their own unit (sram), and the package functions
form the unit pkg.

Figures
^^^^^^^

The unit testbenches alone, run with ``python3 dv/run_tests.py --coverage
--only '^unit_' --jobs 3`` and merged with ``dv/coverage/report.py``, reach the
figures below. They were measured on the version with two-bank pool segments
and four detour records, before one-bank segments and eight detour records
were merged. The top-level tests and ``make coverage`` as a whole have not
been run to the end, so no figure of the whole suite is given. The unit top is the reset synchronizer, which ``unit_regs``
contains. ``mtm_top`` itself is left to the top-level tests, so this partial
run fails the report on that file, and on the cover points that only the
top-level tests reach (the counter increments, reset under traffic and
``release_beside_next_write``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branch arms
   * - bankarray
     - 37 of 37 (100.0%)
     - 4 of 4 (100.0%)
   * - egress
     - 636 of 653 (97.4%)
     - 169 of 172 (98.3%)
   * - gate
     - 614 of 627 (97.9%)
     - 167 of 172 (97.1%)
   * - ingress
     - 367 of 369 (99.5%)
     - 98 of 100 (98.0%)
   * - pool
     - 135 of 135 (100.0%)
     - 44 of 44 (100.0%)
   * - regs
     - 156 of 156 (100.0%)
     - 30 of 30 (100.0%)
   * - reserve
     - 540 of 542 (99.6%)
     - 123 of 124 (99.2%)
   * - sram
     - 10 of 10 (100.0%)
     - 8 of 8 (100.0%)
   * - top (reset synchronizer)
     - 5 of 5 (100.0%)
     - 2 of 2 (100.0%)
   * - total
     - 2500 of 2534 (98.7%)
     - 645 of 656 (98.3%)

The lines and arms left are the clamps of the guard band's room and line
counts (``mtm_gate_guard``), reads of the active list's registers
(``mtm_gate``), the 1- to 3-byte tails of ``last_keep`` and the pool cases of
the egress package functions, the same-cycle rank of a reference in
``mtm_reserve_age``, and single arms of ``mtm_egress``, ``mtm_egress_reader``,
``mtm_ingress`` and ``mtm_ingress_staging``. Of the unit-level cover points
only ``gate_step_forward_window_handover`` is not reached.

Cost
^^^^

Counting makes the unit builds and runs dearer. The same unit tests were run
once with ``--coverage`` and once without (``python3 dv/run_tests.py --only
'^unit_' --jobs 3``), and the runner's CPU seconds compare as follows.

.. list-table::
   :header-rows: 1

   * - Unit tests
     - Plain
     - Coverage
     - Ratio
   * - builds (verilate, compile, sequences, link)
     - 887 s
     - 1,275 s
     - 1.44
   * - runs
     - 642 s
     - 770 s
     - 1.20
   * - total
     - 1,529 s
     - 2,045 s
     - 1.34

The two runs were made on a shared, heavily loaded machine, so the ratios
are approximate. The top-level builds and runs were not measured against
plain ones. Applied to the 8,503 CPU seconds of the last measured CI test
run with its mutants, the unit ratio gives about 11,400 CPU seconds for
``make test coverage mutants``, about 95 minutes on 2 cores, which together
with ``make formal`` does not fit in the 120 minutes of a CI run.

Exclusions
^^^^^^^^^^

``dv/coverage/exclusions.txt`` lists the lines and branches left out of the
figures, one rule a line. Only code that no input of the block can reach is
excluded, which in this version means the defaults of case statements whose
arms cover every value that the case expression can take. A rule gives the
file, a line or range of lines, whether lines, branch arms or both are left
out, one quoted anchor for each line of the rule, and the reason.

.. code-block:: text

   rtl/FILE.sv:FIRST[-LAST] line|branch|both "ANCHOR" ... reason

An anchor is text that must be found on its line of the RTL (for example
``"default: begin"``), and it cannot contain a double quote. The report refuses
a rule without an anchor or without a reason, a rule with a different number of
anchors than lines, and a rule whose anchor is not found on its line. It lists
every refused rule and fails before it counts anything. A rule must therefore
be moved with its code when the lines above it change. A rule goes when its
code goes, because a rule that matches no point also fails the report.

Cover points
^^^^^^^^^^^^

The cover points are cover properties in ``dv/tb/cover``, bound into the units
by ``bind`` statements, so the product RTL carries none of them. The files of a
unit are also in the file list of its unit testbench. A point is named by its
label.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached when
   * - ``pool_place_fixed``
     - a best-effort frame is placed in its queue's fixed segment
   * - ``pool_place_detour``
     - a frame leaves the fixed segment for a new pool segment
   * - ``pool_place_segment``
     - a frame is placed inside the pool segment the queue is writing
   * - ``pool_place_continue``
     - a frame crosses a segment end into a new pool segment
   * - ``pool_place_return``
     - a frame crosses a segment end back into the fixed segment
   * - ``pool_drop_pool_full``
     - a frame that would take a pool segment is dropped for want of one
   * - ``pool_drop_be_full``
     - a frame is dropped for want of fixed words
   * - ``pool_idle_return``
     - an idle queue gives its pool segment back
   * - ``pool_records_all_used``
     - a queue holds every one of its detour records
   * - ``pool_records_full_stay_fixed``
     - a frame above the threshold or longer than the fixed free words
       finds every detour record of its queue in use
   * - ``release_beside_next_write``
     - a pool segment is released in the cycle a port writes the bank after
       the segment's last bank
   * - ``ring_off_multicast``
     - a multicast frame is decided with the ring off
   * - ``ring_half_frames``, ``ring_full_frames``
     - the ring holds a frame at R = N/2 and at R = N
   * - ``ring_half_refused``, ``ring_full_refused``
     - a multicast frame finds no room at R = N/2 and at R = N
   * - ``ring_size_to_off``, ``ring_size_to_half``, ``ring_size_to_full``
     - a size change to 0, N/2 and N is taken
   * - ``ring_size_refused``
     - a size change is refused
   * - ``ring_lend_grant``
     - a segment claimed by the empty ring is granted to a queue
   * - ``ring_lend_stop``
     - a multicast frame is refused while a segment is lent, which stops the
       lending
   * - ``ring_lend_resume``
     - the ring takes a frame while the lending is stopped
   * - ``desc_free_behind_newer``
     - the oldest descriptor is freed while newer ones are in use
   * - ``desc_clear_ahead_of_oldest``
     - an egress finishes a ring frame newer than the oldest one, whose
       descriptor is freed later and in order
   * - ``desc_table_full``
     - every descriptor is in use
   * - ``gate_event_entry``
     - the next entry of a list comes into force
   * - ``gate_event_wrap``
     - entry 0 of the next list cycle comes into force after the last entry
   * - ``gate_event_handover``
     - a waiting list comes into force at its handover time
   * - ``gate_step_forward``, ``gate_step_backward``
     - the time input steps forward or backward with a list in force
   * - ``gate_step_forward_cycle``, ``gate_step_backward_cycle``
     - a step reaches the gate in a later or an earlier cycle of the list
   * - ``gate_step_forward_window_entry``,
       ``gate_step_backward_window_entry``
     - a step forward or backward while the next entry of the list lies
       between the executor's time and the time input
   * - ``gate_step_forward_window_wrap``,
       ``gate_step_backward_window_wrap``
     - the same with entry 0 of the next cycle pending
   * - ``gate_step_forward_window_handover``,
       ``gate_step_backward_window_handover``
     - the same with a handover pending
   * - ``egress_ct_paced_start``
     - a cut-through frame starts after its writer has kept pace
   * - ``egress_ct_refused``
     - a cut-through start is refused because the writer is too slow
   * - ``egress_underrun``
     - a started frame misses a beat at the port
   * - ``egress_ct_skipped``
     - an errored cut-through frame is skipped before its start
   * - ``ingress_reset_discard``
     - a frame cut by reset ends while the port discards it
   * - ``ingress_beat_after_reset``
     - a beat is offered in the first cycle out of reset
   * - ``count_frame_in``, ``count_frame_out``
     - the frame counters of a port count at the top level
   * - ``count_staging_full``, ``count_fcs_error``, ``count_runt``,
       ``count_oversize``, ``count_bad_tkeep``, ``count_bad_dest``,
       ``count_bad_stream``, ``count_sched_full``, ``count_be_full``,
       ``count_pool_full``, ``count_ring_drop``, ``count_truncated``,
       ``count_reset_discard``
     - each ingress drop and error counter counts at the top level
   * - ``count_ct_errored``, ``count_ct_skipped``, ``count_underrun``,
       ``count_too_long``, ``count_mc_drop``
     - each egress drop and error counter counts at the top level
   * - ``reset_under_traffic``
     - reset is asserted after a cycle with beats offered at ingress and
       egress
   * - ``reset_pool_held``
     - reset is asserted while pool segments are held
   * - ``reset_ring_frames``
     - reset is asserted while the ring holds frames
