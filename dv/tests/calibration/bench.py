"""Calibration runs on gt_readout_tb.

``CalSetup`` holds the sequencer settings and ``write_calibration`` writes them. ``CentralTrigger``
is the central system's own copy of the schedule, written apart from ``gt_model.calib``: from the
ECR or resync that the test sends it gives every ``Pulse`` (firing crossing, step, pulse, amplitude,
mask) in crossing indices of the plan, and places the calibration L1As, withheld or shifted where a
case asks. ``FrontEnd`` adds each pulse to the trigger strips and readout samples that the record
and packets of its calibration crossing hold. ``calibration_run`` plans and starts a run with these,
``arm`` writes the settings and ``CMD.CAL_START``, and ``score`` finishes the run and returns the
model with every failure: fragments and readout counters, the test-pulse port in every crossing,
the model's firings against the central copy, the pulse in every calibration fragment, and
``CAL_STATUS``, ``CAL_COUNT_*`` and ``IRQ_STATUS.CAL_DONE`` read at the end.
"""
from dataclasses import dataclass, field
from pathlib import Path

from gt_model.calib import calibration_word
from gt_model.fragments import EMPTY, NORMAL, TRIGGER_BEATS, words_of
from gt_model.readout import SAMPLE_MAX
from gt_model.regs import REGS
from gt_model.showers import SHAPE, ShowerSource
from gt_model.timing import ECR, L1A
from harness import run_seed
from plan import STRIP_MAX, poisson_crossings
from scenarios import check_counters, traffic_run

NUM_TOWERS = 32
MAX_STEPS = 8
XING_MASK = 0xFFFF
# front-end pulse offset of the tests, in crossings
PULSE_OFFSET = 2
SPACING = 3
CALIBRATION_BIT = 0x1000
FLAG_WORD_BEAT = 1 + TRIGGER_BEATS + 1


@dataclass
class Step:
    amplitude: int
    count: int
    mask: int


@dataclass
class CalSetup:
    steps: list
    loop: bool = False
    period: int = 1
    fire_bunch: int = 56
    delay: int = 22
    zs_mode: int = 0


@dataclass
class Pulse:
    fire: int
    step: int
    pulse: int
    amplitude: int
    mask: int
    calibration: int

    @property
    def word(self):
        return calibration_word(self.step, self.pulse, self.amplitude)


def plan_index(plan, cycle):
    """Plan index of the crossing that begins in `cycle`. A resync strobe away from phase 0 moves every
    later strobe earlier, and ``plan.shifts`` lists each such move as (cycle after which it holds, cycles)."""
    moved = sum(shift for after, shift in getattr(plan, "shifts", ()) if cycle > after)
    return (cycle - moved - plan.first) // 8


async def write_calibration(env, cal):
    await env.write_reg("CAL_CFG", STEPS=len(cal.steps), LOOP=int(cal.loop), ZS_MODE=cal.zs_mode,
                        PERIOD=cal.period)
    await env.write_reg("CAL_FIRE", FIRE_BUNCH=cal.fire_bunch, DELAY=cal.delay)
    for index, step in enumerate(cal.steps):
        await env.write_reg("CAL_STEP", index, AMPLITUDE=step.amplitude, COUNT=step.count)
        await env.write_reg("CAL_MASK", index, MASK=step.mask)


class CentralTrigger:
    """The schedule as the central system runs it, by whole orbits from the start crossing."""

    def __init__(self, cal, orbit_length):
        self.cal = cal
        self.orbit_length = orbit_length

    def pulses(self, command, last):
        """Firings up to crossing `last` after an ECR or resync sent in crossing `command`."""
        cal, length = self.cal, self.orbit_length
        if cal.fire_bunch >= length:
            return []
        steps = cal.steps[:MAX_STEPS]
        result = []
        step = number = 0
        orbit = command // length + 1
        while orbit * length + cal.fire_bunch <= last:
            fire = orbit * length + cal.fire_bunch
            orbit += max(cal.period, 1)
            if result and result[-1].calibration > fire:
                continue
            current = steps[step]
            result.append(Pulse(fire, step, number, current.amplitude, current.mask, fire + max(cal.delay, 1)))
            number += 1
            if number < max(current.count, 1):
                continue
            number, step = 0, step + 1
            if step == len(steps):
                if not cal.loop:
                    break
                step = 0
        return result

    @staticmethod
    def send(plan, pulses, withheld=(), shifted=None):
        """Calibration L1As, none for the pulses in `withheld` and moved by `shifted[k]` crossings."""
        shifted = shifted or {}
        for index, pulse in enumerate(pulses):
            if index not in withheld:
                plan.add(pulse.calibration + shifted.get(index, 0), L1A)


