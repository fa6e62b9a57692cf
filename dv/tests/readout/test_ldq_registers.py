import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from gt_model.ldq import EVERY_KIND
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.timing import L1A, RESYNC
from harness import Setup
from ldq_bench import MainControl, MainWatch
from plan import poisson_crossings
from readout_env import SINK_HOLD, SINK_READY
from scenarios import check_counters, summary, traffic_run

ORBIT = 128
SETTLE = 16
CFG = REGS.address("LDQ_CFG")
ACTIVE = CFG + ACTIVE_OFFSET
EVERY = REGS["LDQ_CFG"].encode(**EVERY_KIND)
# the scrubber checks one active word per cycle in address order
SCRUB_ROUND = sum(register.count for register in REGS.registers.values() if register.shadow)
LDQ_DROP = 1 << REGS["IRQ_STATUS"].fields["LDQ_DROP"].lsb
PARITY = 1 << REGS["IRQ_STATUS"].fields["PARITY"].lsb
# cycles from a status change to irq_o
IRQ_DELAY = 4

FIRST = 76
RESYNC_ONE = FIRST + 3 * 100 + 14
SECOND = RESYNC_ONE + 110
RESYNC_TWO = SECOND + 3 * 60 + 14
# (bit flipped, address named by INJECT_ADDR, resync whose flushed fragments cross the port meanwhile)
UPSETS = ((REGS["LDQ_CFG"].fields["SEL_FLUSHED"].lsb, ACTIVE, RESYNC_ONE),
          (REGS["LDQ_CFG"].fields["ENABLE"].lsb, CFG, RESYNC_TWO))


def first_packets(plan, l1a, link, words):
    """Packets for the events that get a slot only, so that none of the events made empty or lost sends one
    across a resync."""
    return (words if l1a.number < 8 else None), 0


def upset_plan(plan, rng):
    for k in range(100):
        plan.add(FIRST + 3 * k, L1A)
    plan.add(RESYNC_ONE, RESYNC | L1A)
    for k in range(60):
        plan.add(SECOND + 3 * k, L1A)
    plan.add(RESYNC_TWO, RESYNC | L1A)
    for k in range(1, 6):
        plan.add(RESYNC_TWO + 12 * k, L1A)


async def drive_main(run, control):
    plan = run.plan
    await control.hold_at(plan.cycle(FIRST - 2))
    await control.release_at(plan.cycle(RESYNC_ONE) + SETTLE)
    await control.hold_at(plan.cycle(SECOND - 2))
    await control.release_at(plan.cycle(RESYNC_TWO) + SETTLE)


async def active_copy(run, checks):
    """LDQ_CFG is in force at its write whatever CTRL.SHADOW_HOLD, the BC0 apply loads the same value, and
    byte strobes merge; done while the main port is held, so no header meets these writes."""
    env, plan = run.env, run.plan
    await env.until(plan.cycle(FIRST + 4))
    checks.append(("written", EVERY, await env.read_reg("LDQ_CFG"), (await env.access(False, ACTIVE)).read_data))
    held = REGS["LDQ_CFG"].encode(**dict(EVERY_KIND, PRESCALE=0x0203))
    await env.write_reg("CTRL", SHADOW_HOLD=1)
    await env.write(CFG, held)
    checks.append(("written under SHADOW_HOLD", held, await env.read_reg("LDQ_CFG"),
                   (await env.access(False, ACTIVE)).read_data))
    await env.write_reg("CTRL", SHADOW_HOLD=0)
    await env.until(plan.cycle(2 * ORBIT + 2))
    checks.append(("after a BC0 apply", held, await env.read_reg("LDQ_CFG"),
                   (await env.access(False, ACTIVE)).read_data))
    await env.write(CFG, 0x00550000, strobe=0x4)
    merged = held & ~0x00FF0000 | 0x00550000
    checks.append(("byte 2 written alone", merged, await env.read_reg("LDQ_CFG"),
                   (await env.access(False, ACTIVE)).read_data))
    await env.write(CFG, EVERY)


