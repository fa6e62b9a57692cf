import cocotb

from gt_model.fragments import FLUSHED, INCOMPLETE, NORMAL, REJECTED
from gt_model.timing import BC0
from harness import Setup
from scenarios import check_counters, fill_then_resync, hold_until_resync, summary, traffic_run

ORBIT = 128
READY, FULL, OUT_OF_SYNC = 0, 3, 4


def states_between(run, first, last):
    """Throttle states shown from cycle first to cycle last, the one in force at first included."""
    changes = [(cycle, state) for cycle, state in run.env.throttle() if cycle >= run.since]
    before = [state for cycle, state in changes if cycle < first][-1:]
    return before + [state for cycle, state in changes if first <= cycle <= last]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def out_of_sync_while_full(dut):
    """A missing BC0 while FULL shows OUT_OF_SYNC, and a resync with an L1A returns to READY."""
    marks = {}

    def commands(plan, rng):
        fill_then_resync(plan, marks)
        marks["no_bc0"] = 6 * ORBIT

        # the timing receiver leaves out one BC0 after the L1A FIFO has overflowed
        planned = plan.strobes

        def strobes():
            result = planned()
            result[plan.cycle(marks["no_bc0"])] &= ~BC0
            return result

        plan.strobes = strobes

    setup = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255)
    run = await traffic_run(dut, setup, salt=31, crossings=1100, commands=commands, stall=25, flush=True)
    plan = run.plan
    no_bc0 = plan.cycle(marks["no_bc0"])
    resync = plan.cycle(marks["resync"])
    hold_until_resync(run, marks)
    model = await run.finish()
    failures = run.failures + await check_counters(run, skip=("EMPTY_COUNT", "LOST_COUNT"))
    cause = await run.env.read_field("OOS_CAUSE", "BC0_MISSING")
    before = states_between(run, no_bc0 - 8 * 40, no_bc0 - 1)
    held = states_between(run, no_bc0 + 16, resync - 1)
    after = states_between(run, resync + 16, resync + 8 * 200)
    event_zero = next(e for e in model.events if e.cycle == resync)
    flushed = [e for e in model.events if e.cycle < resync and e.resolved == "flushed"]
    incomplete = [e.number for e in model.events if e.cycle >= resync
                  and (e.observed is None or e.observed.status & INCOMPLETE)]
    dut._log.info("%s; throttle %s before the missing BC0, %s up to the resync, %s after it",
                  summary(run), before, held, after)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert before == [FULL], f"throttle {before} before the missing BC0"
    assert held == [OUT_OF_SYNC], f"throttle {held} between the missing BC0 and the resync"
    assert after[:1] == [READY] and OUT_OF_SYNC not in after and FULL not in after, after
    assert cause == 1, "OOS_CAUSE.BC0_MISSING not set"
    assert flushed and all(e.observed.kind == FLUSHED for e in flushed)
    assert event_zero.number == 0 and event_zero.observed.kind in (NORMAL, REJECTED)
    # the front ends stamp their packets with the bunch count after the wrap, so every link closes
    assert not incomplete, f"events {incomplete} after the resync are incomplete"
