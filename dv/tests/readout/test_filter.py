import cocotb

from gt_model.fragments import INCOMPLETE, NORMAL, REJECTED
from gt_model.timing import L1A
from harness import Setup
from readout_env import SINK_HOLD, SINK_RANDOM
from scenarios import check_counters, start_sink_schedule, summary, traffic_run
from test_errors import corrupt_crc

ORBIT = 128


def filter_setup():
    # noise alone keeps almost nothing at the normal threshold, so only showers pass the window
    return Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255, filter_enable=True,
                 filter_min=1500, filter_max=60000, pedestal=90, threshold_loss=3,
                 force_mask={4: 0x3, 20: 0x1000000})


async def rejects(dut, salt, stall, holds):
    def mutate(plan, l1a, link, words):
        # a bad link on some events that the window would reject
        if link == 9 and l1a.ordinal % 6 == 2:
            return corrupt_crc(words), 0
        return words, 0

    run = await traffic_run(dut, filter_setup(), salt=salt, crossings=6 * ORBIT, mean=12, stall=stall,
                            mutate=mutate)
    if holds:
        plan = run.plan
        steps = []
        for k in range(holds):
            start = plan.cycle(100 + 150 * k)
            steps += [(start, SINK_HOLD, 0), (start + 8 * 40, SINK_RANDOM, stall)]
        start_sink_schedule(run, steps)
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    kinds = run.kinds()
    bad_link = [e for e in model.events if e.ordinal % 6 == 2 and e.expected_kind == NORMAL]
    passed_incomplete = [e for e in bad_link if e.decision.incomplete and not e.decision.in_window]
    dut._log.info("%s; %d incomplete events outside the window passed", summary(run), len(passed_incomplete))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert kinds.get(REJECTED, 0) >= 5 and kinds.get(NORMAL, 0) >= 5, kinds
    assert passed_incomplete, "no incomplete event outside the window was seen to pass"
    for event in passed_incomplete:
        assert event.observed.kind == NORMAL and event.observed.status & INCOMPLETE
    return run


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reject_without_backpressure(dut):
    """Filter on, short blocks, no backpressure: rejects and accepts checked fragment by fragment."""
    await rejects(dut, 51, 0, 0)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reject_under_backpressure(dut):
    """The same with 25% random backpressure and tready held low for 40 crossings at a time."""
    await rejects(dut, 52, 25, 3)
