from dataclasses import dataclass

from gt_model.fragments import CLOSE_OK, FIRST_BLOCK, NORMAL, TYPE_NAMES, words_of
from gt_model.readout import CHANNELS, NUM_LINKS, SAMPLE_MAX, packet
from gt_model.showers import SHAPE
from gt_model.timing import CYCLES_PER_XING
from halo_bench import HaloScript
from harness import COUNTER_MAX, Run, Setup, configure, run_seed
from plan import seeded
from readout_env import SINK_RANDOM, SINK_READY, ReadoutEnv
from scenarios import check_counters

PEDESTAL = 100
QUIET = (PEDESTAL,) * 6
TIME_SCALE = 32
FRONT_END_DELAY = 3
TIMING_VERSION = 2
BLOCK_TOWERS = 8
FLAG_NAMES = ("LOW", "MEDIUM", "HIGH_NB", "FORCED")


@dataclass
class TimingSetup(Setup):
    zs_mode: int = 2
    rin_timeout: int = 100
    time_mode: int = 1
    time_low: int = 48
    time_high: int = 100
    time_pedestal: int = PEDESTAL
    time_amplitude: int = 60


async def write_timing(env, mode, low, high, pedestal, amplitude):
    await env.write_reg("TIME_CFG", MODE=mode, TLO=low, THI=high)
    await env.write_reg("TIME_PED", PEDESTAL=pedestal)
    await env.write_reg("TIME_AMP", MIN=amplitude)


async def configure_timing(env, setup):
    await configure(env, setup)
    await write_timing(env, setup.time_mode, setup.time_low, setup.time_high, setup.time_pedestal,
                       setup.time_amplitude)


# channel samples

def clamp(value):
    return min(max(value, 0), SAMPLE_MAX)


def pulse(amplitude, shift=0, pedestal=PEDESTAL):
    """The front-end pulse shape, moved later by `shift` samples, over a flat pedestal."""
    return [clamp(pedestal + round(amplitude * (SHAPE[i - shift] if 0 <= i - shift < 6 else 0.0)))
            for i in range(6)]


def weighted(total, weight, pedestal=PEDESTAL):
    """Samples whose amplitudes above the pedestal sum to `total`, with index-weighted sum `weight`."""
    index, rest = divmod(weight, total)
    amplitudes = [0] * 6
    amplitudes[index] = total - rest
    if rest:
        amplitudes[index + 1] = rest
    return [clamp(pedestal + a) for a in amplitudes]


def at_bound(bound, offset, near):
    """The first amplitude S from `near` on, and W, with 32 W - bound S equal to `offset`."""
    total = near
    while (bound * total + offset) % TIME_SCALE:
        total += 1
    return total, (bound * total + offset) // TIME_SCALE


def random_channel(rng, quiet=0.6, low_peak=111, high_peak=139):
    """Quiet, or else in time, early, late or between the two thresholds, at random."""
    if rng.random() < quiet:
        return list(QUIET)
    kind = rng.randrange(4)
    if kind == 0:
        return pulse(rng.randint(60, 3000))
    if kind == 1:
        return pulse(rng.randint(60, 3000), -2)
    if kind == 2:
        return pulse(rng.randint(60, 3000), rng.choice((1, 2)))
    return pulse(rng.randint(low_peak, high_peak) - PEDESTAL, rng.choice((-2, 0, 2)))


class CaseSource:
    """Quiet channels everywhere except those that a case sets."""

    def __init__(self):
        self.channels = {}

    def set(self, ordinal, link, channel, samples):
        assert len(samples) == 6 and all(0 <= s <= SAMPLE_MAX for s in samples), samples
        self.channels[(ordinal, link, channel)] = list(samples)

    def shower(self, ordinal):
        return None

    def samples(self, ordinal, link):
        return [list(self.channels.get((ordinal, link, channel), QUIET)) for channel in range(CHANNELS)]


# runs

def default_place(plan, l1a, link, words, free):
    return [(max(l1a.cycle + CYCLES_PER_XING * FRONT_END_DELAY + link % 4, free), words)]


async def timing_run(dut, setup, *, salt, crossings, commands, source, place=default_place, marks=(),
                     halo=False, stall=25, tail=160):
    """Reset, configure, play directed L1As with the packets that `place` puts on every link, and return
    the run. place(plan, l1a, link, words, free) gives (start cycle, words) pairs, free being the first
    cycle after the link's previous packet."""
    seed = run_seed()
    rng = seeded(seed, salt)
    env = ReadoutEnv(dut)
    await env.stop_stimulus()
    await env.reset()
    await configure_timing(env, setup)
    await env.sink(SINK_RANDOM if stall else SINK_READY, stall, seed * 977 + salt)
    run = Run(env, setup, seed, crossings, tail=tail)
    plan = await run.begin()
    for index, command in commands:
        plan.add(index, command)
    run.timing()
    for ordinal, tower, level in marks:
        et = setup.srp_high + 100 if level == "high" else (setup.srp_low + setup.srp_high) // 2
        plan.mark_tower(plan.l1as[ordinal], setup.latency, tower, et)
    if halo:
        # no neighbour answers, so the missing north halo forces row 0
        script = HaloScript(len(plan.strobes()), rng)
        script.silence()
        run.halo = script
    free = [0] * NUM_LINKS
    for l1a in plan.l1as:
        for link in range(NUM_LINKS):
            words = packet(l1a.number, l1a.bunch, source.samples(l1a.ordinal, link))
            for start, sent in place(plan, l1a, link, words, free[link]):
                plan.put(link, start, sent)
                free[link] = start + len(sent)
    await run.start()
    run.rng = rng
    return run


