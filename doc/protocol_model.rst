Buffer protocol models
======================

The ordering rules of the shared buffer are checked in two Murphi models in
``dv/model``. ``mtm_buffer.m`` models the messages between ingress write
contexts, the reservation logic, the pool, the ring and the egress readers.
``mtm_rsvpipe.m`` models the best-effort reservation pipeline cycle by cycle.
Both are explicit-state models checked exhaustively with rumur at the smallest
size at which requests collide. They are run by ``make model`` and are not
part of CI.

Message model
-------------

Every word of every segment carries the queue and vpos of the frame word that
owns it, and flags for written and read. A reservation claims its words, a
write must land on a word claimed by the same queue and vpos, and a read must
find its own queue and vpos in a written word before the frontier. Words are
returned when the release point passes them or when their pool segment is
released. A message that a context or reader is not in a state to accept
stops the check with an error.

The model contains two ingress ports, each with one best-effort and one
scheduled write context, and three queues: the best-effort queues of outputs
0 and 1 and the scheduled queue of output 0. Egress 0 reads its scheduled
queue with priority at frame boundaries, then its best-effort queue. Egress 1
reads its best-effort queue. A multicast frame is sent to both outputs.

.. list-table:: Model size
   :header-rows: 1

   * - item
     - size
   * - segment
     - 4 words, 2 banks striped, 2 rows
   * - fixed segments
     - one per queue
   * - pool
     - 2 segments, at most 2 detour records per queue
   * - ring
     - 1 segment, 2 descriptors, 2 destinations
   * - vpos
     - modulo 16, fixed-segment counters modulo 8
   * - best-effort frame
     - 2 or 3 words, exact reservation
   * - scheduled frame
     - reserves 2 or 3 words, writes 2 up to its reservation
   * - reference
     - 1 word
   * - pool threshold
     - 717/1024 of capacity

The model has one constant per feature (``UseBest``, ``UseSecond``,
``UseSched``, ``UseRing``, ``UsePool``) and one per rule that the checks
showed to be needed (``RoomFixedOnly``, ``ReleaseAtHeader``,
``DoneAtReservationEnd``). With every feature on, the state space passes 17
million states without finishing in five minutes, so the model is run in the
configurations below, each with the rule constants true.

.. list-table:: Message model results
   :header-rows: 1

   * - configuration
     - constants changed
     - states
     - rules fired
     - result
   * - scheduled
     - ``UseBest``, ``UseRing``, ``UsePool`` false
     - 18,720
     - 61,824
     - pass
   * - best effort, one output
     - ``UseSched``, ``UseRing``, ``UseSecond`` false, ``BeMin`` 3
     - 1,500,928
     - 4,325,376
     - pass
   * - ring
     - ``UseSched``, ``UseBest`` false
     - 632,064
     - 2,622,208
     - pass
   * - scheduled, ``DoneAtReservationEnd`` false
     - as scheduled
     - 251
     - 531
     - fails, frontier behind the release point (C1)
   * - scheduled, ``ReleaseAtHeader`` false
     - as scheduled
     - 250
     - 502
     - fails, reservation over an unreleased word (C2)
   * - best effort, ``RoomFixedOnly`` false
     - as best effort, one output
     - 706
     - 1,484
     - fails, reservation over an unreleased word (C3)

Best-effort unicast traffic to two outputs with the pool on does not finish
within five minutes (5.3 million states) and is not run. Pool sharing between
two queues is covered by the ring configuration, in which the references of
both outputs take pool segments, and by the pipeline model.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - where it is checked
   * - a word is never reserved again before it is released
     - every reservation
   * - a write lands only on a word its frame owns, in a segment its queue owns
     - every write grant
   * - a read returns a written word of the expected queue and vpos, before
       the frontier
     - every read
   * - frames are read in reservation order with the header each one was
       given
     - every read, by vpos
   * - two queues never write one bank
     - every write grant
   * - a pool segment is released only when every word it holds has been read
       and no write is pending in it
     - every segment release
   * - pool segments are owned by best-effort queues only
     - invariant
   * - the frontier lies between the release point and the reservation
       pointer
     - invariant
   * - the fixed-segment counters match the fixed words held
     - invariant
   * - from every state the buffer can drain to empty, with every context
       idle and no pool segment owned
     - liveness

What it leaves out
~~~~~~~~~~~~~~~~~~

