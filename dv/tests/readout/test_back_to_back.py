import cocotb

from gt_model.fragments import EMPTY, FLUSHED, LOST, NORMAL, REJECTED, TYPE_NAMES
from gt_model.showers import SparseSource
from gt_model.timing import L1A, RESYNC
from harness import Setup
from scenarios import check_counters, summary, traffic_run

ORBIT = 128
XING = 8
SPACING = 3
TWO_BEAT = (EMPTY, REJECTED, LOST, FLUSHED)
# a two-beat fragment leaves every two cycles under no backpressure
PERIOD = 2
# an empty event's descriptor is taken as ready this many cycles after its strobe, a flushed one's
# after the resync strobe
READY = 32
FIRST = 76


def no_packet(plan, l1a, link, words):
    return None, 0


def gaps(run, ready):
    """Cycles from the first beat of each two-beat fragment to that of the next, where the next one's
    descriptor was ready before the first beat of the previous one."""
    seen = [e for e in run.model.events if e.observed is not None]
    result = []
    for before, after in zip(seen, seen[1:]):
        if before.observed.kind not in TWO_BEAT or after.observed.kind not in TWO_BEAT:
            continue
        if ready(after) + READY > before.observed.first_valid:
            continue
        result.append((after, after.observed.first_valid - before.observed.first_valid))
    return result


def rate_failures(run, measured, title):
    spread = {gap: sum(1 for _, g in measured if g == gap) for gap in sorted({g for _, g in measured})}
    mean = sum(g for _, g in measured) / len(measured) if measured else 0.0
    run.log.info("%s: %d back-to-back pairs, cycles between first beats %s, mean %.2f", title, len(measured),
                 spread, mean)
    return [f"{after.name}: {TYPE_NAMES[after.observed.kind]} fragment first presented {gap} cycles after the "
            f"previous one, expected {PERIOD}" for after, gap in measured if gap != PERIOD]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def flushed_run(dut):
    """About 80 events pending behind one without packets, the last 16 of them lost, flushed by a resync
    with an L1A, tready high throughout: the flushed fragments leave every two cycles."""
    marks = {}

    def commands(plan, rng):
        for k in range(80):
            plan.add(FIRST + SPACING * k, L1A)
        marks["resync"] = FIRST + SPACING * 80 + 1
        plan.add(marks["resync"], RESYNC | L1A)
        for k in range(1, 6):
            plan.add(marks["resync"] + 20 * k, L1A)

    def before_resync(plan, l1a, link, words):
        return (None, 0) if l1a.index < marks["resync"] else (words, 0)

    # the timeout outlasts the L1As before the resync, so the first event holds every later one
    setup = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255)
    run = await traffic_run(dut, setup, salt=81, crossings=600, stall=0, commands=commands, mutate=before_resync,
                            flush=True)
    resync = run.plan.cycle(marks["resync"])
    model = await run.finish()
    failures = run.failures + await check_counters(run, skip=("EMPTY_COUNT", "LOST_COUNT"))
    before = [e for e in model.events if e.cycle < resync]
    flushed = [e for e in before if e.observed is not None and e.observed.kind == FLUSHED]
    lost = [e for e in before if e.kind == LOST]
    event_zero = next(e for e in model.events if e.cycle == resync)
    frag = event_zero.observed
    crossings = (frag.last_taken - resync) / XING if frag is not None else None
    measured = gaps(run, lambda event: resync)
    failures += rate_failures(run, measured, "flushed fragments")
    dut._log.info("%s; %d flushed, %d of them lost before the resync; event 0 ends %s crossings after the "
                  "resync", summary(run), len(flushed), len(lost),
                  f"{crossings:.1f}" if crossings is not None else "never")
    with open("resync.txt", "w") as handle:
        handle.write(f"event 0 last beat {crossings:.1f} crossings after the resync, "
                     f"{len(flushed)} flushed fragments ahead of it\n" if crossings is not None else "no event 0\n")
    for text in failures[:20]:
        dut._log.error("  %s", text)
    assert len(flushed) == len(before) == 80 and len(lost) >= 10, (len(flushed), len(before), len(lost))
    assert len(measured) >= 60, f"only {len(measured)} flushed pairs measured"
    assert frag is not None and frag.kind in (NORMAL, REJECTED) and event_zero.number == 0
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def empty_run(dut):
    """BUSY at one open slot and L1As at the 3-crossing minimum spacing without packets: each normal event
    times out, and the empty events queued behind it leave every two cycles, tready high throughout."""

    def commands(plan, rng):
        for k in range(60):
            plan.add(FIRST + SPACING * k, L1A)

    # with no margin on the slots, the level drops as soon as the timed-out event is released
    setup = Setup(orbit_length=ORBIT, latency=60, zs_mode=1, rin_timeout=40,
                  busy=dict(SLOTS=1, L1A_FIFO=48, BLOCK_BEATS=768), hyst=dict(SLOTS=0, L1A_FIFO=4, BLOCK_BEATS=32))
    run = await traffic_run(dut, setup, salt=82, crossings=360, stall=0, commands=commands, mutate=no_packet,
                            marks=False, source=SparseSource(82, occupancy=0.0))
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    kinds = run.kinds()
    measured = gaps(run, lambda event: event.cycle)
    failures += rate_failures(run, measured, "empty fragments")
    dut._log.info("%s; busy reached %d", summary(run), run.throttle_max())
    for text in failures[:20]:
        dut._log.error("  %s", text)
    assert kinds.get(EMPTY, 0) >= 40 and kinds.get(NORMAL, 0) >= 3, kinds
    assert len(measured) >= 30, f"only {len(measured)} empty pairs measured"
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"
