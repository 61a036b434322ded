Montuno-TM interface specification
===================================

Montuno-TM is the buffer manager and egress scheduler of an N-port 1 Gb/s
time-sensitive Ethernet switch. Frames arrive on N AXI4-Stream ingress ports,
are written once into a shared buffer of single-port SRAM banks and leave on N
AXI4-Stream egress ports. Every output port owns two queues, a scheduled queue
that forwards cut-through with a fixed latency and a best-effort queue that
stores whole frames. The MACs, the forwarding lookup and the time unit are
outside the block. Everything runs on one clock, ``clk_i``, at 64 MHz.

This document is the reference for everything seen at the ports and in the
registers. A verifier must be able to predict every outcome from it.

Builds
------

.. list-table::
   :header-rows: 1

   * - Build
     - Ports N
     - Banks
     - Fixed banks per queue (F)
     - Banks per pool segment (G)
     - Bank size
     - Define
   * - large
     - 16
     - 128
     - 2
     - 1
     - 512 x 32
     - (none)
   * - small
     - 8
     - 64
     - 2
     - 1
     - 512 x 32
     - ``MTM_BUILD_SMALL``
   * - formal
     - 2
     - 6
     - 1
     - 1
     - 8 x 32
     - ``MTM_BUILD_FORMAL``

The formal build holds the buffer core only and limits frames to 28 bytes, so
that a frame fits in one 8-word segment. The ingress frame checks below use the
product builds' limits of 64 and 1522 bytes.

Ports
-----

Per-port signals are packed arrays indexed by port, ``[N-1:0]``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 64 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset
   * - ``s_axis_tvalid_i``
     - in
     - N
     - ingress valid
   * - ``s_axis_tready_o``
     - out
     - N
     - ingress ready
   * - ``s_axis_tdata_i``
     - in
     - N x 32
     - ingress data, byte 0 of the beat in bits [7:0]
   * - ``s_axis_tkeep_i``
     - in
     - N x 4
     - ingress byte enables
   * - ``s_axis_tlast_i``
     - in
     - N
     - last beat of a frame
   * - ``s_axis_tuser_i``
     - in
     - N x (N + 8)
     - ingress side band, see below
   * - ``m_axis_tvalid_o``
     - out
     - N
     - egress valid
   * - ``m_axis_tready_i``
     - in
     - N
     - egress ready
   * - ``m_axis_tdata_o``
     - out
     - N x 32
     - egress data
   * - ``m_axis_tkeep_o``
     - out
     - N x 4
     - egress byte enables
   * - ``m_axis_tlast_o``
     - out
     - N
     - last beat of a frame
   * - ``m_axis_tuser_o``
     - out
     - N x 10
     - egress side band, see below
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error
   * - ``time_ns_i``
     - in
     - 64
     - time in nanoseconds, synchronous to ``clk_i``
   * - ``time_frac_i``
     - in
     - 8
     - fraction of a nanosecond in 1/256 ns

Ingress side band
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Sampled on
     - Meaning
   * - [N-1:0]
     - dest
     - first beat
     - destination port bitmap from the forwarding lookup
   * - [N]
     - cls
     - first beat
     - 1 scheduled, 0 best effort
   * - [N+6:N+1]
     - stream
     - first beat
     - stream index of a scheduled frame
   * - [N+7]
     - fcs_error
     - last beat
     - the MAC found a bad FCS

Egress side band
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [0]
     - errored
     - valid on the last beat: the frame must be sent with a bad FCS
   * - [9:1]
     - itime
     - the frame's ingress time field, the same on every beat

Frames on the streams
---------------------

A frame is a sequence of beats ending with ``tlast``. Every beat but the last
carries four bytes (``tkeep`` = 1111). The last beat carries one to four bytes
from bit 0 up (``tkeep`` = 0001, 0011, 0111 or 1111). Any other ``tkeep`` is a
bad-tkeep error. The frame length counts every byte of the frame including its
FCS, as the MAC delivers it, and four bytes for a beat with an illegal
``tkeep``. A frame shorter than 64 bytes is a runt, and a
frame longer than 1522 bytes is oversize.

The ingress never deasserts ``s_axis_tready_o`` outside reset and takes a
beat in every cycle offered, but its budgets assume a MAC that delivers at most
line rate on average (one word every 2.048 cycles). The egress
holds ``m_axis_tvalid_o`` and the beat stable until the MAC takes it. An
egress frame has the length and bytes of the ingress frame it came from, unless
it was truncated (see Errors).

The ingress time field (``itime``) is bits [14:6] of ``time_ns_i`` in the
cycle the frame's first ingress beat is accepted, in units of 64 ns. It wraps
every 32.768 us.

Queues and storage
------------------

Each output port p owns a best-effort queue (number p) and a scheduled queue
(number N + p). A queue is a circular sequence of 32-bit words in F fixed
banks, striped round-robin: word k of the fixed segment lies in bank
``queue * F + k mod F`` at row ``k div F`` modulo the bank size. The fixed
segment holds SegWords = F x 512 words (1024 with F = 2, and 8 in the formal
build). Every queue counts the words it has reserved in a
virtual position (vpos) modulo 2\ :sup:`17` in the large build, 2\ :sup:`16`
in the small build and 2\ :sup:`6` in the formal build.

Every stored frame starts with one header word followed by its data words.
Data word k (k from 1) holds frame bytes 4(k-1) to 4(k-1)+3, first byte in bits
[7:0].

.. list-table:: Header word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [10:0]
     - len_bytes
     - frame length in bytes (0 while the header is open)
   * - [19:11]
     - rsv_words
     - words reserved, header included
   * - [20]
     - open
     - the frame is still being written
   * - [21]
     - errored
     - the frame must leave marked errored
   * - [22]
     - mcref
     - the word is a multicast reference (see Multicast ring)
   * - [31:23]
     - itime
     - ingress time field

A best-effort frame of L bytes reserves exactly ceil(L/4) + 1 words. A
scheduled frame reserves ceil(M/4) + 1 words at its first beat, where M is its
stream's maximum length. Its header is written first with open set and
rewritten when the frame ends with the final length and errored flag. The
egress skips the reserved words that a shorter frame leaves unused.

The release position of a queue is the header of the frame its egress is
reading, or its read position between frames. The release position passes a
scheduled frame only after the frame's final header has been written, so a
header rewrite never lands on a newer frame. A scheduled queue has room for a
frame when the frame's reserved words fit between its reservation position
and its release position. A frame that does not fit is dropped and counted
(sched_full). Best-effort queues follow the rules of the next section.

Pool segments and detours
^^^^^^^^^^^^^^^^^^^^^^^^^

The banks above the fixed banks form the pool. They are grouped into pool
segments of G banks, numbered from 0, and segment s holds banks
``N * 2 * F + s * G`` to ``N * 2 * F + s * G + G - 1``. Its word k lies in bank
``N * 2 * F + s * G + k mod G`` at row ``k div G``. A pool segment holds
PoolSegWords = G x 512 words (G x 8 in the formal build). The large build has
64 pool segments of 512 words, the small build 32 and the formal build 2 of 8
words. In the product builds a pool segment is therefore half the size of a
fixed segment, and a queue takes and gives back its pool storage one bank at a
time. The segments that the multicast ring claims are granted only while the
ring holds no frame (see Multicast ring).

Only best-effort queues use the pool. A best-effort queue holds its fixed
segment and any number of pool segments. Each pool segment is held by at most
one queue at a time, so two queues never write or read one bank. A queue keeps
these counts, all of which reset to zero:

.. list-table::
   :header-rows: 1

   * - Name
     - Meaning
   * - U
     - occupancy: reservation position minus release position, in words
   * - h
     - pool segments held by the queue
   * - C
     - capacity, ``SegWords + h * PoolSegWords``
   * - fixed count
     - words reserved in the fixed segment, modulo 2 x SegWords; the next
       fixed-segment word is at offset ``fixed count mod SegWords``
   * - fixed free
     - SegWords minus the fixed words reserved and not yet released (below)

The queue is above its threshold when ``1024 * U > T * C``, where T is
``POOL_CFG.THRESHOLD`` (reset value 717, about 70%). U and C are taken before
the frame being placed.

