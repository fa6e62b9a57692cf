import cocotb

from gt_model.fragments import (
    CAND_BAD, CANDIDATE_BLOCK, EMPTY, MET_ENABLED, NORMAL, REJECTED, TYPE_NAMES, VERSION, VERSION_TIMING, words_of,
)
from gt_model.met import COEF_MAX, COEF_MIN
from gt_model.showers import ShowerSource
from gt_model.timing import L1A, RESYNC
from harness import Run, Setup, configure, read_counters, run_seed
from plan import poisson_crossings, seeded
from readout_env import SINK_HOLD, SINK_RANDOM, SINK_READY, ReadoutEnv

SETTLE = 16
XING_MASK = 0xFFFF
SATURATED_ET = 70000
# fragments that carry the status bits of the record that their L1A read
WITH_RECORD = (NORMAL, EMPTY, REJECTED)


def shower_marks(run, source, rng, medium=0.3):
    """Make each shower's tower high in the record its L1A reads, and now and then one other medium."""
    plan, setup = run.plan, run.setup
    for l1a in plan.l1as:
        shower = source.shower(l1a.ordinal)
        if shower is not None:
            plan.mark_tower(l1a, setup.latency, shower.tower, max(int(shower.energy / 4), setup.srp_high + 50))
        if rng.random() < medium:
            plan.mark_tower(l1a, setup.latency, rng.randrange(32), (setup.srp_low + setup.srp_high) // 2)


async def traffic_run(dut, setup, *, salt, crossings, mean=12, stall=25, source=None, commands=None,
                      mutate=None, delay=(3, 6), marks=True, holes=0.0, tail=200, quiet=48, flush=False, medium=0.3, resets=None, before_start=None):
    """Reset, configure, plan Poisson L1As with packets from every front end, play and score."""
    seed = run_seed()
    rng = seeded(seed, salt)
    env = ReadoutEnv(dut)
    await env.stop_stimulus()
    await env.reset()
    await configure(env, setup)
    await env.sink(SINK_RANDOM if stall else SINK_READY, stall, seed * 977 + salt)
    _, (local_mode, local_stall) = setup.local_port()
    local_from = await env.ldq_sink(local_mode, local_stall, seed * 991 + salt)
    run = Run(env, setup, seed, crossings, tail=tail)
    run.ldq_ready_from = local_from if local_mode == SINK_READY else None
    plan = await run.begin()
    first = setup.latency + SETTLE
    if commands is None:
        for index in poisson_crossings(rng, first, crossings - quiet, mean=mean):
            plan.add(index, L1A)
    else:
        commands(plan, rng)
    if resets is not None:
        run.planned_resets = resets(plan)
    run.timing()
    source = source or ShowerSource(seed * 31 + salt)
    if marks:
        shower_marks(run, source, rng, medium)
    cuts = [c.start for c in plan.crossing_list if c.commands & RESYNC] if flush else []
    cuts += [release for _, release in run.planned_resets]
    plan.place_packets(source, rng, delay=delay, mutate=mutate, holes=holes, flush=cuts)
    if before_start is not None:
        before_start(run)
    await run.start()
    run.rng = rng
    return run


async def sink_schedule(env, steps):
    """steps: (cycle, mode, stall percent) in cycle order."""
    for cycle, mode, stall in steps:
        await env.until(cycle)
        await env.sink(mode, stall, cycle)


def start_sink_schedule(run, steps):
    return cocotb.start_soon(sink_schedule(run.env, steps))


def fill_then_resync(plan, marks):
    """L1As ten crossings apart to fill a held output, then a resync with an L1A and five more L1As."""
    first = 76
    for k in range(72):
        plan.add(first + 10 * k, L1A)
    marks["first"] = first
    marks["resync"] = first + 10 * 71 + 30
    plan.add(marks["resync"], RESYNC | L1A)
    for k in range(1, 6):
        plan.add(marks["resync"] + 20 * k, L1A)


def hold_until_resync(run, marks):
    """Hold the output from just before the first L1A of fill_then_resync, 25% backpressure from its resync."""
    plan = run.plan
    return start_sink_schedule(run, [(plan.cycle(marks["first"] - 2), SINK_HOLD, 0),
                                     (plan.cycle(marks["resync"]), SINK_RANDOM, 25)])


def candidate_events(run):
    """Events whose normal fragment was seen with a candidate count above zero."""
    return [e for e in run.model.events
            if e.observed is not None and e.observed.kind == NORMAL
            and e.observed.version in (VERSION, VERSION_TIMING) and len(e.observed.beats) > CANDIDATE_BLOCK + 1
            and words_of(e.observed.beats[CANDIDATE_BLOCK])[0] & 0xF]


# transverse-energy sums

def random_met(rng, enable=True, min_et=400):
    return dict(
        met_enable=enable,
        met_min=rng.randrange(min_et),
        met_shift=rng.randrange(16),
        met_coef_x=tuple(rng.randint(COEF_MIN, COEF_MAX) for _ in range(32)),
        met_coef_y=tuple(rng.randint(COEF_MIN, COEF_MAX) for _ in range(32)),
    )


def scatter_deposits(plan, rng, rate=0.4):
    """Deposits on one to three towers in a share of all crossings, on even and odd towers by crossing so
    that no tower peaks in two crossings running, now and then a saturated one."""
    for position in range(1, len(plan.captures)):
        if rng.random() >= rate:
            continue
        for _ in range(rng.randint(1, 3)):
            tower = rng.randrange(position % 2, 32, 2)
            et = SATURATED_ET if rng.random() < 0.05 else rng.randint(20, 20000)
            plan.trigger.mark(position - 1, tower, et)


def frame_of(run, xing, before):
    """The expected trigger frame of a crossing tag, the last one captured before a cycle."""
    frames = [f for f in run.trigger.frames if f.xing == xing and f.capture < before]
    return frames[-1] if frames else None


def sum_words(frag):
    return words_of(frag.beats[CANDIDATE_BLOCK])[1:3]


def check_sums(run):
    """Status bit 13 and the sum words of every fragment against the frame that its L1A reads, the L1A
    crossing less L1B_LATENCY. Returns failures and the events whose own crossing's sums differ."""
    failures, differs = [], []
    for e in run.model.events:
        frag = e.observed
        if frag is None or frag.kind not in WITH_RECORD or e.record is None:
            continue
        latency = run.registers.field("L1B_LATENCY", "VALUE", e.cycle)
        read = frame_of(run, (e.crossing.xing - latency) & XING_MASK, e.cycle)
        own = frame_of(run, e.crossing.xing, e.cycle + 64 * 8)
        if read is None:
            failures.append(f"{e.name}: no frame of the crossing it reads")
            continue
        expected = (0, 0) if e.record.status & CAND_BAD else read.met.words
        if frag.status & MET_ENABLED != (MET_ENABLED if expected[0] >> 31 else 0):
            failures.append(f"{e.name}: {TYPE_NAMES[frag.kind]} status {frag.status:#06x}, sums of crossing "
                            f"{read.xing} {expected[0]:08x} {expected[1]:08x}")
        if frag.kind == NORMAL and tuple(sum_words(frag)) != tuple(expected):
            failures.append(f"{e.name}: sum words {sum_words(frag)[0]:08x} {sum_words(frag)[1]:08x}, crossing "
                            f"{read.xing} gives {expected[0]:08x} {expected[1]:08x}")
        if own is not None and own.met.words != read.met.words:
            differs.append(e)
    return failures, differs


def summary(run):
    kinds = ", ".join(f"{count} {TYPE_NAMES[kind]}" for kind, count in sorted(run.kinds().items()))
    return (f"{len(run.model.events)} L1As: {kinds}; {run.model.checked} fragments compared, "
            f"{len(candidate_events(run))} with candidates")


async def check_counters(run, **options):
    failures = await read_counters(run.env, run.model, **options)
    for text in failures[:20]:
        run.log.error("  counter %s", text)
    return failures


__all__ = ["Setup", "traffic_run", "summary", "candidate_events", "check_counters", "report", "L1A"]


# failures of a run logged, and every fragment of it compared
def report(run, failures):
    for text in failures[:20]:
        run.log.error("  %s", text)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"
    assert run.model.checked == len(run.model.events), \
        f"{run.model.checked} of {len(run.model.events)} fragments compared"
