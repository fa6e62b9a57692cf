import bisect
from dataclasses import dataclass, field

from .readout import FLAG_FORCED, FLAG_HIGH_NB, FLAG_LOW, FLAG_MEDIUM
from .timing import CYCLES_PER_XING
from .tpg import CLASS_HIGH, CLASS_MEDIUM

PORTS = ("n", "ne", "e", "se", "s", "sw", "w", "nw")
EDGE_BITS = dict(n=8, ne=1, e=4, se=1, s=8, sw=1, w=4, nw=1)
ROWS, COLS = 4, 8
NUM_TOWERS = ROWS * COLS
RING_ENTRIES = 16
DEADLINE_MIN = 1
COUNT_MAX = 0xFFFF

# position (row, column) that in bit k of each port stands for
IN_POSITIONS = dict(
    n=tuple((-1, k) for k in range(8)),
    ne=((-1, 8),),
    e=tuple((k, 8) for k in range(4)),
    se=((4, 8),),
    s=tuple((4, k) for k in range(8)),
    sw=((4, -1),),
    w=tuple((k, -1) for k in range(4)),
    nw=((-1, -1),),
)


def near(a, b):
    return abs(a[0] - b[0]) <= 1 and abs(a[1] - b[1]) <= 1


def selective_flags(classes, tower_error, on_time=None, missing=()):
    """Flags of the 32 towers.

    on_time maps an enabled port with an on-time halo to its edge bits, and missing lists the
    enabled ports whose halo is missing.
    """
    forced = [divmod(t, COLS) for t in range(NUM_TOWERS) if tower_error[t]]
    high = [divmod(t, COLS) for t in range(NUM_TOWERS) if classes[t] == CLASS_HIGH]
    for port in missing:
        forced += IN_POSITIONS[port]
    for port, bits in (on_time or {}).items():
        high += [p for k, p in enumerate(IN_POSITIONS[port]) if (bits >> k) & 1]
    flags = []
    for tower in range(NUM_TOWERS):
        here = divmod(tower, COLS)
        if any(near(here, p) for p in forced):
            flags.append(FLAG_FORCED)
        elif any(near(here, p) for p in high):
            flags.append(FLAG_HIGH_NB)
        elif classes[tower] == CLASS_MEDIUM:
            flags.append(FLAG_MEDIUM)
        else:
            flags.append(FLAG_LOW)
    return flags


@dataclass
class HaloWord:
    """One word on an in port, in the cycle in which its valid is high."""

    cycle: int
    port: int
    stamp: int
    edge: int


@dataclass
class HaloLookup:
    """The halo of one aligned crossing, found at its lookup cycle."""

    capture: int
    xing: int
    bunch: int
    cycle: int
    on_time: dict = field(default_factory=dict)
    missing: int = 0

    @property
    def missing_ports(self):
        return [PORTS[p] for p in range(len(PORTS)) if (self.missing >> p) & 1]