Placement
"""""""""

A best-effort frame of W words (its exact reservation) is placed when its
reservation is decided. Where the queue stands decides the cases. A frame
holds at most 382 words (8 in the formal build), which is not more than
PoolSegWords, so it never spans more than two segments. Its placement is fixed
at reservation.

While the queue's reservation position is in its fixed segment:

* The frame detours when the pool is enabled (``POOL_CFG.ENABLE``), the queue
  has a free detour record (a queue keeps at most eight, four in the formal
  build), a pool segment is free, and either the queue is above its threshold
  or W exceeds the fixed free words. It is placed at word 0 of the free segment with the lowest
  number. The queue records a detour: the vpos of the frame (leave point),
  the segment, and the fixed count (return count). h grows by one.
* Otherwise the frame is placed in the fixed segment when W is at most the
  fixed free words, at offset ``fixed count mod SegWords``, and the fixed count
  grows by W.
* Otherwise the frame is dropped.

While the queue's reservation position is in pool segment s at offset o (o is
1 to PoolSegWords, and o = PoolSegWords means that s is full and its
continuation is still open):

* When ``o + W <= PoolSegWords`` the frame is placed in s at offset o. A frame
  that ends exactly at the end of s leaves the continuation open, and the next
  frame of the queue decides it.
* Otherwise the first ``PoolSegWords - o`` words (possibly none) are placed in s
  and the remaining P words continue in the continuation of s, which this
  frame decides. The continuation is a new pool segment when the pool is
  enabled, a segment is free, and either the queue is above its threshold or P
  exceeds the fixed free words. It is placed at word 0 of the lowest free
  segment, and h grows by one. Otherwise the continuation is the return point
  when P is at most the fixed free words: the P words are placed at offset
  ``fixed count mod SegWords`` of the fixed segment, the fixed count grows by
  P, and the queue is in its fixed segment again. Otherwise the frame is
  dropped, and the continuation stays open.

A dropped frame counts as pool_full when it would have taken a pool segment
(the pool is enabled, the queue is above its threshold or the words do not
fit in the fixed free words, and, in the fixed segment, the queue has a free
detour record) but no segment is free. Every other drop counts as be_full. A
dropped frame changes no count, no record and no link.

The fixed words released are counted at the release position. While the
release position is in the fixed segment, the fixed words before it are
released. While it is in a pool segment, the fixed words before the return
count of the queue's oldest detour record are released. The fixed free words
are SegWords minus (fixed count minus the fixed words released, modulo
2 x SegWords). Rows already read in a pool segment are never reused, so the
part of a frame that lands in the fixed segment is always checked against
the fixed free words and never against the capacity C.

Release of pool segments
""""""""""""""""""""""""

A pool segment is released when the release position of its queue has
passed its last word and its continuation is set. When the continuation is
the return point, the queue's oldest detour record is retired at the same
time. A segment whose last word ends a frame, and whose continuation is
still open, is held until a later frame sets the continuation, or until the
idle-queue return below.

When a best-effort queue's reservation position is in a pool segment and the
queue becomes idle (release position equal to reservation position, no write
or reference outstanding, no best-effort frame in progress at its egress, and no
reservation for the queue in the reservation pipeline), both positions move
to the return point of its detour: the vpos stays, the next fixed word is at
offset ``return count mod SegWords``, the detour record is retired and the
segment is released. An idle queue therefore holds no pool segment. A
request is in the reservation pipeline from the cycle after its
acknowledgement up to the cycle in which its placement is decided, which is
two cycles after the acknowledgement and one cycle before the response. A
request acknowledged in the cycle of the return is therefore placed after it.

A released segment is free for decisions from the cycle after its release,
so a segment is never granted in the cycle of its release. At most one
segment is granted a cycle, because the reservation pipeline
decides one frame a cycle. Several segments can be released in one cycle.
A placement decided in a cycle uses the release position and the fixed words
released of that cycle. A segment released in that cycle still counts in h,
and a detour record retired in that cycle is already free.

Clearing ``POOL_CFG.ENABLE`` stops new detours and new continuations into
the pool. Frames already placed in the pool are read as usual, and a queue in
a pool segment returns to its fixed segment at the next segment end. A
change of ``POOL_CFG`` applies to reservations decided from the cycle after
the write.

Write path
^^^^^^^^^^

Each ingress port has two write contexts, one per class, and issues at most
one bank write a cycle, the scheduled context first. Best-effort frames are
stored whole in a 1024-word staging RAM per port and are reserved only when
the port's best-effort context is free, so every reserved frame has an active
writer. Scheduled frames pass through a 512-word cut-through FIFO and are
reserved in the cycle after their first beat. The reserve decides the
scheduled reservations of cycle R in cycle R + 1, from the requests and
release positions of cycle R and the reservation positions after every frame
reserved before R, and places the accepted frames at the end of R + 1. The
first write of a frame reserved in R therefore issues in R + 2 at the
earliest. A port writes one scheduled frame at a time. A scheduled frame whose
first beat arrives while the port's previous scheduled frame is still being
written waits in the FIFO and is reserved in the cycle after the previous
frame's final header is written. One frame can wait this way, and a scheduled
frame that arrives while one waits is dropped and counted (sched_full). A
scheduled frame received at line rate whose first beat comes 10 or more cycles
after the last beat of its port's previous scheduled frame, itself received at
line rate, does not wait. It is reserved in c0 + 1 while no other port writes
a scheduled frame to the same queue.

The staging RAM holds 1024 words and at most 64 frames. A best-effort frame
that finds either limit reached while it arrives is dropped whole at its last
beat (staging_full). Room is freed when a frame has been copied out. The
ingress stores no word of a frame after its 381st, so an oversize best-effort
frame counts as staging_full only when the RAM fills within its first 381
words or 64 frames are stored at its last beat, and as oversize otherwise.

Per bank, a read always wins. Among writes to one bank (writes of the same
queue, or ring writes) the oldest reservation wins, which for a queue is the
write nearest its read position. A losing write retries in the next cycle.
With G = 1 every word of a pool segment lies in one bank, so the writers of
the frames that a queue places in one pool segment, and its egress while it
reads there, share one access a cycle.

The write frontier of a queue is the position of its oldest outstanding write,
or its reservation position when none is outstanding. A pending multicast
reference is an outstanding write. Every word before the frontier has been
written, except the unused reserved words of scheduled
frames. A scheduled frame stays outstanding until its final header is
written. The egress never reads at or past the frontier.

Each egress takes the frontiers of its two queues, the ring frontier and the
state of its scheduled queue's head writer into registers, and decides its reads
from the values of the cycle before. A word written in cycle w can therefore be
read from cycle w + 2 on, and a ring frame is judged complete by the ring
frontier of the cycle before. The start check of Scheduled frames is the
exception, as it uses the frontier of the decision cycle.

Reservation order
^^^^^^^^^^^^^^^^^

Frames leave a queue in the order they were reserved. Scheduled reservations
made in one cycle for one queue are placed in ascending ingress port order.
Each is checked against the room left by the frames accepted before it in that
order. A frame that does not fit takes no room from the frames after it. The
room is taken with the release position of the cycle in which the frames are
reserved, although they are placed a cycle later (Write path). A frame that
waited behind its port's previous scheduled frame takes its place in the order
of the cycle in which it is reserved.
Best-effort reservations pass through one pipeline that takes one request a
cycle, round-robin over the ports. Frames from one ingress port to one egress
port in one class therefore leave in their arrival order. The order of
best-effort frames from different ingress ports that complete within a few
cycles of each other is free. A multicast frame takes its place in every
accepted destination's queue in the cycle of its decision.

Multicast ring
^^^^^^^^^^^^^^

A best-effort frame with more than one destination bit is a multicast frame.
It is stored once in the multicast ring, a queue of R pool banks shared by all
egress ports, and every accepted destination receives a one-word reference in
its best-effort queue. The egress that reaches the reference reads the frame
from the ring and then goes on with its own queue. Scheduled frames never use
the ring.

Ring banks
""""""""""

``RING_CFG.SIZE`` sets R. The ring holds RingWords = R x 512 words (R x 8 in
the formal build).

.. list-table::
   :header-rows: 1

   * - SIZE
     - R
     - Large
     - Small
     - Formal
   * - 0
     - 0 (ring off)
     - 0
     - 0
     - 0
   * - 1
     - N/2
     - 8
     - 4
     - 1
   * - 2 (reset value)
     - N
     - 16
     - 8
     - 2

Ring bank j (j from 0 to R - 1) is bank ``NumBanks - R + j``. The ring
therefore claims the R/G pool segments with the highest numbers, segments
``NumPoolSegs - R/G`` to ``NumPoolSegs - 1``, and claimed segment
``NumPoolSegs - R/G + i`` holds ring banks ``i * G`` to ``i * G + G - 1``. In
the large build these are segments 48 to 63 with R = N and 56 to 63 with
R = N/2, in the small build 24 to 31 and 28 to 31, and in the formal build
segments 0 and 1 and segment 1. Ring words stay striped over all R ring banks
(below), so every claimed segment holds ring words whenever the ring holds a
frame. While no descriptor is in use, the ring lends its claimed segments to
the pool. A decision may then grant a claimed segment like any other free
segment, but only to a queue whose bit in ``EGRESS_EN`` is set in the cycle of
the decision. Because the free segment with the lowest number is granted
first, a claimed segment is granted only when every other segment is held.
While a descriptor is in use, while lending is stopped (below) and for a queue
whose egress is disabled, a free claimed segment is not free in the rules of
Placement, so a frame that needs it is dropped as pool_full. A lent segment is
released by the rules of Release of pool segments, and the ring takes no frame
while a queue holds it (see Descriptors).

