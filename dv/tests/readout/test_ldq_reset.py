import cocotb
from cocotb.triggers import FallingEdge

from gt_model.ldq import EVERY_KIND
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.timing import L1A
from harness import Setup, configure
from plan import poisson_crossings
from readout_env import SINK_RANDOM
from scenarios import check_counters, summary, traffic_run

ORBIT = 128
RESET_CYCLES = 5
TRAFFIC = 110
# configuration, the BC0 that applies it and the latency before the next epoch's first L1A
QUIET = 2 * ORBIT + 80
EPOCH = TRAFFIC + QUIET
FIRST = 76
CFG = REGS.address("LDQ_CFG")
LOCAL = dict(EVERY_KIND, PRESCALE=3)
# the access that each reset meets in its first cycle; the others follow it
FIRST_ACCESSES = ("LDQ_CFG", "LDQ_STATUS", "LDQ_COPIED", "LDQ_DROPPED", "write LDQ_CFG")
WRITTEN = REGS["LDQ_CFG"].encode(ENABLE=1, SEL_EMPTY=1, PRESCALE=7)
RESET_READS = ("LDQ_CFG", "LDQ_STATUS", "LDQ_COPIED", "LDQ_DROPPED")


def reset_plan(plan, rng):
    for epoch in range(len(FIRST_ACCESSES) + 1):
        start = FIRST + epoch * EPOCH
        for index in poisson_crossings(rng, start, start + TRAFFIC - 3, mean=8):
            plan.add(index, L1A)


def planned_resets(plan, marks):
    """Each release four cycles after a strobe, at the end of an epoch's traffic."""
    resets = []
    for epoch in range(len(FIRST_ACCESSES)):
        release = plan.cycle(FIRST + epoch * EPOCH + TRAFFIC) + 4
        resets.append((release - RESET_CYCLES, release))
    marks["resets"] = resets
    return resets


async def local_valid(env, first, last):
    """ldq_axis_tvalid at the falling edge of every cycle from `first` to `last`."""
    samples = {}
    while True:
        await FallingEdge(env.clk)
        cycle = int(env.dut.cycle.value)
        if cycle > last:
            return samples
        if cycle >= first:
            samples[cycle] = str(env.dut.ldq_axis_tvalid.value)


async def reset_with_access(env, setup, assert_cycle, release, first_access):
    """Reset, the given access in the first cycle after it, then every local-DAQ register."""
    await env.until(assert_cycle - 16)
    fill = await env.read_field("LDQ_STATUS", "FILL")
    sampler = cocotb.start_soon(local_valid(env, assert_cycle - 1, release + 1))
    await env.reset(length=RESET_CYCLES, assert_cycle=assert_cycle)
    if first_access.startswith("write"):
        first = await env.access(True, CFG, WRITTEN, setup_cycle=release)
    else:
        first = await env.access(False, REGS.address(first_access), setup_cycle=release)
    reads = {name: await env.read_reg(name) for name in RESET_READS}
    reads["active"] = (await env.access(False, CFG + ACTIVE_OFFSET)).read_data
    await configure(env, setup)
    return dict(fill=fill, first=first, reads=reads, valid=await sampler, release=release)


@cocotb.test(timeout_time=800, timeout_unit="us")
async def reset_in_traffic(dut):
    """rst_n with the local port busy, five times, each with another local-DAQ access in the first cycle
    after it: tvalid low in reset and at the release, the buffer, counters and LDQ_CFG at reset values, and
    the copies of the next epoch scored from an empty buffer."""
    setup = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255, ldq=LOCAL,
                  ldq_sink=(SINK_RANDOM, 75))
    marks = {}
    crossings = FIRST + (len(FIRST_ACCESSES) + 1) * EPOCH
    run = await traffic_run(dut, setup, salt=84, crossings=crossings, stall=25, commands=reset_plan,
                            resets=lambda plan: planned_resets(plan, marks))
    env = run.env
    epochs = []
    for (assert_cycle, release), access in zip(marks["resets"], FIRST_ACCESSES):
        epochs.append(await reset_with_access(env, setup, assert_cycle, release, access))
    await run.finish()
    failures = run.failures + await check_counters(run)
    dut._log.info("%s", summary(run))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"

    reset_value = REGS["LDQ_CFG"].reset_value()
    segments = run.local.segments
    assert len(segments) == len(FIRST_ACCESSES) + 1, f"{len(segments)} reset epochs on the ports"
    wrong = []
    for epoch, (access, result) in enumerate(zip(FIRST_ACCESSES, epochs)):
        (assert_cycle, release), first, reads = marks["resets"][epoch], result["first"], result["reads"]
        written = access.startswith("write")
        config = WRITTEN if written else reset_value
        before, after = segments[epoch], segments[epoch + 1]
        cut = [c for c in before.admission.admitted if c.index not in set(before.arrived)]
        admitted = [c.fragment.header_cycle for c in after.admission.admitted]
        busy = result["valid"].get(assert_cycle - 1)
        active = [c for c, value in result["valid"].items() if assert_cycle < c <= release + 1 and value != "0"]
        dut._log.info("reset %d (%s first, done in cycle %d, release %d): fill %d before it, tvalid %s the cycle "
                      "before, %d admitted copies cleared; reads %s, active copy %#010x; first copy after it "
                      "presented in cycle %s", epoch + 1, access, first.cycle, release, result["fill"], busy,
                      len(cut), {k: f"{v:#x}" for k, v in reads.items() if k != "active"}, reads["active"],
                      after.words[0][3] if after.words else None)
        if first.error or first.cycle < release + 2:
            wrong.append(f"reset {epoch + 1}: first access {access} in cycle {first.cycle}, error {first.error}")
        if not written and first.read_data != dict(LDQ_CFG=reset_value).get(access, 0):
            wrong.append(f"reset {epoch + 1}: {access} read {first.read_data:#x} in the first cycle")
        expected = dict(LDQ_CFG=config, LDQ_STATUS=0, LDQ_COPIED=0, LDQ_DROPPED=0, active=config)
        wrong += [f"reset {epoch + 1}: {name} {reads[name]:#x}, expected {value:#x}"
                  for name, value in expected.items() if reads[name] != value]
        if active:
            wrong.append(f"reset {epoch + 1}: ldq_axis_tvalid high in reset or at the release, cycles {active}")
        if result["fill"] == 0 or not cut:
            wrong.append(f"reset {epoch + 1}: the local port was not busy (fill {result['fill']}, "
                         f"{len(cut)} copies waiting)")
        if not admitted or not after.words or after.words[0][3] <= admitted[0]:
            wrong.append(f"reset {epoch + 1}: first local word presented before the first admission after it")
    assert not wrong, f"{len(wrong)} wrong, first: {wrong[0]}"
