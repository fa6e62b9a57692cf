import cocotb

from bench import CALIBRATION_BIT, PULSE_OFFSET, Case, CalSetup, Step, arm, calibration_events, score
from cases import conclude, crossing_of, planned_run, pulse_list, shift_strobes
from gt_model.fragments import NORMAL
from gt_model.timing import L1A, RESYNC
from harness import Setup

ORBIT = 64
LATENCY = 20
DELAY = LATENCY + PULSE_OFFSET
FIRE_BUNCH = 56
GLOBAL = 1
START = 128
XING = 8
AMPLITUDE = 0x2C0
MASK = 0x0030_0C00
# three pulses, one orbit apart, whose calibration crossings are 206, 270 and 334
FIRINGS = [START + FIRE_BUNCH + ORBIT * k for k in range(3)]
PULSES = pulse_list([(fire, 0, k, AMPLITUDE, MASK) for k, fire in enumerate(FIRINGS)], DELAY)
# calibration events are suppressed like physics ones, so that each fragment is out before the next resync
# physics L1As stay this far from a resync, so that no packet of the old sequence is left over
QUIET_BEFORE = 24
QUIET_AFTER = 4


def setup():
    return Setup(orbit_length=ORBIT, latency=LATENCY, zs_mode=GLOBAL, rin_timeout=64)


def expect(failures, condition, text):
    if not condition:
        failures.append(text)


def marked(events, index, run):
    return [e for e in events if crossing_of(run, e) == index]


async def play(dut, case, *, salt):
    run = await planned_run(dut, setup(), case, PULSES, salt=salt, crossings=460)
    await arm(run)
    model, failures = await score(run)
    return run, model, failures


def check_marks(run, model, failures):
    """Every pulse read out by its own calibration L1A as a normal event with bit 12, nothing missed."""
    events = calibration_events(model)
    crossings = [crossing_of(run, e) for e in events]
    expect(failures, crossings == [p.calibration for p in PULSES], f"calibration events in crossings {crossings}")
    kinds = [e.observed.kind if e.observed is not None else None for e in events]
    expect(failures, kinds == [NORMAL] * len(PULSES), f"calibration fragments of types {kinds}")
    expect(failures, all(e.observed is not None and e.observed.status & CALIBRATION_BIT for e in events),
           "a calibration fragment without bit 12")
    counters = model.calibration.counters(run.stimulus.end)
    expect(failures, (counters["FIRED"], counters["READ_OUT"], counters["MISSED"]) == (3, 3, 0),
           f"model counters {counters}")
    return events


@cocotb.test(timeout_time=200, timeout_unit="us")
async def l1a_in_resync_crossing(dut):
    """Resync with an L1A in a crossing while a calibration crossing is pending, and resync in the
    calibration crossing itself, whose L1A becomes event 0 and is marked."""
    during = FIRINGS[1] + 4
    cal_crossing = PULSES[2].calibration

    def breaks(plan, rng):
        plan.add(during, RESYNC | L1A)
        plan.add(cal_crossing, RESYNC)

    case = Case(CalSetup([Step(AMPLITUDE, 3, MASK)], fire_bunch=FIRE_BUNCH, delay=DELAY, zs_mode=GLOBAL),
                extra=breaks, quiet=tuple((c - QUIET_BEFORE, c + QUIET_AFTER) for c in (during, cal_crossing)))
    run, model, failures = await play(dut, case, salt=611)
    events = check_marks(run, model, failures)
    physics = [e for e in model.events if crossing_of(run, e) == during]
    expect(failures, len(physics) == 1 and physics[0].number == 0 and physics[0].calibration is None,
           "the L1A of the resync crossing before a calibration crossing is not physics event 0")
    last = marked(events, cal_crossing, run)
    expect(failures, len(last) == 1 and last[0].number == 0, "the calibration L1A of the resync crossing is not "
           "event 0")
    conclude(run, failures)


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(phase=[1, 4, 7])
async def resync_away_from_phase_zero(dut, phase):
    """A resync strobe with an L1A at the given phase begins the calibration crossing, whose L1A becomes
    event 0 and is marked, and a later resync strobe away from phase 0 begins a crossing while the next
    calibration crossing is pending."""
    first = PULSES[1].calibration
    during = FIRINGS[2] + 6
    later_phase = XING - phase

    def breaks(plan, rng):
        plan.add(first, RESYNC)
        plan.add(during, RESYNC)
        shift_strobes(plan, [(first - 1, phase), (during - 1, later_phase)])

    case = Case(CalSetup([Step(AMPLITUDE, 3, MASK)], fire_bunch=FIRE_BUNCH, delay=DELAY, zs_mode=GLOBAL),
                extra=breaks, quiet=tuple((c - QUIET_BEFORE, c + QUIET_AFTER) for c in (first, during)))
    run, model, failures = await play(dut, case, salt=620 + phase)
    events = check_marks(run, model, failures)
    crossings = run.trigger.crossings
    cut = [crossings[k].start - crossings[k - 1].start for k in range(1, len(crossings))
           if crossings[k].commands & RESYNC]
    expect(failures, cut == [phase, later_phase], f"resync strobes at phases {cut} of the crossings they cut")
    expect(failures, not run.trigger.timing.oos_log, f"out-of-sync raised: {run.trigger.timing.oos_log[:2]}")
    begun = marked(events, first, run)
    expect(failures, len(begun) == 1 and begun[0].number == 0, "the calibration L1A of the resync strobe is not "
           "event 0")
    conclude(run, failures)