A multicast frame that finds no room in the ring while a queue holds a lent
segment stops the lending. From the cycle after its decision no claimed
segment is granted until the ring next allocates a descriptor. Multicast
frames are therefore refused only until the segments lent before the first
refusal have been released. A queue that holds a lent segment and then stops
draining (its egress disabled, its MAC stalled or its best-effort gate closed)
keeps the ring refusing frames until it has read past the segment.

The ring counts words in a ring vpos modulo 2 x N x 512: 2\ :sup:`14` in the
large build, 2\ :sup:`13` in the small build and 2\ :sup:`5` in the formal
build. Ring word v lies in ring bank ``v mod R`` at row ``(v div R) mod 512``,
striped like a segment. The ring keeps a reservation position and a release
position, both 0 after reset and kept across size changes. The ring occupancy
is the reservation position minus the release position.

Descriptors
"""""""""""

Every frame in the ring has a descriptor, which holds the frame's words and a
bitmap of N bits, one for each destination that still has to read the frame.

.. list-table::
   :header-rows: 1

   * - Build
     - Descriptors
   * - large
     - 512
   * - small
     - 256
   * - formal
     - 8

The table covers a full ring of minimum frames (8192 / 17 words in the large
build, 4096 / 17 in the small build), so in the product builds the ring runs
out of room before it runs out of descriptors. Descriptors are allocated in circular order, index 0 first after reset,
and freed in the same order. A descriptor is in use from the cycle after the
decision that allocates it until the ring frees it.

In every cycle in which the oldest descriptor in use has an empty bitmap, the
ring frees it. From the next cycle the descriptor is free and the release
position has advanced by the frame's words. At most one descriptor is freed a
cycle, and a frame is never freed before an older one, so a destination that
does not drain holds back the release of every newer ring frame.

A multicast frame of W words has room in the ring when R is not 0, fewer
descriptors than the table holds are in use, no queue holds a segment that the
ring claims, and W is at most RingWords minus the ring occupancy. A segment
counts as held in the cycles from the one after its grant up to and including
the cycle of its release.

Reference word
""""""""""""""

A ring frame is stored like a best-effort frame, one header word with mcref at
0 followed by its data words, W words in all from the ring vpos of its header.
A reference is one word in a best-effort queue:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [21:0]
     - vpos
     - ring vpos of the ring frame's header, zero above the ring vpos width
   * - [22]
     - mcref
     - 1
   * - [31:23]
     - desc
     - descriptor index, zero above bit 23 + log2 of the table size

Reservation of a multicast frame
""""""""""""""""""""""""""""""""

A destination bit may name the ingress port of the frame itself, and that
destination is handled like any other. A multicast request is acknowledged in
cycle a only when none of the queues named by its destination bits holds a
pending reference in cycle a and no multicast request in the pipeline in cycle
a names any of them. Otherwise the round robin passes over the request in that
cycle as if the port had no request, and the request waits for the port's next
turn, so it never holds the pipeline. An acknowledged multicast request is decided in cycle y = a + 2, by
the first of these rules that applies:

#. The ring is off: the frame is dropped and counted (ring_drop).
#. No descriptor is free, or the frame has no room in the ring: the frame is
   dropped and counted (ring_drop).
#. Otherwise each destination d of the frame is accepted when, in cycle y,
   bit d of ``EGRESS_EN`` is set (the value in force in cycle y, see Multicast
   decision and EGRESS_EN), the occupancy U of best-effort queue d is
   below the reference limit of 1024 words (8 in the formal build), and the
   queue has room for its reference by the rule below. A destination that is
   not accepted is dropped from the frame and counted at that destination
   (mc_drop, an egress counter). When no destination is accepted the frame is
   dropped whole and is counted only in mc_drop.

An accepted frame is given W ring words from the ring reservation position,
which grows by W, and the next descriptor, whose bitmap holds the accepted
destinations. Every accepted destination's queue receives a reference at its
reservation position, which grows by one. All of this happens in cycle y, and
the frame counts once in frame_in.

A reference is placed by the rules of Placement for a one-word frame, except
that it never takes a pool segment:

* While the queue's reservation position is in its fixed segment, the
  reference is placed at offset ``fixed count mod SegWords`` when the fixed
  free words are at least 1, and the fixed count grows by one. A reference
  never detours, whatever the threshold.
* In pool segment s at offset o below PoolSegWords, the reference is placed
  in s at offset o.
* At o = PoolSegWords, with the continuation of s still open, the reference sets
  the continuation to the return point when the fixed free words are at least
  1, and it is placed at offset ``fixed count mod SegWords`` of the fixed
  segment. Otherwise the queue has no room for it.

A reference is pending from cycle y + 1 until it has been written. The reserve
writes every reference itself, outside the ingress write slots, under the
same bank rules as any other write. The ingress port's best-effort writer
writes the ring frame, header first, as it would write a unicast frame. Each
best-effort queue holds at most one pending reference. A pending reference is
an outstanding write of its queue at its position, so the queue's write
frontier never passes it and the queue is not idle while it waits.

The ring frontier is the ring vpos of the header of the oldest ring frame that
is not yet completely written, or the ring reservation position when every
ring frame is written. A ring frame whose header is at v is complete when
``(ring frontier - v)`` modulo the ring vpos range lies in 1 to RingWords.

Each destination receives the reference in the order of reservations, so the
unicast and multicast frames that leave one egress port leave in the order of
their decisions.

Order of multicast acknowledgements
"""""""""""""""""""""""""""""""""""

The pipeline acknowledges at most one request a cycle, unicast or multicast.
In cycle a it acknowledges the eligible request of the first port in ascending
order from port n, wrapping from N - 1 to 0, where n is the port after the one
acknowledged last (port 0 after reset). A request is eligible when it is
valid, no ``RING_CFG`` write holds the pipeline (see Ring size), and, for a
multicast request, none of its destinations is blocked by the rules of
Reservation of a multicast frame. Multicast requests that wait in one cycle are
therefore acknowledged one a cycle in this order. A request
whose destinations meet those of a request acknowledged in cycle a is not
eligible in cycles a + 1 and a + 2, nor afterwards while a reference of that
decision is pending, and the round robin moves past it in the meantime.

Multicast decision and EGRESS_EN
""""""""""""""""""""""""""""""""

A multicast decision in cycle y uses the ``EGRESS_EN`` value in force in cycle
y. A write whose access phase is in cycle y does not change the decision, and
is in force for decisions from cycle y + 1. A destination whose bit the write
clears is therefore still accepted in cycle y when it passes the other rules,
and its reference and the frame's descriptor bit stay until its egress is
enabled again and starts or drops the frame. A write that sets a bit in cycle
y does not let the decision of cycle y accept that destination, and the
destination is dropped and counted (mc_drop). The lending of claimed segments to a unicast
decision follows the same rule.

Egress
------

Each egress port reads one word a cycle from its own queues, scheduled queue
first at every frame boundary, and sends the frames on its AXI4-Stream port.
A frame's egress copy carries the bytes of the stored frame. ``tkeep`` of the
last beat follows the frame length, and ``tuser.itime`` carries the header's
ingress time field on every beat.

Best-effort frames
^^^^^^^^^^^^^^^^^^

A best-effort frame starts only when it has been written completely, its
port's best-effort gate is open and the guard band of the Gate section lets it
finish before the gate next closes. A best-effort frame whose wire time exceeds
the longest best-effort window of the active gate list (less 18 ns) can never
start, so the egress drops it from the head of its queue and counts it
(too_long).

While a complete best-effort frame waits at the head of an idle egress, the
egress asks the guard band about it in every cycle, except in the two cycles
after a frame start of either class (see Guard band). It presents the frame's
first beat in cycle c + 2, where c is the first cycle whose query is answered
with a fit, so a frame starts in the first cycle of a window in which it fits.
A best-effort frame whose first beat is presented in cycle s goes before every
scheduled frame that was not yet waiting with its gate open in cycle s - 2. A
scheduled frame reserved in cycle R waits from cycle R + 2 on. A query
presented in a cycle in which a scheduled frame waits with its gate open is
void.

Best-effort reads from the pool
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The egress finds every best-effort word through the placement of Pool
segments and detours. In the fixed segment it leaves for the pool at the leave
vpos of the oldest detour record that is not behind its read position, and
reads that record's segment from word 0. At the end of a pool segment it
follows the segment's continuation, to word 0 of the next pool segment or to
the return offset of the fixed segment. A continuation can still be open only
when the frontier stands at the segment end, and the egress then waits until
it is set. A best-effort frame that is put back for a scheduled frame, or
dropped as too long, may span two segments. The egress then resumes at the
frame's header or at its end, in whichever segment holds that word. Scheduled
queues never leave their fixed segment. A lent ring segment is read like any
other pool segment, because the ring read rotation applies to ring frames only.

