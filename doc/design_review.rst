Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked from the requirements and the plan alone. Each finding below is a
failing case they could show. The plan was fixed before the RTL was written.
Later changes to the architecture were reviewed the same way, and their
findings follow in the second table.

Severity is high where data is lost, corrupted or a port hangs, and medium where
a budget or a configuration change breaks.

Findings on the first plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A best-effort queue back from a one-segment detour has 412 unread words
       in the pool segment and 650 in the fixed segment. Its occupancy is 69%
       of 1536 words, so a 382-word frame is accepted into the fixed segment,
       which has only 374 free words, and overwrites the oldest unread words.
     - high
     - The part of a frame that lands in the fixed segment is checked against
       the fixed segment's own free words.
     - Top-level test ``pool_room``, and the formal ``segs_bmc_ring1`` task,
       whose ``RoomBound`` catches this fault planted in a copy in step 12.
   * - 2
     - An input stages a 1522-byte frame for port 5 and then a 64-byte frame
       for port 6. The short frame is reserved at its last word while the
       port's only best-effort context is still copying the long one, so it
       has no writer and port 6 reads unwritten words.
     - high
     - A staged frame is reserved only when its port's best-effort context is
       free, so every reservation has an active writer and ages follow
       reservation order.
     - Top-level test ``review`` (case a), and the egress assertion that no
       read reaches the frontier, on in every test.
   * - 3
     - A scheduled frame reserves 382 words, carries 64 bytes with a bad FCS
       and waits behind a closed gate. Its last data word is written and the
       frontier passes it before the header rewrite lands, so the egress reads
       the stale open header.
     - high
     - A cut-through writer stays outstanding until its header rewrite is in
       the SRAM. Its final status is shown to the egress for one cycle before
       it retires. The egress registers the frontier and the head writer
       alike, so an open header always comes back while its writer is the
       head writer (egress assertion ``a_open_header_head``).
     - Top-level test ``review`` (case b), egress unit test (re-read case,
       one header read).
   * - 4
     - The second word of a line-rate ingress comes 2 or 3 cycles after the
       first, so a start rule that waits for a word of lead starts about 4% of
       frames one cycle later.
     - high
     - The egress starts a cut-through frame a fixed number of cycles after
       its reservation, set for the 3-cycle case, with the frontier as the
       underrun guard.
     - Top-level test ``latency`` (1,000 frames, arrival phase swept, all
       other ports at 100% best-effort load).
   * - 5
     - Two older unicast writers hold a queue for about 380 cycles, so a
       multicast reference stays unwritten. A second multicast frame to that
       queue would hold the shared reservation pipeline and overflow other
       ports' staging.
     - medium
     - A multicast request that meets a pending reference is refused for that
       turn and retried on its port's next turn.
     - Top-level tests ``ring_review5`` and ``ring_retry`` (multicast requests
       retried behind a pending reference, order compared at two ports), and
       the reserve unit test (multicast requests passed over while a reference
       is pending).
   * - 6
     - The gate time lags the time input by P cycles, and a time unit that
       corrects its rate would make every change of increment a step.
     - high
     - The delayed timebase stays as the gate's fixed latency (P = 64). A step
       is an advance outside a normal range around 15.625 ns, and steps must
       be at least P cycles apart.
     - Gate unit test, top-level tests ``gate_schedule`` and
       ``gate_step_back``.
   * - 7
     - A waiting shadow list closes the best-effort gate at its base time, but
       a frame started just before passes the guard band against the active
       list. A forward step across the base is resolved in the old list.
     - high
     - While a list waits, the next close is the earlier of the active list's
       next close and the handover. The step resolver decides which list is in
       force.
     - Gate unit test, top-level test ``gate_handover``.
   * - 8
     - Reset asserts while an ingress is 200 words into a frame. After reset
       the MAC continues the frame and the tail is taken as a new frame.
     - high
     - Each ingress discards beats up to and including the first tlast after
       reset and counts the discard. The MAC aborts an egress frame cut by
       reset.
     - Top-level test ``reset`` (reset under full traffic, an access on every
       port and on APB in the first cycle after reset).
   * - 9
     - The ring size changes while ring references are still queued, and an
       empty best-effort queue standing in a pool bank keeps it.
     - medium
     - A new ring size is taken only when the ring is empty and the banks it
       claims are free, otherwise PSLVERR. An idle queue moves to its return
       point and releases its segment.
     - Top-level tests ``pool_idle`` for the idle queue and ``ring_size`` for
       the ring size.
   * - 10
     - The formal build has 2 pool banks and the ring takes at least one, so a
       pool bank released while another writer reaches into the next bank
       cannot occur in the proofs.
     - medium
     - The ring can be off, and the proofs run with the ring off and with a
       one-bank ring.
     - Cover ``ReleaseBesideWrite`` of the ``reach`` proof, ring off (see
       Buffer core proofs, Depth). Every proof also runs with a one-bank
       ring, whose one detour segment cannot reach this case.
   * - 11
     - A detour in a single pool bank takes one write a cycle, so two
       back-to-back long frames in it overflow a 512-word staging RAM.
     - high
     - Staging holds 1024 words per port. A pool segment holds 512 words
       per bank, as the fixed segment does, so at most 511 older writes wait
       ahead of a write on a pool bank, whether the segment has one bank or
       two. The pool segment was two banks in the first version and is one
       bank (G = 1) in this version.
     - Top-level tests ``uniform90`` (no loss with the pool enabled),
       ``hotspot4`` and ``hotspot8`` (pool on and off).
   * - 12
     - A ring of N/2 banks is nearly all taken by the read rotation, so ring
       writes starve at line-rate broadcast.
     - medium
     - The ring holds N banks by default, and N/2 remains a setting with its
       limit stated.
     - Top-level tests ``ring_broadcast`` (R = N) and ``ring_broadcast_half``
       (R = N/2), 200,000 cycles each.

Second review of the first plan
-------------------------------

