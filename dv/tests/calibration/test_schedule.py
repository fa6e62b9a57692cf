import random
from types import SimpleNamespace

import cocotb

from bench import PULSE_OFFSET, CalSetup, CentralTrigger, FrontEnd, Pulse, Step
from gt_model.calib import CalibrationModel, calibration_word
from gt_model.fragments import (
    CALIBRATION, EMPTY, Decision, Fragment, TriggerRecord, flag_block, fragment, structure_errors, words_of,
)
from gt_model.regs import REGS
from gt_model.settings import RegisterTimeline
from gt_model.showers import SHAPE, ShowerSource
from gt_model.timing import BC0, ECR, L1A, RESYNC, Crossing
from gt_model.trigger import ApbAccess

ORBIT = 64
FIRST = 1000
XING = 8


class Trace:
    """Crossings of a regular orbit with commands by crossing index, and register writes by cycle."""

    def __init__(self, crossings, orbit=ORBIT):
        self.crossings = crossings
        self.orbit = orbit
        self.commands = {}
        self.phases = {}
        self.cuts = {}
        self.writes = []
        self.cycle = 1
        self.write("ORBIT_LEN", VALUE=orbit)

    def cycle_of(self, index):
        return FIRST + XING * index - sum(XING - length for cut, length in self.cuts.items() if cut < index)

    def cut(self, index, length):
        """Crossing `index` cut short after `length` cycles by a resync that begins the next one."""
        self.cuts[index] = length
        self.add(index + 1, RESYNC)

    def write(self, name, index=0, at=None, **fields):
        cycle = self.cycle if at is None else at
        self.writes.append(ApbAccess(cycle, True, REGS.address(name, index), REGS[name].encode(**fields)))
        self.cycle += 1
        return cycle

    def settings(self, cal):
        self.write("CAL_CFG", STEPS=len(cal.steps), LOOP=int(cal.loop), ZS_MODE=cal.zs_mode, PERIOD=cal.period)
        self.write("CAL_FIRE", FIRE_BUNCH=cal.fire_bunch, DELAY=cal.delay)
        for index, step in enumerate(cal.steps):
            self.write("CAL_STEP", index, AMPLITUDE=step.amplitude, COUNT=step.count)
            self.write("CAL_MASK", index, MASK=step.mask)

    def add(self, index, command):
        self.commands[index] = self.commands.get(index, 0) | command

    def run(self):
        crossings = []
        for index in range(self.crossings):
            command = self.commands.get(index, 0) | (BC0 if index % self.orbit == 0 else 0)
            phases = self.phases.get(index, [0] if command & L1A else [])
            crossings.append(Crossing(self.cycle_of(index), index & 0xFFFF, index % self.orbit,
                                      index // self.orbit, command | (L1A if phases else 0), l1a_phases=phases))
        bc0 = [c.start for c in crossings if c.commands & BC0]
        self.registers = RegisterTimeline(self.writes, bc0, [])
        return CalibrationModel(crossings, self.registers).run()


def fired(model):
    return [(f.crossing.xing, f.step, f.pulse) for f in model.firings]


def started(cal, crossings=900, command=70, l1as=True):
    trace = Trace(crossings)
    trace.settings(cal)
    trace.write("CMD", CAL_START=1)
    trace.add(command, ECR)
    if l1as:
        for pulse in CentralTrigger(cal, ORBIT).pulses(command, crossings):
            trace.add(pulse.calibration, L1A)
    return trace


@cocotb.test()
async def against_central_copy(dut):
    """The model's firings equal the central trigger's over random settings, skips included."""
    rng = random.Random(5)
    for _ in range(300):
        steps = [Step(rng.randrange(4096), rng.randint(1, 3), rng.getrandbits(32)) for _ in range(rng.randint(1, 4))]
        cal = CalSetup(steps, loop=rng.random() < 0.3, period=rng.randint(1, 3),
                       fire_bunch=rng.choice((0, 5, 63, 64, 100)), delay=rng.choice((1, 22, 63, 64, 65, 130, 200)))
        command = rng.randrange(200)
        trace = started(cal, command=command)
        model = trace.run()
        central = CentralTrigger(cal, ORBIT).pulses(command, trace.crossings - 1)
        assert fired(model) == [(p.fire, p.step, p.pulse) for p in central], (cal, command)
        assert [f.word for f in model.firings] == [p.word for p in central]
        assert len(model.marks) == len([p for p in central if p.calibration < trace.crossings])


@cocotb.test()
async def hand_worked_schedule(dut):
    """Start, period, the pending crossing decided before a firing, skips and the end of a sequence."""
    # ECR in crossing 70, start crossing 128, firings every orbit at bunch 10 and their crossings 60 later
    cal = CalSetup([Step(0x123, 2, 0xF), Step(0x456, 1, 0xF0)], fire_bunch=10, delay=60)
    model = started(cal).run()
    assert fired(model) == [(138, 0, 0), (202, 0, 1), (266, 1, 0)]
    assert model.done_cycles == [FIRST + XING * 326 + 3]
    assert model.counters(FIRST + XING * 900) == dict(FIRED=3, READ_OUT=0, REFUSED=0, MISSED=0, SKIPPED=0)
    assert model.status(FIRST + XING * 900) == dict(ARMED=0, RUNNING=0, DONE=1, PENDING=0, STEP=0, PULSE=0, PASS=0)
    assert model.irq_done(FIRST + XING * 900)
    assert model.port(FIRST + XING * 202 + 4) == (True, 0x123, 0xF)
    assert model.port(FIRST + XING * 202 + 5) == (False, 0x123, 0xF)
    assert model.port(FIRST + XING * 266 + 3) == (False, 0x123, 0xF)
    assert model.port(FIRST + XING * 266 + 4) == (True, 0x456, 0xF0)

    # DELAY equal to PERIOD x N: every crossing decided first, no skip
    cal = CalSetup([Step(1, 4, 1)], period=2, fire_bunch=0, delay=128)
    model = started(cal).run()
    assert fired(model) == [(128, 0, 0), (256, 0, 1), (384, 0, 2), (512, 0, 3)]
    assert not model.skips and len(model.marks) == 4

    # one crossing more: every second firing skipped, the step and pulse kept
    cal = CalSetup([Step(1, 2, 1)], period=2, fire_bunch=0, delay=129)
    model = started(cal).run()
    assert fired(model) == [(128, 0, 0), (384, 0, 1)]
    # after the last firing nothing is due, so orbit 512 skips nothing
    assert [s[0].xing for s in model.skips] == [256]
    assert model.counters(FIRST + XING * 600)["SKIPPED"] == 1

    # FIRE_BUNCH at or above N: skipped in the first crossing of every firing orbit
    cal = CalSetup([Step(1, 1, 1)], fire_bunch=ORBIT, delay=5)
    model = started(cal, crossings=400).run()
    assert not model.firings and [s[0].xing for s in model.skips] == [128, 192, 256, 320, 384]
    assert model.status(FIRST + XING * 400)["RUNNING"] == 1


@cocotb.test()
async def start_and_stop(dut):
    """Arming, the ECR that counts, the start at the next bunch 0, stop and restart."""
    cal = CalSetup([Step(7, 3, 1)], fire_bunch=5, delay=20)

    # an ECR before the write does not start it, a resync after it does, and a bunch 0 of its own
    # crossing is not the start crossing
    trace = Trace(600)
    trace.settings(cal)
    trace.add(10, ECR)
    trace.write("CMD", CAL_START=1, at=trace.cycle_of(20) + 5)
    trace.add(128, RESYNC | BC0)
    model = trace.run()
    assert fired(model)[0] == (197, 0, 0)
    assert model.status(trace.cycle_of(100))["ARMED"] == 1
    assert model.status(trace.cycle_of(150))["ARMED"] == 1
    assert model.status(trace.cycle_of(195)) == dict(ARMED=0, RUNNING=1, DONE=0, PENDING=0, STEP=0, PULSE=0,
                                                     PASS=0)
    assert model.status(trace.cycle_of(200))["PENDING"] == 1

    # a write that completes just before the ECR strobe counts that ECR, one in the ECR crossing does not
    trace = Trace(400)
    trace.settings(cal)
    trace.write("CMD", CAL_START=1, at=trace.cycle_of(70) - 1)
    trace.add(70, ECR)
    assert fired(trace.run())[0] == (133, 0, 0)
    trace = Trace(400)
    trace.settings(cal)
    trace.write("CMD", CAL_START=1, at=trace.cycle_of(70) + 3)
    trace.add(70, ECR)
    assert fired(trace.run()) == []

    # a stop while pending: the crossing is still decided and marks its L1A, nothing more fires, and
    # the step and pulse stay as they are
    trace = started(cal, crossings=400)
    trace.write("CMD", CAL_STOP=1, at=trace.cycle_of(140))
    model = trace.run()
    assert fired(model) == [(133, 0, 0)] and len(model.marks) == 1
    assert model.status(trace.cycle_of(300)) == dict(ARMED=0, RUNNING=0, DONE=0, PENDING=0, STEP=0, PULSE=1,
                                                     PASS=0)

    # a stop that acts in the crossing that would end a single sequence ends it without DONE
    single = CalSetup([Step(7, 1, 1)], fire_bunch=5, delay=20)
    trace = started(single, crossings=400)
    trace.write("CMD", CAL_STOP=1, at=trace.cycle_of(153) + 2)
    model = trace.run()
    assert len(model.marks) == 1 and not model.done_cycles
    assert model.status(trace.cycle_of(300))["DONE"] == 0 and not model.irq_done(trace.cycle_of(300))

    # start and stop in one write act as a stop
    trace = started(cal, crossings=400)
    trace.write("CMD", CAL_START=1, CAL_STOP=1, at=trace.cycle_of(60))
    assert fired(trace.run()) == []


@cocotb.test()
async def counts_and_settings(dut):
    """Missed crossings, a pulse count lowered below the pulse number, a loop and a counter clear."""
    cal = CalSetup([Step(9, 5, 3), Step(10, 1, 4)], loop=True, fire_bunch=30, delay=10)
    trace = started(cal, crossings=700, l1as=False)
    trace.add(158 + 10, L1A)
    trace.add(222 + 11, L1A)
    # staged in orbit 3, applied at the BC0 of crossing 256, after the firings of pulses 0 and 1
    trace.write("CAL_STEP", 0, AMPLITUDE=9, COUNT=1, at=trace.cycle_of(240))
    model = trace.run()
    assert fired(model)[:5] == [(158, 0, 0), (222, 0, 1), (286, 0, 2), (350, 1, 0), (414, 0, 0)]
    assert len(model.marks) == 1
    end = trace.cycle_of(700)
    assert model.counters(end)["MISSED"] == len(model.firings) - 1
    assert model.status(end)["PASS"] == 3 and model.status(end)["RUNNING"] == 1

    trace.write("CMD", COUNTER_CLEAR=1, at=trace.cycle_of(600))
    model = trace.run()
    assert model.counters(trace.cycle_of(601))["FIRED"] == 0
    assert model.counters(end)["FIRED"] == 2


@cocotb.test()
async def fragment_fields(dut):
    """The calibration word in flag-block beat 1 word 3 and bit 12 accepted in the header status."""
    word = calibration_word(5, 0x81, 0xABC)
    assert word == (5 << 24) | (0x81 << 16) | 0xABC
    beats = flag_block(TriggerRecord(), Decision(), word)
    assert words_of(beats[1])[3] == word and words_of(flag_block(TriggerRecord(), Decision())[1])[3] == 0
    empty = fragment(3, EMPTY, 7, 9, CALIBRATION)
    assert CALIBRATION == 1 << 12 and Fragment(empty).status == CALIBRATION
    assert not structure_errors(Fragment(empty))


@cocotb.test()
async def front_end_pulse(dut):
    """The samples of the L1A in crossing F + 2 + L1B_LATENCY carry the pulse in the masked towers only,
    so a calibration L1A at any other distance from its firing reads no pulse."""
    latency = 20
    pulse = Pulse(fire=184, step=0, pulse=0, amplitude=1000, mask=0x5, calibration=184 + latency + PULSE_OFFSET)
    front_end = FrontEnd(3, [pulse], latency, fraction=0.0)
    crossings = [pulse.calibration + shift for shift in (-1, 0, 1)]
    front_end.plan = SimpleNamespace(first=0, l1as=[SimpleNamespace(index=x, cycle=8 * x) for x in crossings])
    base = ShowerSource(3, fraction=0.0)
    for ordinal in range(3):
        for link in range(4):
            samples, quiet = front_end.samples(ordinal, link), base.samples(ordinal, link)
            if ordinal == 1 and (pulse.mask >> link) & 1:
                added = [[a - b for a, b in zip(x, y)] for x, y in zip(samples, quiet)]
                assert added == [[round(pulse.amplitude * w) for w in SHAPE]] * len(samples)
            else:
                assert samples == quiet, (ordinal, link)


@cocotb.test()
async def strobe_phases_and_cuts(dut):
    """Only an L1A of a strobe at phase 0 or 1 marks, a cut calibration crossing is still decided, and a
    cut crossing of bunch count 0 delays the schedule by an orbit."""
    cal = CalSetup([Step(7, 2, 1)], fire_bunch=5, delay=20)
    for phases, marked in (([1], True), ([2], False), ([3, 5], False), ([0, 2], True)):
        trace = started(cal, crossings=300, l1as=False)
        trace.phases[153] = phases
        model = trace.run()
        assert (len(model.marks) == 1) == marked, phases
        assert model.counters(trace.cycle_of(300))["MISSED"] == 2 - int(marked)

    # the calibration crossing 153 cut after two cycles, its L1A at phase 0
    trace = started(cal, crossings=300)
    trace.cut(153, 2)
    model = trace.run()
    assert fired(model) == [(133, 0, 0), (197, 0, 1)] and len(model.marks) == 2

    # the bunch 0 of crossing 192 cut after two cycles: the next firing orbit begins at crossing 256
    trace = started(cal, crossings=400)
    trace.cut(192, 2)
    model = trace.run()
    assert fired(model) == [(133, 0, 0), (261, 0, 1)]

    # a resync strobe at phase 3 does not cut the crossing short for the sequencer
    trace = started(cal, crossings=400)
    trace.cut(192, 3)
    model = trace.run()
    assert fired(model) == [(133, 0, 0), (197, 0, 1)]