The egress reports the release of each best-effort queue to the reserve and
the pool. These outputs are registered and change in the same cycle as the
best-effort release position.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``seg_free``, ``seg``
     - pool segment ``seg`` is released, because the release position has
       passed its last word and its continuation is set. A segment held at its
       end is released one cycle after its continuation is first seen set.
   * - ``retire``
     - asserted with ``seg_free`` when the continuation returns to the fixed
       segment
   * - ``fixed_release``
     - the fixed count at the release position while it is in the fixed
       segment, or the return count of its detour while it is in the pool
   * - ``be_idle``
     - no best-effort frame is being read or waits at the egress, and the
       read position equals the release position

After an idle-queue return the egress reads and releases the queue in its
fixed segment, with the release position at offset return count, and reports
no release for the returned segment.

Ring frames
^^^^^^^^^^^

A reference in a best-effort queue stands for the ring frame it names. When
the reference is at the head of the queue and the ring frame is complete, the
egress reads the ring frame from its header, and the frame takes part in the
best-effort rules (gate, guard band, too_long) with the length from the ring
frame's header. After the ring frame the egress goes on with the word after
the reference.

Ring banks serve every egress, so ring reads follow a fixed rotation. Let the
rotation phase c(t) be the number of cycles from the first cycle out of reset
to cycle t, modulo N, and let k = N/R. In cycle t egress e is offered ring bank

    ((c(t) + e) div k) mod R

when ``(c(t) + e) mod k`` is 0, and no ring bank otherwise. With R = N every
egress is offered ring bank ``(c(t) + e) mod N`` in every cycle. With R = N/2
egress e is offered ring bank ``((c(t) + e) / 2) mod (N/2)`` in the cycles in
which c(t) + e is even. No two egresses are offered one bank in one cycle. An
egress reads a ring bank only in a cycle in which it is offered that bank, as
its one read of that cycle.

Each offer to an egress names the bank after the one it was offered before,
so an egress that reads word v of its frame in an offered cycle is offered the
bank of word v + 1 next. Such an egress is aligned and reads R/N words a cycle
for as long as it takes every offer. An egress that declines an offer waits N
cycles, in both ring sizes, until the bank of its next word comes round again.
While a ring frame is being read, its offers take priority over every other
read of the egress. Ring writes use the ring banks that no egress reads in the
cycle.

The egress decides to start a ring frame only in a cycle in which it is
aligned to the frame and has read at least 4 of its data words (all of them
for a frame of fewer than 4). It may also decide the start while it is not
aligned, once it has read at least 12 data words of the frame, which cover the
words that the MAC takes while the egress waits a whole rotation for its bank. Its ring buffer holds at least 16 words, which
covers the 7.8 words that the MAC takes while the egress waits for a declined
bank to come round (ceil(N x 125 / 256) words), the three cycles of read
latency and the four words of lead. A ring frame read under this rule at
either ring size never underruns.

The egress clears its bit in the frame's descriptor in the cycle after the
later of two cycles, the one in which it issues the read of the frame's last
word and the one in which it presents the frame's first beat. A frame dropped
as too long is cleared in the cycle after the drop. The release position of
its best-effort queue passes the reference in the cycle of the clear. A ring
frame is put back for a scheduled frame only before it starts, so it is read
again from its header and a put-back never follows the clear.

Read-ahead of a stalled MAC
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each egress holds the data words it has read in a buffer of 16 words, in front
of the beat it presents at its port. A data word counts in the buffer from the
cycle its read is issued up to and including the cycle it moves to the output
register. The egress issues a data read, for a frame of either class and for a
ring frame alike, only while the buffer holds fewer than 16 words. A read is
therefore never issued in a cycle in which the MAC takes a beat from a full
buffer, and a ring offer of that cycle is declined. While the MAC holds
``m_axis_tready_i`` low, the egress reads at most 17 data words beyond the
last beat the MAC has taken: the presented beat and 16 buffered words, counted
over the frame being read and the frame before it. Header words and reference
words are not counted. It may reach this bound while the MAC stalls.

The descriptor bit and the release position do not wait for the MAC. A ring
frame whose data words fit within this bound (68 bytes or less) can therefore
be read completely, its descriptor bit cleared and its reference passed by the
release position while the MAC still holds its first beat. In the same way the
release position of a best-effort queue passes a unicast frame whose last read
has been issued and whose first beat has been presented, and a pool segment
that held only such frames can be released while the MAC stalls.

Scheduled frames
^^^^^^^^^^^^^^^^

Let R be the cycle in which a scheduled frame is reserved. R is c0 + 1, where
c0 is the cycle its first ingress beat is accepted, unless the frame waited
behind its port's previous scheduled frame (see Write path). A scheduled frame
starts cut-through at a fixed time after R. Its first beat is presented in
cycle

    max(R + 11, g + 8)

where g is the first cycle of the scheduled gate's current open window (the
first cycle of a run of cycles whose gate time lies in an open scheduled
window), provided that in the cycle before, the egress is idle, no earlier
frame of its queues is pending, ``EGRESS_EN`` is set and the start check
passes. For a frame reserved while its gate is open and its egress idle, the
first beat therefore comes exactly 12 cycles after its first ingress beat,
whatever the arrival phase.

The rule also holds for a frame that waited behind a busy egress when its
header and first word were read while the frame before it was on the wire.
When the egress had read a best-effort frame ahead and must put it back first,
the first beat can come up to 16 cycles after the cycle of the rule, or in the
next open window when the gate closes within them.

The start check protects the egress from overtaking a slow writer. It passes
when the frame is complete or when at decision age a (cycles since R + 2) the
writer has written at least 1 + floor(125 (a - 3) / 256) data words, which is
what a line-rate ingress delivers. A frame received at line rate whose writer
loses no more than one write to other writers always passes. A frame whose
ingress falls behind line rate by more than one word is refused. A refused
frame is sent once it is complete, under the same gate rules. Every frame,
refused or not, must arrive intact.

A scheduled frame is read only while its scheduled gate is open. A frame whose
gate closes before it starts is put back and read again when the gate opens,
so a scheduled frame never holds best-effort frames back while its gate is
closed.

Underrun
^^^^^^^^

If the first beat of a frame is taken in cycle s, beat k (counted from 0) is
due by cycle s + ceil(2.048 k). When the MAC takes in cycle t a beat j that was
presented (``m_axis_tvalid_o`` high) and not taken in both cycles t - 2 and
t - 1, the due count restarts from that take: every later beat k is then due
by the later of its due cycle before that take and cycle
t + ceil(2.048 (k - j)). Every other take, including the take of a beat held
for one cycle only, leaves the due cycles as they are.

If the egress cannot offer a due beat, that is an underrun. The frame's last
beat is then marked errored and the underrun is counted once for the frame. The
frame continues with the missing words when they arrive.

A MAC that takes beats faster than line rate, or that stalls, never causes an
underrun by itself. A restart can only make beats due later, so it never
removes lead that a line-rate writer needs. An egress that falls behind line
rate, for example behind a scheduled writer slower than line rate, is caught
whatever the pattern of ``m_axis_tready_i``, as long as the MAC holds no beat
for two cycles or more. A MAC that holds every beat that long takes at most
one beat in three cycles, which is slower than line rate. Note that a
two-cycle hold moves the due count to the take where that makes beats due
later, so a MAC that holds beats that long from time to time can hide a writer
a few percent slower than line rate.

Gate
----

Every egress port has two gates, scheduled and best effort, driven by a cyclic
gate list. One time base (``mtm_gate_timebase``) serves all ports. Each port's
``mtm_gate`` holds two gate lists in RAM, one active and one shadow, and
contains the register window of the port, the list executor, a step resolver,
the list check and the guard band with its model of the wire.

Gate time
^^^^^^^^^

The gate time of cycle c, Tg(c), is the time input of cycle c - P with
P = 64. Every gate output is computed against the gate time, so an event
programmed for time E is seen at the gate P cycles after the time input reads
E. The gate time carries the 8-bit fraction of the time input, but every
comparison with a programmed time uses its nanosecond part only. An event at E
therefore takes effect in the first cycle whose gate time is at or after E.

The time base keeps the per-cycle advance of the time input, not the time
itself. The advance of cycle c is the time input of cycle c minus that of cycle
c - 1, in units of 1/256 ns. An advance from 3584 to 4416 (14.0 ns to 17.25 ns)
is ordinary, so rate corrections of the time unit pass through as ordinary
advance. Any other advance, including zero and negative advances, is a step.
Steps of the time input must be at least 64 cycles apart, and steps exactly 64
cycles apart are allowed.

