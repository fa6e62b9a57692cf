"""Primitive generator arithmetic and port packing, from the interface specification."""

from dataclasses import dataclass, field

NUM_LINKS = 32
STRIPS_PER_LINK = 5
NUM_STRIPS = NUM_LINKS * STRIPS_PER_LINK
NUM_TOWERS = 32
NUM_TAPS = 6
NUM_SEGMENTS = 16
STRIP_W = 14
TAP_W = 10
ERROR_HOLD = 8


def pack(fields):
    """Pack (value, width) pairs given most significant first."""
    word = 0
    for value, width in fields:
        assert 0 <= value < (1 << width), (value, width)
        word = (word << width) | value
    return word


def unpack(word, widths):
    """Split a word into fields given most significant first."""
    values = []
    for width in reversed(widths):
        values.append(word & ((1 << width) - 1))
        word >>= width
    return list(reversed(values))


@dataclass
class Config:
    strip_map: list = field(default_factory=lambda: list(range(NUM_STRIPS)))
    taps: list = field(default_factory=lambda: [1, 0, 0, 0, 0, 0])
    five_tap: bool = False
    shift: int = 0
    fg_ratio: int = 230
    fg_min_et: int = 0
    start: list = field(default_factory=lambda: [4096 * j for j in range(NUM_SEGMENTS)])
    base: list = field(default_factory=lambda: [16 * j for j in range(NUM_SEGMENTS)])
    slope: list = field(default_factory=lambda: [1] * NUM_SEGMENTS)

    def packed(self):
        fields = [(entry, 8) for entry in reversed(self.strip_map)]
        fields += [(tap & ((1 << TAP_W) - 1), TAP_W) for tap in reversed(self.taps)]
        fields += [(int(self.five_tap), 1), (self.shift, 4), (self.fg_ratio, 8), (self.fg_min_et, 16)]
        for j in reversed(range(NUM_SEGMENTS)):
            fields += [(self.start[j], 16), (self.base[j], 8), (self.slope[j], 12)]
        return pack(fields)


@dataclass
class Crossing:
    strips: list  # [link][k]
    link_flag: list  # [link]
    bc0_tag: bool
    bunch: int
    xing: int

    def tag(self):
        return (int(self.bc0_tag), self.bunch, self.xing)

    def packed(self):
        fields = [(int(self.bc0_tag), 1), (self.bunch, 12), (self.xing, 16)]
        fields += [(int(flag), 1) for flag in reversed(self.link_flag)]
        for link in reversed(range(NUM_LINKS)):
            fields += [(sample, STRIP_W) for sample in reversed(self.strips[link])]
        return pack(fields)


def unpack_et(word):
    values = unpack(word, [1, 12, 16] + [1] * NUM_TOWERS + [16] * NUM_TOWERS)
    tag = tuple(values[:3])
    error = list(reversed(values[3:3 + NUM_TOWERS]))
    et = list(reversed(values[3 + NUM_TOWERS:]))
    return tag, error, et


def unpack_prim(word):
    values = unpack(word, [1, 12, 16] + [1] * (2 * NUM_TOWERS) + [8] * NUM_TOWERS)
    tag = tuple(values[:3])
    error = list(reversed(values[3:3 + NUM_TOWERS]))
    fine_grain = list(reversed(values[3 + NUM_TOWERS:3 + 2 * NUM_TOWERS]))
    cet = list(reversed(values[3 + 2 * NUM_TOWERS:]))
    return tag, error, fine_grain, cet


def compress(et, cfg):
    hits = [j for j in range(NUM_SEGMENTS) if cfg.start[j] <= et]
    if not hits:
        return 0
    j = hits[-1]
    return min(255, cfg.base[j] + (((et - cfg.start[j]) * cfg.slope[j]) >> 8))


class TpgModel:
    """Crossing-by-crossing model. Filter history is kept per slot across setting changes."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.cfg = Config()
        self.samples = [[0] * (NUM_TAPS - 1) for _ in range(NUM_STRIPS)]
        self.filtered = [[0, 0] for _ in range(NUM_STRIPS)]
        self.flags = [[False] * (ERROR_HOLD - 1) for _ in range(NUM_STRIPS)]
        self.filtered_log = [[] for _ in range(NUM_STRIPS)]
        self.input_log = [[] for _ in range(NUM_STRIPS)]

    def filter(self, history, cfg):
        taps = list(cfg.taps)
        if cfg.five_tap:
            taps[5] = 0
        y = sum(tap * sample for tap, sample in zip(taps, history))
        return min(max(y >> cfg.shift, 0), 65535)

    def step(self, crossing, csr_cfg):
        if crossing.bc0_tag:
            self.cfg = csr_cfg
        cfg = self.cfg
        peaks, slot_errors = [], []
        for s in range(NUM_STRIPS):
            raw = cfg.strip_map[s]
            if raw < NUM_STRIPS:
                x = crossing.strips[raw // STRIPS_PER_LINK][raw % STRIPS_PER_LINK]
                flag = crossing.link_flag[raw // STRIPS_PER_LINK]
            else:
                x, flag = 0, False
            f = self.filter([x] + self.samples[s], cfg)
            last, older = self.filtered[s]
            peaks.append(last if last > older and last >= f else 0)
            slot_errors.append(flag or any(self.flags[s]))
            self.samples[s] = [x] + self.samples[s][:-1]
            self.filtered[s] = [f, last]
            self.flags[s] = [flag] + self.flags[s][:-1]
            self.filtered_log[s].append(f)
            self.input_log[s].append(x)

        et, error, fine_grain, cet = [], [], [], []
        for t in range(NUM_TOWERS):
            p = peaks[5 * t:5 * t + 5]
            tower_et = min(65535, sum(p))
            best = max(p[k] + p[k + 1] for k in range(4))
            et.append(tower_et)
            error.append(int(any(slot_errors[5 * t:5 * t + 5])))
            fine_grain.append(int(tower_et > cfg.fg_min_et and 256 * best < cfg.fg_ratio * tower_et))
            cet.append(compress(tower_et, cfg))
        return et, error, fine_grain, cet
