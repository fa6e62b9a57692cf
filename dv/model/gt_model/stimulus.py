import random
from dataclasses import dataclass

from .frames import link_frame
from .timing import BC0, CYCLES_PER_XING
from .trigger import Stimulus, TriggerModel

NUM_LINKS = 32
STRIP_MAX = (1 << 14) - 1


def strobe_plan(first_cycle, crossings, orbit_length, first_bunch=0, bc0=True):
    """Regular strobes, one per crossing, with BC0 at bunch 0."""
    strobes = {}
    for index in range(crossings):
        bunch = (first_bunch + index) % orbit_length
        strobes[first_cycle + CYCLES_PER_XING * index] = BC0 if (bc0 and bunch == 0) else 0
    return strobes


@dataclass
class Capture:
    cycle: int
    xing: int
    bunch: int


def captures_of(stimulus):
    """Captures found by running the model on the timing and register stimulus alone."""
    probe = Stimulus(stimulus.start, stimulus.end, strobes=stimulus.strobes, resets=stimulus.resets,
                     apb=stimulus.apb)
    model = TriggerModel(timing_only=True).run(probe)
    return [Capture(*capture) for capture in model.captures]


class PulseSource:
    """Strip samples with pulses spanning three crossings, reproducible per crossing and link."""

    SHAPE = (1.0, 0.55, 0.2)

    def __init__(self, seed, occupancy=0.04, noise=6, amplitude=(50, STRIP_MAX), quiet=None):
        self.seed = seed
        self.occupancy = occupancy
        self.noise = noise
        self.amplitude = amplitude
        self.quiet = quiet
        self._cache = {}

    def _draw(self, crossing, link):
        key = (crossing, link)
        if key not in self._cache:
            self._cache[key] = self._make(crossing, link)
        return self._cache[key]

    def _make(self, crossing, link):
        rng = random.Random((self.seed * 1_000_003 + crossing) * 64 + link)
        starts = [0] * 5
        for strip in range(5):
            if rng.random() < self.occupancy:
                starts[strip] = rng.randint(*self.amplitude)
        if self.quiet is not None and self.quiet(crossing, link):
            starts = [0] * 5
        return starts, [rng.randint(0, self.noise) for _ in range(5)]

    def strips(self, crossing, link):
        values = list(self._draw(crossing, link)[1])
        for age, weight in enumerate(self.SHAPE):
            starts = self._draw(crossing - age, link)[0]
            for strip in range(5):
                values[strip] += int(starts[strip] * weight)
        return [min(v, STRIP_MAX) for v in values]


@dataclass
class LinkSetup:
    lag: int
    phase: int


def random_links(rng, max_lag=3, reference_link=0):
    links = [LinkSetup(rng.randint(0, max_lag), rng.randint(0, 7)) for _ in range(NUM_LINKS)]
    latest = max(link.lag for link in links)
    links[reference_link] = LinkSetup(latest, 0)
    return links


def delays_for(links):
    latest = max(link.lag for link in links)
    return tuple(latest - link.lag for link in links)


def place_frames(stimulus, captures, links, source, orbit_length, front_end_offset=2, mutate=None,
                 lead=0, idles=None):
    """Put one frame per link ahead of every capture.

    The frame captured at capture m of a link with lag s carries the data of source crossing
    m - s and the bunch count of capture m less s and front_end_offset. Its last word arrives
    phase + 2 cycles before the capture cycle, so its record completes phase cycles ahead of
    the capture. mutate(link, m, words, valid) may change the frame in place, and returns the
    cycle of its first word if it moves it. idles maps a link to (m, k) pairs, each an idle
    cycle before word k of frame m that delays the rest of the link's stream by one cycle.
    """
    placed = {}
    first_capture = captures[0]
    ahead = [
        Capture(first_capture.cycle - CYCLES_PER_XING * k, 0, (first_capture.bunch - k) % orbit_length)
        for k in range(lead, 0, -1)
    ]
    for index, capture in enumerate(ahead + list(captures), start=-lead):
        for link, setup in enumerate(links):
            bunch = (capture.bunch - setup.lag - front_end_offset) % orbit_length
            words = link_frame(bunch, source.strips(index - setup.lag, link))
            valid = [True] * 8
            first = capture.cycle - 9 - setup.phase
            if mutate is not None:
                first = mutate(link, index, words, valid) or first
            late = sum(1 for m, _ in (idles or {}).get(link, ()) if m < index)
            for m, k in sorted((idles or {}).get(link, ()), reverse=True):
                if m == index:
                    words.insert(k, 0)
                    valid.insert(k, False)
            stimulus.add_words(link, first + late, words, valid)
            placed[(link, index)] = first + late + len(words) - 1
    return placed


def blank(stimulus, first, last):
    """Drop every link word in cycles first to last."""
    for words in stimulus.link_words:
        for cycle in [c for c in words if first <= c <= last]:
            del words[cycle]
