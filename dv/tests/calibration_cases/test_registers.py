import random

import cocotb

from bench import Case, CalSetup, Step, check_registers, read_test_pulse, report
from cases import planned_run, read_at
from gt_model.regs import ACTIVE_OFFSET, REGS
from harness import Setup, run_seed

ORBIT = 64
WRITE = 2 * ORBIT + 10
APPLIED = 3 * ORBIT + 20
SHADOWED = [("CAL_CFG", 0), ("CAL_FIRE", 0)] + [("CAL_STEP", j) for j in range(8)] + \
           [("CAL_MASK", j) for j in range(8)] + [("HIST_MASK", 0)]


def mask_of(name):
    return sum(f.mask for f in REGS[name].fields.values())


@cocotb.test(timeout_time=200, timeout_unit="us")
async def register_copies(dut):
    """Random values staged in every calibration word and HIST_MASK mid-orbit: staging reads them at
    once, the active copies keep the applied values until the next BC0 and then read them, and a write
    to an active address is refused. The sequencer is never started, so the port stays at zero."""
    rng = random.Random(run_seed() * 7919 + 701)
    cfg = Setup(orbit_length=ORBIT, latency=20, zs_mode=1, rin_timeout=64)
    case = Case(CalSetup([Step(0, 1, 0)]), physics_mean=0)
    run = await planned_run(dut, cfg, case, [], salt=701, crossings=4 * ORBIT)
    env = run.env
    failures = []
    staged = {}
    await env.until(run.plan.cycle(WRITE))
    for name, index in SHADOWED:
        data = rng.getrandbits(32)
        address = REGS.address(name, index)
        record = await env.access(True, address, data)
        staged[(name, index)] = data & mask_of(name)
        if record.error:
            failures.append(f"write of {name}[{index}] answered with pslverr")
        refused = await env.access(True, address | ACTIVE_OFFSET, ~data & 0xFFFFFFFF)
        if not refused.error:
            failures.append(f"write to the active copy of {name}[{index}] accepted")
    for (name, index), value in staged.items():
        address = REGS.address(name, index)
        staging = await env.access(False, address)
        active = await env.access(False, address | ACTIVE_OFFSET)
        reset = REGS[name].reset_value(index)
        if staging.read_data != value:
            failures.append(f"{name}[{index}] staging {staging.read_data:#010x}, written {value:#010x}")
        if active.read_data != reset:
            failures.append(f"{name}[{index}] active {active.read_data:#010x} before the BC0, reset {reset:#010x}")
    if run.plan.cycle(3 * ORBIT) <= await env.now():
        failures.append("the reads before the apply ran into the BC0")
    for (name, index), value in staged.items():
        active = await read_at(run, APPLIED, name, index, active=True)
        if active.read_data != value:
            failures.append(f"{name}[{index}] active {active.read_data:#010x} after the BC0, staged {value:#010x}")

    model = await run.finish()
    calibration = model.calibration
    failures += run.failures
    failures += calibration.check_port(read_test_pulse(), run.plan.first, run.stimulus.end)
    failures += await check_registers(run, calibration)
    if calibration.firings:
        failures.append(f"the model fired {len(calibration.firings)} pulses without a start")
    report(failures)
