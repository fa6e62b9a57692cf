import math

from gt_model.cluster import COLUMNS, find_clusters
from gt_model.config import DirectConfig, TriggerConfig
from gt_model.crc import crc16_words
from gt_model.regs import REGS
from gt_model.stimulus import LinkSetup
from lane_latency import check_latency
from scenarios import run_seed, seeded
from traffic import configure, finish, start_traffic
from trigger_env import TriggerEnv

ORBIT = 64
STRIP_MAX = (1 << 14) - 1
ET_MAX = 65535
FRONT_END_OFFSET = 2


def tower(row, column):
    return COLUMNS * row + column


def strips_for(et, spread):
    """Five strips whose sum is et: spread evenly, or packed into the first strips."""
    if et > 5 * STRIP_MAX:
        raise ValueError(f"tower Et {et} needs more than five strips")
    if spread:
        return [et // 5 + (1 if k < et % 5 else 0) for k in range(5)]
    strips = []
    for _ in range(5):
        strips.append(min(et, STRIP_MAX))
        et -= strips[-1]
    return strips


class TowerSource:
    """Strips that give each tower the Et asked for, one crossing after the pulse.

    events maps a source crossing to {tower: Et} or {tower: (Et, spread)}. With unit taps and the
    identity map, tower t is link t, and a one-crossing pulse peaks at its own value.
    """

    def __init__(self, events):
        self.events = events

    def strips(self, crossing, link):
        entry = self.events.get(crossing, {}).get(link)
        if entry is None:
            return [0] * 5
        et, spread = entry if isinstance(entry, tuple) else (entry, False)
        return strips_for(et, spread)


def intended_et(entries):
    et = [0] * 32
    for index, entry in entries.items():
        value = entry[0] if isinstance(entry, tuple) else entry
        et[index] = min(value, ET_MAX)
    return et


def cluster_config(**changes):
    """Unit taps, shift 0 and the identity map, so that tower Et is the strip sum."""
    base = TriggerConfig(orbit_len=ORBIT, bx_offset=FRONT_END_OFFSET, taps=(1, 0, 0, 0, 0, 0), shift=0)
    return base.with_changes(**changes)


class ClusterRun:
    """One run of gt_top with tower events, scored on every lane of every crossing."""

    def __init__(self, dut, salt):
        self.dut = dut
        self.log = dut._log
        self.rng = seeded(run_seed(), salt)
        self.env = None
        self.traffic = None
        self.model = None
        self.events = {}
        self.errors = set()
        self.bad_crc = set()

    async def start(self, config, events, errors=(), orbits=2, bad_crc=()):
        """errors holds (link, source crossing) pairs sent with a wrong bunch count, and bad_crc those
        sent with a broken CRC."""
        self.events = events
        self.errors = set(errors)
        self.bad_crc = set(bad_crc)
        env = self.env = TriggerEnv(self.dut)
        await env.reset()
        links = [LinkSetup(0, self.rng.randint(0, 7)) for _ in range(32)]
        links[0] = LinkSetup(0, 0)
        await configure(env, config, DirectConfig())

        def mutate(link, index, words, valid):
            if (link, index) in self.errors:
                words[0] ^= 0x5
                words[7] = crc16_words(words[:7])
            if (link, index) in self.bad_crc:
                words[7] ^= 0x100

        self.traffic = await start_traffic(env, orbit_length=ORBIT, crossings=orbits * ORBIT, links=links,
                                           source=TowerSource(events), mutate=mutate)
        return self.traffic

    async def finish(self):
        traffic = self.traffic
        self.model = await finish(self.env, traffic, self.log)
        traffic.failures += check_latency(self.env, traffic, self.model, self.log)
        assert traffic.checked >= len(traffic.captures) - 8, f"only {traffic.checked} frames compared"
        assert not traffic.failures, f"{len(traffic.failures)} mismatches, first: {traffic.failures[0]}"
        return self.model

    def frame(self, source_crossing):
        """The model's frame that carries the tower Et of a pulse sent in source_crossing."""
        capture = self.traffic.captures[source_crossing + 1].cycle
        frames = [f for f in self.model.frames if f.capture == capture]
        assert len(frames) == 1, f"no frame for source crossing {source_crossing}"
        return frames[0]

    def check_towers(self, source_crossing):
        """Checks that the crossing has exactly the tower Et asked for, and returns its frame."""
        frame = self.frame(source_crossing)
        want = intended_et(self.events[source_crossing])
        assert frame.towers.et == want, (
            f"source crossing {source_crossing}: tower Et {frame.towers.et} instead of {want}")
        return frame

    def describe(self, frame):
        clusters = frame.clusters
        text = ", ".join(
            f"t{c.tower} E {c.cluster_et} core {c.core} energy {c.energy} fg {int(c.fine_grain)} "
            f"iso {int(c.isolation)} err {int(c.error)}"
            for c in clusters.candidates
        )
        self.log.info("crossing %d bunch %d: %d candidates: %s", frame.xing, frame.bunch, clusters.count, text)


def candidate(frame, index):
    found = [c for c in frame.clusters.candidates if c.tower == index]
    assert found, f"no candidate at tower {index}, seeds {frame.clusters.seeds}"
    return found[0]


def compare_passes(candidate_result, iso_frac):
    """The isolation compare alone, without the edge rule."""
    total = candidate_result.cluster_et
    return 256 * (total - candidate_result.core) < iso_frac * total


def recompute(frame, config):
    towers = frame.towers
    return find_clusters(towers.et, towers.tower_error, towers.fine_grain, config)


SEED_MAX = 0xFFFF
SHIFT_MAX = 15
ISO_FRAC_MAX = 255


async def write_settings(env, config, seed=True, energy=True):
    if seed:
        await env.write(REGS.address("CLU_SEED"), REGS["CLU_SEED"].encode(VALUE=config.clu_seed))
    if energy:
        await env.write(REGS.address("CLU_CFG"),
                        REGS["CLU_CFG"].encode(SHIFT=config.clu_shift, ISO_FRAC=config.clu_iso_frac))


def settings_of(frame):
    config = frame.config
    return config.clu_seed, config.clu_shift, config.clu_iso_frac


# random tiles

def clamp(value):
    return min(max(value, 0), ET_MAX)


def near_threshold(rng, threshold):
    """Dense small differences around the threshold, so that many towers tie and many are seeds."""
    spread = rng.choice((1, 2, 3, 7))
    base = clamp(threshold - spread // 2)
    return [clamp(base + rng.randint(0, spread)) for _ in range(32)]


def few_levels(rng, threshold):
    """Two or three levels at and around the threshold, which makes plateaus and equal neighbours."""
    choices = sorted({clamp(threshold + d) for d in (-1, 0, 1, rng.randint(2, 3000))} | {0})
    levels = rng.sample(choices, min(len(choices), rng.randint(2, 3)))
    return [rng.choice(levels) for _ in range(32)]


def seed_grid(rng, threshold):
    """Every second tower of two rows two apart above its neighbours, which gives eight seeds."""
    rows = rng.choice(((0, 2), (1, 3)))
    columns = rng.choice(((0, 2, 4, 6), (1, 3, 5, 7)))
    low = clamp(threshold + 1)
    high = clamp(low + rng.choice((0, 10, 5000, ET_MAX)))
    et = [0] * 32
    seeds = {tower(r, c): rng.randint(low, high) for r in rows for c in columns}
    floor = min(seeds.values())
    for index in range(32):
        et[index] = seeds.get(index, rng.randint(0, max(floor - 1, 0)))
    return et


def showers(rng, threshold):
    """One to four showers, some of them on a tower corner, summed and clamped."""
    et = [0] * 32
    for _ in range(rng.randint(1, 4)):
        row, column = rng.randrange(4), rng.randrange(8)
        energy = rng.choice((clamp(threshold + rng.randint(1, 200)), rng.randint(100, ET_MAX)))
        if rng.random() < 0.3:
            d_row, d_column = rng.choice((-1, 1)), rng.choice((-1, 1))
            shape = {(0, 0): 0.4, (d_row, 0): 0.25, (0, d_column): 0.25, (d_row, d_column): 0.1}
        else:
            shape = {(d_row, d_column): (1.0 if (d_row, d_column) == (0, 0) else
                                         rng.uniform(0, 0.5 if 0 in (d_row, d_column) else 0.25))
                     for d_row in (-1, 0, 1) for d_column in (-1, 0, 1)}
        for (d_row, d_column), weight in shape.items():
            r, c = row + d_row, column + d_column
            if 0 <= r < 4 and 0 <= c < 8:
                et[tower(r, c)] = clamp(et[tower(r, c)] + int(energy * weight))
    return et


def near_saturation(rng, threshold):
    return [rng.choice((ET_MAX, ET_MAX - 1, rng.randint(40000, ET_MAX), rng.randint(0, 3000))) for _ in range(32)]


def full_range(rng, threshold):
    scale = rng.choice((15, 300, ET_MAX))
    return [rng.randint(0, scale) for _ in range(32)]


def flat_tile(rng, threshold):
    value = rng.choice((clamp(threshold), clamp(threshold + 1), ET_MAX, rng.randint(1, ET_MAX)))
    return [value] * 32


def sparse(rng, threshold):
    return [rng.randint(1, ET_MAX) if rng.random() < 0.1 else 0 for _ in range(32)]


def isolation_boundary(rng, threshold, iso_frac):
    """An inner seed whose 3 x 3 outside its core holds iso_frac / (256 - iso_frac) of the core, which
    puts the isolation compare at equality when the towers fit."""
    divisor = math.gcd(iso_frac, 256)
    step, part = (256 - iso_frac) // divisor, iso_frac // divisor
    lowest = max(threshold + 1, step, 8)
    if lowest > ET_MAX:
        return [0] * 32
    own = rng.randint(lowest, ET_MAX)
    core = own + rng.randint(12 * own // 5, 3 * (own - 1))
    core -= core % step
    outside = part * core // step
    row, column = rng.randint(1, 2), rng.randint(1, 6)
    d_row, d_column = rng.choice((-1, 1)), rng.choice((-1, 1))
    inside = [(row + d_row, column), (row, column + d_column), (row + d_row, column + d_column)]
    around = [(row + a, column + b) for a in (-1, 0, 1) for b in (-1, 0, 1)
              if (row + a, column + b) not in inside and (a, b) != (0, 0)]
    et = [0] * 32
    et[tower(row, column)] = own
    for group, total in ((inside, core - own), (around, outside)):
        for k, (r, c) in enumerate(group):
            et[tower(r, c)] = clamp(min(own - 1, total // len(group) + (1 if k < total % len(group) else 0)))
    return et


PATTERNS = (near_threshold, few_levels, seed_grid, showers, near_saturation, full_range, flat_tile, sparse)


def random_tile(rng, settings):
    """Tower entries of one random tile for TowerSource, strips spread or packed at random."""
    threshold = settings["clu_seed"]
    if rng.random() < 0.1:
        et = isolation_boundary(rng, threshold, settings["clu_iso_frac"])
    else:
        et = rng.choice(PATTERNS)(rng, threshold)
    return {index: (value, rng.random() < 0.5) for index, value in enumerate(et) if value}


def random_settings(rng):
    seed = rng.choice((0, rng.randint(1, 16), rng.randint(17, 2000), rng.randint(2000, 40000),
                       rng.randint(40000, SEED_MAX - 1), SEED_MAX - 1, SEED_MAX))
    shift = rng.choice((0, SHIFT_MAX, rng.randint(0, SHIFT_MAX), rng.randint(0, SHIFT_MAX)))
    iso_frac = rng.choice((0, ISO_FRAC_MAX, rng.randint(1, ISO_FRAC_MAX - 1), rng.randint(1, ISO_FRAC_MAX - 1)))
    return dict(clu_seed=seed, clu_shift=shift, clu_iso_frac=iso_frac)


# the same rules with one plausible misreading each

FAULTS = (
    "threshold_inclusive", "ties_to_higher_index", "isolation_on_edge", "isolation_inclusive",
    "core_of_seed_pair", "no_saturation_rule", "energy_wraps", "sum_wraps_at_16_bits", "error_of_seed_only",
    "fine_grain_of_cluster", "descending_order",
)


def faulty_clusters(et, error, fine_grain, config, fault=None):
    """(count, eight positions) of a tile under the rules, or under one of FAULTS."""
    def value(r, c):
        return et[tower(r, c)] if 0 <= r < 4 and 0 <= c < 8 else 0

    words = []
    for row in range(4):
        for column in range(8):
            own = value(row, column)
            seed = own >= config.clu_seed if fault == "threshold_inclusive" else own > config.clu_seed
            block = [(row + d_row, column + d_column) for d_row in (-1, 0, 1) for d_column in (-1, 0, 1)
                     if 0 <= row + d_row < 4 and 0 <= column + d_column < 8]
            for r, c in block:
                before = (r, c) < (row, column)
                if fault == "ties_to_higher_index":
                    before = not before
                if (r, c) != (row, column) and (value(r, c) >= own if before else value(r, c) > own):
                    seed = False
            if not seed:
                continue

            total = sum(value(r, c) for r, c in block)
            if fault == "sum_wraps_at_16_bits":
                total &= 0xFFFF
            if fault == "core_of_seed_pair":
                core = own + max(value(row + d_row, column + d_column)
                                 for d_row, d_column in ((-1, 0), (1, 0), (0, -1), (0, 1)))
            else:
                core = max(value(r, c) + value(r, c + 1) + value(r + 1, c) + value(r + 1, c + 1)
                           for r in (row - 1, row) for c in (column - 1, column))
            saturated = any(value(r, c) == ET_MAX for r, c in block) and fault != "no_saturation_rule"
            energy = min(255, total >> config.clu_shift)
            if fault == "energy_wraps":
                energy = (total >> config.clu_shift) & 0xFF
            energy = 255 if saturated else energy
            inner = 1 <= row <= 2 and 1 <= column <= 6
            if fault == "isolation_on_edge":
                inner = True
            if fault == "isolation_inclusive":
                isolated = inner and 256 * (total - core) <= config.clu_iso_frac * total
            else:
                isolated = inner and 256 * (total - core) < config.clu_iso_frac * total
            if fault == "error_of_seed_only":
                in_error = error[tower(row, column)]
            else:
                in_error = any(error[tower(r, c)] for r, c in block)
            if fault == "fine_grain_of_cluster":
                grain = any(fine_grain[tower(r, c)] for r, c in block)
            else:
                grain = fine_grain[tower(row, column)]
            words.append(tower(row, column) << 11 | int(bool(grain)) << 10 | int(isolated) << 9
                         | int(bool(in_error)) << 8 | energy)
    if fault == "descending_order":
        words.reverse()
    count = len(words)
    return count, (words + [0] * 8)[:8]


def fault_hits(frames):
    """Per fault, the frames whose lane 2 the fault would change."""
    hits = {fault: 0 for fault in FAULTS}
    for frame in frames:
        towers = frame.towers
        for fault in FAULTS:
            result = faulty_clusters(towers.et, towers.tower_error, towers.fine_grain, frame.config, fault)
            if result != (frame.clusters.count, frame.clusters.words):
                hits[fault] += 1
    return hits


# cases that the random tiles must reach, counted on the model's frames

def _cases_of(frame):
    et = frame.towers.et
    error = frame.towers.tower_error
    clusters = frame.clusters
    seed_threshold, shift, iso_frac = settings_of(frame)
    found = set()
    if clusters.count == 8:
        found.add("eight seeds")
    if clusters.count and seed_threshold == 0:
        found.add("seeds at threshold 0")
    if clusters.count and shift in (0, SHIFT_MAX):
        found.add(f"seeds at shift {shift}")
    if ET_MAX in et and seed_threshold == SEED_MAX:
        found.add("saturated tower at threshold 65535")
    for candidate in clusters.candidates:
        row, column = divmod(candidate.tower, COLUMNS)
        own = et[candidate.tower]
        block = [(row + d_row, column + d_column) for d_row in (-1, 0, 1) for d_column in (-1, 0, 1)
                 if (d_row, d_column) != (0, 0) and 0 <= row + d_row < 4 and 0 <= column + d_column < COLUMNS]
        inner = 1 <= row <= 2 and 1 <= column <= 6
        if any(et[tower(r, c)] == own for r, c in block):
            found.add("seed with an equal neighbour after it")
        if row in (0, 3) and column in (0, COLUMNS - 1):
            found.add("corner seed")
        pair = own + max(et[tower(r, c)] for r, c in block if (r == row) != (c == column))
        if candidate.isolation and not 256 * (candidate.cluster_et - pair) < iso_frac * candidate.cluster_et:
            found.add("corner hit that keeps its isolation")
        if own == seed_threshold + 1:
            found.add("seed one above the threshold")
        if row + 1 < 4 and column + 1 < COLUMNS and et[tower(row, column + 1)] == et[tower(row + 1, column)] \
                == et[tower(row + 1, column + 1)] == own:
            found.add("flat 2 x 2 plateau")
        if candidate.isolation:
            found.add(f"isolated{' at fraction 255' if iso_frac == ISO_FRAC_MAX else ''}")
        elif inner:
            found.add(f"inner seed not isolated{' at fraction 0' if iso_frac == 0 else ''}")
        if not inner and compare_passes(candidate, iso_frac):
            found.add("edge seed that the compare would isolate")
        if candidate.error and not error[candidate.tower]:
            found.add("error beside the seed")
        if candidate.saturated:
            found.add("saturated tower")
        elif candidate.energy == 255:
            found.add("energy clamped to 255")
        elif 0 < candidate.energy < 255:
            found.add("energy below 255")
    if seed_threshold and seed_threshold in et:
        lowered = frame.config.with_changes(clu_seed=seed_threshold - 1)
        if any(et[index] == seed_threshold for index in recompute(frame, lowered).seeds):
            found.add("local maximum at the threshold")
    return found


CASES = (
    "eight seeds", "corner seed", "corner hit that keeps its isolation", "seeds at threshold 0", "seeds at shift 0",
    "seeds at shift 15",
    "saturated tower at threshold 65535", "seed with an equal neighbour after it", "seed one above the threshold",
    "flat 2 x 2 plateau", "isolated", "isolated at fraction 255", "inner seed not isolated",
    "inner seed not isolated at fraction 0", "edge seed that the compare would isolate", "error beside the seed",
    "saturated tower", "energy clamped to 255", "energy below 255", "local maximum at the threshold",
)


def case_counts(frames):
    counts = {case: 0 for case in CASES}
    for frame in frames:
        for case in _cases_of(frame):
            counts[case] += 1
    return counts