The model has no clock. Cut-through start age, line-rate pacing, response
latency and the bank priority of reads are not modelled, and the ring read
rotation is replaced by ordinary reads. Only the oldest-reservation rule of
the bank arbitration is kept, because read priority can only delay a write.
Truncation, FCS errors and the errored flag are left out, and a scheduled
frame differs from its reservation only in length. There is one scheduled
queue. Scheduled and best-effort traffic are never run together, because
they share no bank and meet only at the egress frame boundary, and unicast
and multicast best-effort traffic are run together only without the
scheduled queue. Ring size changes, reset and staging are not modelled.
The model keeps two detour records per queue, the design four. With two
pool segments in the model a queue cannot hold more than two records at
once, so the larger limit changes no state that the model can reach.

Pipeline model
--------------

``mtm_rsvpipe.m`` contains two ports, the best-effort queues of two outputs,
a fixed segment of 2 words, a pool of 2 segments of 2 words and one ring
descriptor. A unicast request asks for 1 or 2 words, and a multicast request
places a 1-word reference in both queues. Queue positions are kept relative
to the release point, so vpos needs only 3 bits.

Each ``cycle`` rule is one clock. In stage 1 the round-robin pointer selects
a requesting port and the request reads its queue entries (reservation
pointer, segment and offset). In stage 2, one cycle later, the request is
decided and written back. In the same cycle at most one egress event takes
effect: a release of one word, the release of a pool segment the reader has
left, the idle-queue return, a reference written, or a ring descriptor
freed. Every stage 2 decision is compared with the decision that a
one-request-at-a-time machine would make on the current state, including the
segment granted and the entry written.

.. list-table:: Pipeline model results
   :header-rows: 1

   * - configuration
     - states
     - rules fired
     - result
   * - as specified
     - 1,541,928
     - 9,262,888
     - pass, including the drain liveness property
   * - ``ForwardQueue`` false
     - 109
     - 151
     - fails, pipelined result differs (C4)
   * - ``LiveShared`` false
     - 850
     - 1,305
     - fails, pipelined result differs, segment granted again (C5)
   * - ``LiveRelease`` false
     - 525
     - 767
     - fails, pipelined result differs (C6)
   * - ``IdleInterlock`` false
     - 55,387
     - 140,914
     - fails, pipelined result differs, reservation in a released segment (C7)

The pipeline model leaves out fixed-segment room (the queue capacity stands
for it), the ring space in words, frame contents and the scheduled path. The
egress is reduced to the five events above, and a pool segment may be
released only when the occupancy fits in the capacity that remains.

Rules
-----

The models fix the following rules. The RTL and the reference model must
follow them.

Release point and frontier
~~~~~~~~~~~~~~~~~~~~~~~~~~

The release point of a queue is the header vpos of the frame the egress is
reading. It moves to base plus reserved words only when the egress has
finished the frame. A cut-through frame is finished only once the egress
knows its final length, either from the head-writer status in the cycle
after the rewrite grant or by reading the closed header. Scheduled room is
counted from the release point, so the header of a frame on the wire cannot
be reserved again before its rewrite lands (C2).

A scheduled writer contributes its next data vpos to the frontier while it
writes data and while its rewrite is pending, so that the egress never reads
an unwritten word of a frame whose length it does not yet know. In the cycle
after the rewrite grant (done asserted) it contributes base plus reserved
words. Without this, an egress that finishes the frame in that cycle moves
the release point past the frontier (C1).

An egress reads a data word of a frame with an open header only while the
head writer matches the frame base and is not done. When the head writer is
done, the egress takes the length from the final header it reports. When no
head writer matches, the egress reads the header again, and an open header
at that point is an error.

A best-effort frontier is the oldest of the next vpos of every unicast
writer of the queue and the vpos of every reference not yet written. A
multicast writer writes its references in output order and then its ring
frame. The ring frontier is the next ring vpos of the oldest multicast
writer.

Placement
~~~~~~~~~

A queue leaves its fixed segment only at the start of a frame, and only
while it has fewer than two detour records. A frame that crosses the end of
a pool segment continues in a newly granted segment when the queue is above
its threshold and a segment is free. Otherwise it continues at the return
offset when the part in the fixed segment fits the fixed free words, and is
dropped when it does not. The drop reports ``RsvPoolFull`` when the queue is
above its threshold with no free segment, and ``RsvQueueFull`` otherwise.
A reservation that ends exactly at the end of a pool segment leaves the
continuation open, and the next reservation decides it. The reader waits at
the end of the segment until the link is set.