The gate time becomes valid in the 64th cycle after reset ends (cycle c0 + 64,
where c0 is the first cycle with ``rst_ni`` high). No list can be active
before then. The time input of cycle c0 counts as a step, so the first later
step may come in cycle c0 + 64. Time inputs during reset are not seen.

Gate lists
^^^^^^^^^^

A gate list holds 1 to 64 entries, a base time B (ns, 64 bits) and a cycle time
C (ns, 1000 to 2\ :sup:`30`). Entry i holds a start offset O(i) within the
cycle and the two gate states (1 is open). The window of entry i runs from O(i)
up to O(i + 1), and the last window ends at C.

The entry in force at gate time t is entry 0 when t < B. Otherwise it is the
entry i with O(i) <= (t - B) mod C < O(i + 1). The list's cycles start at
B + kC for every k >= 0.

A list is accepted only if it meets all of these rules:

* the length is 1 to 64,
* C is 1000 to 2\ :sup:`30` ns,
* O(0) is 0 and the offsets increase strictly, the last one below C,
* every window, the last one included, is at least 1000 ns long,
* B is at least 25,000 ns after the time base figure M of the commit (see
  Shadow lists and handover).

Offsets out of order can give a window of zero or negative length. Such a
window sets BAD_ORDER and not SHORT_ENTRY, which is set only by a window of 1
to 999 ns.

The minimum window leaves the executor time to fetch the next entry from the
list RAM. Entries that software has not written since reset hold undefined
values, so every entry below the length must be written before the commit.

Gate outputs
^^^^^^^^^^^^

``status_o`` is registered. In cycle c, ``sched_open`` and ``be_open`` give the
gate states of the entry in force at Tg(c) in the list active at Tg(c). Both
are 1 while gating is disabled (CONTROL.ENABLE = 0) and while no list is
active. A change of ENABLE is seen by ``status_o`` from the cycle after the
response to the write.

The gate state that allows a start is the one in ``status_o`` in the cycle in
which the egress decides the start, which is the cycle before the first beat is
presented. A scheduled frame decided in the last open cycle of its window
therefore starts one cycle (at most 17.25 ns) after the gate time of the close.
A best-effort frame is also held to ``be_fits``, which judges the gate at the
gate time of the first-beat cycle.

A step reaches the gate P cycles after it appears at the time input. The
per-port resolver uses those cycles to find the list, cycle start and entry in
force at the new time, so the new state is exact in the cycle the step reaches
the gate, forward or backward, across any number of events or cycles.

The resolver takes the same number of cycles for every time, base, cycle time
and length. For a step at the time input in cycle s, it starts in cycle s + 2,
forms (t - B) mod C two bits a cycle (32 cycles for the 64-bit difference),
searches the entries with six probes of two cycles, reads three entries in four
cycles and builds the result in three. The result is ready in cycle s + 54, and
the executor takes it in cycle s + 59, five cycles before the step reaches the
gate. The worst case of the quotient (t - B near 2\ :sup:`63` ns with C near
1000 ns) takes exactly as long as any other step.

Guard band
^^^^^^^^^^

The egress asks with ``query_i`` (valid, length L in bytes) in cycle c and sees
``be_fits`` and ``be_never_fits`` in cycle c + 1. It presents the first beat of
a fitting frame in cycle c + 2, so the frame is judged against the gate time of
that cycle. A frame occupies the wire for W(L) = 8 x (8 + L + 12) ns,
preamble and interframe gap included. The longest frame (1522 bytes) occupies
it for 12,336 ns.

The wire model keeps two counts of the busy wire, F in gate time and R in time
of the block clock. F is the gate time at which the wire becomes free. F is 0
after reset and changes only in cycles y with a valid gate time:

* in a cycle whose gate time comes from a step and whose previous cycle had a
  valid gate time, F becomes Tg(y) + max(0, F - Tg(y - 1)), plus W(L) when
  ``tx_start_i`` is valid,
* otherwise, when ``tx_start_i`` is valid, F becomes max(F, Tg(y)) + W(L),
* F is then lowered to Tg(y) + 17 ns + R(y + 1) where it is larger, with R
  rounded down to whole nanoseconds.

R(y) is the wire time left at the start of cycle y, a multiple of 1/8 ns. R is
0 after reset, and in every cycle y, R(y + 1) = max(0, R(y) + W(L) - 15.625 ns),
with W(L) counted when ``tx_start_i`` is valid. R does not depend on the time
input, so a step leaves it unchanged.

The limit on F matters only while the time input runs slow. A frame adds W(L)
to F, but over its wire time the gate time advances by less than W(L), so
without the limit F would run ahead of the wire by a share of every run of
back-to-back frames (12 ms after 60 s at 200 ppm slow, 6.2 s at the slowest
ordinary advance). Under the limit F is never above the third term of the
judgement below, so F never decides a query and the guard band does not keep
it. The judgement then stands on R alone, which counts the wire at line rate
whatever the time input does.

Let s be the cycle in which the first beat of a scheduled frame is presented.
When the frame's final header is written in cycle s - 4 or earlier, the frame
starts with L set to its final length and has no trim. Otherwise it starts
cut-through with L set to its reserved length in bytes, 4 x (rsv_words - 1).
When the last beat of a frame is taken and the frame is shorter than the L it
started with, the egress sets ``tx_start_i.trim`` for that cycle with
``tx_start_i.trim_bytes`` = D, the bytes it did not send. In that cycle y, R(y)
is first lowered to max(0, R(y) - 8 x D ns), and F to max(Tg(y - 1), F - 8 x D
ns) when cycles y - 1 and y both have a valid gate time (F stays as it is
otherwise), and the rules above then apply. A trim never comes in the cycle of a
start, so both counts follow the frames actually on the wire and stay bounded
while the MAC sends at line rate.

A frame counts as started in the cycle in which the MAC takes its first
beat, which is the cycle in which the egress presents ``tx_start_i``. The gate
registers ``tx_start_i`` at its input, and the guard band adds a start
or a trim to its count of R in the cycle after it is presented. The judgement
below takes R with that cycle's start already added, so ``be_fits`` is the same
as with the count updated in the cycle of the start. The register affects no
other output of the gate.

Frames of both classes count in both, and so do frames started while gating is
disabled. For a query in cycle c, with t = Tg(c + 2), and F and R taken at the
start of cycle c - 1 (frames started up to cycle c - 2), ``be_fits`` in cycle
c + 1 is 1 if and only if all of these hold:

* ``query_i.valid`` is 1,
* gating is disabled, or else all of the following,
* the best-effort gate is open at t,
* no step reaches the gate in cycles c - 1 to c + 2,
* max(t, F, Tg(c - 2) + 17 + floor(R(c - 1) x 4097 / 4096)) + G(L) <= X, in
  ns, where X is the next close after t (below) and G(L) the guarded wire time.

The judgement takes ENABLE at the value that ``status_o`` reflects in cycle
c + 1 (see Gate outputs), and so does ``be_never_fits``.

The guarded wire time is G(L) = W(L) + 32 ns = 8 x (L + 24) ns. The longest
frame has G(1522) = 12,368 ns. Frames on the wire gives the reasons for each
term.

The next close X is the start of the first entry with a closed best-effort gate
after the entry in force at t, walking the active list cyclically. A close that
lies 65,535 ns or more after the end of the entry in force counts as no close,
and so does a list without any closed entry. Without an active list there is no
close. A waiting list with handover time H is counted for queries in cycles
r + 2 to x + 2, where r is the cycle of the commit's response and x is the
cycle in which a cancel takes effect (no upper limit without a cancel):

* if the active list closes before H, X is that close,
* otherwise, if the new list's entry 0 has its best-effort gate closed, X = H,
  even when the active list also closes at H,
* otherwise X is the first close of the new list after H, under the same
  65,535 ns rule measured from the end of its entry 0.

``be_never_fits`` in cycle c + 1 is 1 when the query is valid, gating is
enabled, a list is active at t and G(L) + 18 ns exceeds that list's longest
best-effort window. The 18 ns margin is the largest ordinary advance of one
cycle (17.25 ns) rounded up to whole nanoseconds. The first cycle whose gate
time is in the longest window has a gate time at most 17 ns past the window's
start, so a frame with ``be_never_fits`` at 0 fits in that cycle when the wire
is free (F at most t and R(c - 1) = 0), no step is near and no waiting list is
counted. The egress therefore never waits forever for a frame that is not
dropped. When ``be_fits`` and ``be_never_fits`` are both 1, the egress drops the
frame.

The longest window is the longest run of consecutive open entries, wrapping
from the last entry to entry 0. It saturates at 65,535 ns, so a run of
65,535 ns or more and a list without a closed entry both read 65,535 ns. It is
computed when the list is committed and can be read in ACT_WINDOW.

``be_never_fits`` uses the active list only. A frame that fits only the windows
of a waiting list is dropped as too long while the old list is active. A frame
that fits the old list but exceeds the longest window of the waiting list can
still start before the handover if ``be_fits`` allows it, and is dropped after
the handover.

