import cocotb

from bench import CALIBRATION_BIT, PULSE_OFFSET, Case, CalSetup, Step, arm, calibration_events, score, stop
from cases import conclude, crossing_of, planned_run, pulse_list, read_at, shift_strobes
from gt_model.fragments import NORMAL, TYPE_NAMES
from gt_model.regs import REGS
from gt_model.timing import RESYNC
from harness import Setup

ORBIT = 64
LATENCY = 18
DELAY = LATENCY + PULSE_OFFSET
FIRE_BUNCH = 10
GLOBAL = 1
START = 128
CROSSINGS = 420
AMPLITUDE = 0x123
MASK = 0xF0F0_F0F0
OTHER_AMPLITUDE = 0x2C0
OTHER_MASK = 0x0F0F_0F0F
# physics L1As stay this far from a resync, so that no packet of the old sequence is left over
QUIET_BEFORE = 24
QUIET_AFTER = 4
# the registers are read this many crossings after the cut, once its decision and counts have settled
READ_AFTER = 6
# the looped sequences are stopped here, after the last calibration crossing of the case, so that the
# registers read at the end hold no firing of the tail
STOP = 380
REGISTERS = ("CAL_STATUS", "CAL_COUNT_A", "CAL_COUNT_B", "CAL_COUNT_C")


def setup():
    return Setup(orbit_length=ORBIT, latency=LATENCY, zs_mode=GLOBAL, rin_timeout=64)


def expect(failures, condition, text):
    if not condition:
        failures.append(text)


def cut(index, phase):
    """A resync strobe at the given phase of crossing `index`, which begins crossing index + 1 there."""
    def breaks(plan, rng):
        plan.add(index + 1, RESYNC)
        shift_strobes(plan, [(index, phase)])

    return breaks


def quiet(index):
    return ((index + 1 - QUIET_BEFORE, index + 1 + QUIET_AFTER),)


async def play(dut, case, pulses, *, salt, read_crossing, crossings=CROSSINGS):
    run = await planned_run(dut, setup(), case, pulses, salt=salt, crossings=crossings, flush=True)
    await arm(run)
    reads = {}
    for name in REGISTERS:
        reads[name] = await read_at(run, read_crossing, name)
    await stop(run, case.stop)
    model, failures = await score(run)
    seen = check_reads(model.calibration, reads, failures)
    expect(failures, not run.trigger.timing.oos_log, f"out-of-sync raised: {run.trigger.timing.oos_log[:2]}")
    return run, model, failures, seen


def check_reads(calibration, reads, failures):
    """The registers read after the cut against the model, as fields by register name."""
    seen = {}
    for name, record in reads.items():
        if record.error:
            failures.append(f"read of {name} after the cut answered with pslverr")
            continue
        fields = REGS[name].decode(record.read_data)
        if name == "CAL_STATUS":
            want = calibration.status(record.cycle)
        else:
            counters = calibration.counters(record.cycle)
            want = {key: counters[key] for key in fields}
        for key, value in want.items():
            if fields[key] != value:
                failures.append(f"{name}.{key} {fields[key]} after the cut, model {value}")
        seen[name] = fields
    return seen


def expect_reads(seen, failures, **fields):
    """The case's own values of the registers read after the cut, from the schedule rules."""
    for key, value in fields.items():
        name, field = key.split("__")
        got = seen.get(name, {}).get(field)
        expect(failures, got == value, f"{name}.{field} {got} after the cut, the case expects {value}")


def check_events(run, model, failures, crossings, kinds):
    events = calibration_events(model)
    seen = [crossing_of(run, e) for e in events]
    expect(failures, seen == crossings, f"calibration events in crossings {seen}, expected {crossings}")
    observed = [TYPE_NAMES[e.observed.kind] if e.observed is not None else None for e in events]
    expect(failures, observed == kinds, f"calibration fragments {observed}, expected {kinds}")
    for event in events:
        if event.observed is not None and event.observed.kind == NORMAL:
            expect(failures, event.observed.status & CALIBRATION_BIT, f"{event.name}: no calibration bit")


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(phase=[1, 2, 3])
async def cut_firing(dut, phase):
    """A resync strobe at the given phase of the firing crossing of the second firing orbit: before
    phase 3 the crossing fires nothing and leaves the step, pulse, pass and pending state alone, and at
    phase 3 it fires as normal."""
    index = START + ORBIT + FIRE_BUNCH
    fires = phase >= 3
    firings = [START + FIRE_BUNCH + ORBIT * k for k in range(4)]
    if not fires:
        firings.remove(index)
    pulses = pulse_list([(fire, 0, 0, AMPLITUDE, MASK) for fire in firings], DELAY)
    case = Case(CalSetup([Step(AMPLITUDE, 1, MASK)], loop=True, fire_bunch=FIRE_BUNCH, delay=DELAY,
                         zs_mode=GLOBAL), extra=cut(index, phase), quiet=quiet(index), stop=STOP)
    run, model, failures, seen = await play(dut, case, pulses, salt=700 + phase, read_crossing=index + READ_AFTER)
    calibration = model.calibration
    fired = [f.crossing.xing for f in calibration.firings]
    expect(failures, (index in fired) == fires, f"firings of the model in crossings {fired[:6]}")
    expect_reads(seen, failures, CAL_STATUS__RUNNING=1, CAL_STATUS__PENDING=int(fires), CAL_STATUS__STEP=0,
                 CAL_STATUS__PULSE=0, CAL_STATUS__PASS=1 + int(fires), CAL_COUNT_A__FIRED=1 + int(fires),
                 CAL_COUNT_B__MISSED=0, CAL_COUNT_C__SKIPPED=0)
    check_events(run, model, failures, [p.calibration for p in pulses], ["normal"] * len(pulses))
    conclude(run, failures)


