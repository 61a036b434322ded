Hot-spot loss
=============

The best-effort storage of the large build is one fixed segment of 1,024
words per queue and a pool of 32 segments of 1,024 words, 32,768 words in
all. The ring at its reset size claims 8 of these segments, but it lends
them to the queues while it holds no frame, which is always the case under
unicast traffic. The requirement taken from Switch Architecture with Banked
Multi-port Memory, section 4.2, is that under its hot-spot traffic, at bias
4 and at bias 8, the loss with the pool enabled is at most half the loss
with the pool disabled. This document gives the measured loss, where it
goes, and the loss of ideal buffers driven by the same offered traffic.

The sections Results and Reading were measured on the previous allocation,
with pool segments of two banks and four detour records per queue, and they
are the reason for the current one. The current allocation, with pool
segments of one bank (64 segments of 512 words) and eight detour records, is
measured in Current allocation at the end.

Workload
--------

The tests ``hotspot4`` and ``hotspot8`` follow the simulation conditions of
the paper (section 4.2, Table 1). Every input sends best-effort unicast
frames back to back at 100% load, with lengths drawn uniformly from 64 to
1,522 bytes. An input sends to the hot output with weight 4 or 8 and to
every other output except its own with weight 1. While the hot output is the
input's own port, the input sends to each of the other 15 outputs with
weight 1. The hot output moves to the next port every 5,000 cycles. Traffic
runs for 200,000 cycles (the default of ``+cycles``), then the queues drain.
The same frames are sent twice, first with ``POOL_CFG.ENABLE`` clear and
then, after a reset, with it set. The threshold stays at its reset value of
717 (70%) and the ring at its reset size.

Loss is the share of offered frames, and of offered bytes, that never leave
the block. The test fails when the frame loss with the pool exceeds half the
frame loss without it. ``make hotspot`` applies the same limit to bytes as
well.

Measurement
-----------

``make hotspot BIAS=b SEEDS=n`` builds the large top once, runs the test of
bias b with ``+verilator+seed+1`` to ``+verilator+seed+n``, prints the
frame and byte ratio of every seed and fails if any seed misses 0.5. The
runs in CI keep their own seeds (99 and 100).

While traffic runs the testbench reads, port after port, the ingress
counters staging_full, pool_full, be_full and frame_in and then
``POOL_STATUS``, 80 register reads for a sweep over the 16 ports. The
frames of one ingress port are decided in arrival order, so the k-th
pool_full or be_full event of a port belongs to its k-th lost frame that
staging kept, and a staging_full event is counted two cycles after the last
beat of its frame. A sample in which both pool_full and be_full moved
leaves the order of its drops open, and the count of such drops is
reported.

A lost frame is classed by its output at the cycle of its last ingress beat:
the hot output, the previous hot output, or any other output. At each drop
the testbench records the pool words held (``POOL_STATUS`` x 1,024 from the
same sample) and the words stored by the model's account: the words of every
frame that arrived before the sample and left the block after it, summed
over the queues, and the part of each queue's words beyond 1,024, which must
lie in the pool.

The test writes the offered trace (cycle of the last ingress beat, input,
output, length in bytes) to ``build/hotspot/hotspot<b>_seed<n>.trace``, and
``dv/tests/hotspot/ideal_buffer.py`` replays it. A frame enters the buffer
at its last ingress beat if it fits, leaves its output in order at 1 Gb/s,
taking (L + 20) x 8 ns on the wire (Frames on the wire of the interface
specification), and gives back its ceil(L/4) + 1 words when its last byte
has left. The script shares no code with the testbench or the RTL. Its
variants are:

.. list-table::
   :header-rows: 1
   :widths: 10 60

   * - Variant
     - Buffer
   * - a
     - one buffer of 65,536 words shared by all queues
   * - b
     - 1,024 words per queue plus 32,768 pool words shared word by word
   * - c
     - 1,024 words per queue plus 32 pool segments of 1,024 words, under
       the Placement and Release rules of the interface specification (a
       frame spans at most two segments, rows already read in a segment are
       not reused until it is released, an idle queue returns), taking a
       segment only for a frame that does not fit in the fixed free words
   * - c.spec
     - as c, with the 70% threshold and at most four detour records
   * - d, d.spec
     - as c and c.spec with 64 pool segments of 512 words (one bank)
   * - e
     - no pool, 1,024 words per queue