A second reading of the first plan and the requirements found five more cases.
Each held for the plan as it then stood.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - A cut-through frame is still being read when short frames from other
       ports fill its scheduled queue behind it. Room counted from the oldest
       unread word lets a new frame take the first words of the segment, and
       the old frame's header rewrite then lands on the new frame's header.
     - high
     - The release position of a queue is the header of the frame being
       read, and it passes a scheduled frame only after the frame's final
       header has been written.
     - Top-level test ``review`` (case f), Murphi counterexample C2.
   * - 14
     - A legal 1522-byte best-effort frame is longer than every open window of
       its port's gate list. The guard band refuses it forever, the port's
       best-effort queue stops, and a multicast reference at its head would
       stop the ring.
     - high
     - The gate holds each list's longest best-effort window, and the egress
       drops and counts a head frame that can never fit (finding 20 sets the
       margin).
     - Gate unit test, top-level test ``gate_too_long``.
   * - 15
     - Four ports send 1000-byte scheduled frames to one output at once. All
       are accepted, but the youngest writer falls about 225 words behind,
       which a short cut-through FIFO cannot hold, and ingress may not stall.
     - high
     - Each port's cut-through FIFO holds 512 words, one maximum frame, and
       a frame that still overflows it is truncated and marked errored.
     - Top-level test ``review`` (case e).
   * - 16
     - The active list keeps best effort open while a waiting list that
       starts open closes it 2 us after its handover. The guard band counted
       the handover as a close only when the new list starts closed, so a long
       frame could run into the new list's closed window.
     - high
     - While a list waits, the next close comes from the active list up to the
       handover and from the new list after it, and the handover itself counts
       when the new list starts closed.
     - Gate unit test, top-level test ``gate_handover``.
   * - 17
     - A best-effort queue at 68% of its fixed words and holding no pool
       segment gets a 1522-byte frame. It is below the threshold, so no
       segment is granted, and the frame does not fit in the fixed words left,
       so it is dropped while the whole pool is free.
     - high
     - A pool segment is also granted when the frame does not fit in the free
       words of the place it would otherwise go, including the return point.
     - Top-level test ``pool_threshold``.

Findings on the changed plan
----------------------------

The second review covered the changes made while the units were designed: the
larger cut-through FIFO, the release position, the cut-through start rule, the
egress start of best effort, and the gate's guard band and shadow lists.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - Four ports send 1000-byte scheduled frames to one output at once. The
       youngest writer falls about 225 words behind, so its header rewrite
       lands about 300 cycles after its last beat, and the port's next
       scheduled frame, one gap later, was dropped because a port has one
       scheduled write context.
     - high
     - The next frame waits in the 512-word cut-through FIFO and is reserved
       in the cycle after the previous frame's header rewrite.
     - Ingress unit test (waiting frame), top-level test ``review``
       (case e).
   * - 19
     - A scheduled frame read into the egress FIFO while its gate is closed
       holds best effort back for the whole closed time, so the port's
       best-effort queue fills.
     - high
     - The egress reads a scheduled frame only while its gate is open. A frame
       pre-read for a cut-through start whose gate is closed at the start
       decision is put back and read again when the gate opens.
     - Egress unit test (put-back case), top-level test ``latency_gated``.
   * - 20
     - A best-effort frame whose wire time is within one cycle's advance of
       the longest window may never fit, because the gate time moves in steps
       of about 15.6 ns, and is never dropped either. The port hangs.
     - high
     - A frame is dropped as too long when its wire time exceeds the longest
       window less 18 ns.
     - Gate unit test, top-level test ``gate_too_long``.
   * - 21
     - A list committed with its base 1 ns after the time input closes best
       effort at the handover, while a long frame judged against the active
       list alone is still on the wire.
     - high
     - A commit is refused unless its base is at least 25,000 ns after the
       time input, two maximum wire times plus margin.
     - Gate unit test, top-level test ``gate_commit``.
   * - 22
     - Steps exactly 64 cycles apart, which the step rule allows, keep a
       commit waiting for a cycle without a step in flight, so APB hangs.
     - high
     - The commit no longer waits for steps in flight.
     - Gate unit test.
   * - 23
     - A list committed far in the future blocks the shadow list until its
       handover.
     - medium
     - CONTROL gains a CANCEL bit that withdraws a pending list.
     - Gate unit test, top-level test ``gate_cancel``.
   * - 24
     - A best-effort frame queried in the two cycles after the previous
       frame's start is judged without that frame on the wire and can overlap
       a close.
     - medium
     - The egress makes no best-effort query in the two cycles after a frame
       start, and a cut-through frame reports its reserved length.
     - Egress unit test.
   * - 25
     - Sixteen staging descriptors cover fewer minimum-size frames than the
       longest copy-out stall, so staging drops frames with half of its RAM
       free.
     - medium
     - Staging keeps 64 descriptors in a one-port 64 x 64 RAM.
     - Ingress unit test (64 minimum frames with the copy-out stalled).
   * - 26
     - An underrun defined as "no beat when the MAC asks" counts every
       cut-through frame sent to a MAC that pulls faster than line rate.
     - medium
     - Underrun is defined at the port: beat k of a frame is due 2.048 k
       cycles after its first beat.
     - Egress unit test, top-level tests with a line-rate MAC.
   * - 27
     - A frame on the wire when a step reaches the gate can end inside a
       window that the step made closed.
     - medium
     - Overlap is judged in the timeline in force when the frame started.
     - Gate section of the specification, ``gate_schedule``.
   * - 28
     - The time input advances 15.640625 ns a cycle (+0.1%). A 1522-byte frame
       that the guard band admits exactly W = 12,336 ns before a close is still
       on the wire about 12 ns after the close in gate time, and a frame
       chained behind others ends later still.
     - high
     - The guard band also counts the busy wire at line rate in block-clock
       time, scaled by 4097/4096, and judges a frame by its wire time plus
       32 ns. No best-effort frame overlaps a close while the time input runs
       up to 244 ppm fast. At +0.1% a frame on an idle wire ends at least 3 ns
       before the close, and one chained behind a long frame can still end up
       to about 6 ns after it.
     - Gate unit test (+200, -200 and +244 ppm, frames at the limit on an idle
       wire, chained and taken a cycle late), top-level tests ``gate_rate``
       and ``gate_rate.small`` (best-effort frames judged on the MAC's wire
       at +244 ppm, at the slowest ordinary advance, and at rates wandering
       between them across steps).

