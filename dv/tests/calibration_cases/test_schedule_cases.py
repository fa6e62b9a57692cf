import cocotb

from bench import CALIBRATION_BIT, PULSE_OFFSET, Case, CalSetup, Step, arm, calibration_events, score, stop
from cases import central_pulses, conclude, crossing_of, planned_run, pulse_list, read_at, write_at
from gt_model.fragments import TYPE_NAMES
from gt_model.regs import REGS
from harness import Setup

ORBIT = 64
LATENCY = 20
DELAY = LATENCY + PULSE_OFFSET
FIRE_BUNCH = 56
GLOBAL = 1
START = 128


def setup(**changes):
    values = dict(orbit_length=ORBIT, latency=LATENCY, zs_mode=GLOBAL, rin_timeout=64)
    values.update(changes)
    return Setup(**values)


def kinds(events):
    return [TYPE_NAMES[e.observed.kind] if e.observed is not None else None for e in events]


def expect(failures, condition, text):
    if not condition:
        failures.append(text)


def expect_registers(run, failures, **fields):
    for key, value in fields.items():
        name, field = key.split("__")
        seen = run.cal_registers.get(name, {}).get(field)
        expect(failures, seen == value, f"{name}.{field} {seen}, the case expects {value}")


def skipped(model):
    return [(crossing.xing, reason) for crossing, reason in model.calibration.skips]


async def play(dut, cfg, case, pulses, *, salt, crossings, during=None, stall=0, tail=120):
    run = await planned_run(dut, cfg, case, pulses, salt=salt, crossings=crossings, stall=stall, tail=tail)
    await arm(run)
    if during is not None:
        await during(run)
    model, failures = await score(run)
    return run, model, failures


@cocotb.test(timeout_time=200, timeout_unit="us")
async def delay_across_bc0(dut):
    """The calibration crossing falls on the BC0 crossing itself: the L1A shares its strobe with BC0."""
    fire_bunch = ORBIT - DELAY
    case = Case(CalSetup([Step(0x2A0, 2, 0x0000_0808)], fire_bunch=fire_bunch, delay=DELAY))
    pulses = pulse_list([(START + fire_bunch, 0, 0, 0x2A0, 0x808),
                         (START + ORBIT + fire_bunch, 0, 1, 0x2A0, 0x808)], DELAY)
    run, model, failures = await play(dut, setup(), case, pulses, salt=401, crossings=360)
    events = calibration_events(model)
    expect(failures, [crossing_of(run, e) % ORBIT for e in events] == [0, 0],
           f"calibration events at bunches {[crossing_of(run, e) % ORBIT for e in events]}")
    expect(failures, kinds(events) == ["normal"] * 2, f"calibration events {kinds(events)}")
    expect_registers(run, failures, CAL_COUNT_A__FIRED=2, CAL_COUNT_A__READ_OUT=2, CAL_COUNT_C__SKIPPED=0,
                     CAL_STATUS__DONE=1)
    conclude(run, failures)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def delay_over_two_orbits(dut):
    """DELAY 86 on a 64-crossing orbit with PERIOD 2: every calibration crossing lies two BC0s after its
    firing."""
    latency = 84
    delay = latency + PULSE_OFFSET
    case = Case(CalSetup([Step(0x1F0, 2, 0x0000_0003)], period=2, fire_bunch=FIRE_BUNCH, delay=delay))
    pulses = pulse_list([(START + FIRE_BUNCH, 0, 0, 0x1F0, 0x3),
                         (START + 2 * ORBIT + FIRE_BUNCH, 0, 1, 0x1F0, 0x3)], delay)
    run, model, failures = await play(dut, setup(latency=latency), case, pulses, salt=402, crossings=520)
    events = calibration_events(model)
    expect(failures, [crossing_of(run, e) for e in events] == [p.calibration for p in pulses],
           f"calibration events in crossings {[crossing_of(run, e) for e in events]}")
    expect(failures, kinds(events) == ["normal"] * 2, f"calibration events {kinds(events)}")
    expect_registers(run, failures, CAL_COUNT_A__FIRED=2, CAL_COUNT_A__READ_OUT=2, CAL_COUNT_C__SKIPPED=0,
                     CAL_STATUS__DONE=1)
    conclude(run, failures)


