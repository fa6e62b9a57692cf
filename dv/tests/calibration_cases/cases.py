import random

from bench import PULSE_OFFSET, CentralTrigger, FrontEnd, Pulse, physics_l1as, plan_index, report
from gt_model.regs import ACTIVE_OFFSET, REGS
from harness import run_seed
from plan import STRIP_MAX, TowerPulses
from scenarios import traffic_run

XING = 8
NUM_LINKS = 32


def pulse_list(firings, delay):
    """Pulses of the central trigger from (firing crossing, step, pulse, amplitude, mask) rows."""
    return [Pulse(fire, step, number, amplitude, mask, fire + delay)
            for fire, step, number, amplitude, mask in firings]


def central_pulses(case, orbit_length, last):
    return CentralTrigger(case.cal, orbit_length).pulses(case.command, last)


class GapTraffic(TowerPulses):
    """Every strip of every link occupied except in a gap of bunches before `gap_end`, with the
    pulses of the plan added on top."""

    def __init__(self, seed, orbit_length, gap_end, gap, pulses=None):
        super().__init__()
        self.seed = seed
        self.orbit_length = orbit_length
        self.gap_end = gap_end
        self.gap = gap
        self.pulses = dict(pulses or {})

    def base(self, index, link):
        rng = random.Random((self.seed * 1_000_003 + index) * 64 + link)
        quiet = [rng.randint(0, 10) for _ in range(5)]
        if (self.gap_end - index) % self.orbit_length in range(1, self.gap + 1):
            return quiet
        quiet[rng.randrange(5)] = rng.randint(30, 60)
        return quiet

    def strips(self, index, link):
        extra = self.pulses.get((index, link), (0,) * 5)
        return [min(a + b, STRIP_MAX) for a, b in zip(self.base(index, link), extra)]


def shift_strobes(plan, cuts):
    """Each (index, phase) of `cuts` sends the strobe of crossing index + 1 at that phase of crossing index,
    so that it begins its crossing there, and moves every later strobe with it."""
    regular = plan.strobes
    shifts = []
    moved = 0
    for index, phase in sorted(cuts):
        shifts.append((plan.cycle(index) + moved, phase - XING))
        moved += phase - XING
    plan.shifts = shifts

    def strobes():
        result = {}
        for cycle, command in regular().items():
            offset = 0
            for after, shift in shifts:
                if cycle + offset > after:
                    offset += shift
            result[cycle + offset] = command
        return result

    plan.strobes = strobes


async def planned_run(dut, setup, case, pulses, *, salt, crossings, stall=0, tail=120, resets=None,
                      trigger=None, add_strips=None, flush=False):
    """A calibration run on the pulses given, with the central trigger's L1As, physics L1As and the
    front-end pulse as the calibration bench places them.

    trigger(plan) may replace the plan's trigger strips before the pulses are added, and add_strips
    may replace the front end's placement of the pulses in the strips.
    """
    seed = run_seed()
    case.pulses = pulses
    case.last = crossings - case.cal.delay - 8 if case.stop is None else case.stop - 1
    front_end = FrontEnd(seed * 31 + salt, pulses, setup.latency)

    def commands(plan, rng):
        plan.add(case.command, case.command_bits)
        CentralTrigger.send(plan, pulses, case.withheld, case.shifted)
        if case.extra is not None:
            case.extra(plan, rng)
        if case.physics_mean:
            physics_l1as(plan, rng, setup.latency + 16, crossings - 48, pulses, case.physics_mean, case.quiet)
        front_end.plan = plan

    def before_start(run):
        run.case = case
        if trigger is not None:
            run.plan.trigger = trigger(run.plan)
        (add_strips or front_end.add_strips)(run)

    run = await traffic_run(dut, setup, salt=salt, crossings=crossings, stall=stall, source=front_end,
                            commands=commands, tail=tail, before_start=before_start, resets=resets,
                            flush=flush)
    run.case = case
    run.front_end = front_end
    return run


async def write_at(run, crossing, name, index=0, offset=0, **fields):
    """A write whose setup phase is at the given cycle offset in crossing `crossing` of the plan."""
    env = run.env
    return await env.access(True, REGS.address(name, index), REGS[name].encode(**fields),
                            setup_cycle=run.plan.cycle(crossing) + offset)


async def read_at(run, crossing, name, index=0, offset=0, active=False):
    address = REGS.address(name, index) | (ACTIVE_OFFSET if active else 0)
    return await run.env.access(False, address, setup_cycle=run.plan.cycle(crossing) + offset)


def crossing_of(run, event):
    return plan_index(run.plan, event.cycle)


def strips_by_cycle(run):
    """The front end's pulse in the strips of the crossing two after each firing, found by cycle, so
    that it holds across a reset that restarts the crossing count."""
    plan = run.plan
    for pulse in run.case.pulses:
        start = plan.cycle(pulse.fire + PULSE_OFFSET)
        positions = [k for k, c in enumerate(plan.captures) if start <= c.cycle < start + XING]
        if not positions:
            continue
        for tower in range(NUM_LINKS):
            if (pulse.mask >> tower) & 1:
                key = (positions[0] - 1, tower)
                strips = plan.trigger.pulses.get(key, (0,) * 5)
                plan.trigger.pulses[key] = tuple(min(s + pulse.amplitude, STRIP_MAX) for s in strips)


def schedule_by_cycle(run, calibration):
    """The model's firings against the central trigger's, by the cycle of the firing crossing."""
    central = [(run.plan.cycle(p.fire), p.step, p.pulse, p.amplitude, p.mask) for p in run.case.pulses]
    model = [(f.crossing.start, f.step, f.pulse, f.amplitude, f.mask) for f in calibration.firings]
    if central == model:
        return []
    return [f"firings of the model {model[:6]} differ from the central trigger's {central[:6]}"]


def conclude(run, failures, limit=40):
    """Log every failure, not only the first, then fail on any."""
    for text in failures[:limit]:
        run.log.error("  %s", text)
    report(failures)