Findings on pool segments and the ring plan
-------------------------------------------

The third review covered pool segments and detours as specified, with the
release of a segment at the release position rather than at the read
pointer, and the plan of the multicast ring, which is not in this version.
The pool's placement and release rules held in every case worked through:
a put-back or a too-long drop of a frame that spans two segments, two frames
crossing segment ends back to back, the fixed words released with two detour
records, a release and a grant in one cycle, a reader waiting at an open
continuation, and the threshold with several segments held. The ring rows
changed its plan before it was built.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - The hot-spot workload at 100% input load adds 11,146 words to the hot
       queue in a 5,000-cycle period at bias 8 (5,782 at bias 4), and a queue
       that has been hot drains at only 0.149 words a cycle afterwards, so the
       backlogs of several queues fill the pool and it stays full. A
       frame-level estimate gives loss with the pool against loss without it
       of 0.46 at bias 4 and 0.58 at bias 8 with every pool bank in
       segments, and an ideal fully shared buffer of the same size reaches
       only 0.55 at bias 8.
     - high
     - Pool segments of one bank (G = 1) and eight detour records per queue.
       A queue below its threshold goes back to its fixed segment at each
       segment end and takes a new record at its next detour, so one-bank
       segments use records twice as fast, and four records ran out under
       this workload. A record takes 35 bits in the large build, 4,480
       flops for the 16 queues. The leave points of valid records are
       distinct, so the egress selects the matching record with an and-or
       rather than a priority chain. The rest of the limit is the total
       storage. The
       hot-spot tests measure the ratio on the large build with every pool
       bank in segments.
     - Top-level tests ``hotspot4`` and ``hotspot8`` (measured figures in the
       README).
   * - 30
     - A ring size change takes effect in the cycle in which a reservation
       decision grants one of the segments the new size claims, or allocates
       a descriptor and ring words under the old striping.
     - high
     - A new ring size is taken only in a cycle in which the reservation
       pipeline holds no request, and the claimed segments are checked after
       that cycle's grant.
     - Top-level tests ``ring_size`` (40 size writes under unicast traffic) and
       ``ring_resize`` (size changes between multicast bursts), and the reserve
       unit test (size handshake checked every cycle).
   * - 31
     - An egress that declines a ring slot because its buffer is full waits
       16 cycles for the bank to come round again at R = N and at R = N/2,
       while the MAC takes 7.8 words, so an 8-word egress buffer underruns on
       a 382-word ring frame in every start phase.
     - high
     - Ring reads get a buffer of at least ceil(N x 125 / 256) words plus the
       read latency and the start lead (16 words in the large build).
     - Top-level tests ``ring_broadcast`` and ``ring_broadcast_half`` (no
       underrun), egress unit test (ring stream at both ring sizes).
   * - 32
     - With one pending reference per queue and the ingress writing references
       one a cycle, broadcasts are reserved at most once every 18 cycles for
       the whole switch, below three line-rate sources of minimum frames.
     - medium
     - The reserve writes reference words itself from the decision, outside
       the ingress write slot.
     - Reserve and bank array unit tests (reference writes beside ingress
       writes), top-level tests ``ring_broadcast`` and ``ring_review5``.
   * - 33
     - Descriptors are freed oldest first and number 32, so one destination
       with a long closed best-effort window or a cleared EGRESS_EN stops
       multicast on every port within about 1,400 cycles.
     - medium
     - A reference is accepted only when its destination is enabled and below
       an occupancy limit, and the descriptor table is sized to the ring in
       minimum frames (512).
     - Top-level tests ``ring_dest_drop`` (disabled egress, occupancy limit) and
       ``ring_desc``. In both product builds the ring runs out of room before
       it runs out of descriptors, so descriptor exhaustion is reached only in
       the reserve unit test.
   * - 34
     - A one-word reference that ends exactly at a pool segment's end leaves
       the continuation open, and every later reference to that queue is
       refused until the queue idles.
     - low
     - A reference may set the continuation to the return point, which takes
       no pool segment.
     - One directed case in the reserve unit test. Top-level test
       ``ring_detour`` (references in a queue that follows detours).

The review also found the timing of the reservation pipeline stated
differently in the protocol model and in the specification. The
specification now states it once: a request is in the pipeline from the
cycle after its acknowledgement to the cycle of its decision, two cycles
after the acknowledgement, and the idle-queue return is held off for that
whole time (counterexample C7, test ``pool_c7``).

Findings on four detour records and the guard band trim
-------------------------------------------------------

The fourth review covered two changes to the specification. A best-effort
queue now keeps up to four detour records instead of two, and the guard band
lowers its wire counts at the last beat of a cut-through frame by the reserved
bytes the frame did not send.

The placement, release and egress rules held with four records in every case
worked through: all four records in use and a frame larger than the fixed free
words (dropped as be_full), a record retired in the cycle a new detour is
decided, the fixed words released while the release position is in the oldest
of four detours, the egress leaving the fixed segment at each leave point after
a put-back or a too-long drop, and the idle-queue return. A queue can be idle
with only one record left, because the last segment of every older detour is
released, and its record retired, as the release position leaves it. A record
takes 34 bits in the large build (leave vpos, segment, return count and a valid
bit), 2,176 flops for the 16 best-effort queues. The egress compares its read
position with four 17-bit leave points, which is short against the 15.625 ns
cycle.

