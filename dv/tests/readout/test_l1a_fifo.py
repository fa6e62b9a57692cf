import cocotb

from gt_model.fragments import EMPTY, FLUSHED, LOST, NORMAL, REJECTED, TYPE_NAMES
from gt_model.ldq import EVERY_KIND
from gt_model.showers import SparseSource
from gt_model.timing import ECR, L1A, RESYNC
from harness import Setup
from readout_env import SINK_HOLD, SINK_RANDOM, SINK_READY
from scenarios import check_counters, report, start_sink_schedule, summary, traffic_run

ORBIT = 128
SPACING = 3
FIRST = 76
TWO_BEAT = (EMPTY, REJECTED, LOST, FLUSHED)
# L1As of the held run that are built, ahead of the busy level
BUILT = 8


def setup(**changes):
    values = dict(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255, ldq=dict(EVERY_KIND),
                  ldq_sink=(SINK_RANDOM, 25))
    values.update(changes)
    return Setup(**values)


def burst(plan, first, count):
    for k in range(count):
        plan.add(first + SPACING * k, L1A)
    return [first + SPACING * k for k in range(count)]


def chained(run):
    """Pairs of fragments in which the second was presented in the cycle after the last beat of the first,
    so its descriptor was taken behind the one before without a gap."""
    seen = [e.observed for e in run.model.events if e.observed is not None]
    return [(before, after) for before, after in zip(seen, seen[1:])
            if after.first_valid is not None and after.first_valid <= before.last_taken + 1]


def l1as_while_draining(run, release):
    """L1A strobes from a release of the output until the last beat of the fragments of the L1As before it."""
    queued = [e.observed for e in run.model.events if e.cycle < release and e.observed is not None]
    end = max(f.last_taken for f in queued)
    return [e for e in run.model.events if release <= e.cycle < end]