async def upset(run, bit, address, resync):
    """Flip one bit of the active LDQ_CFG while flushed fragments cross the main port, then read the active
    copy until the scrubber has reloaded it."""
    env, plan = run.env, run.plan
    await env.write_reg("INJECT_ADDR", ADDR=address)
    await env.until(plan.cycle(resync) + SETTLE + 4)
    inject = await env.write_reg("INJECT", TARGET=4, BIT_A=bit, BIT_B=bit)
    reads = []
    while not reads or reads[-1][1] != EVERY:
        record = await env.access(False, ACTIVE)
        reads.append((record.cycle, record.read_data))
        if record.cycle > inject.cycle + 2 * SCRUB_ROUND:
            break
    staging = await env.read_reg("LDQ_CFG")
    parity = REGS["PARITY_STATUS"].decode(await env.read_reg("PARITY_STATUS"))
    irq = await env.read_reg("IRQ_STATUS")
    await env.write_reg("IRQ_STATUS", PARITY=1)
    return dict(bit=bit, address=address, inject=inject.cycle, reads=reads, staging=staging, parity=parity, irq=irq)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def cfg_upset_by_inject(dut):
    """The active LDQ_CFG written under SHADOW_HOLD, after a BC0 and by one byte; then a flip of its
    SEL_FLUSHED and its ENABLE bit by INJECT during runs of flushed fragments: the last applied selection
    is used, the scrubber repairs the word within a round, PARITY_STATUS and IRQ_STATUS.PARITY count it."""
    setup = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255, ldq=dict(EVERY_KIND),
                  ldq_sink=(SINK_READY, 0))
    run = await traffic_run(dut, setup, salt=85, crossings=RESYNC_TWO + 150, stall=0, flush=True,
                            commands=upset_plan, mutate=first_packets)
    control = MainControl(run.env)
    main = cocotb.start_soon(drive_main(run, control))
    checks = []
    await active_copy(run, checks)
    upsets = [await upset(run, bit, address, resync) for bit, address, resync in UPSETS]
    await main
    await run.finish()
    failures = run.failures + await check_counters(run, skip=("EMPTY_COUNT", "LOST_COUNT"))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"

    wrong = [f"{name}: LDQ_CFG {staging:#010x}, active {active:#010x}, expected {value:#010x}"
             for name, value, staging, active in checks if staging != value or active != value]
    segment = run.local.final
    arrived = set(segment.arrived)
    for number, result in enumerate(upsets, 1):
        corrupt = EVERY ^ (1 << result["bit"])
        bad = [cycle for cycle, value in result["reads"] if value == corrupt]
        other = [value for _, value in result["reads"] if value not in (EVERY, corrupt)]
        repaired = result["reads"][-1]
        window = [c for c in segment.choices
                  if result["inject"] <= c.fragment.header_cycle <= (bad[-1] if bad else result["inject"])]
        dut._log.info("upset %d of bit %d through %#06x in cycle %d: active copy bad in %d reads up to cycle %s, "
                      "good again from cycle %d; %d headers while bad, %d copied; PARITY_STATUS %s, IRQ_STATUS "
                      "%#x", number, result["bit"], result["address"], result["inject"], len(bad),
                      bad[-1] if bad else None, repaired[0], len(window),
                      sum(1 for c in window if c.index in arrived), result["parity"], result["irq"])
        if not bad or other or repaired[1] != EVERY or repaired[0] > result["inject"] + SCRUB_ROUND + 8:
            wrong.append(f"upset {number}: reads of the active copy {result['reads'][:4]} ... {repaired}")
        if result["staging"] != EVERY:
            wrong.append(f"upset {number}: staging copy {result['staging']:#010x}")
        if result["parity"] != dict(COUNT=number, LAST_ADDR=CFG) or not result["irq"] & PARITY:
            wrong.append(f"upset {number}: PARITY_STATUS {result['parity']}, IRQ_STATUS {result['irq']:#x}")
        if not window or not all(c.selected and c.index in arrived for c in window):
            wrong.append(f"upset {number}: {len(window)} headers while the word was bad, not all of them copied")
    dut._log.info("%s; %s", summary(run), run.local.summary())
    assert not wrong, f"{len(wrong)} wrong, first: {wrong[0]}"