The trim held for a frame truncated at its reservation (nothing to trim) or by
a full cut-through FIFO, an errored frame already on the wire, a frame skipped
or put back before its start (no start and no trim), a trim in a step cycle or
after a step, and a trim while gating is disabled. On one egress stream the
last beat of a frame always precedes the first beat of the next, so a trim
and a start cannot meet, and a trim removes only bytes that do not reach the
wire.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 35
     - A queue has every detour record in use, and its oldest record is
       retired in the cycle in which a new detour of the queue is decided and
       takes that record. The Murphi message model allows at most two records
       and has two pool segments, and the formal build has two pool segments,
       each record holding at least one. No model or proof can therefore reach
       a third record, the refusal with every record in use or the reuse of a
       record in its retire cycle.
     - medium
     - The message model is also run with a record limit below its segment
       count (one record with two segments), so that the refusal and the
       reuse are explored at the smallest size. A directed pool test holds
       every record, retires one in the cycle of a new detour and has the
       egress follow every leave point.
     - ``unit_reserve`` (every record in use before a refusal). The rest is
       not fixed in this version.
   * - 36
     - The time input shows 10 s during reset and restarts from 0 when reset
       ends in cycle c0. A 64-byte frame of a stream whose maximum is 1,522
       bytes starts cut-through with L = 1,524 bytes, and the MAC takes its
       last beat in cycle c0 + 64, the first cycle with a valid gate time. The
       trim sets F to max(Tg(c0 + 63), F - 11,680 ns), and Tg(c0 + 63) is the
       time input of cycle c0 - 1, which the specification says is not seen.
       F stands 10 s ahead of the gate time, so once a list with a
       best-effort close is active no query fits while ``be_never_fits`` stays
       0, and the port's best effort is held for 10 s (for good when the time
       input held a time of day).
     - high
     - A trim in a cycle whose previous cycle had no valid gate time leaves F
       as it is, as the step rule already does. F is still 0 then, because no
       start has been counted. The specification now states this. The guard
       band keeps F as a busy time after the previous gate time, which is 0
       from reset until the first valid gate time, so its RTL already behaved
       this way.
     - No test drives a trim in the first cycle with a valid gate time.
   * - 37
     - A port sends back-to-back frames for 60 s with gating disabled while
       the time input runs 200 ppm slow, inside the range that Frames on the
       wire covers. Every start adds W(L) to F, the gate time advances 0.9998
       W(L) over the same frame and the wire is never idle, so R stays bounded
       but F ends 12 ms ahead of the wire (6.2 s at an advance of 14.0 ns a
       cycle). When ENABLE is then set under a list that closes best effort
       every 100 us, no best-effort frame fits for about 12 ms and the port's
       best-effort queue fills and drops frames.
     - medium
     - In every cycle with a valid gate time, F is limited to Tg(y) + R(y + 1)
       + 17 ns, so a slow time input cannot carry F ahead of the line-rate
       count. At the nominal rate the limit is not reached.
     - Fixed (Guard band). Under the limit F never exceeds the line-rate
       term of the judgement, so the guard band keeps no F of its own, and a
       slow time input only makes the judgement late by at most 10.4% of R
       and 17 ns. The wire the limit must satisfy is the one of Frames on the
       wire, frames at line rate in block time. The gate-time busy count of
       the top-level gate checker followed the old F and no longer delays a
       frame there, and frames queued behind another are judged on the MAC's
       line records. Unit test of the gate (2,000,000 back-to-back 64-byte
       frames at an advance of 14.0 ns with gating disabled, then best effort
       resumes within one frame time of each of four openings). Top-level
       test ``gate_slow`` (200 frames of 1,522 bytes in the same shape, three
       openings), which passes on both builds (best effort resumed at
       most 12 ns after an opening). ``gate_rate`` and ``gate_schedule`` have
       not yet completed on this version.

Findings on ring segments lent to the pool
------------------------------------------

The fifth review covered a change to the ring plan. The segments that the ring
claims are granted to best-effort queues while no descriptor is in use, after
every other segment, and a multicast frame is dropped as ring_drop while a
queue holds one of them.

