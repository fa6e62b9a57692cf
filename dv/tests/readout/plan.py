import random
from dataclasses import dataclass, field

from gt_model.config import TriggerConfig
from gt_model.readout import packet
from gt_model.stimulus import Capture, LinkSetup, place_frames
from gt_model.timing import BC0, CYCLES_PER_XING, ECR, L1A, RESYNC
from gt_model.trigger import Stimulus, TriggerModel

NUM_LINKS = 32
TL_WORDS = 8
RL_WORDS = 96
STRIP_MAX = (1 << 14) - 1
FRONT_END_OFFSET = 2
WINDOW = 4096 * CYCLES_PER_XING


@dataclass
class L1a:
    ordinal: int
    index: int
    cycle: int
    number: int = 0
    bunch: int = 0


@dataclass
class Burst:
    start: int
    words: list
    valid: list

    @property
    def end(self):
        return self.start + len(self.words)


class TowerPulses:
    """Trigger strips: zero, except one-crossing pulses that make chosen towers high or medium."""

    def __init__(self):
        self.pulses = {}

    def strips(self, index, link):
        return list(self.pulses.get((index, link), (0,) * 5))

    def mark(self, index, tower, et):
        value = min(et // 5 + 1, STRIP_MAX)
        self.pulses[(index, tower)] = (value,) * 5


def trigger_config(orbit_length, low=200, high=800):
    """Identity filter, so a strip pulse in crossing n - 1 is the tower's peak in crossing n."""
    return TriggerConfig(
        orbit_len=orbit_length,
        capture_phase=2,
        bx_offset=FRONT_END_OFFSET,
        srp_low=(low,) * 32,
        srp_high=(high,) * 32,
    )


def poisson_crossings(rng, first, last, mean=48, spacing=3):
    """Crossing indices with at least `spacing` between them and the given mean distance."""
    result = []
    index = first
    rate = 1.0 / max(mean - spacing, 1)
    while True:
        gap = spacing
        while rng.random() >= rate:
            gap += 1
        index += gap
        if index > last:
            return result
        result.append(index)


@dataclass
class Plan:
    """Strobes, trigger frames and readout packets of one run, all placed ahead of time."""

    first: int
    crossings: int
    orbit_length: int
    seed: int
    tail: int = 200
    commands: dict = field(default_factory=dict)
    trigger: TowerPulses = field(default_factory=TowerPulses)
    bursts: list = field(default_factory=lambda: [[] for _ in range(NUM_LINKS)])
    l1as: list = field(default_factory=list)

    @property
    def end(self):
        return self.first + CYCLES_PER_XING * self.crossings

    def cycle(self, index):
        return self.first + CYCLES_PER_XING * index

    def add(self, index, command):
        self.commands[index] = self.commands.get(index, 0) | command

    def strobes(self):
        strobes = {}
        for index in range(self.crossings + self.tail + 400):
            command = self.commands.get(index, 0)
            if index % self.orbit_length == 0:
                command |= BC0
            strobes[self.cycle(index)] = command
        return strobes

    # timing as the front ends and the trigger links see it

    def timing(self, resets, writes=()):
        # the configuration writes set the applied orbit length, at which a count without BC0 wraps
        stimulus = Stimulus(resets[0][0] if resets else 0, self.end, strobes=self.strobes(), resets=list(resets),
                            apb=list(writes))
        model = TriggerModel(timing_only=True).run(stimulus)
        self.captures = [Capture(*capture) for capture in model.captures]
        self.crossing_list = model.crossings
        return model

    def number_l1as(self, resets=()):
        """Event numbers as the front ends count them: from 0 after every resync, ECR and reset."""
        self.l1as = []
        number = 0
        reset_cycles = sorted(r for _, r in resets)
        for crossing in self.crossing_list:
            while reset_cycles and reset_cycles[0] <= crossing.start:
                reset_cycles.pop(0)
                number = 0
            if crossing.commands & (RESYNC | ECR):
                number = 0
            if crossing.commands & L1A:
                index = (crossing.start - self.first) // CYCLES_PER_XING
                self.l1as.append(L1a(len(self.l1as), index, crossing.start, number, crossing.bunch))
                number = (number + 1) & 0xFFFFFF

    def record_capture(self, l1a, latency):
        """Position in the capture list of the record that an L1A reads, or None."""
        crossing = next(c for c in self.crossing_list if c.start == l1a.cycle)
        tag = (crossing.xing - latency) & 0xFFFF
        for position in range(len(self.captures) - 1, -1, -1):
            capture = self.captures[position]
            if capture.cycle < l1a.cycle and capture.xing == tag:
                return position
        return None

    def mark_tower(self, l1a, latency, tower, et):
        position = self.record_capture(l1a, latency)
        if position is not None:
            self.trigger.mark(position - 1, tower, et)

    # readout packets

    def place_packets(self, source, rng, delay=(3, 6), skew=16, gap=(0, 3), mutate=None, holes=0.0,
                      flush=()):
        """One packet per L1A and link, in order, no earlier than `delay` crossings after the L1A.

        mutate(plan, l1a, link, words) returns the words to send (None for no packet) and an extra
        delay in cycles. A front end drops the packets that it has not started by a cycle in `flush`, of
        L1As before that cycle.
        """
        free = [0] * NUM_LINKS
        link_delay = [rng.randint(*delay) for _ in range(NUM_LINKS)]
        flush = sorted(flush)
        for l1a in self.l1as:
            for link in range(NUM_LINKS):
                words = packet(l1a.number, l1a.bunch, source.samples(l1a.ordinal, link))
                extra = 0
                if mutate is not None:
                    words, extra = mutate(self, l1a, link, words)
                if words is None:
                    continue
                start = max(l1a.cycle + CYCLES_PER_XING * link_delay[link] + rng.randrange(skew) + extra,
                            free[link])
                if any(l1a.cycle < cut <= start for cut in flush):
                    continue
                self.put(link, start, words, rng, holes)
                free[link] = self.bursts[link][-1].end + rng.randint(*gap)

    def put(self, link, start, words, rng=None, holes=0.0):
        """Words from cycle start on, with valid-low holes at the given rate."""
        sent, valid = [], []
        for word in words:
            while rng is not None and holes and rng.random() < holes:
                sent.append(0)
                valid.append(False)
            sent.append(word)
            valid.append(True)
        for offset in range(0, len(sent), RL_WORDS):
            self.bursts[link].append(Burst(start + offset, sent[offset:offset + RL_WORDS],
                                           valid[offset:offset + RL_WORDS]))
        self.bursts[link].sort(key=lambda b: b.start)

    def link_words(self):
        words = [dict() for _ in range(NUM_LINKS)]
        for link, bursts in enumerate(self.bursts):
            for burst in bursts:
                for offset, (value, valid) in enumerate(zip(burst.words, burst.valid)):
                    if valid:
                        if burst.start + offset in words[link]:
                            raise ValueError(f"readout link {link}: two words in cycle {burst.start + offset}")
                        words[link][burst.start + offset] = value
        return words

    # trigger frames

    def trigger_stimulus(self, resets, apb, start):
        stimulus = Stimulus(start, self.end, strobes=self.strobes(), resets=list(resets), apb=apb)
        links = [LinkSetup(0, 0) for _ in range(NUM_LINKS)]
        place_frames(stimulus, self.captures, links, self.trigger, self.orbit_length, lead=4,
                     front_end_offset=FRONT_END_OFFSET)
        return stimulus


def tl_lines(words, first, last):
    """Bursts of up to 8 trigger-link words starting in cycles first to last - 1."""
    lines = []
    cycles = sorted(c for c in words if first <= c < last)
    index = 0
    while index < len(cycles):
        start = cycles[index]
        valid, data, count = 0, [0] * TL_WORDS, 0
        while index < len(cycles) and cycles[index] < start + TL_WORDS:
            offset = cycles[index] - start
            valid |= 1 << (TL_WORDS - 1 - offset)
            data[offset] = words[cycles[index]]
            count = offset + 1
            index += 1
        lines.append(f"{start:08x}{count:02x}{valid:02x}" + "".join(f"{w:08x}" for w in data))
    return lines


def rl_lines(bursts, first, last):
    lines = []
    for burst in bursts:
        if first <= burst.start < last:
            valid = sum(1 << (RL_WORDS - 1 - k) for k, v in enumerate(burst.valid) if v)
            data = list(burst.words) + [0] * (RL_WORDS - len(burst.words))
            lines.append(f"{burst.start:08x}{len(burst.words):02x}{valid:024x}" + "".join(f"{w:08x}" for w in data))
    return lines


def seeded(seed, salt):
    return random.Random(seed * 7919 + salt)
