from dataclasses import dataclass

from .frames import UNLOCKED_RECORD

NUM_LINKS = 32
RING_DEPTH = 16
HIST_POSITIONS = 256
COUNT_MAX = 255
# a command starts its run at a BC0 whose strobe came up to this many cycles before the write completed
START_LEAD = 2
# a run ends, sets DONE and stages its delays this many cycles after the capture that ends it
RUN_END_CYCLES = 9


@dataclass
class AlignedLink:
    strips: tuple
    flag: bool
    mismatch: bool


@dataclass
class AlignedCrossing:
    index: int
    capture: int
    xing: int
    bunch: int
    bc0_tag: bool
    links: list

    @property
    def strips(self):
        return [s for link in self.links for s in link.strips]

    @property
    def link_flags(self):
        return [link.flag for link in self.links]


class Alignment:
    """Capture rings and per-link delays."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.rings = [[UNLOCKED_RECORD] * RING_DEPTH for _ in range(NUM_LINKS)]
        self.count = 0

    def capture(self, cycle, crossing, records, config):
        for link in range(NUM_LINKS):
            ring = self.rings[link]
            ring.insert(0, records[link])
            ring.pop()
        n = config.orbit_length
        bunch = (crossing.bunch - config.bx_offset) % n
        links = []
        for link in range(NUM_LINKS):
            record = self.rings[link][config.delays[link]]
            mismatch = not record.error and not record.unlocked and record.bunch != bunch
            links.append(
                AlignedLink(
                    strips=tuple(record.strips),
                    flag=record.error or record.unlocked or mismatch,
                    mismatch=mismatch,
                )
            )
        aligned = AlignedCrossing(self.count, cycle, crossing.xing, bunch, bunch == 0, links)
        self.count += 1
        return aligned


@dataclass(frozen=True)
class RunResult:
    """What a histogram run that ended leaves readable, and the delays it stages with auto-align. The
    cycle is that of the capture that ended the run."""

    cycle: int
    phases: tuple
    no_gap: tuple
    out_of_range: tuple
    delays: dict = None


@dataclass(frozen=True)
class HistMask:
    enable: bool = False
    start: int = 0
    length: int = 0

    @classmethod
    def from_fields(cls, fields):
        return cls(bool(fields["ENABLE"]), fields["START"], fields["LENGTH"])

    def covers(self, bunch, orbit_length):
        return self.enable and (bunch - self.start) % orbit_length < self.length


class Histogram:
    """Orbit-gap histogram run and auto-align."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.counts = {}
        self.pending = False
        self.active = False
        self.busy = False
        self.done = False
        self.applied = False
        self.phases = [0] * NUM_LINKS
        self.no_gap = [False] * NUM_LINKS
        self.out_of_range = [False] * NUM_LINKS
        self.result_delays = None
        self.ending = None
        self.ends_at = None
        self.finished_at = None
        self.results = []
        self.log = []
        self.last_bc0 = None
        self.recent = []

    def start_command(self, cycle):
        """A write of CMD.HIST_START that completes in this cycle, after its BC0 and capture."""
        # a run in progress or not yet ended is abandoned, and the last run that ended keeps its results
        if self.active or self.ending is not None:
            self.log.append((cycle, "run_abandoned"))
        self.active = False
        self.ending = None
        self.ends_at = None
        self.detect = None
        self.pending = True
        self.busy = True
        self.done = False
        self.applied = False
        self.log.append((cycle, "start_command"))
        if self.last_bc0 is not None and self.last_bc0[0] >= cycle - START_LEAD:
            self._start(*self.last_bc0)
            # a capture this close to the BC0 that starts a run never ends it
            for args in self.recent:
                delays = self._count(*args)
                assert delays is None, f"a capture in cycle {args[0]} ends a run that starts before it"

    def bc0(self, cycle, crossing, direct):
        self.last_bc0 = (cycle, crossing, direct)
        self.recent = []
        if self.pending:
            self._start(cycle, crossing, direct)

    def _start(self, cycle, crossing, direct):
        self.pending = False
        self.active = True
        self.first_orbit = crossing.orbit
        self.orbits = max(direct.hist_orbits, 1)
        self.settings = direct
        self.detect = None
        self.log.append((cycle, "run_start", crossing.orbit))

    def capture(self, cycle, crossing, records, orbit_length, mask=HistMask()):
        # kept for a command that completes shortly after the BC0 and starts its run there
        if self.last_bc0 is not None and cycle <= self.last_bc0[0] + START_LEAD:
            self.recent.append((cycle, crossing, records, orbit_length, mask))
        return self._count(cycle, crossing, records, orbit_length, mask)

    def _count(self, cycle, crossing, records, orbit_length, mask):
        if not self.active:
            return None
        direct = self.settings
        n = orbit_length
        width = min(HIST_POSITIONS, n)
        window_start = direct.hist_window_start % n
        index = (crossing.bunch - window_start) % n
        if index >= width:
            return None
        pass_orbit = crossing.orbit if crossing.bunch >= window_start else crossing.orbit - 1
        run_pass = pass_orbit - self.first_orbit
        if run_pass < 0 or run_pass >= self.orbits:
            return None
        masked = mask.covers(crossing.bunch, n)
        for link in range(NUM_LINKS):
            record = records[link]
            occupied = (
                not masked
                and not record.error
                and not record.unlocked
                and any(s > direct.hist_occ_level for s in record.strips)
            )
            if run_pass == 0:
                value = int(occupied)
            else:
                value = min(COUNT_MAX, self.counts.get((index, link), 0) + int(occupied))
            self.counts[(index, link)] = value
        if run_pass == self.orbits - 1:
            if self.detect is None:
                self.detect = dict(run=[0] * NUM_LINKS, phase=[None] * NUM_LINKS)
            for link in range(NUM_LINKS):
                near_empty = self.counts[(index, link)] <= direct.hist_near_empty
                if near_empty:
                    self.detect["run"][link] += 1
                else:
                    if self.detect["phase"][link] is None and self.detect["run"][link] >= direct.hist_gap_len:
                        self.detect["phase"][link] = index
                    self.detect["run"][link] = 0
            if index == width - 1:
                return self._finish(cycle)
        return None

    def _finish(self, cycle):
        """The capture that ends the run, whose results are published RUN_END_CYCLES later."""
        self.active = False
        phases = self.detect["phase"]
        out_of_range = [False] * NUM_LINKS
        delays = self._delays(phases, out_of_range) if self.settings.hist_auto_align else None
        self.ending = RunResult(cycle, tuple(p if p is not None else 0 for p in phases),
                                tuple(p is None for p in phases), tuple(out_of_range), delays)
        self.ends_at = cycle + RUN_END_CYCLES
        self.log.append((cycle, "last_capture"))
        return self.ending

    def step(self, cycle):
        """Let cycles pass up to this one, ahead of its register writes. Returns the run that ends in it."""
        if self.ending is None or cycle < self.ends_at:
            return None
        result = self.ending
        self.finished_at = self.ends_at
        self.ending = None
        self.ends_at = None
        self.busy = False
        self.done = True
        self.phases = list(result.phases)
        self.no_gap = list(result.no_gap)
        self.out_of_range = list(result.out_of_range)
        self.result_delays = result.delays
        self.results.append(result)
        self.log.append((self.finished_at, "done"))
        return result

    def _delays(self, phases, out_of_range):
        found = [p for p in phases if p is not None]
        if not found:
            return {}
        latest = max(found)
        delays = {}
        for link, phase in enumerate(phases):
            if phase is None:
                continue
            if latest - phase > 15:
                out_of_range[link] = True
            else:
                delays[link] = latest - phase
        return delays