Frames on the wire
^^^^^^^^^^^^^^^^^^

The egress MAC sends every frame at line rate in time of the block clock. A
frame whose first beat is taken in cycle y occupies the wire for W(L) of block
time (W(L) / 15.625 ns cycles), from the start of cycle y or from the end of the
frame before it, whichever is later. Its end in gate time follows the time input
actually applied over those cycles, fraction included. A time input that runs
fast against the block clock therefore makes a frame end later in gate time
than W(L) says, and every frame chained behind it as well. The MAC takes the
first beat of a frame only while at most 24,672 ns of wire time (two frames of
1522 bytes) is queued ahead of it.

The guard band covers every rate of the time input up to 244 ppm (2\ :sup:`-12`)
fast. In 1/256 ns, the advance must be at most 4001 in every cycle and add up to
at most n x (4000 + 125/128) + 1 over any n cycles without a step, which is
4000.98 a cycle on average (4001 in 125 cycles of every 128, for example).
Slower rates are covered down to the smallest ordinary advance (3584), because
a slow time input only makes frames end earlier in gate time. Two 100 ppm clocks
(+-200 ppm, an average advance of 3999.2 to 4000.8) lie inside this range. In
the range, a best-effort frame started in cycle c + 2 on a fit ends in gate time
at least 11 ns before X. This assumes that no frame starts in cycles c - 1 to
c + 1, and that the MAC takes the first beat in cycle c + 2 or within one cycle
after the frame before it has left the wire.

The terms of the judgement give that bound:

* R counts the frames still on the wire exactly, and the factor 4097/4096
  converts it to gate time at the fastest rate,
* the 17 ns carry R from the start of cycle c - 1 back to the gate time of cycle
  c - 2, one advance of at most 15.63 ns and the fraction of the time input,
* the 32 ns of G(L) cover the share of 2\ :sup:`-12` of W(L) (at most 4.1 ns
  for any length), the fraction of the time input (1 ns), the cycle in which
  the MAC may take the first beat after the wire has become free (15.63 ns),
  rounding and 11 ns to spare,
* F, held to the line-rate count, adds nothing to the bound.

The bound holds only while the wire time queued at a query stays well below
65,535 ns, the distance at which a close counts as no close (see Guard band).
The MAC limit above keeps R below 40,000 ns.

A slow time input only makes the judgement err on the safe side, and by a
bounded amount. At a steady advance of a (in 1/256 ns) the wire left at the
start of cycle c - 1 ends R x a / 4000 of gate time later, and that cycle starts
at or after Tg(c - 2), so the judgement places the end at most
R x (4097/4096 - a/4000) + 17 ns too late. At the slowest ordinary advance
(3584, 14.0 ns) that is 10.4% of R and 17 ns, at most 1,303 ns behind a frame
of 1522 bytes. After a close, best effort therefore resumes within one
frame time of the opening however long the wire was busy before.

Beyond the range the same rule applies. With the time input running fast by a
fraction e, a frame can then end after X by up to
(e - 2\ :sup:`-12`) x R + e x W(L) - 15 ns. At +0.1% (an advance of 4004,
e = 0.001), a 1522-byte frame on an idle wire still ends at least 3 ns before
X, but a frame chained behind another one of that length can end up to about
6 ns after it. Steps are not rate. An advance outside 3584 to 4416 is a step
(see Gate time), which the margin does not cover.

A frame is judged once, in the timeline in force at its start. A frame that is
on the wire when a step reaches the gate, or when ENABLE changes from 0 to 1,
keeps the judgement of its start. It can end in a closed window of the new
timeline, and this does not count as an overlap of a closed window. The wire
model carries its remaining busy time across the step, so later frames are
judged after it.

Shadow lists and handover
^^^^^^^^^^^^^^^^^^^^^^^^^

Software writes the shadow list (entries, BASE, CYCLE, LENGTH) and then writes
CONTROL with COMMIT set. The response to the commit waits for the list check,
which reads every entry twice, and comes 2n + 5 cycles after the request is
presented for a list of length n. A list refused for its length or cycle time
is answered after 3 cycles. The response never waits for steps.

Let r be the cycle of the response and M the largest time input of cycles
r - 66 to r - 2, taken in whole nanoseconds with the fraction dropped. The
commit is refused with BASE_PAST unless
B >= M + 25,000 ns. The figure covers two guarded wire times of the longest
frame (2 x 12,368 ns = 24,736 ns), so it holds within the rate range of Frames
on the wire as well. A query answered up to cycle r + 1 does not count the
waiting list. It judges a frame that starts by gate time M and follows at most
one frame still on the wire, so the frame ends before M + 24,736 ns and leaves
the wire before the handover. M also bounds every time input that a step still
on its way to the gate can carry. Such a step is resolved without the waiting
list and lands before H, where the executor meets the handover as usual.

A refused commit returns no PSLVERR. It writes ENABLE like any other CONTROL
write, leaves the lists as they were and sets STATUS.REFUSED with its causes.
An accepted list is pending from cycle r, with handover time H = B. The
handover happens in the first cycle h >= r whose gate time is at or after H.
From cycle h the new list is active, entry 0 starting at H, and the former
active list is the shadow. Only a step at the time input in cycle r - 1 or
later can bring the gate time to H, so h is at least r + 63. Without a step, h
is at least r + 1512, because the time input advances by at most 17.25 ns a
cycle.

While a list is pending, every access to the shadow list (ENTRY reads and
writes, BASE, CYCLE and LENGTH writes, and CONTROL writes with COMMIT set)
returns PSLVERR and changes nothing. CONTROL writes without COMMIT and all other
reads are served as usual.

A CONTROL write with CANCEL set withdraws a pending list. The cancel takes effect
in the cycle x before its response. It is accepted while no time input of
cycles r - 1 to x - 1 is at or after H. From cycle x + 1 STATUS.PENDING is 0,
the handover does not happen, and the list is the shadow list again, with its
entries, BASE, CYCLE and LENGTH as committed, so software can change it and
commit it again. Once the time input has reached H, the executor or the
resolver may already hold the new list, so the cancel returns PSLVERR and the
handover goes ahead. A cancel without a pending list only writes ENABLE.

Steps meet the handover by the same rule. A forward step from before H to H or
later performs the handover in the cycle the step reaches the gate, with the
new list resolved at the new time. A backward step before the handover keeps
the old list active and the handover pending. Once the handover has happened,
a backward step to before H keeps the new list, with its entry 0 in force
until its base time.

Register window
^^^^^^^^^^^^^^^

Port p owns the byte addresses 0x8000 + 0x400p to 0x83FF + 0x400p. The table
gives offsets within that window. A request presented on ``cfg_req_i`` in cycle
x is answered in cycle x + 1, an ENTRY read in cycle x + 2, and a commit as
above. A write takes effect in the cycle before its response. Between two
requests ``cfg_req_i.valid`` must be low for at least one cycle. With
``mtm_regs`` in front, PREADY rises one cycle after ``cfg_rsp_o.ready``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000 + 4i
     - ENTRY[i], i = 0 to 63
     - RW
     - undefined
     - shadow list entry: [29:0] offset in ns, [30] scheduled open, [31]
       best effort open
   * - 0x100
     - BASE_LO
     - RW
     - 0
     - shadow list base time, bits [31:0]
   * - 0x104
     - BASE_HI
     - RW
     - 0
     - shadow list base time, bits [63:32]
   * - 0x108
     - CYCLE
     - RW
     - 0
     - [30:0] shadow list cycle time in ns
   * - 0x10C
     - LENGTH
     - RW
     - 0
     - [6:0] shadow list length
   * - 0x110
     - CONTROL
     - RW
     - 0
     - [0] ENABLE, [1] COMMIT (write 1 to commit the shadow list, reads 0),
       [2] CANCEL (write 1 to withdraw a pending list, reads 0)
   * - 0x114
     - STATUS
     - RO
     - 0
     - [0] ACTIVE, [1] ACTIVE_LIST, [2] PENDING, [3] REFUSED, [4] BASE_PAST,
       [5] SHORT_ENTRY, [6] BAD_ORDER, [7] BAD_CYCLE, [8] BAD_LENGTH
   * - 0x118
     - ACT_BASE_LO
     - RO
     - 0
     - active list base time, bits [31:0]
   * - 0x11C
     - ACT_BASE_HI
     - RO
     - 0
     - active list base time, bits [63:32]
   * - 0x120
     - ACT_CYCLE
     - RO
     - 0
     - [30:0] active list cycle time
   * - 0x124
     - ACT_LENGTH
     - RO
     - 0
     - [6:0] active list length
   * - 0x128
     - ACT_WINDOW
     - RO
     - 0
     - [15:0] longest best-effort window of the active list in ns