Results
-------

Drops by cause and output on seed 1, in frames
(``make hotspot BIAS=8`` and ``make hotspot BIAS=4``, seed 1):

.. list-table::
   :header-rows: 1

   * - Bias, pool
     - Cause
     - Hot
     - Previous
     - Other
     - Total
     - Bytes
   * - 8, disabled
     - be_full
     - 1,502
     - 350
     - 255
     - 2,107
     - 2,012,227
   * - 8, enabled
     - pool_full
     - 519
     - 153
     - 229
     - 901
     - 856,125
   * - 8, enabled
     - be_full
     - 82
     - 107
     - 24
     - 213
     - 183,177
   * - 4, disabled
     - be_full
     - 748
     - 216
     - 509
     - 1,473
     - 1,476,159
   * - 4, enabled
     - pool_full
     - 144
     - 68
     - 293
     - 505
     - 517,647
   * - 4, enabled
     - be_full
     - 20
     - 36
     - 35
     - 91
     - 78,884

No frame was dropped as staging_full, and every counted drop was matched to
a lost frame. The order of 2 drops at bias 8 with the pool is open between
pool_full and be_full. Of 7,747 frames (6,114,549 bytes) offered, bias 8
loses 27.20% of frames and 32.91% of bytes without the pool and 14.38% and
17.00% with it, a ratio of 0.529 in frames and 0.516 in bytes. Bias 4 loses
19.01% and 24.14% without the pool and 7.69% and 9.76% with it, a ratio of
0.405 and 0.404.

With the pool enabled, be_full can only come from a queue in its fixed
segment that holds all four detour records and cannot take the frame in its
fixed free words. The be_full drops therefore measure the record limit.

Storage at the drops with the pool enabled, mean words over the drops of
each cause (``make hotspot BIAS=8`` and ``make hotspot BIAS=4``, seed 1):

.. list-table::
   :header-rows: 1

   * - Bias, cause
     - Pool held
     - Stored, all queues
     - Stored beyond 1,024 per queue
     - Stored in the dropping queue
     - Samples with all 32 segments held
   * - 8, pool_full
     - 32,547
     - 34,560
     - 24,074
     - 4,151
     - 734 of 901
   * - 8, be_full
     - 32,162
     - 34,105
     - 23,491
     - 6,015
     - 131 of 213
   * - 4, pool_full
     - 32,445
     - 33,446
     - 21,110
     - 2,812
     - 373 of 505
   * - 4, be_full
     - 31,687
     - 32,704
     - 20,493
     - 4,912
     - 32 of 91

``POOL_STATUS`` is read up to one sweep after the drop, so a segment
released in between lowers the held figure, and a pool_full drop shows fewer
than 32 segments in 167 of 901 cases at bias 8.

Loss of the ideal buffers on the offered trace of seed 1, and the ratio to
variant e (``make hotspot BIAS=8`` and ``make hotspot BIAS=4``, seed 1):

.. list-table::
   :header-rows: 1

   * - Variant
     - Bias 8 frames lost
     - Bias 8 ratio, frames (bytes)
     - Bias 4 frames lost
     - Bias 4 ratio, frames (bytes)
   * - a, shared 65,536 words
     - 8.08%
     - 0.315 (0.331)
     - 1.79%
     - 0.104 (0.100)
   * - b, pool by the word
     - 11.05%
     - 0.431 (0.444)
     - 4.01%
     - 0.233 (0.235)
   * - c, 1,024-word segments
     - 13.27%
     - 0.517 (0.516)
     - 6.27%
     - 0.364 (0.350)
   * - c.spec, with threshold and records
     - 13.72%
     - 0.535 (0.511)
     - 6.79%
     - 0.394 (0.390)
   * - d, 512-word segments
     - 12.12%
     - 0.472 (0.476)
     - 5.12%
     - 0.297 (0.298)
   * - d.spec, with threshold and records
     - 13.27%
     - 0.517 (0.483)
     - 6.20%
     - 0.360 (0.334)
   * - e, no pool
     - 25.66%
     - 1
     - 17.23%
     - 1
   * - RTL, pool enabled against disabled
     - 14.38%
     - 0.529 (0.516)
     - 7.69%
     - 0.405 (0.404)

