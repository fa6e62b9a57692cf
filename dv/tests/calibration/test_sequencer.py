import cocotb

from bench import (
    CALIBRATION_BIT, FLAG_WORD_BEAT, PULSE_OFFSET, Case, CalSetup, Step, arm, calibration_events,
    calibration_run, report, score, stop,
)
from gt_model.fragments import NORMAL, TYPE_NAMES, words_of
from gt_model.regs import REGS
from gt_model.timing import ECR, L1A, RESYNC
from harness import Setup
from readout_env import SINK_HOLD, SINK_READY
from scenarios import start_sink_schedule

ORBIT = 64
LATENCY = 20
DELAY = LATENCY + PULSE_OFFSET
FIRE_BUNCH = 56
XING = 8
SELECTIVE, GLOBAL = 2, 1


def setup(**changes):
    values = dict(orbit_length=ORBIT, latency=LATENCY, zs_mode=GLOBAL, rin_timeout=64)
    values.update(changes)
    return Setup(**values)


def crossing_of(run, event):
    return (event.cycle - run.plan.first) // XING


def kinds_of(events):
    return [TYPE_NAMES[e.observed.kind] if e.observed is not None else None for e in events]


class Expect:
    def __init__(self, failures):
        self.failures = failures

    def that(self, condition, text):
        if not condition:
            self.failures.append(text)

    def registers(self, run, **fields):
        for key, value in fields.items():
            name, field_name = key.split("__")
            if name not in run.cal_registers:
                self.failures.append(f"{name} not read")
                continue
            seen = run.cal_registers[name][field_name]
            self.that(seen == value, f"{name}.{field_name} {seen}, the case expects {value}")