Bits outside the listed fields are ignored on write and read as 0. Any other
offset, and a write to a read-only register, returns PSLVERR. A read returns
the state of the cycle before its response, and STATUS shows the lists as they
stand at the gate time of that cycle. ACTIVE_LIST names which of the two list
buffers is active. It is 0 after reset and toggles at every handover, so it
reads 1 after the first handover. The REFUSED flag and its causes describe the
most recent commit and are cleared by the next accepted one. A cancel leaves
them as they are. BAD_LENGTH and BAD_CYCLE are checked first, and when either
is set the entry rules are not checked. BASE_PAST is checked for every commit.
The ACT registers read 0 until the first handover. A CONTROL write sets ENABLE
whether COMMIT or CANCEL is set or not, unless it returns PSLVERR. A CONTROL
write with both COMMIT and CANCEL set returns PSLVERR.

Same-cycle outcomes at the gate
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Events that meet
     - Outcome
   * - shadow list write taking effect in the handover cycle h
     - accepted, and written into the new shadow (the former active list)
   * - shadow list write taking effect in cycle h - 1
     - PSLVERR, no change
   * - cancel taking effect in cycle h - 1
     - PSLVERR, no change, the handover happens in cycle h
   * - cancel taking effect in cycle h
     - accepted as a cancel without a pending list, the new list stays active
   * - cancel taking effect in cycle x, the time input of cycle x - 1 at or
       after H for the first time
     - PSLVERR, no change
   * - cancel taking effect in cycle x, a step to H or later at the time input
       in cycle x
     - accepted, the step reaches the gate without a handover
   * - commit while a step is between the time input and the gate
     - answered at its fixed time, the step lands before H
   * - commit with steps exactly 64 cycles apart
     - answered at its fixed time
   * - step whose new time is at or after H
     - handover in the cycle the step reaches the gate
   * - time input passes H, then a backward step to before H within 64 cycles
     - the handover happens when the gate time reaches H, and the new list
       stays active after the step
   * - active list event at exactly H, or due in the handover cycle before H
     - the handover wins, the event is dropped and the new list's entry 0 is
       in force from that cycle
   * - ``tx_start_i`` in a step cycle
     - the frame starts at the end of the busy time carried across the step
   * - query whose judged cycle lies near a step
     - ``be_fits`` is 0 in cycles s - 1 to s + 2 for a step reaching the gate
       in cycle s

Gate reset
^^^^^^^^^^

While ``rst_ni`` is low, ``cfg_rsp_o.ready`` is 0 and ``status_o`` shows both
gates open with ``be_fits`` and ``be_never_fits`` at 0. Reset clears every
register of the table except the list entries, disables gating and leaves no
list active or pending. The list RAMs keep their contents.

Errors
------

Every dropped frame is counted once, in the first matching row of this table.
The counters are per ingress port unless marked egress.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Counter
   * - beats after reset, up to and including the first tlast
     - discarded
     - reset_discard
   * - ``INGRESS_EN`` clear at the first beat
     - frame discarded
     - (none)
   * - no destination bit, or a scheduled frame with more than one
     - frame dropped
     - bad_dest
   * - scheduled frame whose stream entry is not enabled
     - frame dropped
     - bad_stream
   * - best-effort frame that does not fit in the staging RAM
     - frame dropped, the ingress never stalls
     - staging_full
   * - best-effort frame that is oversize, a runt, has bad tkeep or an FCS error
     - frame dropped (first of these in that order)
     - oversize, runt, bad_tkeep, fcs_error
   * - scheduled queue without room at reservation, or a second scheduled
       frame waiting behind its port's previous one
     - frame dropped
     - sched_full
   * - best-effort frame that needs a pool segment at reservation while none
       is free (see Placement)
     - frame dropped
     - pool_full
   * - best-effort queue without room at reservation
     - frame dropped
     - be_full
   * - multicast frame while the ring is off, or without a free descriptor or
       room in the ring, which includes every cycle in which a queue holds a
       lent ring segment
     - frame dropped
     - ring_drop
   * - destination of a multicast frame that is disabled in ``EGRESS_EN``, at
       or above the reference limit, or without room for its reference
     - destination dropped from the frame, the frame dropped when no
       destination remains
     - mc_drop (egress, at the destination)
   * - scheduled frame longer than its reservation (4 x (reserved words - 1)
       bytes), or whose cut-through FIFO fills
     - truncated to the words that fit, last beat errored, counted in no
       other ingress counter whatever other error it has
     - truncated
   * - scheduled frame that is a runt, has bad tkeep or an FCS error
     - forwarded, last beat errored (first of these in that order)
     - runt, bad_tkeep, fcs_error
   * - errored scheduled frame already on the wire
     - last beat errored
     - ct_errored (egress)
   * - errored scheduled frame not yet started
     - skipped
     - ct_skipped (egress)
   * - best-effort frame longer than the longest best-effort window
     - dropped at the head of its queue
     - too_long (egress)
   * - egress underrun despite the start rule
     - last beat errored
     - underrun (egress)
   * - gate list commit refused by the rules of Gate lists
     - no PSLVERR, ENABLE written, STATUS.REFUSED set with its causes
     - (none)
   * - APB access to an unmapped address, a write to a read-only register, a
       refused value, or a ring size that cannot be taken
     - PSLVERR, no state change
     - (none)

Reset
-----

The block has one clock domain, so ``rst_ni`` resets all of it. ``rst_ni``
asserts asynchronously and is released through a two-stage synchronizer. While
the synchronized reset is asserted every ``s_axis_tready_o``,
``m_axis_tvalid_o`` and ``pready_o`` is low and all control state is cleared.
If ``rst_ni`` is high at two consecutive rising edges of ``clk_i``, the cycle
after the second edge is the first cycle out of reset, and it accepts transfers
on every port.

The SRAM contents are not cleared by reset and are never read before being
written. Configuration registers return to their reset values.

An egress frame cut by reset ends without ``tlast``. The MAC must abort such a
frame (send it with a bad FCS or drop it). Because the MAC may be in the middle
of a frame when reset ends, each ingress discards beats up to and including the
first ``tlast`` after reset and counts the discard once.

Registers
---------

The registers are reached over APB4 at 32-bit aligned byte addresses. An
unaligned address returns PSLVERR. A write must set all four ``pstrb_i`` bits,
or it returns PSLVERR and changes nothing. Local registers complete without
wait states, and the gate windows add wait states. Bits outside the listed
fields are ignored on write and read as 0, and PRDATA is 0 with PSLVERR. Reads
of read-only registers complete normally.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x4D544D01
     - block identifier
   * - 0x0004
     - BUILD
     - RO
     - build
     - [7:0] ports, [15:8] log2 of banks, [23:16] fixed banks per queue,
       [31:24] banks per pool segment
   * - 0x0008
     - INGRESS_EN
     - RW
     - ones in bits [N-1:0]
     - [N-1:0] ingress port enables
   * - 0x000C
     - EGRESS_EN
     - RW
     - ones in bits [N-1:0]
     - [N-1:0] egress port enables. A cleared bit stops new frames of both
       classes from starting, and a frame in progress completes.
   * - 0x0010
     - POOL_CFG
     - RW
     - 0x0001_02CD
     - [9:0] THRESHOLD in 1/1024 of capacity, [16] ENABLE
   * - 0x0014
     - POOL_STATUS
     - RO
     - 0
     - [6:0] IN_USE, pool segments held by all queues, lent ring segments
       included
   * - 0x0018
     - POOL_WATERMARK
     - RW
     - 0
     - [6:0] IN_USE, highest number of pool segments in use
   * - 0x001C
     - RING_CFG
     - RW
     - 0x0000_0002
     - [1:0] SIZE, ring banks: 0 none, 1 N/2, 2 N
   * - 0x0020
     - RING_STATUS
     - RO
     - 0x0000_000E
     - [1:0] SIZE in force, [2] CHANGE, [3] EMPTY, [4] LENT
   * - 0x0024
     - RING_WATERMARK
     - RW
     - 0
     - [13:0] WORDS, highest ring occupancy in words
   * - 0x0028
     - DESC_WATERMARK
     - RW
     - 0
     - [9:0] IN_USE, highest number of descriptors in use
   * - 0x002C
     - VERSION
     - RO
     - 0x0000_0100
     - block version, [15:8] MAJOR, [7:0] MINOR
   * - 0x0100 + 4s
     - STREAM[s], s = 0 to 63
     - RW
     - 0
     - [10:0] maximum length in bytes, [31] enable
   * - 0x0200 + 4q
     - QUEUE_WATERMARK[q], q = 0 to 2N - 1
     - RW
     - 0
     - [16:0] WORDS, highest occupancy of queue q in words
   * - 0x1000 + 0x80p + 4i
     - ingress counter i of port p
     - RW
     - 0
     - 32-bit count
   * - 0x1040 + 0x80p + 4i
     - egress counter i of port p
     - RW
     - 0
     - 32-bit count

