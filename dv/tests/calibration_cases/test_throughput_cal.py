import cocotb

from bench import (
    CalSetup, Case, CentralTrigger, FrontEnd, Step, arm, calibration_events, check_pulses, check_registers,
    compare_schedule, physics_l1as, read_test_pulse, stop,
)
from cases import conclude
from gt_model.fragments import LOST, NORMAL
from gt_model.timing import ECR
from harness import run_seed
from test_throughput import CROSSINGS, OCCUPANCY_TARGET, WARNING, throughput

ORBIT = 256
LATENCY = 100
DELAY = LATENCY + 2
PERIOD = 2
FIRE_BUNCH = 150
COMMAND = 70
# The orbit gap holds the records of bunches 146 to 161, so physics L1As, which read the record of
# LATENCY crossings earlier, stay out of bunches 246 to 255 and 0 to 5.
GAP_FIRST = FIRE_BUNCH - 4
GAP_LENGTH = 16
STEPS = [Step(0x200, 4, 0x0000_0101), Step(0x600, 4, 0x0010_0800), Step(0xC00, 4, 0x8000_0002)]


def gap_windows(crossings):
    first = GAP_FIRST + LATENCY
    return [(first + ORBIT * k, first + ORBIT * k + GAP_LENGTH - 1) for k in range(crossings // ORBIT + 1)]


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def throughput_with_calibration(dut):
    """The throughput traffic with its L1As out of the gap window and a calibration event without
    suppression every 512 crossings: throttle at most WARNING, occupancy high-water under 512 beats,
    nothing lost, every fragment, the test-pulse port and the calibration registers against the model."""
    seed, salt = run_seed(), 64
    cal = CalSetup(STEPS, loop=True, period=PERIOD, fire_bunch=FIRE_BUNCH, delay=DELAY, zs_mode=0)
    case = Case(cal, command=COMMAND)
    case.last = CROSSINGS - DELAY - 8
    case.pulses = CentralTrigger(cal, ORBIT).pulses(COMMAND, case.last)
    front_end = FrontEnd(seed * 31 + salt, case.pulses, LATENCY)

    def commands(plan, rng):
        plan.add(COMMAND, ECR)
        CentralTrigger.send(plan, case.pulses)
        physics_l1as(plan, rng, LATENCY + 16, CROSSINGS - 160, case.pulses, mean=48, quiet=gap_windows(CROSSINGS))
        front_end.plan = plan

    async def started(run):
        run.case = case
        await arm(run)
        # the looped sequence ends before the modelled cycles do, with its last crossing pending
        cocotb.start_soon(stop(run, case.pulses[-1].fire + 4))

    throttle, high_water, run = await throughput(
        dut, "selective, minimal 110, calibration every 512 crossings", mode=2, minimal=110, salt=salt,
        source=front_end, commands=commands, before_start=front_end.add_strips, started=started)
    model = run.model
    calibration = model.calibration
    failures = calibration.check_port(read_test_pulse(), run.plan.first, run.stimulus.end)
    failures += compare_schedule(run, calibration)
    failures += check_pulses(run, model)
    failures += await check_registers(run, calibration)
    events = calibration_events(model)
    lost = run.kinds().get(LOST, 0)
    line = (f"throughput with calibration: {len(model.events)} L1As, {len(events)} calibration events, "
            f"throttle max {throttle}, occupancy high-water {high_water} beats, {lost} lost")
    run.log.info("%s; calibration registers %s", line, run.cal_registers)
    with open("throughput.txt", "a") as handle:
        handle.write(line + "\n")
    if len(events) != len(case.pulses) or any(e.observed is None or e.observed.kind != NORMAL for e in events):
        failures.append(f"{len(events)} calibration events for {len(case.pulses)} pulses, not all normal")
    if throttle > WARNING:
        failures.append(f"throttle reached {throttle}")
    if high_water >= OCCUPANCY_TARGET:
        failures.append(f"occupancy high-water {high_water} beats")
    if lost:
        failures.append(f"{lost} fragments lost")
    conclude(run, failures)