@cocotb.test(timeout_time=800, timeout_unit="us")
async def delay_past_max_latency(dut):
    """L1B_LATENCY 960 and DELAY 962, with PERIOD 16 so that PERIOD x N is 1,024."""
    latency = 960
    delay = latency + PULSE_OFFSET
    case = Case(CalSetup([Step(0x3A5, 2, 0x0001_0010)], period=16, fire_bunch=FIRE_BUNCH, delay=delay),
                physics_mean=48)
    pulses = pulse_list([(START + FIRE_BUNCH, 0, 0, 0x3A5, 0x10010),
                         (START + 16 * ORBIT + FIRE_BUNCH, 0, 1, 0x3A5, 0x10010)], delay)
    run, model, failures = await play(dut, setup(latency=latency), case, pulses, salt=403, crossings=2300)
    events = calibration_events(model)
    expect(failures, kinds(events) == ["normal"] * 2, f"calibration events {kinds(events)}")
    expect(failures, all(e.record.status == 0 for e in events), "a calibration event read a stale record")
    expect_registers(run, failures, CAL_COUNT_A__FIRED=2, CAL_COUNT_A__READ_OUT=2, CAL_COUNT_B__MISSED=0,
                     CAL_STATUS__DONE=1)
    conclude(run, failures)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def delay_equal_to_period(dut):
    """DELAY equal to PERIOD x N: each calibration crossing is the next firing crossing, decided before
    the firing, so nothing is skipped."""
    latency = ORBIT - PULSE_OFFSET
    steps = [Step(0x111, 2, 0x0000_0006), Step(0x222, 1, 0x0060_0000)]
    case = Case(CalSetup(steps, fire_bunch=FIRE_BUNCH, delay=ORBIT))
    pulses = central_pulses(case, ORBIT, 1000)
    expect_rows = [(START + FIRE_BUNCH + ORBIT * k, step, number) for k, (step, number) in
                   enumerate([(0, 0), (0, 1), (1, 0)])]
    run, model, failures = await play(dut, setup(latency=latency), case, pulses, salt=404, crossings=480)
    expect(failures, [(p.fire, p.step, p.pulse) for p in pulses] == expect_rows,
           f"central trigger planned {[(p.fire, p.step, p.pulse) for p in pulses]}")
    events = calibration_events(model)
    fired = [f.crossing.xing for f in model.calibration.firings]
    expect(failures, [crossing_of(run, e) for e in events][:2] == fired[1:3],
           f"calibration crossings {[crossing_of(run, e) for e in events]}, firings {fired}")
    expect(failures, kinds(events) == ["normal"] * 3, f"calibration events {kinds(events)}")
    expect_registers(run, failures, CAL_COUNT_A__FIRED=3, CAL_COUNT_A__READ_OUT=3, CAL_COUNT_C__SKIPPED=0,
                     CAL_STATUS__DONE=1)
    conclude(run, failures)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def fire_bunch_beyond_orbit(dut):
    """FIRE_BUNCH at the orbit length and past it: the firing of every orbit is skipped in its first
    crossing and counted, without a pulse, until FIRE_BUNCH 63 fires."""
    step = Step(0x4C4, 2, 0x8000_0001)
    case = Case(CalSetup([step], fire_bunch=ORBIT, delay=DELAY))
    pulses = pulse_list([(6 * ORBIT + 63, 0, 0, 0x4C4, 0x8000_0001),
                         (7 * ORBIT + 63, 0, 1, 0x4C4, 0x8000_0001)], DELAY)

    async def during(run):
        await write_at(run, START + ORBIT + 10, "CAL_FIRE", FIRE_BUNCH=100, DELAY=DELAY)
        await write_at(run, START + 3 * ORBIT + 10, "CAL_FIRE", FIRE_BUNCH=63, DELAY=DELAY)

    run, model, failures = await play(dut, setup(), case, pulses, salt=405, crossings=600, during=during)
    skips = skipped(model)
    want = [(START + ORBIT * k, "fire bunch beyond the orbit") for k in range(4)]
    expect(failures, skips == want, f"skips {skips}, expected {want}")
    expect(failures, kinds(calibration_events(model)) == ["normal"] * 2,
           f"calibration events {kinds(calibration_events(model))}")
    expect_registers(run, failures, CAL_COUNT_A__FIRED=2, CAL_COUNT_C__SKIPPED=4, CAL_COUNT_B__MISSED=0,
                     CAL_STATUS__DONE=1)
    conclude(run, failures)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def firing_while_pending(dut):
    """DELAY 86 with PERIOD 1: every second firing is due while its predecessor's crossing is pending,
    is skipped and leaves the pulse number alone."""
    latency = 84
    delay = latency + PULSE_OFFSET
    case = Case(CalSetup([Step(0x345, 3, 0x0000_0180)], fire_bunch=FIRE_BUNCH, delay=delay))
    pulses = central_pulses(case, ORBIT, 1000)
    run, model, failures = await play(dut, setup(latency=latency), case, pulses, salt=406, crossings=620)
    fires = [(p.fire, p.pulse) for p in pulses]
    want = [(START + FIRE_BUNCH + 2 * ORBIT * k, k) for k in range(3)]
    expect(failures, fires == want, f"central trigger planned {fires}, expected {want}")
    skips = skipped(model)
    want_skips = [(START + FIRE_BUNCH + ORBIT * (2 * k + 1), "pending") for k in range(2)]
    expect(failures, skips == want_skips, f"skips {skips}, expected {want_skips}")
    expect(failures, kinds(calibration_events(model)) == ["normal"] * 3,
           f"calibration events {kinds(calibration_events(model))}")
    expect_registers(run, failures, CAL_COUNT_A__FIRED=3, CAL_COUNT_C__SKIPPED=2, CAL_STATUS__DONE=1)
    conclude(run, failures)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def settings_before_read(dut):
    """New amplitude, mask, firing bunch and calibration suppression mode written after a firing and
    applied at the BC0 before its calibration crossing: the fragment carries the latched step, pulse
    and amplitude, the port holds the latched amplitude and mask until the next firing, and the event
    is read with the new suppression mode."""
    steps = [Step(0x300, 2, 0x0000_0003), Step(0x500, 1, 0x0000_00C0)]
    case = Case(CalSetup(steps, fire_bunch=FIRE_BUNCH, delay=DELAY, zs_mode=GLOBAL))
    first = START + FIRE_BUNCH
    moved = 50
    pulses = pulse_list([(first, 0, 0, 0x300, 0x3),
                         (START + ORBIT + moved, 0, 1, 0x7A0, 0x0003_0000),
                         (START + 2 * ORBIT + moved, 1, 0, 0x500, 0xC0)], DELAY)

    async def during(run):
        await write_at(run, first + 1, "CAL_STEP", 0, AMPLITUDE=0x7A0, COUNT=2)
        await write_at(run, first + 2, "CAL_MASK", 0, MASK=0x0003_0000)
        await write_at(run, first + 3, "CAL_FIRE", FIRE_BUNCH=moved, DELAY=DELAY)
        await write_at(run, first + 4, "CAL_CFG", STEPS=2, ZS_MODE=0, PERIOD=1)

    run, model, failures = await play(dut, setup(), case, pulses, salt=407, crossings=420, during=during,
                                      tail=320)
    events = calibration_events(model)
    expect(failures, kinds(events) == ["normal"] * 3, f"calibration events {kinds(events)}")
    if events and events[0].slot is not None:
        expect(failures, events[0].slot.settings.mode == 0, "the first calibration event was not read with "
               "the CAL_CFG.ZS_MODE applied before its L1A")
        kept = sum(len(r[0].kept) for r in events[0].slot.result.values())
        expect(failures, kept == 32 * 25, f"the first calibration event keeps {kept} channels")
    expect_registers(run, failures, CAL_COUNT_A__FIRED=3, CAL_COUNT_A__READ_OUT=3, CAL_STATUS__DONE=1)
    conclude(run, failures)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def count_and_steps_lowered(dut):
    """A looped sequence of four steps of two pulses: a step's COUNT lowered to 1 at pulse 1 ends the step
    at the next firing, and STEPS lowered to 1 at step 1 ends the pass at the next firing."""
    steps = [Step(0x100 * (j + 1), 2, 1 << (4 * j)) for j in range(4)]
    case = Case(CalSetup(steps, loop=True, fire_bunch=FIRE_BUNCH, delay=DELAY, zs_mode=GLOBAL),
                stop=START + 13 * ORBIT + 96)
    order = [(0, 0), (0, 1), (1, 0), (1, 1), (2, 0), (2, 1), (3, 0), (3, 1),
             (0, 0), (0, 1), (1, 0), (1, 1), (0, 0), (0, 1)]
    pulses = pulse_list([(START + FIRE_BUNCH + ORBIT * k, step, number, 0x100 * (step + 1), 1 << (4 * step))
                         for k, (step, number) in enumerate(order)], DELAY)

    async def during(run):
        await write_at(run, pulses[4].fire + 2, "CAL_STEP", 2, AMPLITUDE=0x300, COUNT=1)
        await write_at(run, pulses[10].fire + 2, "CAL_CFG", STEPS=1, LOOP=1, ZS_MODE=0, PERIOD=1)
        await stop(run, case.stop)

    run, model, failures = await play(dut, setup(), case, pulses, salt=408, crossings=START + 15 * ORBIT,
                                      during=during, tail=320)
    expect(failures, kinds(calibration_events(model)) == ["normal"] * len(order),
           f"calibration events {kinds(calibration_events(model))}")
    expect_registers(run, failures, CAL_COUNT_A__FIRED=len(order), CAL_COUNT_A__READ_OUT=len(order),
                     CAL_STATUS__PASS=3, CAL_STATUS__RUNNING=0, CAL_STATUS__DONE=0)
    conclude(run, failures)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def stop_with_pending(dut):
    """CMD.CAL_STOP between a firing and its calibration crossing: no later firing, PENDING until the
    crossing, and the pending crossing still marks its L1A."""
    case = Case(CalSetup([Step(0x3C0, 4, 0x0101_0000)], fire_bunch=FIRE_BUNCH, delay=DELAY))
    second = START + ORBIT + FIRE_BUNCH
    case.stop = second + 4
    pulses = pulse_list([(START + FIRE_BUNCH, 0, 0, 0x3C0, 0x0101_0000),
                         (second, 0, 1, 0x3C0, 0x0101_0000)], DELAY)
    reads = {}

    async def during(run):
        await stop(run, case.stop)
        reads["pending"] = await read_at(run, case.stop + 4, "CAL_STATUS")

    run, model, failures = await play(dut, setup(), case, pulses, salt=409, crossings=460, during=during)
    calibration = model.calibration
    seen = REGS["CAL_STATUS"].decode(reads["pending"].read_data)
    want = calibration.status(reads["pending"].cycle)
    expect(failures, seen == want, f"CAL_STATUS after the stop {seen}, model {want}")
    # a stop leaves the step and pulse of the next firing as they are
    expect(failures, (seen["PENDING"], seen["RUNNING"], seen["ARMED"], seen["STEP"], seen["PULSE"]) == (1, 0, 0, 0, 2),
           f"CAL_STATUS after the stop {seen}, expected pending, step 0 and pulse 2")
    events = calibration_events(model)
    expect(failures, [crossing_of(run, e) for e in events] == [p.calibration for p in pulses],
           f"calibration events in crossings {[crossing_of(run, e) for e in events]}")
    last = events[-1].observed if events else None
    expect(failures, last is not None and last.status & CALIBRATION_BIT, "the pending crossing's L1A not marked")
    expect(failures, len(calibration.firings) == 2, f"{len(calibration.firings)} firings after the stop")
    expect_registers(run, failures, CAL_COUNT_A__FIRED=2, CAL_COUNT_A__READ_OUT=2, CAL_STATUS__PENDING=0,
                     CAL_STATUS__DONE=0, CAL_STATUS__RUNNING=0, IRQ_STATUS__CAL_DONE=0)
    conclude(run, failures)
