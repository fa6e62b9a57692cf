import cocotb

from gt_model.fragments import EMPTY, FLUSHED, NORMAL, REJECTED, TYPE_NAMES
from gt_model.ldq import EVERY_KIND
from gt_model.timing import L1A, RESYNC
from harness import Setup
from readout_env import SINK_HOLD, SINK_RANDOM, SINK_TOGGLE
from scenarios import check_counters, start_sink_schedule, summary, traffic_run

ORBIT = 128
XING = 8
SPACING = 3
# (first crossing, L1As) of each burst at the minimum spacing
BURSTS = ((76, 24), (260, 24), (520, 16))
# the resync falls on this L1A of the second burst
RESYNC_AT = 12
# main output held from these crossings, 25% random backpressure otherwise
HOLDS = ((88, 30), (272, 30))
STALL = 25
CROSSINGS = 760


def burst_plan(marks):
    def commands(plan, rng):
        for first, count in BURSTS:
            for k in range(count):
                plan.add(first + SPACING * k, L1A)
        marks["resync"] = BURSTS[1][0] + SPACING * RESYNC_AT
        plan.add(marks["resync"], RESYNC)
    return commands


def fifo_peak(model):
    return max((value for _, _, value in model.fifo_changes()), default=0)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def bursts_under_backpressure(dut):
    """Bursts of L1As three crossings apart while the main output is held or backpressured, a resync with
    an L1A in the middle of one burst, and the local port with every kind selected and tready high in
    every other cycle: the main fragments, the counters and the local words against the model."""
    marks = {}
    setup = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255, filter_enable=True,
                  filter_min=1500, filter_max=60000, pedestal=90, threshold_loss=3,
                  ldq=dict(EVERY_KIND), ldq_sink=(SINK_TOGGLE, 0))
    run = await traffic_run(dut, setup, salt=95, crossings=CROSSINGS, stall=STALL, flush=True,
                            commands=burst_plan(marks))
    plan = run.plan
    steps = []
    for first, length in HOLDS:
        steps += [(plan.cycle(first), SINK_HOLD, 0), (plan.cycle(first + length), SINK_RANDOM, STALL)]
    start_sink_schedule(run, steps)
    model = await run.finish()
    failures = run.failures + await check_counters(run)

    resync = plan.cycle(marks["resync"])
    kinds = run.kinds()
    segment = run.local.final
    arrived = set(segment.arrived)
    copied = {TYPE_NAMES[c.fragment.type] for c in segment.choices if c.index in arrived}
    taken = [w[0] for w in segment.words]
    back_to_back = sum(1 for a, b in zip(taken, taken[1:]) if b - a == 1)
    dut._log.info("%s; L1A FIFO up to %d entries; local-DAQ port: %s, copied kinds %s, %d words in consecutive "
                  "cycles", summary(run), fifo_peak(model), run.local.summary(), sorted(copied), back_to_back)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert any(e.cycle == resync for e in model.events), "no L1A in the resync crossing"
    assert {NORMAL, EMPTY, FLUSHED} <= set(kinds) and kinds.get(REJECTED, 0) + kinds.get(NORMAL, 0) >= 10, kinds
    assert fifo_peak(model) >= 16, "the L1A FIFO never held more than a few entries"
    assert {"normal", "empty", "flushed"} <= copied, copied
    assert len(taken) > 100 and back_to_back == 0, "local tready did not toggle"
