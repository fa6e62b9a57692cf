import cocotb

from gt_model.fragments import EMPTY, LOST, NORMAL, REJECTED
from gt_model.timing import L1A, RESYNC
from harness import Setup
from readout_env import SINK_HOLD, SINK_RANDOM
from scenarios import check_counters, start_sink_schedule, summary, traffic_run

ORBIT = 128
XING = 8
BUSY, FULL = 2, 3


def setup():
    return Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255)


def burst(plan, first, count, spacing):
    for k in range(count):
        plan.add(first + spacing * k, L1A)
    return first + spacing * (count - 1)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def held_ready_reaches_busy(dut):
    """tready held low: the throttle reaches BUSY, later L1As become empty events, none is lost."""
    marks = {}

    def commands(plan, rng):
        first = 76 + 4
        marks["last"] = burst(plan, first, 56, 10)
        marks["first"] = first
        for k in range(8):
            plan.add(marks["last"] + 40 + 24 * k, L1A)

    run = await traffic_run(dut, setup(), salt=11, crossings=900, commands=commands, stall=25)
    plan = run.plan
    hold = plan.cycle(marks["first"] + 8)
    release = plan.cycle(marks["last"] + 20)
    start_sink_schedule(run, [(hold, SINK_HOLD, 0), (release, SINK_RANDOM, 25)])
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    kinds = run.kinds()
    busy_seen = run.throttle_max(hold, release)
    dut._log.info("%s; throttle %d while held", summary(run), busy_seen)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert busy_seen == BUSY, f"throttle reached {busy_seen} while tready was held"
    assert kinds.get(EMPTY, 0) >= 4 and kinds.get(LOST, 0) == 0, kinds
    assert model.checked == len(model.events) == 64
    numbers = [f.event for f in run.fragments]
    assert numbers == list(range(64)), "one fragment per L1A, in order, consecutive numbers"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def held_ready_overflows_fifo(dut):
    """tready held past 64 L1As: lost fragments keep one fragment per L1A and consecutive numbers."""
    marks = {}

    def commands(plan, rng):
        first = 76
        marks["first"] = first
        marks["last"] = burst(plan, first, 80, 10)
        marks["resync"] = marks["last"] + 900
        plan.add(marks["resync"], RESYNC | L1A)
        for k in range(1, 5):
            plan.add(marks["resync"] + 20 * k, L1A)

    run = await traffic_run(dut, setup(), salt=12, crossings=1900, commands=commands, stall=25, flush=True)
    plan = run.plan
    hold = plan.cycle(marks["first"] - 2)
    release = plan.cycle(marks["last"] + 20)
    start_sink_schedule(run, [(hold, SINK_HOLD, 0), (release, SINK_RANDOM, 25)])
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    irq = await run.env.read_field("IRQ_STATUS", "FULL")
    kinds = run.kinds()
    dut._log.info("%s; throttle %d while held", summary(run), run.throttle_max(hold, release))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    # the first fragment's header is presented while tready is held, so its entry has left the FIFO
    assert kinds.get(LOST, 0) == 15, kinds
    assert run.throttle_max(hold, release) == FULL
    assert irq == 1
    numbers = [f.event for f in run.fragments]
    assert numbers == list(range(80)) + list(range(5)), numbers
    assert [f.kind for f in run.fragments[65:80]] == [LOST] * 15
    assert all(f.kind in (NORMAL, REJECTED) for f in run.fragments[80:])