Ratios over seeds, with the ideal ratios of the same offered trace
(``make hotspot BIAS=8 SEEDS=5``, ``make hotspot BIAS=4`` on seeds 1 and 2,
and the CI runs of ``make test``, which write no trace):

.. list-table::
   :header-rows: 1

   * - Run
     - Frames lost, pool disabled, enabled
     - Ratio, frames (bytes)
     - Ideal b
     - Ideal c
     - Ideal c.spec
     - Ideal d
     - Cycles
   * - bias 8, seed 1
     - 27.20%, 14.38%
     - 0.529 (0.516)
     - 0.431
     - 0.517
     - 0.535
     - 0.472
     - 431,782
   * - bias 8, seed 2
     - 25.86%, 12.50%
     - 0.483 (0.477)
     - 0.364
     - 0.474
     - 0.478
     - 0.392
     - 433,109
   * - bias 8, seed 3
     - 26.82%, 13.65%
     - 0.509 (0.498)
     - 0.397
     - 0.496
     - 0.524
     - 0.441
     - 429,412
   * - bias 8, seed 4
     - 26.07%, 13.44%
     - 0.516 (0.506)
     - 0.395
     - 0.497
     - 0.511
     - 0.453
     - 431,113
   * - bias 8, seed 5
     - 26.29%, 13.07%
     - 0.497 (0.486)
     - 0.383
     - 0.502
     - 0.517
     - 0.456
     - 433,065
   * - bias 8, seed 100 (``hotspot8``)
     - 26.89%, 13.81%
     - 0.514 (0.504)
     -
     -
     -
     -
     - 432,172
   * - bias 4, seed 1
     - 19.01%, 7.69%
     - 0.405 (0.404)
     - 0.233
     - 0.364
     - 0.394
     - 0.297
     - 425,067
   * - bias 4, seed 2
     - 17.83%, 6.78%
     - 0.380 (0.357)
     - 0.210
     - 0.358
     - 0.401
     - 0.249
     - 428,856
   * - bias 4, seed 99 (``hotspot4``)
     - 18.35%, 6.03%
     - 0.329 (0.322)
     -
     -
     -
     -
     - 426,417

The cycles are those of both passes with their drains. One pass pair takes
about 370 CPU seconds of the simulator, well inside the test runner's
1,800-second limit. Seeds 3 to 5 of bias 4 have not been measured in this
version.

Reading
-------

The RTL ratio is close to that of variant c.spec, the specification's own
rules with ideal timing: 0.529 against 0.535 at bias 8 on seed 1, with the same split
over outputs (601, 260 and 253 frames against 550, 267 and 246). On that seed the RTL
loses 0.7 to 1.5 points more than the ideal replays in both passes, which
the staging RAMs and the decision delay explain, but this hardly moves the
ratio. The ratio is set by the placement rules and the storage they are
given.

At bias 8 on seed 1 the steps from the word-granular pool (b, 0.431) to 1,024-word
segments (c, 0.517) and on to the threshold and the record limit (c.spec,
0.535) show that segment granularity is the larger part of the miss. At the
drops the pool holds about 32,500 words while the queues keep about 24,000
words beyond their fixed segments, so up to a quarter of the held pool is
rows of partly filled or already read segments. The threshold and the record
limit add 0.004 to 0.028 over seeds 1 to 5, and move drops from the hot output to the previously hot ones through the
record limit. The fixed segments themselves cost the step from a (0.315) to
b (0.431), because a queue cannot lend its 1,024 fixed words.

Over seeds 1 to 5 of bias 8 the RTL ratio lies between 0.483 and 0.529 and
that of c.spec between 0.478 and 0.535, at most 0.020 apart on any seed.
Because the ratio with 1,024-word segments sits at about 0.5 whatever the
policy (c from 0.474 to 0.517), the target holds on some seeds and not on
others (it misses on seeds 1, 3 and 4), and ``make hotspot BIAS=8 SEEDS=5``
fails. With the same storage the
word-granular pool (b, 0.364 to 0.431) and 512-word segments with the
fixed-first policy (d, 0.392 to 0.472) meet it on every seed measured. Bias 4
meets the target in every variant and every run.