The interlock held in every case worked through cycle by cycle. A claimed
segment granted in cycle y refuses a multicast frame decided in y + 1, because
the grant is in the pool state that the decision reads. A descriptor allocated
in y keeps the claimed segments from a continuation decided in y + 1. A
decision in the cycle in which the last descriptor is freed, or in which a lent
segment is released by its reader or by the idle-queue return, is safe whichever
way it counts them, because every read and write of that ring frame or segment
has been issued by then. A ``RING_CFG`` write is decided only with the pipeline
empty, so it sees a grant of the cycle before. Detour records and continuations
into a lent segment follow the ordinary rules. An egress cannot still be
reading a lent segment when the ring takes its next frame, because the segment
is released only after the release position has passed its last word. Reset
clears every owner and descriptor. The hot-spot workload, which is unicast,
sees the 32 segments of a ring that is off.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 38
     - With the ring empty and segments 0 to 23 held, queue 5 has 800 fixed
       and 1,024 pool words unread when a 382-word frame puts 300 words past
       the end of segment 23. They take claimed segment 24, where the unchanged
       plan drops the frame as pool_full because only 224 fixed words are
       free. The queue fills segment 24 behind the older words, so the
       segment is released after 2,848 words at line rate, at least 5,833
       cycles. A line-rate broadcast source loses all 135 of its minimum
       frames in that time as ring_drop, for one unicast frame saved. While
       the load needs more than 24 segments, the next grant above segment 23
       lends a claimed segment again soon after the last one is released, so
       multicast loses nearly every frame for as long as the load lasts. When
       one queue holds every segment, its last lent segment is released after
       33,792 words, about 69,200 cycles or 1,609 minimum frames per source.
     - medium
     - A multicast frame refused while a claimed segment is lent stops further
       lending until the ring allocates its next descriptor, so multicast waits
       only for the segments already lent. The specification states the
       refusal and its bound.
     - Fixed (Ring banks). Pool unit test (lending stopped by a refused ring
       frame). Top-level test ``ring_lend`` checks the stop on the large and
       small builds.
   * - 39
     - ``EGRESS_EN`` bit 9 is cleared while unicast traffic to port 9
       continues. Its best-effort queue reads nothing, stays above its
       threshold and takes segments until it holds a lent one, within about
       60,000 cycles at 90% uniform load. From then on every multicast frame
       on every port is dropped as ring_drop until bit 9 is set again and the
       queue has drained past the segment. In the unchanged plan the same
       case costs multicast only the copies for port 9, counted as mc_drop,
       because a disabled destination accepts no reference (finding 33) and
       the ring keeps its banks. A MAC that holds tready low, or a
       best-effort gate that is closed for most of its cycle, stretches the
       hold the same way.
     - medium
     - A claimed segment is granted only to a queue whose egress is enabled,
       as a reference is accepted only by an enabled destination. A queue
       whose egress is disabled after the grant, a MAC stall or a long closed
       window then blocks the ring as a queued reference already does, and the
       specification states it.
     - Fixed (Ring banks). Reserve unit test (no claimed segment for a queue
       whose egress is disabled). Top-level test ``ring_lend`` checks it on
       the large and small builds.
   * - 40
     - The specification read with the plan gives two outcomes in four
       places. With R = N, the ring empty and segment 31 lent, a
       ``RING_CFG`` write of SIZE 1 is taken under the specification's rule
       (every claimed segment in the ring or held by no queue) and refused
       with PSLVERR under the plan's (held by no queue), while
       ``RING_STATUS.CHANGE`` reads 1 under both. ``POOL_STATUS.IN_USE``
       leaves out the ring's segments, so a lent segment may or may not
       count, and ``POOL_WATERMARK`` peaks at 24 or 32.
       An egress reads a ring bank only when the rotation offers it, which
       would let a queue read a lent segment at 2 words in 16 cycles, about a
       quarter of line rate. The same-cycle outcomes give no rule for a unicast
       decision in the cycle in which the last descriptor is freed, or for a
       multicast decision in the cycle in which a lent segment is released,
       which the reserve unit test's cycle model needs.
     - low
     - The size change is taken, because the ring room rule keeps ring frames
       out until the lent segment is released. Lent segments count in
       ``IN_USE``, and the rotation applies to ring frames alone. Both
       same-cycle decisions use the state before the release, as a multicast
       decision already does for a ring release. A new ``RING_STATUS`` bit
       shows a lent segment, because EMPTY and CHANGE both read 1 while
       multicast frames are refused.
     - Fixed (Ring banks, Ring size, Registers, Same-cycle outcomes). Reserve
       unit test (both same-cycle decisions), header check (``LENT``).
   * - 41
     - A unicast decision in cycle y grants claimed segment 24, and a
       multicast decision in y + 1 must refuse its frame. A multicast decision
       in y allocates a descriptor, and a continuation decided in y + 1 must
       skip the claimed segments. No model or proof reaches either pair. The
       formal core sets the ring off after reset and its one-bank ring is not
       run, the pipeline model has a descriptor but no claimed segment, and
       the message model keeps its ring segment apart from its two pool
       segments. The plan's change to the formal property is therefore
       vacuous, and its new assertions run only in simulation, where no test
       of the test plan places the two decisions in adjacent cycles.
     - medium
     - The pipeline model lets its ring claim one of its two pool segments with
       lending on and checks that a ring frame and a queue never share it. The
       one-bank ring configuration of the formal build is run. A directed
       top-level test sweeps a broadcast request across the cycle of a
       claimed-segment grant and across the cycle in which the last descriptor
       is freed.
     - Formal ``lend_ring1`` reaches both pairs in step 12 with the one-bank
       ring, and ``segs_bmc_ring1`` (15) and ``ring_bmc_ring1`` (16) hold
       ``GrantOutsideRing`` and ``RingAllocNoLent`` on the lending RTL (see
       Buffer core proofs, Lending of the ring segments). The reserve unit
       test decides a broadcast in the cycles around a claimed-segment grant.
       The pipeline model was not extended.

Findings on one-bank pool segments and eight detour records
-----------------------------------------------------------

The sixth review covered pool segments of one bank (64 segments of 512 words
in the large build, 32 in the small build) with the capacity
``SegWords + h * PoolSegWords``, the ring claiming R one-bank segments, and
eight detour records per best-effort queue.

The rules held in every case worked through. A write in a one-bank segment
waits for at most 511 older writes and 511 reads of its bank, and a pending
reference in that bank waits no longer. The egress and the writers share a
bank only while U is below 512 words, and a queue in a pool segment is then
below its threshold (C is at least 1,536 words) with more than 512 fixed free
words, so it returns to its fixed segment at the segment end. The sharing
therefore lasts at most one segment, about 1,000 cycles behind a line-rate
reader, and the staging RAM holds the waiting 382-word frame and the 488
words that arrive meanwhile. A 382-word frame placed at any offset from 131
to 511 crosses into its continuation, and a put-back or a too-long drop
resumes in the right segment, because the release position stays at the header until
the frame has been read. A segment released in cycle y and granted in y + 1
has had its last read issued before the release. With R = N the ring claims
segments 48 to 63, the same banks 112 to 127 as before, and size changes
between N and N/2 with a segment lent in 48 to 55 or in 56 to 63 follow the
Ring size rules. ``POOL_STATUS`` and ``POOL_WATERMARK`` reach 64 in their
7-bit fields. The largest capacity is still 33,792 words (1,024 + 64 x 512),
so ``1024 * U`` and ``T * C`` stay within 26 bits, and at h = 64 no grant is
possible and no drop cause depends on the threshold. The leave points of
eight records lie at most 33,792 words ahead of the release position, less
than half the vpos range (17,408 of 2\ :sup:`16` in the small build), so the
egress compares them correctly.

