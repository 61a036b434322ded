#!/usr/bin/env python3
"""Replay an offered hot-spot trace through ideal buffers and print their loss.

The trace holds one frame a line (cycle of the last ingress beat, input, output, length in
bytes) after a header line with the bias, the period of the hot output and the port count.
"""
import argparse
import heapq
import sys
from collections import deque
from fractions import Fraction
from pathlib import Path

FIXED_WORDS = 1024
POOL_WORDS = 32768
TOTAL_WORDS = 65536
THRESHOLD = 717
DETOUR_RECORDS = 4
# wire time of L bytes, 8 ns per byte of frame, preamble and gap, in cycles of 15.625 ns
WIRE_CYCLES_PER_BYTE = Fraction(8 * 64, 1000)
WIRE_EXTRA_BYTES = 20


def frame_words(length):
    return (length + 3) // 4 + 1


def read_trace(path):
    header = {}
    frames = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if line.startswith("#"):
            for item in line[1:].split():
                if "=" in item:
                    key, value = item.split("=", 1)
                    header[key] = int(value)
            continue
        fields = line.split()
        if len(fields) != 4:
            raise SystemExit(f"{path}:{number}: expected cycle, input, output, length: {line!r}")
        cycle, source, output, length = (int(field) for field in fields)
        if not 64 <= length <= 1522:
            raise SystemExit(f"{path}:{number}: length {length} outside 64 to 1522")
        frames.append((cycle, source, output, length))
    for key in ("bias", "period", "ports"):
        if key not in header:
            raise SystemExit(f"{path}: header without {key}")
    if not frames:
        raise SystemExit(f"{path}: no frames")
    frames.sort()
    return header, frames


class Shared:
    """One buffer of total words shared by every queue."""

    def __init__(self, ports, total):
        self.total = total
        self.used = 0

    def admit(self, queue, words):
        if self.used + words > self.total:
            return "full"
        self.used += words
        return None

    def release(self, queue, words):
        self.used -= words


class Partitioned:
    """A private part per queue, then a pool shared word by word."""

    def __init__(self, ports, private, pool):
        self.private = private
        self.pool = pool
        self.pool_used = 0
        self.occupancy = [0] * ports

    def excess(self, words):
        return max(0, words - self.private)

    def admit(self, queue, words):
        more = self.excess(self.occupancy[queue] + words) - self.excess(self.occupancy[queue])
        if self.pool_used + more > self.pool:
            return "pool_full" if self.pool > 0 else "be_full"
        self.pool_used += more
        self.occupancy[queue] += words
        return None

    def release(self, queue, words):
        less = self.excess(self.occupancy[queue]) - self.excess(self.occupancy[queue] - words)
        self.pool_used -= less
        self.occupancy[queue] -= words


class Frame:
    __slots__ = ("vpos", "words", "header_in_pool", "fixed_before", "chain_return")


class Chain:
    __slots__ = ("return_count", "returned", "return_end")

    def __init__(self, return_count):
        self.return_count = return_count
        self.returned = False
        self.return_end = 0


class Segment:
    __slots__ = ("base", "linked")

    def __init__(self, base):
        self.base = base
        self.linked = False


class SegmentQueue:
    def __init__(self):
        self.rsv = 0
        self.in_pool = False
        self.offset = 0
        self.fixed_count = 0
        self.frames = deque()
        self.chains = deque()
        self.segments = deque()


class Segmented:
    """Fixed segment and pool segments under the placement and release rules of the
    specification. With policy "spec" the threshold and the detour records apply, with policy
    "fill" a queue takes the pool only for words that do not fit in its fixed segment."""

    def __init__(self, ports, segment_words, segments, policy):
        self.size = segment_words
        self.free = segments
        self.policy = policy
        self.queues = [SegmentQueue() for _ in range(ports)]

    def release_position(self, q):
        return q.frames[0].vpos if q.frames else q.rsv

    def fixed_free(self, q):
        if q.frames:
            head = q.frames[0]
            released = head.chain_return if head.header_in_pool else head.fixed_before
        else:
            released = q.chains[-1].return_count if q.in_pool else q.fixed_count
        return FIXED_WORDS - (q.fixed_count - released)

    def above(self, q):
        if self.policy == "fill":
            return False
        occupancy = q.rsv - self.release_position(q)
        capacity = FIXED_WORDS + self.size * len(q.segments)
        return 1024 * occupancy > THRESHOLD * capacity

    def records_free(self, q):
        return self.policy == "fill" or len(q.chains) < DETOUR_RECORDS

    def admit(self, queue, words):
        q = self.queues[queue]
        frame = Frame()
        frame.vpos = q.rsv
        frame.words = words
        frame.header_in_pool = q.in_pool
        frame.fixed_before = q.fixed_count
        frame.chain_return = q.chains[-1].return_count if q.chains else 0
        fixed_free = self.fixed_free(q)
        above = self.above(q)
        if not q.in_pool:
            want = self.records_free(q) and (above or words > fixed_free)
            if want and self.free > 0:
                self.free -= 1
                q.chains.append(Chain(q.fixed_count))
                q.segments.append(Segment(q.rsv))
                q.in_pool = True
                q.offset = words
                frame.header_in_pool = True
                frame.chain_return = q.fixed_count
            elif words <= fixed_free:
                q.fixed_count += words
            else:
                return "pool_full" if want else "be_full"
        elif q.offset + words <= self.size:
            q.offset += words
        else:
            part = words - (self.size - q.offset)
            want = above or part > fixed_free
            if want and self.free > 0:
                self.free -= 1
                last = q.segments[-1]
                last.linked = True
                q.segments.append(Segment(last.base + self.size))
                q.offset = part
            elif part <= fixed_free:
                last = q.segments[-1]
                last.linked = True
                chain = q.chains[-1]
                chain.returned = True
                chain.return_end = last.base + self.size
                if q.offset == self.size:
                    frame.header_in_pool = False
                q.fixed_count += part
                q.in_pool = False
                q.offset = 0
            else:
                return "pool_full" if want else "be_full"
        q.rsv += words
        q.frames.append(frame)
        self.settle(q)
        return None

    def release(self, queue, words):
        q = self.queues[queue]
        q.frames.popleft()
        if not q.frames and q.in_pool:
            # idle return: back to the fixed segment, every pool segment and record given back
            self.free += len(q.segments)
            q.segments.clear()
            q.chains.clear()
            q.in_pool = False
            q.offset = 0
        self.settle(q)

    def settle(self, q):
        position = self.release_position(q)
        while q.segments and q.segments[0].linked and position >= q.segments[0].base + self.size:
            q.segments.popleft()
            self.free += 1
        while q.chains and q.chains[0].returned and position >= q.chains[0].return_end:
            q.chains.popleft()