Current allocation
------------------

The reading above led to two changes. A pool segment is one bank of 512
words, so a queue takes and gives back pool storage in half the steps, and a
queue keeps eight detour records instead of four, so a queue that returns to
its fixed segment at the now more frequent segment ends does not run out of
records. The replay gave 0.462, 0.423 and 0.445 on seeds 1 to 3 of bias 8 for
512-word segments with the threshold and eight records, against 0.517, 0.450
and 0.481 with four records and 0.542, 0.481 and 0.518 for 1,024-word
segments with eight records, so both changes were needed.

Ratios of the current RTL over 200,000 cycles per run (the large-build
simulator of ``make hotspot``, run with ``+verilator+seed+N``):

.. list-table::
   :header-rows: 1

   * - Run
     - Frames lost, pool disabled, enabled
     - Ratio, frames (bytes)
     - Drops with the pool, pool_full and be_full
   * - bias 8, seed 1
     - 27.20%, 13.02%
     - 0.479 (0.476)
     - 978, 31
   * - bias 8, seed 2
     - 25.86%, 10.66%
     - 0.412 (0.422)
     - 803, 18
   * - bias 8, seed 3
     - 26.82%, 11.70%
     - 0.436 (0.445)
     - 908, 0
   * - bias 8, seed 4
     - 26.07%, 11.46%
     - 0.439 (0.455)
     - 873, 5
   * - bias 8, seed 5
     - 26.29%, 11.41%
     - 0.434 (0.451)
     - 881, 0
   * - bias 8, seed 100 (``hotspot8``)
     - 26.89%, 11.81%
     - 0.439 (0.449)
     - 853, 63
   * - bias 4, seed 1
     - 19.01%, 6.13%
     - 0.322 (0.334)
     - 475, 0
   * - bias 4, seed 2
     - 17.83%, 5.04%
     - 0.283 (0.287)
     - 388, 0
   * - bias 4, seed 3
     - 18.08%, 5.35%
     - 0.296 (0.295)
     - 415, 0
   * - bias 4, seed 4
     - 18.59%, 5.95%
     - 0.320 (0.329)
     - 455, 1
   * - bias 4, seed 5
     - 18.33%, 6.09%
     - 0.332 (0.335)
     - 470, 0
   * - bias 4, seed 99 (``hotspot4``)
     - 18.35%, 4.84%
     - 0.264 (0.264)
     - 372, 1

No frame was dropped as staging_full in any of these runs, so the writers of
a queue's one-bank segment kept up with the hot traffic. The target holds on
every seed at both biases, by frames and by bytes.

Storage at the drops with the pool enabled on the current allocation, mean
words over the drops of each cause (``make hotspot BIAS=8 SEEDS=1``, seed 1,
ratio 0.469 in frames and 0.474 in bytes on this run):

.. list-table::
   :header-rows: 1

   * - Cause
     - Pool held
     - Stored, all queues
     - Stored beyond 1,024 per queue
     - Stored in the dropping queue
     - Samples with all 64 segments held
   * - pool_full
     - 32,569
     - 38,191
     - 27,373
     - 4,544
     - 664 of 974
   * - be_full
     - 32,460
     - 39,401
     - 28,110
     - 7,892
     - 6 of 10

Policies tried
^^^^^^^^^^^^^^

Three policy settings were also built and measured on the previous
allocation, over 80,000 cycles on seed 1 of bias 8, and were not adopted: a
best-effort frame that finds no room waits up to a programmable time in its
staging RAM (ratio 0.508 with 256 cycles, 0.462 with 1,024 cycles, the
latter only because head-of-line blocking raised the loss without the pool),
a per-queue limit on pool segments (0.499, 0.461 and 0.511 with limits of 6,
8 and 12, not monotonic) and a share of the free pool (0.513 and 0.585). The
same run gave 0.510 without them. None of them is in the product.