The hot-spot budget was recomputed with ``ideal_buffer.py`` and eight
records on traces drawn from the hot-spot workload (eight seeds, not the test
seeds). The specification's rules with ideal timing give a ratio of 0.443 to
0.471 at bias 8 (0.491 to 0.524 with four records) and 0.28 to 0.33 at
bias 4. Ten traces of 90% uniform load lose no frame. The margin at bias 8 is
about the 0.7 to 1.5 points of extra loss that the RTL showed against the
ideal replay, so only the hot-spot tests can settle the target.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 42
     - A queue in its fixed segment has four detour records in use, 200
       fixed free words and segment 10 free, and is given a 300-word frame.
       The specification still limits a queue to four records, so the frame
       cannot detour, does not fit in the fixed segment and is dropped as
       be_full, while the changed design detours it to segment 10. A hand
       calculation from the specification fails on a correct block. The
       record count of the formal build is not stated, the protocol model
       document still calls the design's limit four, and the fourth review's
       record of 34 bits is now 35 (the segment number has six bits), 4,480
       flops for the 16 queues.
     - low
     - Placement states the record limit once for each build (eight in the
       product builds, four in the formal build), and the hot-spot document
       follows it. The protocol model document describes its own models,
       which keep two records.
     - Fixed (Placement). ``unit_reserve`` fills all eight records of a
       queue (all_records).
   * - 43
     - Software that sizes pool segments from ``BUILD`` reads 0x00020710
       (F = 2) and ID 0x4D544D01 from both versions, so it cannot tell that a
       segment is now 512 words. With 38 segments held it reports 38,912 pool
       words, more than the 32,768 in the pool, while the block holds 19,456.
     - low
     - ``BUILD`` gains a field for the banks per pool segment (G in bits
       [31:24]).
     - Fixed (Registers, G = 1 in both product builds). ``unit_regs`` and
       the top-level test ``registers`` read ``BUILD`` against PoolSegWords /
       BankWords of the package, and the header check compares
       ``MTM_BUILD_POOL_SEG_MASK`` with the table.
   * - 44
     - The hot-spot measurement takes the pool words held as ``POOL_STATUS``
       x 1,024 and counts samples with all 32 segments held. With one-bank
       segments 38 segments held read as 38,912 words, twice the storage, and
       a sample with 32 of 64 segments held counts as a full pool.
     - low
     - The measurement scales ``POOL_STATUS`` by PoolSegWords and compares
       it with the number of pool segments of the build. The hot-spot
       document is brought up to date with the new results.
     - Fixed. The hot-spot test reads the seven-bit field and scales it by
       PoolSegWords. ``make hotspot BIAS=8 SEEDS=1`` (hotspot8) shows a mean
       of 32,569 pool words held at the pool_full drops, of the 32,768 in the
       pool, and all 64 segments held at 664 of the 974 drops.

Changes to the guard band after the reviews
-------------------------------------------