def numbers_by_sequence(run, restarts):
    """Fragment event numbers split at the cycles of ECR or resync strobes."""
    groups, current, marks = [], [], sorted(restarts)
    for e in run.model.events:
        while marks and e.cycle >= marks[0]:
            marks.pop(0)
            groups.append(current)
            current = []
        if e.observed is not None:
            current.append(e.observed.event)
    return groups + [current]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def held_bursts(dut):
    """Bursts of L1As at the 3-crossing spacing, the output held from the start of each burst and released
    in its middle, so queued descriptors leave back to back while new L1As are written; an ECR between
    bursts, 25% backpressure between them."""
    marks = {"bursts": [], "ecr": []}

    def commands(plan, rng):
        for number in range(4):
            first = FIRST + 110 * number
            if number in (1, 3):
                marks["ecr"].append(first - 20)
                plan.add(first - 20, ECR)
            marks["bursts"].append(burst(plan, first, 20))

    run = await traffic_run(dut, setup(), salt=501, crossings=560, commands=commands, stall=25)
    plan = run.plan
    steps, releases = [], []
    for indices in marks["bursts"]:
        release = plan.cycle(indices[11]) + 3
        steps += [(plan.cycle(indices[0]) - 4, SINK_HOLD, 0), (release, SINK_READY, 0),
                  (plan.cycle(indices[-1] + 30), SINK_RANDOM, 25)]
        releases.append(release)
    start_sink_schedule(run, steps)
    model = await run.finish()
    failures = run.failures + await check_counters(run)

    during = [l1as_while_draining(run, release) for release in releases]
    pairs = chained(run)
    restarts = [plan.cycle(index) for index in marks["ecr"]]
    groups = numbers_by_sequence(run, restarts)
    run.log.info("%s; %d fragments behind the one before; L1As while each backlog drained %s",
                 summary(run), len(pairs), [len(d) for d in during])
    report(run, failures)
    assert [len(g) for g in groups] == [20, 40, 20], [len(g) for g in groups]
    assert all(g == list(range(len(g))) for g in groups), "event numbers restart at each ECR"
    assert all(len(d) >= 3 for d in during), "a backlog drained before the next L1A"
    assert len(pairs) >= 20, f"only {len(pairs)} fragments taken back to back"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def short_run(dut):
    """Filter rejects, then empty events of the busy level, queued behind a held output until the L1A
    FIFO fills and L1As are lost, released with L1As still coming, then a resync while lost runs wait, so
    rejected, empty, lost and flushed fragments leave back to back."""
    marks = {}

    def commands(plan, rng):
        marks["l1as"] = burst(plan, FIRST, 97)
        marks["release"] = marks["l1as"][90]
        marks["resync"] = marks["l1as"][-1] + SPACING
        plan.add(marks["resync"], RESYNC | L1A)
        for k in range(1, 6):
            plan.add(marks["resync"] + 20 * k, L1A)

    # packets only around the events that can be built, so the front ends keep pace with the spacing.
    # The busy level is reached within a few L1As of its threshold, and a normal event without packets
    # would hold the queue until its timeout.
    def built_only(plan, l1a, link, words):
        keep = l1a.ordinal < BUILT + 4 or l1a.index >= marks["resync"]
        return (words if keep else None), 0

    # noise alone stays below the window, so every built event is rejected, and the busy level at BUILT
    # entries makes the rest empty
    cfg = setup(filter_enable=True, filter_min=1500, filter_max=60000, pedestal=90, threshold_loss=3,
                busy=dict(SLOTS=8, L1A_FIFO=BUILT, BLOCK_BEATS=768), hyst=dict(SLOTS=0, L1A_FIFO=4, BLOCK_BEATS=32))
    run = await traffic_run(dut, cfg, salt=502, crossings=700, commands=commands, stall=0, marks=False,
                            source=SparseSource(502, occupancy=0.0), mutate=built_only, flush=True)
    plan = run.plan
    release = plan.cycle(marks["release"]) + 5
    resync = plan.cycle(marks["resync"])
    start_sink_schedule(run, [(plan.cycle(FIRST) - 16, SINK_HOLD, 0), (release, SINK_READY, 0)])
    model = await run.finish()
    failures = run.failures + await check_counters(run)

    kinds = run.kinds()
    pairs = [(a, b) for a, b in chained(run) if a.kind in TWO_BEAT and b.kind in TWO_BEAT]
    pending = [e for e in model.events if e.cycle < resync and e.observed is not None
               and e.observed.first_valid >= resync]
    spread = {}
    for a, b in pairs:
        spread[(TYPE_NAMES[a.kind], TYPE_NAMES[b.kind])] = spread.get((TYPE_NAMES[a.kind], TYPE_NAMES[b.kind]), 0) + 1
    run.log.info("%s; two-beat fragments behind one another %s; %d fragments still queued at the resync",
                 summary(run), spread, len(pending))
    report(run, failures)
    assert all(kinds.get(kind, 0) >= 3 for kind in TWO_BEAT), kinds
    assert len(pending) >= 8, f"only {len(pending)} fragments queued at the resync"
    assert len(pairs) >= 60, f"only {len(pairs)} two-beat fragments back to back"
    assert {a.kind for a, _ in pairs} == set(TWO_BEAT), spread
    assert [f.event for f in run.fragments] == list(range(97)) + list(range(6))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def resync_with_entries(dut):
    """Four bursts, each ended by a resync with an L1A while descriptors wait: twice with the output held,
    twice with it taking fragments at 50% backpressure."""
    marks = {"resync": [], "held": []}

    def commands(plan, rng):
        for number in range(4):
            first = FIRST + 120 * number
            indices = burst(plan, first, 12)
            resync = indices[-1] + SPACING + rng.randrange(3)
            plan.add(resync, RESYNC | L1A)
            plan.add(resync + 20, L1A)
            marks["resync"].append(resync)
            marks["held"].append((first, resync, number % 2 == 0))

    run = await traffic_run(dut, setup(), salt=503, crossings=560, commands=commands, stall=50, flush=True)
    plan = run.plan
    steps = []
    for first, resync, held in marks["held"]:
        if held:
            steps += [(plan.cycle(first) + 40, SINK_HOLD, 0), (plan.cycle(resync) + 9, SINK_RANDOM, 50)]
    start_sink_schedule(run, steps)
    model = await run.finish()
    failures = run.failures + await check_counters(run)

    kinds = run.kinds()
    cycles = [plan.cycle(r) for r in marks["resync"]]
    flushed = [sum(1 for e in model.events if before < e.cycle < cycle and e.observed is not None
                   and e.observed.kind == FLUSHED) for before, cycle in zip([0] + cycles, cycles)]
    groups = numbers_by_sequence(run, cycles)
    run.log.info("%s; flushed at each resync %s", summary(run), flushed)
    report(run, failures)
    assert all(count >= 2 for count in flushed), f"flushed fragments at each resync {flushed}"
    assert kinds.get(NORMAL, 0) >= 8, kinds
    assert [len(g) for g in groups] == [12, 14, 14, 14, 2], [len(g) for g in groups]
    assert all(g == list(range(len(g))) for g in groups)
