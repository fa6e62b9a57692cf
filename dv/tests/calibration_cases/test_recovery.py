import cocotb

from bench import (
    CALIBRATION_BIT, PULSE_OFFSET, Case, CalSetup, Step, arm, calibration_events, check_pulses, check_registers,
    read_test_pulse, stop, write_calibration,
)
from cases import central_pulses, conclude, crossing_of, planned_run, pulse_list, read_at, schedule_by_cycle, \
    strips_by_cycle, write_at
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.timing import ECR
from harness import Setup, configure
from scenarios import check_counters

GLOBAL = 1
LATENCY = 20
DELAY = LATENCY + PULSE_OFFSET
RESET_CYCLES = 5
CAL_REGISTERS = [("CAL_CFG", 0), ("CAL_FIRE", 0)] + [("CAL_STEP", j) for j in range(8)] + \
                [("CAL_MASK", j) for j in range(8)] + [("HIST_MASK", 0)]
STATUS_REGISTERS = ("CAL_STATUS", "CAL_COUNT_A", "CAL_COUNT_B", "CAL_COUNT_C")


def expect(failures, condition, text):
    if not condition:
        failures.append(text)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_mid_sequence(dut):
    """rst_n while a looped sequence has a calibration crossing pending: every calibration register,
    status and counter and the port back at reset values, no firing without a new start, the pending
    crossing's L1A a physics event, and CMD.CAL_START in the first cycle after the reset, which arms a
    new sequence from the next ECR."""
    orbit = 128
    cfg = Setup(orbit_length=orbit, latency=LATENCY, zs_mode=GLOBAL, rin_timeout=64)
    before = CalSetup([Step(0x2C0, 1, 0x0000_0030)], loop=True, fire_bunch=4, delay=DELAY)
    after = CalSetup([Step(0x6B0, 2, 0x0C00_0000)], fire_bunch=4, delay=DELAY)
    reset_crossing = 2 * orbit + 6
    restart = 3 * orbit + 16
    # no physics L1A from before the reset until the settings written after it are applied
    case = Case(before, extra=lambda plan, rng: plan.add(restart, ECR),
                quiet=((reset_crossing - 24, restart),))
    pulses = pulse_list([(orbit + 4, 0, 0, 0x2C0, 0x30), (2 * orbit + 4, 0, 0, 0x2C0, 0x30),
                         (4 * orbit + 4, 0, 0, 0x6B0, 0x0C00_0000), (5 * orbit + 4, 0, 1, 0x6B0, 0x0C00_0000)],
                        DELAY)
    marks = {}

    def resets(plan):
        release = plan.cycle(reset_crossing) + 4
        marks.update(assert_cycle=release - RESET_CYCLES, release=release)
        return [(release - RESET_CYCLES, release)]

    run = await planned_run(dut, cfg, case, pulses, salt=501, crossings=6 * orbit + 40, resets=resets,
                            add_strips=strips_by_cycle)
    env = run.env
    await arm(run)
    failures = []

    # the reset, then the start command set up in the first cycle after it ends
    release = marks["release"]
    await env.reset(length=RESET_CYCLES, assert_cycle=marks["assert_cycle"])
    start = await env.access(True, REGS.address("CMD"), REGS["CMD"].encode(CAL_START=1), setup_cycle=release + 2)
    expect(failures, not start.error and start.waits == 1 and start.cycle == release + 4,
           f"CMD.CAL_START set up in cycle {release + 2} completed in cycle {start.cycle} with {start.waits} "
           f"wait states, error {start.error}")
    # the start takes effect at the next phase 3, so the status is read a crossing later
    await env.until(release + 16)
    status = {name: await env.access(False, REGS.address(name)) for name in STATUS_REGISTERS}
    run.log.info("reset released in cycle %d, start completed in cycle %d, CAL_STATUS read in cycle %d",
                 release, start.cycle, status["CAL_STATUS"].cycle)
    registers = {}
    for name, index in CAL_REGISTERS:
        for offset in (0, ACTIVE_OFFSET):
            registers[(name, index, offset)] = await env.access(False, REGS.address(name, index) | offset)
    await configure(env, cfg)
    await write_calibration(env, after)

    model = await run.finish()
    calibration = model.calibration
    failures += run.failures + await check_counters(run)
    failures += calibration.check_port(read_test_pulse(), run.plan.first, run.stimulus.end)
    failures += schedule_by_cycle(run, calibration)
    failures += check_pulses(run, model)
    failures += await check_registers(run, calibration)

    # status right after the reset: armed by the new start, everything else cleared
    for name, record in status.items():
        seen = REGS[name].decode(record.read_data)
        want = calibration.status(record.cycle) if name == "CAL_STATUS" else \
            {k: v for k, v in calibration.counters(record.cycle).items() if k in seen}
        expect(failures, seen == want, f"{name} after the reset {seen}, model {want}")
        cleared = {k: v for k, v in seen.items() if k != "ARMED"}
        expect(failures, not any(cleared.values()), f"{name} after the reset {seen}")
    expect(failures, REGS["CAL_STATUS"].decode(status["CAL_STATUS"].read_data)["ARMED"] == 1,
           "CAL_STATUS.ARMED not set by the start command")
    for (name, index, offset), record in registers.items():
        reset = REGS[name].reset_value(index)
        expect(failures, not record.error and record.read_data == reset,
               f"{name}[{index}]{' active' if offset else ''} after the reset {record.read_data:#010x}, "
               f"reset value {reset:#010x}")

    # no firing between the reset and the start crossing of the new sequence
    starts = [f.crossing.start for f in calibration.firings if f.crossing.start > release]
    new_start = run.plan.cycle(4 * orbit)
    expect(failures, starts and min(starts) >= new_start, f"firings after the reset in cycles {starts}")
    pulses_seen = [line[0] for line in read_test_pulse() if line[1] == "V" and release < line[0] < new_start]
    expect(failures, not pulses_seen, f"tp_valid_o after the reset in cycles {pulses_seen}")

    # the L1A of the crossing pending at the reset is a physics event
    pending = pulses[1].calibration
    events = [e for e in model.events if crossing_of(run, e) == pending]
    expect(failures, len(events) == 1 and events[0].calibration is None
           and (events[0].observed is None or not events[0].observed.status & CALIBRATION_BIT),
           f"the L1A of the crossing pending at the reset: {[e.name for e in events]}")
    marked = [crossing_of(run, e) for e in calibration_events(model)]
    expect(failures, marked == [pulses[0].calibration] + [p.calibration for p in pulses[2:]],
           f"calibration events in crossings {marked}")
    end = run.cal_registers
    expect(failures, end.get("CAL_COUNT_A", {}).get("FIRED") == 2 and end.get("CAL_STATUS", {}).get("DONE") == 1,
           f"at the end {end}")
    conclude(run, failures)