VARIANTS = [
    ("a", "shared 65,536 words", lambda n: Shared(n, TOTAL_WORDS)),
    ("b", "1,024 per queue + 32,768 pool words", lambda n: Partitioned(n, FIXED_WORDS, POOL_WORDS)),
    ("c", "pool of 32 x 1,024-word segments, fixed first",
     lambda n: Segmented(n, 1024, POOL_WORDS // 1024, "fill")),
    ("c.spec", "pool of 32 x 1,024-word segments, 70% threshold, 4 records",
     lambda n: Segmented(n, 1024, POOL_WORDS // 1024, "spec")),
    ("d", "pool of 64 x 512-word segments, fixed first",
     lambda n: Segmented(n, 512, POOL_WORDS // 512, "fill")),
    ("d.spec", "pool of 64 x 512-word segments, 70% threshold, 4 records",
     lambda n: Segmented(n, 512, POOL_WORDS // 512, "spec")),
    ("e", "no pool, 1,024 words per queue", lambda n: Partitioned(n, FIXED_WORDS, 0)),
]
CLASSES = ("hot", "previous", "other")


def output_class(cycle, output, period, ports):
    slot = cycle // period
    if output == slot % ports:
        return "hot"
    if slot > 0 and output == (slot - 1) % ports:
        return "previous"
    return "other"


def replay(buffer, frames, period, ports):
    """Frames enter at their last beat, leave each output in order at line rate and give back
    their words when their last byte has left."""
    wire_free = [Fraction(0)] * ports
    leaving = []
    order = 0
    lost = dict.fromkeys(CLASSES, 0)
    causes = {}
    lost_bytes = 0
    for cycle, source, output, length in frames:
        while leaving and leaving[0][0] <= cycle:
            _, _, queue, words = heapq.heappop(leaving)
            buffer.release(queue, words)
        words = frame_words(length)
        cause = buffer.admit(output, words)
        if cause is not None:
            lost[output_class(cycle, output, period, ports)] += 1
            causes[cause] = causes.get(cause, 0) + 1
            lost_bytes += length
            continue
        start = max(Fraction(cycle), wire_free[output])
        wire_free[output] = start + (length + WIRE_EXTRA_BYTES) * WIRE_CYCLES_PER_BYTE
        heapq.heappush(leaving, (wire_free[output], order, output, words))
        order += 1
    return lost, causes, lost_bytes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("traces", nargs="+", type=Path)
    opts = parser.parse_args()
    for path in opts.traces:
        header, frames = read_trace(path)
        period, ports = header["period"], header["ports"]
        if any(not (0 <= f[1] < ports and 0 <= f[2] < ports) for f in frames):
            raise SystemExit(f"{path}: port outside 0 to {ports - 1}")
        offered = len(frames)
        offered_bytes = sum(f[3] for f in frames)
        results = {}
        for key, _, make in VARIANTS:
            results[key] = replay(make(ports), frames, period, ports)
        base_frames = sum(results["e"][0].values()) / offered
        base_bytes = results["e"][2] / offered_bytes
        print(f"{path.name}: bias {header['bias']}, {offered} frames, {offered_bytes} bytes, "
              f"hot output every {period} cycles")
        print(f"{'':7}{'variant':62}{'frames':>8}{'bytes':>8}{'ratio':>7}{'ratio':>7}"
              f"{'hot':>7}{'prev':>7}{'other':>7}  causes")
        print(f"{'':7}{'':62}{'lost %':>8}{'lost %':>8}{'frame':>7}{'byte':>7}")
        for key, name, _ in VARIANTS:
            lost, causes, lost_bytes = results[key]
            frame_loss = sum(lost.values()) / offered
            byte_loss = lost_bytes / offered_bytes
            frame_ratio = frame_loss / base_frames if base_frames else 0.0
            byte_ratio = byte_loss / base_bytes if base_bytes else 0.0
            text = " ".join(f"{cause} {count}" for cause, count in sorted(causes.items()))
            print(f"IDEAL {key:7}{name:55}{100 * frame_loss:8.2f}{100 * byte_loss:8.2f}"
                  f"{frame_ratio:7.3f}{byte_ratio:7.3f}"
                  f"{lost['hot']:7}{lost['previous']:7}{lost['other']:7}  {text}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