@cocotb.test(timeout_time=250, timeout_unit="us")
@cocotb.parametrize(phase=[2, 3])
async def cut_orbit_start(dut, phase):
    """A resync strobe at the given phase of the bunch-0 crossing of the second firing orbit of PERIOD 2:
    at phase 2 that crossing does not count as the first of an orbit, so every later firing orbit comes
    one orbit late, and at phase 3 the schedule stays as it is."""
    index = START + 2 * ORBIT
    steps = [Step(AMPLITUDE, 1, MASK), Step(OTHER_AMPLITUDE, 1, OTHER_MASK)]
    late = 0 if phase >= 3 else ORBIT
    orbits = [START, START + 2 * ORBIT + late, START + 4 * ORBIT + late]
    rows = [(orbit + FIRE_BUNCH, k % 2, 0, steps[k % 2].amplitude, steps[k % 2].mask)
            for k, orbit in enumerate(orbits)]
    pulses = pulse_list(rows, DELAY)
    case = Case(CalSetup(steps, loop=True, period=2, fire_bunch=FIRE_BUNCH, delay=DELAY, zs_mode=GLOBAL),
                extra=cut(index, phase), quiet=quiet(index), stop=START + 6 * ORBIT - 32)
    # read after the firing that the schedule without the cut would make in the cut orbit
    read_crossing = index + FIRE_BUNCH + 4
    run, model, failures, seen = await play(dut, case, pulses, salt=710 + phase, read_crossing=read_crossing,
                                            crossings=500)
    on_time = not late
    expect_reads(seen, failures, CAL_STATUS__RUNNING=1, CAL_STATUS__PENDING=int(on_time),
                 CAL_STATUS__STEP=0 if on_time else 1, CAL_STATUS__PULSE=0, CAL_STATUS__PASS=int(on_time),
                 CAL_COUNT_A__FIRED=1 + int(on_time), CAL_COUNT_B__MISSED=0, CAL_COUNT_C__SKIPPED=0)
    check_events(run, model, failures, [p.calibration for p in pulses], ["normal"] * len(pulses))
    conclude(run, failures)


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(with_l1a=[True, False])
async def cut_pending(dut, with_l1a):
    """A resync strobe at phase 2 of a pending calibration crossing: the crossing is still decided, with
    the central trigger's L1A at phase 0 as a calibration event that the resync flushes, or without it
    as a missed pulse, and the next firing is not skipped."""
    steps = [Step(AMPLITUDE, 3, MASK)]
    order = [(0, 0), (0, 1), (0, 2), (0, 0)]
    pulses = pulse_list([(START + FIRE_BUNCH + ORBIT * k, step, number, AMPLITUDE, MASK)
                         for k, (step, number) in enumerate(order)], DELAY)
    index = pulses[1].calibration
    case = Case(CalSetup(steps, loop=True, fire_bunch=FIRE_BUNCH, delay=DELAY, zs_mode=GLOBAL),
                withheld=() if with_l1a else (1,), extra=cut(index, 2), quiet=quiet(index), stop=STOP)
    run, model, failures, seen = await play(dut, case, pulses, salt=720 + int(with_l1a),
                                            read_crossing=index + READ_AFTER)
    calibration = model.calibration
    decided = [(crossing.xing, marked) for crossing, _, marked in calibration.decisions if crossing.xing == index]
    expect(failures, decided == [(index, with_l1a)], f"decisions of crossing {index} in the model: {decided}")
    expect(failures, not calibration.skips, f"skipped firings {[(c.xing, r) for c, r in calibration.skips]}")
    expect_reads(seen, failures, CAL_STATUS__RUNNING=1, CAL_STATUS__PENDING=0, CAL_STATUS__STEP=0,
                 CAL_STATUS__PULSE=2, CAL_STATUS__PASS=0, CAL_COUNT_A__FIRED=2,
                 CAL_COUNT_B__MISSED=int(not with_l1a), CAL_COUNT_C__SKIPPED=0)
    marked = [p.calibration for p in pulses if with_l1a or p.calibration != index]
    kinds = ["flushed" if c == index else "normal" for c in marked]
    check_events(run, model, failures, marked, kinds)
    conclude(run, failures)