def physics_l1as(plan, rng, first, last, pulses, mean=16, quiet=()):
    """Poisson L1As kept SPACING crossings away from every calibration crossing and every other
    command, and out of the quiet (first, last) ranges."""
    taken = {p.calibration for p in pulses} | set(plan.commands)
    for index in poisson_crossings(rng, first, last, mean=mean):
        if any(low <= index <= high for low, high in quiet):
            continue
        if all(abs(index - other) >= SPACING for other in taken):
            plan.add(index, L1A)
            taken.add(index)


class FrontEnd(ShowerSource):
    """Showers and noise, with each test pulse in the data of crossing F + 2.

    The pulse goes into the strips whose peak the record of crossing F + 2 reports, one crossing
    ahead of its capture because of the peak finder, and into the samples of the packets of the L1A
    in crossing F + 2 + L1B_LATENCY.
    """

    def __init__(self, seed, pulses, latency, **options):
        super().__init__(seed, **options)
        self.pulses = pulses
        self.by_l1a = {p.fire + PULSE_OFFSET + latency: p for p in pulses}
        self.plan = None

    def pulse_of(self, ordinal):
        return self.by_l1a.get(plan_index(self.plan, self.plan.l1as[ordinal].cycle))

    def samples(self, ordinal, link):
        samples = super().samples(ordinal, link)
        pulse = self.pulse_of(ordinal) if self.plan is not None else None
        if pulse is None or not (pulse.mask >> link) & 1:
            return samples
        return [[min(value + round(pulse.amplitude * weight), SAMPLE_MAX) for value, weight in zip(channel, SHAPE)]
                for channel in samples]

    def add_strips(self, run):
        plan = run.plan
        for pulse in self.pulses:
            tag = (pulse.fire + PULSE_OFFSET) & XING_MASK
            positions = [k for k, c in enumerate(plan.captures) if c.xing == tag and c.cycle >= plan.first]
            if not positions:
                continue
            for tower in range(NUM_TOWERS):
                if (pulse.mask >> tower) & 1:
                    key = (positions[0] - 1, tower)
                    strips = plan.trigger.pulses.get(key, (0,) * 5)
                    plan.trigger.pulses[key] = tuple(min(s + pulse.amplitude, STRIP_MAX) for s in strips)


@dataclass
class Case:
    """One calibration run: settings, the ECR that starts the central schedule and the L1A changes."""

    cal: CalSetup
    command: int = 70
    command_bits: int = ECR
    withheld: tuple = ()
    shifted: dict = field(default_factory=dict)
    physics_mean: int = 16
    extra: object = None
    stop: int = None
    quiet: tuple = ()


async def calibration_run(dut, setup, case, *, salt, crossings, stall=0, tail=120):
    """Plan the central trigger's commands, physics L1As and the front-end pulses, and start the run."""
    seed = run_seed()
    central = CentralTrigger(case.cal, setup.orbit_length)
    case.last = crossings - case.cal.delay - 8 if case.stop is None else case.stop - 1
    case.pulses = central.pulses(case.command, case.last)
    front_end = FrontEnd(seed * 31 + salt, case.pulses, setup.latency)

    def commands(plan, rng):
        plan.add(case.command, case.command_bits)
        central.send(plan, case.pulses, case.withheld, case.shifted)
        if case.extra is not None:
            case.extra(plan, rng)
        if case.physics_mean:
            physics_l1as(plan, rng, setup.latency + 16, crossings - 48, case.pulses, case.physics_mean, case.quiet)
        front_end.plan = plan

    run = await traffic_run(dut, setup, salt=salt, crossings=crossings, stall=stall, source=front_end,
                            commands=commands, tail=tail, before_start=front_end.add_strips)
    run.case = case
    return run


async def arm(run, at=None):
    """Write the calibration settings and CMD.CAL_START, the start write completing before `at` or
    the central trigger's command."""
    env, plan, case = run.env, run.plan, run.case
    await write_calibration(env, case.cal)
    if at is not None:
        await env.until(plan.cycle(at))
    record = await env.write_reg("CMD", CAL_START=1)
    deadline = plan.cycle(case.command)
    assert record.cycle < deadline, f"CAL_START completed in cycle {record.cycle}, the command is at {deadline}"
    return record


async def stop(run, at):
    """CMD.CAL_STOP written in crossing `at` of the plan."""
    await run.env.until(run.plan.cycle(at))
    return await run.env.write_reg("CMD", CAL_STOP=1)