async def irq_line(env):
    await ClockCycles(env.clk, IRQ_DELAY)
    await FallingEdge(env.clk)
    return int(env.dut.irq.value)


async def status_reads(env, tag, log):
    record = await env.access(False, REGS.address("LDQ_STATUS"))
    status = REGS["LDQ_STATUS"].decode(record.read_data)
    entry = dict(tag=tag, cycle=record.cycle, fill=status["FILL"], high_water=status["HIGH_WATER"],
                 copied=await env.read_field("LDQ_COPIED", "VALUE"),
                 dropped=await env.read_field("LDQ_DROPPED", "VALUE"),
                 drop_irq=await env.read_field("IRQ_STATUS", "LDQ_DROP"), irq=await irq_line(env))
    log.append(entry)
    return entry


BURSTS = ((76, 300), (600, 700))
# cycles of the local port running between the bursts, about 400 beats
PART_DRAIN = 1600
# every channel of one link per builder kept, about 94 beats a fragment, so a burst fills the stopped port
FORCED = {link: (1 << 25) - 1 for link in (0, 8, 16, 24)}


def burst_plan(plan, rng):
    for first, last in BURSTS:
        for index in poisson_crossings(rng, first, last, mean=16):
            plan.add(index, L1A)


async def after_fragments(env, watch, count, quiet=16):
    """Wait until `count` fragments have left the main port and it has been idle for `quiet` cycles."""
    idle = 0
    while len(watch.headers) < count or watch.taken or idle < quiet:
        await FallingEdge(env.clk)
        idle = 0 if watch.presented else idle + 1


async def local_idle(env, quiet=64):
    idle = 0
    while idle < quiet:
        await FallingEdge(env.clk)
        idle = 0 if str(env.dut.ldq_axis_tvalid.value) == "1" else idle + 1