async def check_listed(run):
    """RL_COUNT_E.LISTED of every link against the model's count of listed channels."""
    failures = []
    for link in range(NUM_LINKS):
        counters = run.model.links[link].counters
        want, slack = counters.listed, counters.listed_slack
        seen = await run.env.read_field("RL_COUNT_E", "LISTED", link)
        if want - slack <= seen <= want and want < COUNTER_MAX:
            continue
        if seen != min(want, COUNTER_MAX):
            failures.append(f"link {link} RL_COUNT_E.LISTED {seen}, model {want}"
                            + (f" less up to {slack} cut by the resync" if slack else ""))
    return failures


def listed_in_fragments(model):
    """Late channels per link in the model's normal fragments."""
    counts = [0] * NUM_LINKS
    for event in model.events:
        blocks = data_blocks(event.beats) if event.beats else None
        if not blocks:
            continue
        for link, tower in blocks.items():
            if tower.status == CLOSE_OK:
                counts[link] += bin(tower.late).count("1")
    return counts


async def score(run, resync=False):
    """Model, invariant, counters and RL_COUNT_E of a finished run. Returns the model and failures."""
    model = await run.finish()
    failures = list(run.failures) + await check_counters(run)
    listed = await check_listed(run)
    for text in listed:
        run.log.error("  counter %s", text)
    failures += listed
    if not resync:
        from_fragments = listed_in_fragments(model)
        for link in range(NUM_LINKS):
            if from_fragments[link] != model.links[link].counters.listed:
                failures.append(f"model: link {link} lists {model.links[link].counters.listed} channels, its "
                                f"fragments {from_fragments[link]}")
    total = sum(link.counters.listed for link in model.links)
    kinds = {}
    for event in model.events:
        kinds[TYPE_NAMES[event.expected_kind]] = kinds.get(TYPE_NAMES[event.expected_kind], 0) + 1
    run.log.info("%d L1As %s, %d fragments compared, %d channels listed; invariant: %s", len(model.events),
                 kinds, model.checked, total, run.invariant.summary())
    return model, failures


# fragment blocks

@dataclass
class Tower:
    status: int
    flag: int
    kept: int
    late: int


def data_blocks(beats):
    """Per link the block status, flag, kept mask and late mask of a normal fragment, or None."""
    words = [w for b in beats for w in words_of(b)]
    if len(beats) < FIRST_BLOCK + 2 or words[1] >> 29 != NORMAL:
        return None
    timing = (words[1] >> 25) & 0xF == TIMING_VERSION
    towers = {}
    position = 4 * FIRST_BLOCK
    for builder in range(4):
        header = words[position]
        for j in range(BLOCK_TOWERS):
            tower_word = words[position + 1 + j]
            late = words[position + 1 + BLOCK_TOWERS + j] if timing else 0
            towers[BLOCK_TOWERS * builder + j] = Tower((header >> (2 * j)) & 3, tower_word >> 30,
                                                      tower_word & 0x1FFFFFF, late)
        position += 4 * max((header >> 16) & 0xFF, 1)
    return towers


def version_of(beats):
    return (words_of(beats[0])[1] >> 25) & 0xF


class Intent:
    """What a case is built to show, checked on the model's expected fragments (and so, through the
    bit-exact comparison, on the design's)."""

    def __init__(self, model):
        self.model = model
        self.failures = []

    def event(self, ordinal):
        return self.model.events[ordinal]

    def blocks(self, ordinal):
        event = self.event(ordinal)
        blocks = data_blocks(event.beats) if event.beats else None
        if blocks is None:
            self.failures.append(f"intent: L1A {ordinal} has no normal fragment in the model")
        return blocks

    def check(self, condition, text):
        if not condition:
            self.failures.append(f"intent: {text}")
        return condition

    def status(self, ordinal, link, want):
        blocks = self.blocks(ordinal)
        if blocks is not None:
            self.check(blocks[link].status == want, f"L1A {ordinal} link {link} closed {blocks[link].status}, "
                                                    f"the case needs {want}")

    def channel(self, ordinal, link, channel, kept, late, why=""):
        blocks = self.blocks(ordinal)
        if blocks is None:
            return
        tower = blocks[link]
        seen = (bool(tower.kept >> channel & 1), bool(tower.late >> channel & 1))
        self.check(seen == (kept, late), f"L1A {ordinal} link {link} ({FLAG_NAMES[tower.flag]}) channel "
                                         f"{channel} {why}: kept, late {seen}, the case needs {(kept, late)}")

    def version(self, ordinal, want):
        event = self.event(ordinal)
        if self.check(event.beats is not None, f"L1A {ordinal} has no expected fragment"):
            self.check(version_of(event.beats) == want,
                       f"L1A {ordinal} version {version_of(event.beats)}, the case needs {want}")


def observed_status(event):
    """Close status of every link as the design's fragment shows it, or None."""
    if event.observed is None:
        return None
    blocks = data_blocks(event.observed.beats)
    return None if blocks is None else {link: tower.status for link, tower in blocks.items()}


def report(run, failures, limit=20):
    for text in failures[:limit]:
        run.log.error("  %s", text)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"