class HaloInputs:
    """The eight in ports of the tile: stored words, lookups at the deadline and missing counts.

    frames are the expected trigger frames in capture order, out_offset the cycles from a capture
    to the tile's own out words, srp_cfg(cycle) gives (HALO_DEADLINE, HALO_ENABLE) as written, and
    resets are (asserted, released) cycle pairs. Lookups from cycle end on are left out, because the
    words before them may not all be known.
    """

    def __init__(self, frames, words, out_offset, srp_cfg, resets=(), writes=(), end=None):
        self.end = end
        self.frames = list(frames)
        self.words = sorted(words, key=lambda w: (w.cycle, w.port))
        self.out_offset = out_offset
        self.srp_cfg = srp_cfg
        self.resets = sorted(resets)
        self.writes = sorted(writes, key=lambda w: w[0])
        self.lookups = []
        self.missed = []
        self.by_capture = {}

    # A word is filed under the tile's own crossing with its stamp whose out words are nearest in
    # time, so crossings 16 apart share an entry and the last bunches of an orbit never share one
    # with the first bunches of the next. A stamp that no crossing carries is filed by its distance
    # from the bunch of the crossing nearest in time, as a ring indexed by stamp would file it.
    def _entry(self, word, epoch):
        if epoch is None:
            return None, word.stamp % RING_ENTRIES
        frames, outs, by_bunch = epoch
        same = by_bunch.get(word.stamp)
        if same:
            owner = min(same, key=lambda f: abs(f.capture + self.out_offset - word.cycle))
            return owner, owner.xing % RING_ENTRIES
        position = bisect.bisect_left(outs, word.cycle)
        nearest = min(frames[max(position - 1, 0):position + 1], key=lambda f: abs(f.capture + self.out_offset - word.cycle))
        return None, (nearest.xing + word.stamp - nearest.bunch) % RING_ENTRIES

    def _epoch(self, cycle):
        return sum(1 for asserted, _ in self.resets if asserted <= cycle)

    def _in_reset(self, cycle):
        return any(asserted <= cycle <= released + 2 for asserted, released in self.resets)

    def run(self):
        items = []
        frames_by_epoch = {}
        for frame in self.frames:
            frames_by_epoch.setdefault(self._epoch(frame.capture), []).append(frame)
        epochs = {}
        for epoch, frames in frames_by_epoch.items():
            by_bunch = {}
            for frame in frames:
                by_bunch.setdefault(frame.bunch, []).append(frame)
            epochs[epoch] = (frames, [f.capture + self.out_offset for f in frames], by_bunch)
        for frame in self.frames:
            out_cycle = frame.capture + self.out_offset
            deadline, _ = self.srp_cfg(out_cycle)
            lookup = out_cycle + CYCLES_PER_XING * max(deadline, DEADLINE_MIN)
            if self._epoch(lookup) != self._epoch(frame.capture) or (self.end is not None and lookup >= self.end):
                continue
            items.append((lookup, 0, frame))
        for word in self.words:
            if self._in_reset(word.cycle):
                continue
            owner, index = self._entry(word, epochs.get(self._epoch(word.cycle)))
            items.append((word.cycle, 1, (word, owner, index)))
        for asserted, _ in self.resets:
            items.append((asserted, -1, None))
        items.sort(key=lambda item: (item[0], item[1]))

        rings = [dict() for _ in PORTS]
        for cycle, kind, payload in items:
            if kind < 0:
                rings = [dict() for _ in PORTS]
            elif kind == 0:
                self._lookup(cycle, payload, rings)
            else:
                word, owner, index = payload
                rings[word.port][index] = dict(word=word, owner=owner, seen=False)
        return self

    def _lookup(self, cycle, frame, rings):
        _, enable = self.srp_cfg(cycle)
        result = HaloLookup(frame.capture, frame.xing, frame.bunch, cycle)
        for port, ring in enumerate(rings):
            index = frame.xing % RING_ENTRIES
            entry = ring.get(index)
            on_time = entry is not None and entry["owner"] is frame and entry["word"].stamp == frame.bunch
            if entry is not None:
                # emptied when used, or else at the second lookup of its entry
                if on_time or entry["seen"]:
                    del ring[index]
                else:
                    entry["seen"] = True
            if not (enable >> port) & 1:
                continue
            if on_time:
                result.on_time[PORTS[port]] = entry["word"].edge
            else:
                result.missing |= 1 << port
                self.missed.append((cycle, port))
        self.lookups.append(result)
        self.by_capture[frame.capture] = result

    # what software reads

    def _since(self, cycle, kinds):
        """Cycle of the last reset or of the last write of the given kind, before cycle."""
        last = -1
        for asserted, _ in self.resets:
            if asserted <= cycle:
                last = max(last, asserted)
        for written, kind, _ in self.writes:
            if written < cycle and kind in kinds:
                last = max(last, written)
        return last

    def count(self, port, cycle):
        """HALO_COUNT of a port at the start of cycle."""
        since = self._since(cycle, ("counter_clear",))
        return min(COUNT_MAX, sum(1 for c, p in self.missed if p == port and since < c < cycle))

    def sticky(self, cycle):
        """HALO_MISSING at the start of cycle."""
        value = 0
        for port in range(len(PORTS)):
            since = self._since(cycle, ())
            for written, kind, mask in self.writes:
                if kind == "missing_clear" and written < cycle and (mask >> port) & 1:
                    since = max(since, written)
            if any(p == port and since < c < cycle for c, p in self.missed):
                value |= 1 << port
        return value

    def irq(self, cycle):
        """IRQ_STATUS.HALO_MISSING at the start of cycle."""
        since = self._since(cycle, ("irq_clear",))
        return any(since < c < cycle for c, _ in self.missed)


def out_offset(frames, out_words, first=None, last=None, window=64 * CYCLES_PER_XING):
    """Cycles from a capture to the tile's out words, which must be the same for every frame.

    out_words are (cycle, valid bits, {port: (stamp, edge)}). A frame's words are the first after
    its capture that carry its bunch on port n. Returns the offset and failures.
    """
    failures = []
    offsets = set()
    words = sorted(out_words, key=lambda w: w[0])
    for frame in frames:
        if (first is not None and frame.capture < first) or (last is not None and frame.capture > last):
            continue
        match = next((w for w in words if frame.capture < w[0] <= frame.capture + window
                      and w[2]["n"][0] == frame.bunch), None)
        if match is None:
            failures.append(f"capture {frame.capture} (bunch {frame.bunch}): no out word stamped with its bunch")
            continue
        offsets.add(match[0] - frame.capture)
    if len(offsets) != 1:
        failures.append(f"out words at {sorted(offsets)} cycles after their captures, one offset expected")
    return (min(offsets) if offsets else None), failures


def score_out_words(frames, out_words, offset, first=None, last=None):
    """Valid, stamp and edge bits of every out word, at the fixed offset from its capture."""
    failures = []
    by_cycle = {w[0]: w for w in out_words}
    expected_cycles = set()
    for frame in frames:
        if (first is not None and frame.capture < first) or (last is not None and frame.capture > last):
            continue
        cycle = frame.capture + offset
        expected_cycles.add(cycle)
        word = by_cycle.get(cycle)
        if word is None:
            failures.append(f"capture {frame.capture} (bunch {frame.bunch}): no out word in cycle {cycle}")
            continue
        _, valid, ports = word
        if valid != "1" * len(PORTS):
            failures.append(f"capture {frame.capture}: out valid {valid}")
        for name in PORTS:
            want = (frame.bunch, frame.halo[name])
            if ports[name] != want:
                failures.append(f"capture {frame.capture} bunch {frame.bunch}: out port {name} want stamp "
                                f"{want[0]} edge {want[1]:x}, got stamp {ports[name][0]} edge {ports[name][1]:x}")
    for cycle in sorted(by_cycle):
        if (first is None or cycle >= first + offset) and (last is None or cycle <= last + offset) \
                and cycle not in expected_cycles:
            failures.append(f"cycle {cycle}: out word without a capture")
    return failures