# an active word of each kind, the bit flipped, and a staged value that must never repair it
UPSETS = [
    ("CAL_STEP", 0, 3, dict(AMPLITUDE=0x555, COUNT=1)),
    ("CAL_MASK", 0, 13, dict(MASK=0xFFFF_0000)),
    ("CAL_FIRE", 0, 16, dict(FIRE_BUNCH=200, DELAY=30)),
]


@cocotb.test(timeout_time=600, timeout_unit="us")
async def parity_upset(dut):
    """An active CAL_STEP, CAL_MASK and CAL_FIRE word flipped by INJECT two cycles before a firing, with
    another value staged: the firing and its calibration crossing use the last applied copy, a read of
    the active word shows the flipped bit until the scrubber reloads it from the last applied copy, and
    PARITY_STATUS counts every repair."""
    orbit = 256
    cfg = Setup(orbit_length=orbit, latency=LATENCY, zs_mode=GLOBAL, rin_timeout=64)
    step = Step(0x2D0, 1, 0x0000_3000)
    case = Case(CalSetup([step], loop=True, fire_bunch=200, delay=DELAY), physics_mean=32)
    crossings = 8 * orbit + 60
    pulses = central_pulses(case, orbit, crossings - DELAY - 8)
    run = await planned_run(dut, cfg, case, pulses, salt=502, crossings=crossings)
    env = run.env
    await arm(run)
    applied = {name: REGS[name].encode(**fields) for name, fields in (
        ("CAL_STEP", dict(AMPLITUDE=step.amplitude, COUNT=step.count)), ("CAL_MASK", dict(MASK=step.mask)),
        ("CAL_FIRE", dict(FIRE_BUNCH=200, DELAY=DELAY)))}
    failures, attempts, hits = [], [], []
    parity = REGS["PARITY_STATUS"]
    targets = list(UPSETS)
    for pulse in pulses:
        if not targets:
            break
        name, index, bit, staged = targets[0]
        address = REGS.address(name, index)
        fire = pulse.fire
        await write_at(run, fire - 30, "INJECT_ADDR", ADDR=address | (ACTIVE_OFFSET if len(attempts) % 2 else 0))
        await write_at(run, fire - 25, name, index, **staged)
        await write_at(run, fire, "INJECT", offset=-1, TARGET=4, BIT_A=bit, BIT_B=bit)
        flipped = await read_at(run, fire, name, index, offset=4, active=True)
        attempts.append((name, flipped.cycle))
        if flipped.read_data == applied[name] ^ (1 << bit):
            hits.append(name)
            targets.pop(0)
        else:
            expect(failures, flipped.read_data == applied[name],
                   f"{name} active read {flipped.read_data:#010x} after the upset, applied {applied[name]:#010x}")
        repaired = await read_at(run, fire + 30, name, index, active=True)
        staging = await env.access(False, address)
        status = parity.decode(await env.read_reg("PARITY_STATUS"))
        expect(failures, repaired.read_data == applied[name],
               f"{name} active {repaired.read_data:#010x} after the scrub, last applied {applied[name]:#010x}")
        expect(failures, staging.read_data == REGS[name].encode(**staged), f"{name} staging changed by the repair")
        expect(failures, status["COUNT"] == len(attempts) and status["LAST_ADDR"] == address,
               f"PARITY_STATUS {status} after {len(attempts)} upsets of {name}")
        await write_at(run, fire + 36, name, index, **{k: v for k, v in REGS[name].decode(applied[name]).items()})
    irq = REGS["IRQ_STATUS"].decode(await env.read_reg("IRQ_STATUS"))
    # the looped sequence ends before the modelled cycles do, with its last crossing pending
    await stop(run, pulses[-1].fire + 4)

    model = await run.finish()
    calibration = model.calibration
    failures += run.failures + await check_counters(run)
    failures += calibration.check_port(read_test_pulse(), run.plan.first, run.stimulus.end)
    failures += schedule_by_cycle(run, calibration)
    failures += check_pulses(run, model)
    failures += await check_registers(run, calibration)
    run.log.info("upsets %s, flipped at the firing: %s", attempts, hits)
    expect(failures, hits == [name for name, _, _, _ in UPSETS], f"upsets seen at the firing {hits} of {attempts}")
    expect(failures, irq["PARITY"] == 1, "IRQ_STATUS.PARITY not set")
    expect(failures, len(calibration_events(model)) == len(pulses), "a pulse was not read out as calibration")
    conclude(run, failures)