async def status_sequence(run, watch, log, writes):
    env, plan = run.env, run.plan
    bursts = [sum(1 for l1a in plan.l1as if l1a.index <= last) for _, last in BURSTS]
    await after_fragments(env, watch, bursts[0])
    await status_reads(env, "after the first burst", log)
    writes["mask"] = (await env.write_reg("IRQ_MASK", ENABLE=LDQ_DROP)).cycle
    log.append(dict(tag="mask set", irq=await irq_line(env)))
    writes["w1c"] = (await env.write_reg("IRQ_STATUS", LDQ_DROP=1)).cycle
    await status_reads(env, "drop bit written with 1", log)
    writes["clear"] = (await env.write_reg("CMD", COUNTER_CLEAR=1)).cycle
    await status_reads(env, "counters cleared", log)
    await env.ldq_sink(SINK_READY)
    await ClockCycles(env.clk, PART_DRAIN)
    await env.ldq_sink(SINK_HOLD)
    await ClockCycles(env.clk, 16)
    await status_reads(env, "part drained", log)
    writes["high_water"] = (await env.write_reg("LDQ_STATUS")).cycle
    await status_reads(env, "high-water cleared", log)
    await after_fragments(env, watch, bursts[1])
    await status_reads(env, "after the second burst", log)
    await env.ldq_sink(SINK_READY)
    await ClockCycles(env.clk, 100)
    # a pair leaves the fill every 8 cycles, and writes 5 cycles apart meet it in each phase
    start = await env.now() + 1
    for step in range(8):
        record = await env.access(True, REGS.address("LDQ_STATUS"), 0xFFFFFFFF, setup_cycle=start + 5 * step)
    writes["while_draining"] = record.cycle
    await status_reads(env, "high-water cleared while draining", log)
    await local_idle(env)
    await status_reads(env, "drained", log)
    await env.write_reg("IRQ_MASK", ENABLE=0)
    log.append(dict(tag="mask cleared", irq=await irq_line(env)))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def status_counters_and_interrupt(dut):
    """LDQ_STATUS.HIGH_WATER cleared by a write and then following the fill, CMD.COUNTER_CLEAR on LDQ_COPIED
    and LDQ_DROPPED, and IRQ_STATUS.LDQ_DROP with IRQ_MASK and its write-one-to-clear, with the local port
    stopped and released between bursts of traffic."""
    setup = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255, force_mask=FORCED,
                  ldq=dict(EVERY_KIND), ldq_sink=(SINK_HOLD, 0))
    run = await traffic_run(dut, setup, salt=86, crossings=BURSTS[1][1] + 700, stall=0, commands=burst_plan)
    watch = MainWatch(run.env)
    cocotb.start_soon(watch.run())
    log, writes = [], {}
    await status_sequence(run, watch, log, writes)
    await run.finish()
    # CMD.COUNTER_CLEAR also clears the readout counters, which the model counts from reset
    failures = run.failures
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"

    admission = run.local.final.admission
    reads = {entry["tag"]: entry for entry in log}
    for entry in log:
        dut._log.info("%s", entry)

    def decided(choices, first, last):
        return sum(1 for c in choices if first < c.fragment.header_cycle < last)

    def fill(cycle):
        return admission.fill_after(cycle)

    wrong = []

    def expect(tag, key, low, high=None):
        high = low if high is None else high
        if not low <= reads[tag][key] <= high:
            wrong.append(f"{tag}: {key} {reads[tag][key]}, expected {low}" + ("" if high == low else f" to {high}"))

    first = reads["after the first burst"]
    expect(first["tag"], "fill", *fill(first["cycle"]))
    expect(first["tag"], "high_water", first["fill"])
    expect(first["tag"], "copied", decided(admission.admitted, 0, first["cycle"]))
    expect(first["tag"], "dropped", decided(admission.dropped, 0, first["cycle"]))
    expect(first["tag"], "drop_irq", 1)
    expect(first["tag"], "irq", 0)
    expect("mask set", "irq", 1)
    expect("drop bit written with 1", "drop_irq", 0)
    expect("drop bit written with 1", "irq", 0)
    expect("counters cleared", "copied", 0)
    expect("counters cleared", "dropped", 0)
    part = reads["part drained"]
    expect(part["tag"], "fill", *fill(part["cycle"]))
    expect(part["tag"], "high_water", first["fill"])
    expect(part["tag"], "copied", 0)
    expect(part["tag"], "dropped", 0)
    expect("high-water cleared", "high_water", part["fill"])
    expect("high-water cleared", "fill", part["fill"])
    second = reads["after the second burst"]
    expect(second["tag"], "fill", *fill(second["cycle"]))
    expect(second["tag"], "high_water", second["fill"])
    expect(second["tag"], "copied", decided(admission.admitted, writes["clear"], second["cycle"]))
    expect(second["tag"], "dropped", decided(admission.dropped, writes["clear"], second["cycle"]))
    expect(second["tag"], "drop_irq", 1)
    expect(second["tag"], "irq", 1)
    moving = writes["while_draining"]
    expect("high-water cleared while draining", "high_water", fill(moving + 4)[0], fill(moving - 2)[1])
    expect("drained", "fill", 0)
    expect("drained", "high_water", reads["high-water cleared while draining"]["high_water"])
    expect("mask cleared", "irq", 0)
    assert part["fill"] < first["fill"] and part["fill"] < second["fill"], "the fill did not move"
    assert first["dropped"] > 0 and second["dropped"] > 0, "a burst without drops"
    assert not wrong, f"{len(wrong)} wrong, first: {wrong[0]}"
