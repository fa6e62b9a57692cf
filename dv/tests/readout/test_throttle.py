import cocotb

from gt_model.fragments import LOST
from gt_model.showers import SparseSource
from gt_model.throttle import (
    BUSY, FULL, OUT_OF_SYNC, READY, STATE_NAMES, WARNING, check_trace, interval_trace, level_trace,
    throttle_trace,
)
from gt_model.timing import L1A, RESYNC
from harness import Setup
from readout_env import SINK_HOLD, SINK_RANDOM, SINK_READY
from scenarios import check_counters, start_sink_schedule, summary, traffic_run

ORBIT = 128
MAX_SLOTS = 8
MAX_BLOCK_BEATS = 1024
# throttle_o shows the conditions of the previous cycle, which follow their cause within 4 cycles
THROTTLE_LAG = 5
EARLY = 8

# only the L1A FIFO can reach a level, with a margin of 4 entries below each threshold
WARN = dict(SLOTS=15, L1A_FIFO=10, BLOCK_BEATS=2047)
BUSY_AT = dict(SLOTS=15, L1A_FIFO=16, BLOCK_BEATS=2047)
HYST = dict(SLOTS=0, L1A_FIFO=4, BLOCK_BEATS=0)


def setup():
    return Setup(orbit_length=ORBIT, latency=60, zs_mode=1, rin_timeout=2, warn=WARN, busy=BUSY_AT, hyst=HYST)


def no_packet(plan, l1a, link, words):
    return None, 0


def out_of_sync_intervals(run):
    """From each cause of out-of-sync to the next resync strobe."""
    resyncs = sorted(c.start for c in run.trigger.crossings if c.commands & RESYNC)
    intervals = []
    for cycle, _ in run.trigger.timing.oos_log:
        if intervals and (intervals[-1][1] is None or cycle < intervals[-1][1]):
            continue
        end = next((r for r in resyncs if r > cycle), None)
        intervals.append((cycle, end))
    return intervals


def up_crossings(changes, level):
    values = [value for _, _, value in changes]
    return sum(1 for a, b in zip(values, values[1:]) if a < level <= b)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def hysteresis_at_both_levels(dut):
    """The L1A FIFO hovers at the warning and busy thresholds; FULL and OUT_OF_SYNC still act at once."""
    for limits in (WARN, BUSY_AT):
        assert limits["SLOTS"] > MAX_SLOTS + HYST["SLOTS"]
        assert limits["BLOCK_BEATS"] > MAX_BLOCK_BEATS + HYST["BLOCK_BEATS"]
    marks = {}
    start = 76

    def commands(plan, rng):
        # hover: L1As every 5 crossings, the output released for 19 crossings and held for 11
        for k in range(48):
            plan.add(start + 5 * k, L1A)
        marks["stop"] = start + 5 * 48
        # fill the L1A FIFO past its 64 entries
        marks["fill"] = start + 290
        for k in range(66):
            plan.add(marks["fill"] + 3 * k, L1A)
        marks["oos"] = marks["fill"] + 3 * 66 + 10
        marks["resync"] = marks["oos"] + 15
        plan.add(marks["resync"], RESYNC)
        for k in range(1, 6):
            plan.add(marks["resync"] + 20 * k, L1A)
        # a strobe at phase 3 raises out-of-sync while the throttle is FULL
        misplaced = plan.cycle(marks["oos"]) + 3
        strobes = plan.strobes
        plan.strobes = lambda: {**strobes(), misplaced: 0}

    # without packets every normal event times out two crossings after its L1A and gives 22 beats,
    # so the readout links do not limit the output rate
    run = await traffic_run(dut, setup(), salt=51, crossings=720, commands=commands, stall=0, marks=False,
                            source=SparseSource(51, occupancy=0.0), mutate=no_packet, flush=True)
    plan = run.plan
    # the fill rises through both levels while the output is held and falls on every release
    schedule = [(start - 2, SINK_HOLD)]
    for first in (start + 57, start + 87, start + 117, start + 179, start + 209):
        schedule += [(first, SINK_READY), (first + 19, SINK_HOLD)]
    schedule += [(start + 239, SINK_READY), (marks["fill"] - 2, SINK_HOLD), (marks["resync"] + 2, SINK_RANDOM)]
    start_sink_schedule(run, [(plan.cycle(index), mode, 25 if mode == SINK_RANDOM else 0)
                              for index, mode in schedule])
    model = await run.finish()
    failures = run.failures + await check_counters(run, skip=("EMPTY_COUNT",))

    # expected throttle from the L1A FIFO fill that the stream shows
    resyncs = [c.start for c in run.trigger.crossings if c.commands & RESYNC]
    fill = model.fifo_changes()
    levels = level_trace(fill, WARN, BUSY_AT, HYST, resyncs)
    without = level_trace(fill, WARN, BUSY_AT, dict(HYST, L1A_FIFO=0), resyncs)
    full = [tuple(interval) for interval in model.lost_intervals] + model.queue_full_intervals
    early = {end: EARLY for _, end in model.queue_full_intervals if end is not None}
    oos = out_of_sync_intervals(run)
    expected = throttle_trace(levels, full=full, out_of_sync=oos, early=early)
    observed = [(c, s) for c, s in run.env.throttle()]
    conditions = [(levels, 0), (interval_trace(full, FULL), EARLY if model.queue_full_intervals else 0),
                  (interval_trace(oos, OUT_OF_SYNC), 0)]
    mismatches = check_trace(observed, conditions, plan.first, plan.end, THROTTLE_LAG)
    hover = [change for change in fill if change[0] < plan.cycle(marks["stop"])]
    dut._log.info("%s; L1A FIFO up through 10: %d, through 16: %d; %d level changes, %d without the margin",
                  summary(run), up_crossings(hover, 10), up_crossings(hover, 16), len(levels), len(without))
    dut._log.info("expected %s", [(c, STATE_NAMES[s]) for c, s, _ in expected])
    dut._log.info("observed %s", [(c, STATE_NAMES[s]) for c, s in observed])
    for text in mismatches:
        dut._log.error("  throttle: %s", text)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"

    # the fill hovered at both thresholds, and the margin held the levels
    assert up_crossings(hover, 10) >= 3 and up_crossings(hover, 16) >= 2
    assert len(without) >= len(levels) + 6
    assert not mismatches, mismatches[0]

    # every state in order, FULL at the first lost L1A and OUT_OF_SYNC at the misplaced strobe
    assert [s for _, s, _ in expected] == [WARNING, BUSY, WARNING, READY, WARNING, BUSY, FULL, OUT_OF_SYNC,
                                           READY], [STATE_NAMES[s] for _, s, _ in expected]
    loss = next(e for e in model.events if e.kind == LOST)
    assert model.lost_intervals[0][0] == loss.cycle
    assert oos and oos[0][0] == plan.cycle(marks["oos"]) + 3
    assert any(s == FULL and 0 <= c - loss.cycle <= THROTTLE_LAG for c, s in observed)
    assert any(s == OUT_OF_SYNC and 0 <= c - oos[0][0] <= THROTTLE_LAG for c, s in observed)
    assert observed[-1][1] == READY
