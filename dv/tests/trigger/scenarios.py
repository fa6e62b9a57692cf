import os
import random

from gt_model.config import NUM_SLOTS, Segment, TriggerConfig
from gt_model.stimulus import delays_for


def random_taps(rng):
    return (
        rng.randint(-64, 64),
        rng.randint(0, 160),
        rng.randint(100, 511),
        rng.randint(0, 200),
        rng.randint(-200, 40),
        rng.randint(-512, 511),
    )


def random_map(rng, unused=6, shared=4):
    strip_map = list(range(NUM_SLOTS))
    rng.shuffle(strip_map)
    slots = rng.sample(range(NUM_SLOTS), unused + shared)
    for slot in slots[:unused]:
        strip_map[slot] = rng.randint(NUM_SLOTS, 255)
    for slot in slots[unused:]:
        strip_map[slot] = rng.randrange(NUM_SLOTS)
    return tuple(strip_map)


def random_segments(rng):
    starts = sorted(rng.sample(range(1, 40000), 15))
    starts = [rng.randint(0, 300)] + starts
    order = list(range(16))
    rng.shuffle(order) if rng.random() < 0.2 else None
    return tuple(Segment(starts[j], rng.randint(0, 255), rng.randint(0, 700)) for j in order)


def random_thresholds(rng):
    low = [rng.randint(0, 30000) for _ in range(32)]
    high = [min(0xFFFF, value + rng.randint(0, 40000)) for value in low]
    return tuple(low), tuple(high)


def random_cluster(rng):
    """Seed threshold, energy shift and isolation fraction, mostly in the range that finds seeds."""
    seed = rng.choice([0, rng.randint(1, 800), rng.randint(800, 6000), rng.randint(6000, 30000), 0xFFFF])
    return dict(clu_seed=seed, clu_shift=rng.randint(0, 15), clu_iso_frac=rng.randint(0, 255))


def random_config(rng, orbit_length, links, front_end_offset=2, capture_phase=2):
    low, high = random_thresholds(rng)
    tet_min = rng.randint(0, 150000)
    # a stream of its own, so that the draws above and after the call keep their values
    cluster = random_cluster(random.Random(tet_min * 31 + orbit_length))
    return TriggerConfig(
        orbit_len=orbit_length,
        capture_phase=capture_phase,
        bx_offset=max(link.lag for link in links) + front_end_offset,
        delays=delays_for(links),
        shift=rng.randint(3, 7),
        five_tap=rng.random() < 0.5,
        fg_ratio=rng.randint(120, 255),
        fg_min=rng.randint(0, 2000),
        taps=random_taps(rng),
        strip_map=random_map(rng),
        segments=random_segments(rng),
        tet_offset=rng.randint(-60000, 60000),
        tet_min=tet_min,
        tet_max=tet_min + rng.randint(0, 120000),
        srp_low=low,
        srp_high=high,
        **cluster,
    )


def run_seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def seeded(seed, salt):
    return random.Random(seed * 7919 + salt)