def read_test_pulse(path="test_pulse.txt"):
    lines = []
    for text in Path(path).read_text().splitlines():
        parts = text.split()
        if parts[1] == "R":
            lines.append((int(parts[0]), "R", 0, 0, 0))
            continue
        amplitude = int(parts[3], 16) if "x" not in parts[3].lower() else -1
        mask = int(parts[4], 16) if "x" not in parts[4].lower() else -1
        lines.append((int(parts[0]), parts[1], int(parts[2]), amplitude, mask))
    return lines


def compare_schedule(run, calibration):
    """The model's firings against the central trigger's own copy, crossing for crossing."""
    last = run.case.last
    central = [(p.fire, p.step, p.pulse, p.amplitude, p.mask) for p in run.case.pulses]
    model = [(f.crossing.xing, f.step, f.pulse, f.amplitude, f.mask) for f in calibration.firings
             if f.crossing.xing <= last]
    if central == model:
        return []
    return [f"firings of the model {model[:6]} differ from the central trigger's {central[:6]}"]


def calibration_events(model):
    return [e for e in model.events if e.calibration is not None]


def check_pulses(run, model):
    """Every calibration fragment: bit 12 and the central trigger's calibration word as seen, and the
    pulse in the trigger block and in the channels of every masked tower."""
    failures = []
    by_crossing = {p.calibration: p for p in run.case.pulses}
    for event in calibration_events(model):
        index = plan_index(run.plan, event.cycle)
        pulse = by_crossing.get(index)
        if pulse is None:
            failures.append(f"{event.name}: calibration event in crossing {index}, where the central trigger "
                            "sent no calibration L1A")
            continue
        seen = event.observed
        if seen is None or seen.kind not in (NORMAL, EMPTY):
            continue
        if not seen.status & CALIBRATION_BIT:
            failures.append(f"{event.name}: header status {seen.status:#06x} without the calibration bit")
        if seen.kind != NORMAL:
            continue
        word = words_of(seen.beats[FLAG_WORD_BEAT])[3] if len(seen.beats) > FLAG_WORD_BEAT + 1 else None
        if word != pulse.word:
            failures.append(f"{event.name}: calibration word {word}, the central trigger's is {pulse.word:#010x}")
        for tower in range(NUM_TOWERS):
            if not (pulse.mask >> tower) & 1:
                continue
            if event.record.cet[tower] == 0:
                failures.append(f"{event.name}: masked tower {tower} has cet 0 in the record")
            result = event.slot.result[tower][0]
            if result.status == 0 and len(result.kept) != 25:
                failures.append(f"{event.name}: masked tower {tower} keeps {len(result.kept)} channels")
            low = [c for c in result.kept if max(result.samples[c]) < pulse.amplitude]
            if low:
                failures.append(f"{event.name}: tower {tower} channels {low[:4]} below the pulse amplitude")
    return failures


async def check_registers(run, calibration):
    """CAL_STATUS, the CAL_COUNT_* counters and IRQ_STATUS.CAL_DONE against the model."""
    env, failures = run.env, []
    run.cal_registers = {}
    for name in ("CAL_STATUS", "CAL_COUNT_A", "CAL_COUNT_B", "CAL_COUNT_C", "IRQ_STATUS"):
        record = await env.access(False, REGS.address(name))
        if record.error:
            failures.append(f"read of {name} answered with pslverr")
            continue
        seen = REGS[name].decode(record.read_data)
        if name == "CAL_STATUS":
            expected = calibration.status(record.cycle)
        elif name == "IRQ_STATUS":
            seen = dict(CAL_DONE=seen["CAL_DONE"])
            expected = dict(CAL_DONE=int(calibration.irq_done(record.cycle)))
        else:
            counters = calibration.counters(record.cycle)
            expected = {key: counters[key] for key in seen}
        run.cal_registers[name] = seen
        for key, value in expected.items():
            if seen[key] != value:
                failures.append(f"{name}.{key} {seen[key]}, model {value}")
    return failures


async def score(run):
    model = await run.finish()
    calibration = model.calibration
    failures = list(run.failures) + await check_counters(run)
    failures += calibration.check_port(read_test_pulse(), run.plan.first, run.stimulus.end)
    failures += compare_schedule(run, calibration)
    failures += check_pulses(run, model)
    failures += await check_registers(run, calibration)
    counters = calibration.counters(run.stimulus.end)
    run.log.info("calibration: %d fired, %d skipped, counters %s, %d calibration events (%s)",
                 len(calibration.firings), len(calibration.skips), counters, len(calibration_events(model)),
                 [e.observed.kind if e.observed else None for e in calibration_events(model)])
    for text in failures[:30]:
        run.log.error("  %s", text)
    return model, failures


def report(failures):
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"