The fixed free words are the segment size minus the difference of two
counters with a wrap bit: fixed words reserved and fixed words released. The
release counter advances when the egress finishes a frame, by the number of
the frame's words that lay in the fixed segment.

Pool release and idle queues
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pool segment is released as soon as the reader has read its last word and
its link is set, not when the next word is read. Otherwise a queue that
empties at the end of a segment keeps the bank. The idle-queue return takes
place when the release point equals the reservation pointer, no writer or
reference is outstanding, the egress is between frames and both pointers
stand in the same pool segment. Both pointers then move to the return
offset, the detour record is retired and the segment is released.

Multicast
~~~~~~~~~

Ring space and a free descriptor are checked before any reference is
placed. When no destination accepts the reference, the frame is dropped
with ``RsvQueueFull`` and takes no ring space. A multicast request that
finds a reference pending on either destination is not acknowledged, and
the round-robin pointer moves past its port, so it is retried on its next
turn. A reference counts as the header of the frame being read: the queue
release moves past it, and the descriptor bit is cleared, when the egress
finishes the ring frame. The ring frees its oldest descriptor once every bit
is clear and its writer has finished.

Reservation pipeline
~~~~~~~~~~~~~~~~~~~~

A request is taken, and ``be_rsv_ack_o`` pulses, in stage 1, which reads the
queue entries. Stage 2 decides in the next cycle and writes back.

* The request entering stage 2 takes the entry written back in the same cycle
  for every queue it touches, a multicast request touching all of its
  destinations (C4).
* Stage 2 reads the pool free bitmap and the ring descriptor state itself,
  not through stage 1. Forwarding the queue entry is not enough, even for two
  requests to one queue (C5).
* Stage 2 reads the release point itself. A stale release point is safe but
  can send a frame to the pool that a sequential machine would keep in the
  fixed segment (C6).
* The reference-pending flag is set by stage 2 and cleared by the writer.
  Stage 2 never writes it back from its own copy, because that copy can undo
  a clear made in between. The stage 1 refusal check uses the flag together
  with any flag set by stage 2 in the same cycle.
* The idle-queue return is held off while a request for that queue is in
  stage 1 or stage 2 (C7).

Counterexamples
---------------

Each counterexample below is a directed test. Positions are those of the
model, and a full build uses the same sequence with frames scaled to the
segment size.

.. list-table::
   :header-rows: 1

   * - name
     - sequence
     - failure without the rule
   * - C1
     - A scheduled frame reserves 3 words at vpos 0 and carries 2. Its
       header, its data word and its rewrite are granted in turn. In the
       cycle after the rewrite grant the egress reads the closed header and
       the data word and finishes the frame.
     - release point 3 past the frontier 2
   * - C2
     - Port 0 reserves 3 scheduled words at vpos 0 and carries 2. Port 1
       asks for 2 words and is refused. The header and data word are written,
       the rewrite is still pending, and the egress reads the open header and
       the data word. Port 1 asks for 2 words again.
     - with the release point at the read pointer, port 1 gets vpos 3 to 4
       and vpos 4 is the header awaiting its rewrite
   * - C3
     - Two ports send 3-word frames to one best-effort queue. Frame A takes
       fixed words 0 to 2, and frame B detours to pool segment P. A is read.
       Frame C takes the last word of P and returns to fixed words 3 and 0.
       B is read, and frame D of 3 words is requested while C is unread.
     - checked against total capacity, D is placed on fixed words 1 to 3 and
       overwrites C
   * - C4
     - Port 0 sends a multicast request, and port 1 a 1-word unicast request
       to output 0 in the next cycle.
     - without forwarding, the unicast frame is placed on the reference
   * - C5
     - Three back-to-back requests to one queue with a 2-word fixed segment:
       2 words, 1 word, 2 words. The second detours to pool segment 1, and the
       third crosses its end.
     - with the bitmap read in stage 1, the third is granted segment 1 again
   * - C6
     - A queue holds 2 words. A 1-word request is taken in the cycle in which
       one word is released.
     - with the stage 1 release point, the word is sent to a new pool segment
   * - C7
     - A queue in pool segment 1 has released every word. A 1-word request
       for it is taken in the cycle of the idle-queue return.
     - the word is placed in segment 1 after its release

Running the models
------------------

``make model`` generates each configuration from the model file by setting
its constants, translates it with ``rumur``, compiles the C with
``cc -O2 -mcx16`` and runs it. The generated files stay in the build folder.
A run passes when the verifier reports no error.