A STREAM write with the enable bit set and a maximum length outside 64 to 1522
returns PSLVERR. A disabled stream may hold any length.

A write to ``INGRESS_EN``, ``EGRESS_EN`` or a STREAM entry whose access phase
is in cycle W is in force from cycle W + 1. An ingress applies the
``INGRESS_EN`` and STREAM values of the cycle of a frame's first beat. An
egress decides a frame start in the cycle before it presents the frame's first
beat, with the ``EGRESS_EN`` value of that cycle, for both classes. After a
write that clears bit p in cycle W, egress p can still present a first beat in
cycle W + 1 and presents none from cycle W + 2 on. A frame that has started
completes.

A ``POOL_CFG`` write with any of bits [15:10] set, which would be a threshold
above 1023, returns PSLVERR and changes nothing. A threshold of 0 is accepted
and puts every best-effort queue that holds at least one word above its
threshold.

Ring size
^^^^^^^^^

A ``RING_CFG`` write with SIZE = 3 or with any ``pstrb_i`` bit clear returns
PSLVERR without wait states, does not wait for the reservation pipeline and
does not hold it. Any other ``RING_CFG`` write waits for the reservation
pipeline. Let x be the
cycle of its setup phase. The write is decided in cycle y, the first cycle
from x + 1 on in which the best-effort pipeline holds no request (see Release
of pool segments). The pipeline acknowledges no request in cycles x + 1 to y,
so y is at most x + 3. PREADY, with PSLVERR for a refused write, follows in
cycle y + 1.

A write of the SIZE in force is accepted and changes nothing. Any other SIZE is
taken only when, in cycle y, no descriptor is in use and every segment that the
new size claims is in the ring or held by no queue. A lent segment that the
new size still claims does not refuse the write, because the ring takes no
frame until it is released. A segment released in cycle y still counts as
held. Otherwise the write returns PSLVERR and changes
nothing. A new size is in force from cycle y + 1, for decisions and for ring
reads, and the segments it gives back to the pool are free for decisions from
that cycle.

``RING_STATUS.CHANGE`` is 1 when no descriptor is in use and every segment
that a ring of N banks claims is in the ring or held by no queue, so a write
of any SIZE would be taken if traffic changed nothing before it is decided.
``RING_STATUS.EMPTY`` is 1 when no descriptor is in use. ``RING_STATUS.LENT``
is 1 when a queue holds a segment that the ring in force claims. A ``RING_STATUS``
read returns the value of the cycle before its setup phase. Because a
descriptor stays in use until every destination has read its frame, a size
change needs every multicast frame to have left every egress.

.. list-table:: Counter index
   :header-rows: 1

   * - i
     - Ingress counter
     - Egress counter
   * - 0
     - reset_discard
     - too_long
   * - 1
     - truncated
     - underrun
   * - 2
     - ring_drop
     - ct_skipped
   * - 3
     - pool_full
     - ct_errored
   * - 4
     - be_full
     - frame_out
   * - 5
     - sched_full
     - mc_drop
   * - 6
     - bad_stream
     -
   * - 7
     - bad_dest
     -
   * - 8
     - bad_tkeep
     -
   * - 9
     - oversize
     -
   * - 10
     - runt
     -
   * - 11
     - fcs_error
     -
   * - 12
     - staging_full
     -
   * - 13
     - frame_in
     -

frame_in counts frames accepted by a reservation and frame_out counts frames
sent with ``tlast``. mc_drop counts the multicast frames that dropped the port
as a destination. Counters are 32 bits wide and saturate. Any write to a
counter clears it.

Every counted event has a count cycle c, the cycle in which it increments its
counter. A counter read whose setup phase is in cycle c + 1 or later includes
the event, and an earlier read does not. A counter write whose access phase is
in cycle W sets the counter to 0 at the end of cycle W. An event whose count
cycle is W is therefore lost, and an event whose count cycle is W + 1 or later
is counted after the clear. An ingress counter takes one event per cycle, so a
second event for the same counter in one cycle has the next cycle as its count
cycle, and so on. The count cycle of a lone event is given in the table below,
where t is the cycle of the named beat on the port's stream. The other events
(frame_in, be_full, pool_full, ring_drop, sched_full at reservation, the
truncated, runt, bad_tkeep and fcs_error counts of scheduled frames, too_long,
ct_skipped and mc_drop) are counted in the cycle after the reservation
pipeline or the egress decides them, which is not tied to a port event.

.. list-table:: Count cycles
   :header-rows: 1

   * - Counter
     - Event
     - Count cycle
   * - reset_discard
     - ingress beat with ``tlast`` in cycle t
     - t + 1
   * - bad_dest, bad_stream
     - first ingress beat in cycle t
     - t + 1
   * - sched_full
     - first ingress beat in cycle t of a scheduled frame that finds its
       port's previous frame waiting
     - t + 1
   * - staging_full, oversize, runt, bad_tkeep, fcs_error
     - ingress beat with ``tlast`` in cycle t of a best-effort frame
     - t + 2
   * - frame_out, ct_errored
     - egress beat with ``tlast`` first presented in cycle t
     - t

Watermarks
^^^^^^^^^^

The occupancy of every queue (U, the reservation position minus the release
position modulo the vpos width) and the number of pool segments in use are
sampled in every cycle. ``QUEUE_WATERMARK[q]`` holds the highest occupancy of
queue q, best-effort queue p at q = p and scheduled queue p at q = N + p.
``POOL_WATERMARK`` holds the highest number of segments in use.
``RING_WATERMARK`` holds the highest ring occupancy in words, and
``DESC_WATERMARK`` the highest number of descriptors in use. A watermark is 0
after reset. ``POOL_STATUS`` shows the current number of segments in
use.

A value of cycle t is included in a watermark read whose setup phase is in
cycle t + 2 or later, and in no earlier read, so a peak that lasts one cycle
is caught. What a decision of cycle y changes (queue and ring positions,
references, descriptors in use and segments held) is part of the values of
cycle y + 1, in the watermarks, ``POOL_STATUS`` and ``RING_STATUS`` alike. A
``POOL_STATUS`` read returns the value of the cycle before its setup phase.

Any write to a watermark restarts it. A write whose access phase completes in
cycle W sets the watermark to the value of cycle W - 1 and discards the older
maximum, and from then on the watermark is the highest value of cycles W - 1
and later. The write data is ignored.

Same-cycle outcomes
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - egress read and ingress write on one bank
     - the read wins, the write retries
   * - two writes on one bank
     - the older reservation wins
   * - scheduled reservations for one queue in one cycle
     - placed in ascending ingress port order
   * - best-effort reservation requests in one cycle
     - taken one a cycle, round-robin, order free
   * - counter clear and increment
     - the counter becomes 0
   * - watermark write and a watermark update
     - the write wins, and the watermark restarts from the value of the cycle
       before the write completes
   * - STREAM or ``INGRESS_EN`` write and a first ingress beat
     - the first beat uses the value before the write
   * - ``EGRESS_EN`` write and a frame start decided in the cycle of its
       access phase
     - the start uses the value before the write
   * - ``EGRESS_EN`` write and a multicast decision in the cycle of its
       access phase
     - the decision uses the value before the write
   * - multicast requests of several ports in one cycle
     - acknowledged one a cycle in round-robin port order, a request with a
       blocked destination passed over
   * - ``RING_CFG`` write with a partial ``pstrb_i``
     - PSLVERR without wait states, the pipeline not held
   * - best-effort and scheduled acceptance on one port
     - both are counted in frame_in
   * - errored scheduled frame that also underruns
     - both ct_errored and underrun are counted
   * - ``RING_CFG`` write pending and a best-effort request
     - the request is acknowledged only after the cycle y in which the write is
       decided
   * - ring size decided in cycle y and a segment released in cycle y
     - the segment counts as held
   * - last descriptor bit cleared by an egress in cycle t
     - the bitmap is empty in cycle t + 1, the ring frees the descriptor in
       cycle t + 1 if it is the oldest, and its words and index are free for
       decisions from cycle t + 2
   * - bits of one descriptor cleared by several egresses in one cycle
     - all are cleared
   * - descriptor bit clear and allocation of the same index
     - cannot meet, because an index is allocated only after the ring has
       freed it
   * - unicast decision in the cycle in which the ring frees its last
       descriptor
     - the decision uses the descriptors in use before the release, so it
       grants no claimed segment
   * - multicast decision in the cycle in which a lent segment is released
     - the segment counts as held, so the frame finds no room in the ring
   * - ring release and a multicast decision in one cycle
     - the decision uses the release position and descriptors in use before
       the release
   * - multicast request and the write of a pending reference of one of its
       destinations in cycle a
     - the reference still counts as pending, and the request is not
       acknowledged in cycle a
   * - unicast decision for a queue with a pending reference
     - placed after the reference as usual