async def play(dut, case, salt, crossings, cfg=None, stall=0, arm_at=None, during=None, tail=120):
    run = await calibration_run(dut, cfg or setup(), case, salt=salt, crossings=crossings, stall=stall, tail=tail)
    await arm(run, at=arm_at)
    if during is not None:
        await during(run)
    model, failures = await score(run)
    return run, model, Expect(failures)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def full_sequence(dut):
    """Three steps with their own masks and amplitudes, every second orbit, ended with DONE and the
    interrupt, with selective suppression for physics and none for calibration events."""
    steps = [Step(0x320, 2, 0x0000_0101), Step(0x650, 1, 0x00F0_0000), Step(0xFFF, 2, 0x8000_0010)]
    case = Case(CalSetup(steps, period=2, fire_bunch=FIRE_BUNCH, delay=DELAY, zs_mode=0))
    run, model, expect = await play(dut, case, salt=301, crossings=780, cfg=setup(zs_mode=SELECTIVE))
    events = calibration_events(model)
    expect.that(len(case.pulses) == 5, f"central trigger planned {len(case.pulses)} pulses")
    expect.that(kinds_of(events) == ["normal"] * 5, f"calibration events {kinds_of(events)}")
    expect.registers(run, CAL_STATUS__DONE=1, CAL_STATUS__RUNNING=0, CAL_STATUS__ARMED=0,
                     CAL_COUNT_A__FIRED=5, CAL_COUNT_A__READ_OUT=5, CAL_COUNT_B__MISSED=0,
                     CAL_COUNT_B__REFUSED=0, CAL_COUNT_C__SKIPPED=0, IRQ_STATUS__CAL_DONE=1)
    report(expect.failures)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def loop_two_passes(dut):
    """A looped sequence of two steps run through two passes and stopped: PASS counts 2, no DONE."""
    steps = [Step(0x200, 1, 0x0000_F000), Step(0x400, 2, 0x0300_0000)]
    case = Case(CalSetup(steps, loop=True, fire_bunch=FIRE_BUNCH, delay=DELAY, zs_mode=SELECTIVE), stop=540)

    async def during(run):
        await stop(run, case.stop)

    run, model, expect = await play(dut, case, salt=302, crossings=640, during=during)
    events = calibration_events(model)
    expect.that([(p.step, p.pulse) for p in case.pulses] == [(0, 0), (1, 0), (1, 1)] * 2,
                f"central trigger planned {[(p.step, p.pulse) for p in case.pulses]}")
    expect.that(kinds_of(events) == ["normal"] * 6, f"calibration events {kinds_of(events)}")
    expect.registers(run, CAL_STATUS__PASS=2, CAL_STATUS__DONE=0, CAL_STATUS__RUNNING=0,
                     CAL_STATUS__ARMED=0, CAL_COUNT_A__FIRED=6, CAL_COUNT_A__READ_OUT=6,
                     IRQ_STATUS__CAL_DONE=0)
    report(expect.failures)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def start_mid_orbit(dut):
    """CMD.CAL_START written mid-orbit after an ECR: ARMED until the next ECR, no firing before the
    bunch 0 that follows it."""
    early_ecr, written, probe = 40, 100, 120
    steps = [Step(0x500, 2, 0x0001_0002)]
    case = Case(CalSetup(steps, fire_bunch=FIRE_BUNCH, delay=DELAY), command=150,
                extra=lambda plan, rng: plan.add(early_ecr, ECR))
    reads = {}

    async def during(run):
        await run.env.until(run.plan.cycle(probe))
        reads["status"] = await run.env.access(False, REGS.address("CAL_STATUS"))

    run, model, expect = await play(dut, case, salt=303, crossings=420, arm_at=written, during=during)
    calibration = model.calibration
    seen = REGS["CAL_STATUS"].decode(reads["status"].read_data)
    expected = calibration.status(reads["status"].cycle)
    expect.that(seen == expected, f"CAL_STATUS while armed {seen}, model {expected}")
    expect.that(seen["ARMED"] == 1 and seen["RUNNING"] == 0, f"CAL_STATUS while armed {seen}")
    start = (case.command // ORBIT + 1) * ORBIT
    first = [f.crossing.xing for f in calibration.firings]
    expect.that(first[:1] == [start + FIRE_BUNCH], f"first firing in crossing {first[:1]}, expected "
                f"{start + FIRE_BUNCH}")
    expect.that(kinds_of(calibration_events(model)) == ["normal"] * 2,
                f"calibration events {kinds_of(calibration_events(model))}")
    expect.registers(run, CAL_STATUS__DONE=1, CAL_COUNT_A__FIRED=2, CAL_COUNT_A__READ_OUT=2,
                     IRQ_STATUS__CAL_DONE=1)
    report(expect.failures)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def missed_l1a(dut):
    """The central trigger withholds the second calibration L1A: MISSED counts it, no event is marked."""
    steps = [Step(0x300, 3, 0x0000_0081)]
    case = Case(CalSetup(steps, fire_bunch=FIRE_BUNCH, delay=DELAY), withheld=(1,))
    run, model, expect = await play(dut, case, salt=304, crossings=420)
    events = calibration_events(model)
    missed = case.pulses[1].calibration
    expect.that(all(crossing_of(run, e) != missed for e in model.events), "an L1A in the withheld crossing")
    expect.that(kinds_of(events) == ["normal"] * 2, f"calibration events {kinds_of(events)}")
    expect.registers(run, CAL_COUNT_A__FIRED=3, CAL_COUNT_A__READ_OUT=2, CAL_COUNT_B__MISSED=1,
                     CAL_COUNT_B__REFUSED=0, CAL_STATUS__DONE=1)
    report(expect.failures)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def early_and_late_l1a(dut):
    """Calibration L1As one crossing early and one crossing late: physics events without the mark,
    each pulse counted as missed."""
    steps = [Step(0x300, 3, 0x0000_4400)]
    case = Case(CalSetup(steps, fire_bunch=FIRE_BUNCH, delay=DELAY), shifted={0: -1, 1: 1})
    run, model, expect = await play(dut, case, salt=305, crossings=420)
    shifted = {case.pulses[0].calibration - 1, case.pulses[1].calibration + 1}
    moved = [e for e in model.events if crossing_of(run, e) in shifted]
    expect.that(len(moved) == 2, f"{len(moved)} L1As in the shifted crossings")
    for event in moved:
        seen = event.observed
        expect.that(event.calibration is None, f"{event.name} marked as a calibration event")
        expect.that(seen is not None and seen.kind == NORMAL and not seen.status & CALIBRATION_BIT
                    and words_of(seen.beats[FLAG_WORD_BEAT])[3] == 0,
                    f"{event.name}: not a normal physics fragment without the calibration word")
    expect.that(kinds_of(calibration_events(model)) == ["normal"], "the third pulse not read out")
    expect.registers(run, CAL_COUNT_A__FIRED=3, CAL_COUNT_A__READ_OUT=1, CAL_COUNT_B__MISSED=2,
                     CAL_STATUS__DONE=1)
    report(expect.failures)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def refused_while_busy(dut):
    """A physics L1A four crossings ahead holds a slot with the busy level at one slot, so the first
    calibration L1A becomes an empty fragment with status bit 12 and is counted as refused."""
    steps = [Step(0x300, 2, 0x0000_0003)]
    cal = CalSetup(steps, fire_bunch=FIRE_BUNCH, delay=DELAY)
    case = Case(cal, physics_mean=0)
    case.extra = lambda plan, rng: plan.add(case.pulses[0].calibration - 4, L1A)
    cfg = setup(busy=dict(SLOTS=1, L1A_FIFO=48, BLOCK_BEATS=768), hyst=dict(SLOTS=0, L1A_FIFO=4, BLOCK_BEATS=32))
    run, model, expect = await play(dut, case, salt=306, crossings=420, cfg=cfg)
    events = calibration_events(model)
    expect.that(kinds_of(events) == ["empty", "normal"], f"calibration events {kinds_of(events)}")
    if events and events[0].observed is not None:
        expect.that(events[0].observed.status & CALIBRATION_BIT, "empty calibration fragment without bit 12")
    expect.registers(run, CAL_COUNT_A__FIRED=2, CAL_COUNT_A__READ_OUT=1, CAL_COUNT_B__REFUSED=1,
                     CAL_COUNT_B__MISSED=0, CAL_STATUS__DONE=1)
    report(expect.failures)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def lost_with_full_fifo(dut):
    """tready held while 66 physics L1As fill the L1A FIFO: the second calibration L1A is lost, gives a
    lost fragment in its place and is counted as refused."""
    steps = [Step(0x300, 2, 0x0000_0C00)]
    cal = CalSetup(steps, period=4, fire_bunch=FIRE_BUNCH, delay=DELAY, zs_mode=GLOBAL)
    case = Case(cal, physics_mean=0)
    burst = dict(first=216, count=66, spacing=3)

    def fill(plan, rng):
        for k in range(burst["count"]):
            plan.add(burst["first"] + burst["spacing"] * k, L1A)

    case.extra = fill

    async def during(run):
        plan = run.plan
        hold = plan.cycle(burst["first"] - 2)
        release = plan.cycle(case.pulses[1].calibration + 8)
        start_sink_schedule(run, [(hold, SINK_HOLD, 0), (release, SINK_READY, 0)])

    # the front ends deliver the packets of the burst one after another, long after its L1As
    run, model, expect = await play(dut, case, salt=307, crossings=560, during=during, tail=560)
    events = calibration_events(model)
    expect.that(case.pulses[1].calibration > burst["first"] + burst["spacing"] * (burst["count"] - 1),
                "the burst does not end before the second calibration crossing")
    expect.that(kinds_of(events) == ["normal", "lost"], f"calibration events {kinds_of(events)}")
    if len(events) == 2 and events[1].observed is not None:
        expect.that(not events[1].observed.status & CALIBRATION_BIT, "lost fragment with bit 12")
    expect.registers(run, CAL_COUNT_A__FIRED=2, CAL_COUNT_A__READ_OUT=1, CAL_COUNT_B__REFUSED=1,
                     CAL_STATUS__DONE=1)
    report(expect.failures)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def resync_mid_step(dut):
    """A resync between a firing and its calibration crossing in the middle of a step, and an ECR
    likewise later: the schedule and the pending crossing go on unchanged, with 25% backpressure."""
    steps = [Step(0x300, 3, 0x0000_0060), Step(0x500, 1, 0x0600_0000)]
    # calibration events suppressed like physics ones, so the first is out before the resync
    case = Case(CalSetup(steps, fire_bunch=FIRE_BUNCH, delay=DELAY, zs_mode=GLOBAL))
    marks = {}

    def breaks(plan, rng):
        marks["resync"] = case.pulses[1].fire + 4
        marks["ecr"] = case.pulses[2].fire + 6
        plan.add(marks["resync"], RESYNC)
        plan.add(marks["ecr"], ECR)
        # no physics event pending at the resync, so that no packet of the old sequence is left over
        case.quiet = ((marks["resync"] - 24, marks["resync"] + 4),)

    case.extra = breaks
    run, model, expect = await play(dut, case, salt=308, crossings=460, stall=25)
    events = calibration_events(model)
    expect.that(kinds_of(events) == ["normal"] * 4, f"calibration events {kinds_of(events)}")
    crossings = [crossing_of(run, e) for e in events]
    expect.that(crossings == [p.calibration for p in case.pulses], f"calibration events in crossings {crossings}")
    expect.registers(run, CAL_COUNT_A__FIRED=4, CAL_COUNT_A__READ_OUT=4, CAL_COUNT_B__MISSED=0,
                     CAL_STATUS__DONE=1, IRQ_STATUS__CAL_DONE=1)
    report(expect.failures)



@cocotb.test(timeout_time=200, timeout_unit="us")
async def resync_cuts_calibration_crossing(dut):
    """A strobe with resync and L1A at phase 1 of the last calibration crossing, whose own strobe
    carries no L1A: the resync begins a new crossing, so its L1A is a physics event and the pulse is
    missed."""
    steps = [Step(0x300, 2, 0x0000_0300)]
    case = Case(CalSetup(steps, fire_bunch=FIRE_BUNCH, delay=DELAY), withheld=(1,))
    marks = {}

    def cut(plan, rng):
        target = case.pulses[1].calibration
        plan.add(target + 1, RESYNC | L1A)
        case.quiet = ((target - 24, target + 4),)
        # every strobe from the resync on moves with the new phase 0, one cycle after the cut start
        regular = plan.strobes
        start = plan.cycle(target)
        marks["resync"] = start + 1

        def strobes():
            return {cycle + 1 - XING if cycle > start else cycle: command
                    for cycle, command in regular().items()}

        plan.strobes = strobes

    case.extra = cut
    run, model, expect = await play(dut, case, salt=311, crossings=420)
    events = calibration_events(model)
    expect.that(kinds_of(events) == ["normal"], f"calibration events {kinds_of(events)}")
    resync = [e for e in model.events if e.cycle == marks["resync"]]
    expect.that(len(resync) == 1, f"{len(resync)} L1As in the resync strobe")
    for event in resync:
        seen = event.observed
        expect.that(event.calibration is None, f"{event.name} marked as a calibration event")
        expect.that(seen is not None and seen.kind == NORMAL and not seen.status & CALIBRATION_BIT,
                    f"{event.name}: not a normal physics fragment")
    expect.registers(run, CAL_COUNT_A__FIRED=2, CAL_COUNT_A__READ_OUT=1, CAL_COUNT_B__MISSED=1,
                     CAL_COUNT_B__REFUSED=0, CAL_STATUS__DONE=1)
    report(expect.failures)
