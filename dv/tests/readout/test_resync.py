import cocotb

from gt_model.fragments import FLUSHED, LOST, NORMAL, REJECTED
from gt_model.timing import ECR, L1A, RESYNC
from harness import Setup
from readout_env import SINK_HOLD, SINK_RANDOM
from scenarios import (check_counters, fill_then_resync, hold_until_resync, start_sink_schedule, summary,
                       traffic_run)

ORBIT = 128
XING = 8
FULL = 3
RESYNC_TARGET = 64

# words of packets dropped at a resync are not counted the same way by every reading of the rules
AROUND_RESYNC = ()


def setup(mode=2, timeout=255):
    return Setup(orbit_length=ORBIT, latency=60, zs_mode=mode, rin_timeout=timeout)


def fragment_of(run, event):
    for frag in run.fragments:
        if frag is event.observed:
            return frag
    return None


@cocotb.test(timeout_time=200, timeout_unit="us")
async def resync_from_full(dut):
    """From FULL, resync with an L1A in its crossing: cut, flushed fragments, event 0 within 64 crossings."""
    marks = {}
    run = await traffic_run(dut, setup(), salt=21, crossings=1100, stall=25, flush=True,
                            commands=lambda plan, rng: fill_then_resync(plan, marks))
    plan = run.plan
    resync = plan.cycle(marks["resync"])
    hold_until_resync(run, marks)
    model = await run.finish()
    failures = run.failures + await check_counters(run, skip=AROUND_RESYNC + ("EMPTY_COUNT", "LOST_COUNT"))
    before = [e for e in model.events if e.cycle < resync]
    event_zero = next(e for e in model.events if e.cycle == resync)
    frag = event_zero.observed
    cut = [e for e in before if e.resolved == "truncated"]
    flushed = [e for e in before if e.resolved == "flushed"]
    crossings = (frag.last_taken - resync) / XING if frag else None
    dut._log.info("%s; throttle before the resync %d; %d cut, %d flushed; event 0 ends %.1f crossings "
                  "after the resync", summary(run), run.throttle_max(resync - 200, resync - 1), len(cut),
                  len(flushed), crossings or -1)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert run.throttle_max(resync - 200, resync - 1) == FULL
    assert len(cut) == 1 and len(cut) + len(flushed) == len(before)
    assert all(f.kind == FLUSHED for f in run.fragments[1:len(before)])
    assert [f.event for f in run.fragments[:len(before)]] == [e.number for e in before]
    assert event_zero.number == 0 and frag.kind in (NORMAL, REJECTED) and not frag.is_truncated
    with open("resync.txt", "w") as handle:
        handle.write(f"event 0 last beat {crossings:.1f} crossings after the resync\n")
    assert crossings <= RESYNC_TARGET, f"event 0 ended {crossings:.1f} crossings after the resync"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def resync_cuts_fragment(dut):
    """Resync while long unsuppressed fragments stream out under backpressure: one is cut mid-way."""
    marks = {}

    def commands(plan, rng):
        for k in range(14):
            plan.add(76 + 30 * k, L1A)
        marks["resync"] = 76 + 30 * 13 + 7
        plan.add(marks["resync"], RESYNC | L1A)
        plan.add(marks["resync"] + 150, L1A)

    run = await traffic_run(dut, setup(mode=0), salt=22, crossings=900, commands=commands, stall=25,
                            flush=True)
    model = await run.finish()
    failures = run.failures + await check_counters(run, skip=AROUND_RESYNC + ("EMPTY_COUNT", "LOST_COUNT"))
    resync = run.plan.cycle(marks["resync"])
    cut = [e for e in model.events if e.resolved == "truncated"]
    flushed = [e for e in model.events if e.resolved == "flushed"]
    dut._log.info("%s; %d cut after %s beats, %d flushed", summary(run), len(cut),
                  [len(e.observed.beats) - 1 for e in cut], len(flushed))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert len(cut) == 1 and 2 < len(cut[0].observed.beats) < len(cut[0].beats), "no fragment cut mid-way"
    assert flushed, "no pending event was flushed"
    after = [e for e in model.events if e.cycle >= resync]
    assert [e.number for e in after] == [0, 1]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def resync_and_ecr_with_pending(dut):
    """Pending events split by ECRs and by a second resync, all flushed with their own numbers, in order."""
    marks = {}

    def commands(plan, rng):
        index = 76
        marks["first"] = index
        for k in range(6):
            plan.add(index + 4 * k, L1A)
        plan.add(index + 26, ECR)
        for k in range(4):
            plan.add(index + 30 + 5 * k, L1A)
        plan.add(index + 60, ECR | L1A)
        for k in range(5):
            plan.add(index + 63 + 3 * k, L1A)
        marks["resyncs"] = (index + 80, index + 104)
        plan.add(index + 80, RESYNC | ECR | L1A)
        for k in range(1, 4):
            plan.add(index + 80 + 4 * k, L1A)
        plan.add(index + 95, ECR)
        plan.add(index + 97, L1A)
        plan.add(index + 99, L1A)
        plan.add(index + 104, RESYNC | L1A)
        for k in range(1, 6):
            plan.add(index + 104 + 24 * k, L1A)

    run = await traffic_run(dut, setup(mode=1), salt=23, crossings=500, commands=commands, stall=25,
                            flush=True)
    plan = run.plan
    second = plan.cycle(marks["resyncs"][1])
    start_sink_schedule(run, [(plan.cycle(marks["first"] + 2), SINK_HOLD, 0), (second, SINK_RANDOM, 25)])
    model = await run.finish()
    failures = run.failures + await check_counters(run, skip=AROUND_RESYNC)
    numbers = [e.number for e in model.events]
    before = [e for e in model.events if e.cycle < second]
    after = [e for e in model.events if e.cycle >= second]
    resolved = [e.resolved for e in before]
    dut._log.info("%s; numbers %s; before the second resync %s", summary(run), numbers,
                  {r: resolved.count(r) for r in set(resolved)})
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    expected = [*range(6), *range(4), *range(6), *range(4), *range(2), *range(6)]
    assert numbers == expected and [f.event for f in run.fragments] == expected
    assert resolved.count("truncated") <= 1 and resolved.count("flushed") >= len(before) - 2
    assert all(f.kind == FLUSHED for f in run.fragments[1:len(before)])
    assert all(e.observed.kind in (NORMAL, REJECTED) for e in after)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def two_resyncs_with_old_packets(dut):
    """Two resyncs five crossings apart while the front ends still send the old events' packets."""
    marks = {}

    def commands(plan, rng):
        index = 76
        for k in range(10):
            plan.add(index + 9 * k, L1A)
        first = index + 9 * 9 + 4
        marks["resyncs"] = (first, first + 5)
        plan.add(first, RESYNC | L1A)
        plan.add(first + 2, L1A)
        plan.add(first + 5, RESYNC | L1A)
        for k in range(1, 8):
            plan.add(first + 5 + 14 * k, L1A)

    run = await traffic_run(dut, setup(mode=2), salt=24, crossings=500, commands=commands, stall=25)
    model = await run.finish()
    failures = run.failures + await check_counters(run, skip=AROUND_RESYNC)
    second = run.plan.cycle(marks["resyncs"][1])
    after = [e for e in model.events if e.cycle >= second]
    mismatches = sum(link.counters.header_mismatch for link in model.links)
    missing = sum(link.counters.missing for link in model.links)
    dut._log.info("%s; %d old packets discarded, %d slots closed missing", summary(run), mismatches, missing)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert mismatches > 32, "old packets must reach the links after the resyncs"
    assert missing == 0
    assert [e.number for e in after] == list(range(8))
    assert all(e.decision is not None and not e.decision.incomplete for e in after if e.kind == NORMAL)