The change below was made after the sixth review of the guard band. The
seventh review (below) covers it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Change
     - Reason
     - Covered by
   * - The gate registers ``tx_start_i`` at its input. The guard band adds a
       start or a trim to R a cycle later and judges a query with the count
       already updated by it, so ``be_fits`` is unchanged.
     - The path from ``tx_start_i`` through the line-rate count missed
       setup after global routing in the unit layout of ``mtm_gate`` (Layout,
       state of the unit runs).
     - ``unit_gate`` checks ``be_fits`` in every cycle against the
       specification's counts, with starts two cycles before a query. The
       worst setup slack of the gate alone after synthesis went from
       2.629 ns (input ``tx_start_i`` into the guard's wire counts) to
       3.218 ns (registered start into the guard's slack), and to 3.301 ns
       (list check, outside the guard) once the guard kept no F (unit timing
       of ``make synth``).

Findings on the guard band, scheduled start, counter and version changes
------------------------------------------------------------------------

The seventh review covered four changes: the guard band with ``tx_start_i``
registered and without F, the scheduled start at max(R + 10, E + 8) with a
frame waiting from R + 2, reservation outcomes counted from the responses of
the reserve with a backlog of two bits, and the G field of ``BUILD`` with the
``VERSION`` register.

Three of the changes held in every case worked through. The limit keeps F at
or below the third term of the judgement in every cycle, steps and trims
included, so dropping F changes no answer. At the fastest covered advance a
64-byte frame queued behind a 1,522-byte frame, with the close at its judged
end, still ends about 16 ns before the close. At the slowest advance the
judgement is late by at most 1,303 ns and never early. The registered start
and trim move the count by one cycle only, and the egress asks nothing in the
two cycles after a start. A port gives at most two events to frame_in or
sched_full in one cycle, but each frame gives one event and a port takes at
most one frame a cycle, so two events cannot repeat every cycle and the
backlog stays at one or below. ``BUILD`` reads 0x01020710 on the large build
and 0x01020608 on the small build, ``VERSION`` reads 0x00000100 on both, and
an earlier block answers 0x002C with PSLVERR. The start rule fails as below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 45
     - The MAC of a scheduled port sends an 8-byte preamble from the cycle in
       which it takes a first beat and takes every later beat in the cycle in
       which its first byte goes on the line, which the specification allows
       (it may stall). A stream with a maximum length of 1,522 bytes sends
       1,522-byte frames back to back at line rate with its gate open. The
       first frame arrives in cycle 0, starts in cycle 11, and its last beat
       is taken in cycle 793 (11 + 4.096 + 380 x 2.048). The second arrives
       789.5 cycles later, in cycle 789 or 790, and starts at
       max(R + 10, E + 8) = 801, so its latency is 11 or 12 cycles by arrival
       phase. Each later frame starts 790 cycles after the one before, half a
       cycle more than its wire time, so the latency grows by about 0.5
       cycles a frame and the port falls below line rate. Once the lag passes
       about 780 cycles (some 1,570 frames) a new frame finds two reserved
       frames of 382 words in its 1,024-word queue and is dropped as
       sched_full. With 1,521-byte frames the second frame already sees 12 or
       13 cycles. The testbench MAC takes the first beat when it is offered
       and then one beat every 32 ns, which keeps E at or below R in this
       stream, so ``latency`` cannot show the fault.
     - high
     - When the last beat of a frame is first presented, in cycle P, the
       egress cuts its FIFO back behind that beat, which puts back any
       best-effort words read ahead, and reads the next scheduled header
       behind it. The 8 cycles then count from P, and a scheduled frame starts
       in the first cycle s at or after max(R + 10, P + 8, E + 1) with its gate
       open from s - 8 to s - 1, so the start no longer waits for the MAC to
       take the last beat. Scheduled frames states the MAC timing on which
       the 11 cycles rely.
     - The E + 8 rule is withdrawn, together with the register on the
       scheduled reservation pointer, and a scheduled frame starts by
       max(R + 10, g + 8) with its egress idle in the cycle before, as before
       the rule. In this case the second frame then starts at R + 10, because
       E + 1 = 794 is earlier. The put-back case keeps the 16-cycle allowance
       of Scheduled frames. Open: the top-level test ``latency`` with such a
       MAC and 1,521- and 1,522-byte frames back to back, which must show
       11 cycles for every frame and no sched_full drop, has not been
       written.

Findings on the due rule after a MAC stall and same-cycle scheduled room
------------------------------------------------------------------------

The eighth review covered two changes: a due count of Underrun that restarts
when the MAC takes a beat it had held, and same-cycle scheduled reservations
checked against the room left by the accepted earlier requests of the cycle.
It worked the ring budgets through a cycle model of the due count, the ring
offers, a 16-word buffer and three cycles of read latency. After a stall
that fills the buffer, the restarting take comes at least 17 beats after the
declined offer, so the next beat is due no earlier than the first cycle in
which its word can be presented, at R = N and R = N/2 on both builds. A line-rate
scheduled writer that loses at most one write a word was flagged exactly as
behind an always-ready MAC in 20,000 random MAC patterns. Sixteen same-cycle
requests with refusals (room 424, sizes 382, 382, then 17-word frames) placed
ports 0, 2 and 3 at the reservation position plus 0, 382 and 399, with no
overfill and with frames from one port kept in order. The review also read a
heading without its section, which came from the excerpt it was given and is
not a fault of the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 46
     - A scheduled frame passes the start check, then its writer slows to
       one word every 3 cycles, so beat k is presented from s + 3k. The MAC
       takes beats only in even cycles, which is faster than line rate. Beat
       1 is presented in s + 3, held one cycle and taken in s + 4, which
       restarts the count, so beat 2 is due by s + 7 and presented in s + 6.
       The pattern repeats, nothing is flagged, and the frame leaves at two
       thirds of line rate without an errored mark. A writer at 2.2 cycles a
       word, a MAC that drops ``m_axis_tready_i`` one cycle in three and a
       MAC that paces at line rate hide the underrun in the same way.
     - high
     - The review proposed restarting only after a hold that found the
       read-ahead buffer full. That state is not visible at the ports, so
       the count restarts instead at the take of a beat that was held for
       two cycles or more, which a testbench can apply exactly. A beat held
       two cycles was presented two cycles before its take, so the egress was
       ahead of the MAC, and a MAC that holds every beat two cycles is slower
       than line rate.
     - Unit testbench ``unit_egress`` (a writer at 3 and at 2.2 cycles a word
       behind a MAC that takes in even cycles only, one that drops
       ``m_axis_tready_i`` one cycle in three and one that paces at line
       rate, each sent errored with one underrun count, and a fast MAC that
       holds a beat two cycles behind a line-rate writer, not counted), and
       the hand-worked traces of the model's due count in ``underrun_rule``.
   * - 47
     - Each scheduled request now waits for the decisions of every lower
       port of its cycle for its queue, a chain of up to 16
       compare-and-subtract steps per queue in one 15.625 ns cycle, beside
       the room and the position adds.
     - medium
     - Ports are taken in three groups (5, 5 and 6 in the large build). Each
       port and each queue carries only the reservation position of its
       queue from one group to the next and compares it with a limit per
       accept pattern of the members ahead, taken from the inputs alone. The
       new pointer of a queue comes from the last group's selection.
     - ``make synth``: +0.677 ns of worst slack for the whole build at the
       slow corner before placement, from an ingress request register into
       ``mtm_reserve``, below the 3.125 ns margin (known issues).
       ``unit_reserve`` compares 20,000 random cycles of the unit with a
       greedy fit in port order.
   * - 48
     - Ten words are free in a scheduled queue, its egress passes a 100-word
       frame in cycle c, and a 50-word request is decided in cycle c. Whether
       the request fits depends on which release position the room uses, and
       the specification did not say.
     - low
     - Reservation order states the release position that the room uses.
     - Open: no test yet decides a request in a cycle in which the release
       position of its queue moves.
   * - 49
     - A frame that must wait behind its port's previous scheduled frame is
       not a request of its arrival cycle, and a literal reading of the new
       rule drops it.
     - low
     - Reservation order states that such a frame takes its place in the
       order of the cycle in which it is reserved.
     - Top-level tests ``latency`` and ``latency_gated`` (frames back to back
       from one port, none dropped).

Findings on the later-of-two due count and the ring read room
-------------------------------------------------------------

The ninth review covered three changes: a due-count restart that keeps the
later of the running count and the count from the take, ring reads that wait
for buffer room like other reads, and a scheduled latency of 12 cycles that
was considered for the reservation and not adopted. It searched every
``m_axis_tready_i`` pattern and start phase of one egress reading a long ring
frame, with the offer rotation, aligned and unaligned starts, a 16-word buffer
and 3 to 5 cycles from read issue to presented beat, at R = N and R = N/2 on
both builds. No pattern gave an underrun. The smallest margin was 6 cycles at
R = N/2 and 9 at R = N at the frame start, and 7 and 10 after a stall. The
search found underruns when the buffer was shrunk to 8 words. A line-rate
scheduled writer that loses up to two writes presents every beat by its due
cycle after any stall. A restart only makes beats due later, so it adds no
mark. The 17-word bound, the pace of 125/256 of a beat a cycle and the
descriptor counts were recomputed and hold.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 50
     - Without the same-cycle room of ring reads, the text no longer said
       when a word leaves the read-ahead buffer. A ring frame of 17 data
       words whose last offer is declined while the MAC holds the first beat
       clears its descriptor bit either 2 or 17 cycles after the first beat
       moves on, depending on the reading, which decides a later multicast
       frame's ring_drop.
     - medium
     - Read-ahead of a stalled MAC states that a word counts up to and
       including the cycle it moves to the output register, so its room can
       be used from the next cycle, and that a ring offer of a cycle in which
       the MAC takes a beat from a full buffer is declined.
     - Top-level tests ``ring_readahead``, ``stall_ring`` at R = N and
       R = N/2 and ``stall_unicast``, both builds; ``unit_egress``.
   * - 51
     - The cycle in which a scheduled data word is written after its ingress
       beat, and the read-to-beat latency, are not given. For a writer close
       to line rate (a 64-byte frame with a 3-cycle gap before beat 8) the
       underrun mark depends on them.
     - medium
     - None in this version. The word path is not specified as a rule.
     - Open.
   * - 52
     - A scheduled frame behind a best-effort frame read ahead can start up
       to 16 cycles late, which the latency requirement does not allow. A
       12-cycle latency would leave no cycle for a put-back.
     - medium
     - None. The scheduled reservation now takes a stage and the latency
       is 12 cycles, so a put-back has no cycle left (finding 63). The
       put-back allowance is unchanged.
     - Listed in the known issues.
   * - 53
     - The restart can be read as keeping the smaller count before or after
       the cycle's own step. Before the step, every two-cycle hold loses one
       cycle of the count, and a writer at 2.08 cycles a word behind a MAC
       that holds 11 beats for two cycles is never marked.
     - low
     - Underrun gives the rule per beat (the later of the two due cycles).
       The count after the cycle's step is compared with the count from the
       take, checked by the assertion ``a_restart_not_earlier``.
     - Top-level tests ``restart_lead``, ``restart_lead_random`` and the
       trace "restart below the count" of ``underrun_rule``.
   * - 54
     - A hold long enough to wrap the due count would keep a small wrapped
       value at the restart.
     - low
     - None needed: the due count stops at 511 beats, above the 381 beats of the
       longest frame, so it never wraps.
     - No test holds a beat past 511 due beats.
   * - 55
     - The cycle in which an underrun is counted is not in the table of
       count cycles, so a counter read between the missed beat and the last
       beat has no expected value.
     - low
     - None in this version.
     - Open.
   * - 56
     - Underrun said a slow egress is caught whatever the MAC does short of
       two-cycle holds, but a MAC that holds a beat two cycles whenever the
       next beat is nearly due hides a writer at 2.2 cycles a word.
     - low
     - Underrun notes that occasional two-cycle holds can hide a writer a
       few percent slower than line rate.
     - None, a limit of the rule.
   * - 57
     - "Has read at least 4 of its data words" in the ring start rule does
       not say whether the reads were issued or returned, which moves the
       first beat by up to 3 cycles at R = N/2.
     - low
     - None in this version.
     - Open.

Findings on the registered scheduled decision
---------------------------------------------

The tenth review covered the scheduled reservation taken off the request
cycle: the reserve registers the requests, their context-free flags and the
release positions of the request cycle R, decides them in R + 1 against the
reservation positions of R + 1, places the accepted frames at the end of
R + 1 and answers in R + 2. The ingress waits one more state for the answer,
and the egress is unchanged, so the first beat moves from R + 10 to R + 11.
The review worked cases by hand and in small cycle models of the ingress
write path, the start check and the counter backlog, without simulating the
RTL.

The decisions are the same as with the same-cycle fit in every case worked:
requests to one queue in consecutive cycles, a release position that moves
in R or R + 1, a vpos wrap, context-free flags, and a waiting frame promoted
after its predecessor's final header. The 10-cycle no-wait rule of Write
path, a line-rate writer that loses one or two writes, the underrun lead of a
line-rate writer, g + 8 against R + 11, the back-to-back stream of finding 45
and the occupancy of the cut-through FIFO's flop head hold as well.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 58
     - With the answer in R + 2 and the ingress unchanged otherwise, a
       refused 1-beat frame followed directly by the next frame flushes
       that frame's first word, which was pushed in c0 + 2. The writer then
       takes the following frame's first word as its last, and every later
       frame of the port stays one word out of step.
     - high
     - Scheduled beats pass one more register before the cut-through FIFO,
       so every scheduled word is pushed and written one cycle later and
       a refusal meets the same beats as before.
     - ``unit_ingress``: a refused 1-beat frame followed after 0 to 3 idle
       cycles by a 16-beat frame and a third frame, every word compared.
   * - 59
     - The decision age counts from R + 2, but without the extra stage a
       writer limited by arrivals writes each word from the second on in
       the same cycle as before. The start check then passed writers about
       1.5 words behind line rate, and a writer at one word every 4 cycles
       started in c0 + 12 and underran instead of being refused.
     - medium
     - The stage of finding 58. The count at each decision age equals the
       count of the previous version at every arrival phase.
     - ``unit_egress``: four frames at one word every 4 cycles with the gate
       open are refused, sent intact once complete and not marked.
   * - 60
     - Assertions of the reserve and the ingress, the formal build's
       ingress stand-in, the unit testbenches of the ingress, reserve and
       egress, the gate checker and the watermark test assumed an answer in
       R + 1 or a first beat in R + 10.
     - medium
     - Each follows the new timing. The top-level checks take the start
       rule from the reference model rather than from the package.
     - ``make test``, ``make formal``.
   * - 61
     - The count cycle of frame_in and sched_full of a scheduled
       reservation could be read as R + 1 or R + 2.
     - low
     - Write path states that the reservations of R are decided in R + 1,
       so Counters gives R + 2.
     - No counter read around a refused scheduled frame.
   * - 62
     - Best-effort frames did not say from which cycle a scheduled frame
       waits, which decides whether a best-effort query answered in R + 1
       is void.
     - low
     - A scheduled frame reserved in R waits from R + 2.
     - No test sweeps the query cycle around R.
   * - 63
     - The latency is now 12 cycles, the requirement's limit. A put-back of
       a best-effort frame read ahead (up to 16 cycles, finding 52) breaks
       the requirement by itself. The latency test keeps best-effort frames
       off the scheduled output, so it cannot show this.
     - medium
     - None in this version.
     - Listed in the known issues.
   * - 64
     - A queue compare of the frontier registered from ``dest_q`` would be
       stale for one cycle after a context is created for another
       destination, and the egress could read an unwritten word.
     - none
     - The compares are loaded from the destination being written at
       creation, and an assertion checks every registered compare against
       the live one in every cycle.
     - The frontier's assertion, in every test of the reserve.
   * - 65
     - A frame accepted in the cycle in which its port's waiting frame is
       promoted had its first word stored before the promoted frame's
       refusal, and the flush dropped it. The previous version had the same
       loss.
     - medium
     - The cut-through FIFO refills its head with the one stored word of the
       waiting frame at a flush. The assertion ``SchedKeepWaiting`` bounds it
       to one word.
     - ``unit_ingress``: the next frame arriving in the release cycle and in
       the 3 cycles after it.
