from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge

from gt_model.fragments import NORMAL
from gt_model.ldq import BUFFER_BEATS, EVERY_KIND, LdqConfig, reservation, select
from gt_model.regs import REGS
from gt_model.showers import ShowerSource
from gt_model.timing import L1A
from harness import Setup, run_seed
from ldq_bench import MainControl, MainWatch
from readout_env import SINK_HOLD, SINK_RANDOM
from scenarios import check_counters, summary, traffic_run

ORBIT = 128
CFG = REGS.address("LDQ_CFG")
ALL_CHANNELS = (1 << 25) - 1
# every channel of links 0 and 1 kept: 59-beat normal fragments, so 17 fill the buffer to 1,020 beats
FORCED = {0: ALL_CHANNELS, 1: ALL_CHANNELS}
FRAGMENT_BEATS = 59
FILL_UP = BUFFER_BEATS // reservation(FRAGMENT_BEATS)
OFFSETS = range(-3, 4)
# cycles from a header first seen presented to its planned transfer
LEAD = 8
FIRST = 76
SPACING = 14
FILL_FIRST = FIRST + 2 * len(OFFSETS) * SPACING + 10
FILL_SPACING = 8
SECOND_ROUND = FILL_FIRST + FILL_UP * FILL_SPACING + 14
LOCAL_START = SECOND_ROUND + 2 * len(OFFSETS) * SPACING + 20


def fields(enable=1, normal=1, prescale=1):
    return dict(EVERY_KIND, ENABLE=enable, SEL_NORMAL=normal, PRESCALE=prescale)


# settings written ahead of a filler fragment, and the write that meets the header of the one after it;
# each changes the selection of that header whether or not it is in force for it
CHANGES = [
    ("enable cleared", fields(), fields(enable=0)),
    ("enable set", fields(enable=0), fields()),
    ("same word again, count restarted", fields(prescale=2), fields(prescale=2)),
    ("normal selection cleared", fields(), fields(normal=0)),
    ("prescale changed", fields(prescale=3), fields(prescale=5)),
    ("normal selection set", fields(normal=0), fields()),
    ("prescale and other kinds", fields(prescale=2), dict(ENABLE=1, SEL_NORMAL=1)),
]


def write_plan(plan, rng):
    for k in range(2 * len(OFFSETS)):
        plan.add(FIRST + SPACING * k, L1A)
    for k in range(FILL_UP):
        plan.add(FILL_FIRST + FILL_SPACING * k, L1A)
    for k in range(2 * len(OFFSETS)):
        plan.add(SECOND_ROUND + SPACING * k, L1A)


async def counters(env):
    return (await env.read_field("LDQ_COPIED", "VALUE"), await env.read_field("LDQ_DROPPED", "VALUE"))


async def around_headers(run, control, steps):
    """Per round and offset: a filler under the settings before, then a header transferred in a planned
    cycle with the write of the new settings completing `offset` cycles from it. The counters are read
    behind every fragment."""
    env, plan = run.env, run.plan
    await control.hold_at(plan.cycle(FIRST - 2))
    for round_index in range(2):
        if round_index == 1:
            await control.wait_presented()
            await env.write_reg("LDQ_CFG", **fields())
            for _ in range(FILL_UP):
                await control.wait_presented()
                await control.pass_fragment()
            steps.append(dict(fill=await env.read_field("LDQ_STATUS", "FILL")))
        for position, offset in enumerate(OFFSETS):
            name, before, after = CHANGES[(position + 3 * round_index) % len(CHANGES)]
            await control.wait_presented()
            await env.write_reg("LDQ_CFG", **before)
            await control.pass_fragment()
            filler = await counters(env)
            seen = await control.wait_presented()
            planned = seen + LEAD
            data = REGS["LDQ_CFG"].encode(**after)
            write = cocotb.start_soon(env.access(True, CFG, data, setup_cycle=planned + offset - 2))
            header = await control.pass_fragment(at=planned)
            record = await write
            steps.append(dict(round=round_index, offset=offset, name=name, planned=planned, header=header,
                              write=record, filler=filler, target=await counters(env)))
    await env.until(plan.cycle(LOCAL_START))
    await env.ldq_sink(SINK_RANDOM, 25, run.seed)


def settings_for(run, frags, write, cycle):
    """Selection of every fragment with `write` moved to complete in `cycle`."""
    accesses = [replace(a, cycle=cycle) if a is write else a for a in run.accesses() if a.write and not a.error]
    return [c.selected for c in select(frags, LdqConfig(accesses, run.resets()))]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def write_around_header(dut):
    """LDQ_CFG written in each cycle from three before to three after a header's transfer, changing the
    enable, the selection and the prescale, first with room in the buffer and then with it full, the
    local port stopped: the result by the rule, no partial fragment, the drop counter against the model."""
    setup = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255, force_mask=FORCED,
                  ldq=fields(), ldq_sink=(SINK_HOLD, 0))
    source = ShowerSource(run_seed() * 31 + 82, fraction=0.0)
    run = await traffic_run(dut, setup, salt=82, crossings=LOCAL_START + 360, stall=0, commands=write_plan,
                            source=source, marks=False)
    control = MainControl(run.env)
    steps = []
    await around_headers(run, control, steps)
    await run.finish()
    failures = run.failures + await check_counters(run)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"

    segment = run.local.final
    choices = segment.choices
    frags = [c.fragment for c in choices]
    arrived = set(segment.arrived)
    by_header = {f.header_cycle: index for index, f in enumerate(frags)}
    fill = steps.pop(len(OFFSETS))["fill"]
    lengths = sorted({len(f.beats) for f in frags})
    dut._log.info("%s; fragment lengths %s; fill %d before the second round", summary(run), lengths, fill)
    assert len(frags) == 4 * len(OFFSETS) + FILL_UP and lengths == [FRAGMENT_BEATS]
    assert fill == FILL_UP * reservation(FRAGMENT_BEATS), f"LDQ_STATUS.FILL {fill} before the second round"

    wrong, offsets = [], {0: [], 1: []}
    for step in steps:
        index = by_header.get(step["planned"])
        assert index is not None and step["header"] == step["planned"], f"header not taken in its cycle: {step}"
        write = step["write"]
        offset = write.cycle - step["planned"]
        offsets[step["round"]].append(offset)
        before = settings_for(run, frags, write, step["planned"] + 1)[index]
        after = settings_for(run, frags, write, step["planned"])[index]
        expected = after if write.cycle <= step["planned"] else before
        copied = step["target"][0] - step["filler"][0]
        dropped = step["target"][1] - step["filler"][1]
        observed = copied + dropped == 1
        dut._log.info("round %d, write %+d cycles from the header (%s): selected %s before the write, %s after "
                      "it, seen %s (%s)", step["round"] + 1, offset, step["name"], before, after, observed,
                      "copied" if copied else "dropped" if dropped else "not selected")
        assert before != after, f"{step['name']}: the write does not change the selection"
        if observed != expected or copied != (index in arrived) or (step["round"] == 1 and copied):
            wrong.append(f"round {step['round'] + 1}, write {offset:+d} ({step['name']}): expected selected "
                         f"{expected}, copied {copied}, dropped {dropped}, on the local port {index in arrived}")
    assert not wrong, f"{len(wrong)} wrong: {wrong[0]}"
    for round_index, seen in offsets.items():
        assert sorted(seen) == list(OFFSETS), f"round {round_index + 1} offsets {seen}"
    assert all(c.fragment.type == NORMAL for c in choices)


async def clear_mid_fragment(run, watch, marks):
    """Clear ENABLE while a fragment crosses the main port and the local port holds a word."""
    env = run.env
    await env.until(run.plan.cycle(marks["clear"]))
    while True:
        await FallingEdge(env.clk)
        if watch.taken >= 4 and watch.headers[-1][1] >= watch.taken + 12:
            break
    marks["in_transfer"] = watch.headers[-1][0]
    marks["clear_write"] = await env.write_reg("LDQ_CFG", **dict(EVERY_KIND, ENABLE=0))
    marks["copied_at_clear"] = await env.read_field("LDQ_COPIED", "VALUE")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def enable_cleared_queued(dut):
    """ENABLE cleared under local backpressure with fragments queued and a copy in progress, then set again:
    the queued and the current copy leave whole, nothing new is copied while clear, copies restart at the
    next header after the set."""
    marks = dict(clear=150, release=230, set=300)
    setup = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255, ldq=dict(EVERY_KIND),
                  ldq_sink=(SINK_HOLD, 0))
    run = await traffic_run(dut, setup, salt=83, crossings=420, mean=8, stall=25)
    env, plan = run.env, run.plan
    watch = MainWatch(env)
    cocotb.start_soon(watch.run())
    await clear_mid_fragment(run, watch, marks)
    await env.until(plan.cycle(marks["release"]))
    await env.ldq_sink(SINK_RANDOM, 25, run.seed)
    await env.until(plan.cycle(marks["set"]) - 8)
    copied_before_set = await env.read_field("LDQ_COPIED", "VALUE")
    set_write = await env.write_reg("LDQ_CFG", **EVERY_KIND)
    await run.finish()
    failures = run.failures + await check_counters(run)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"

    segment = run.local.final
    choices = segment.choices
    arrived = set(segment.arrived)
    cleared, restored = marks["clear_write"].cycle, set_write.cycle
    in_transfer = [c for c in choices if c.fragment.header_cycle < cleared <= c.fragment.trailer_cycle]
    queued = [c for c in choices if c.index in arrived and c.fragment.header_cycle < cleared]
    taken = {index: entry[-1][0] for index, entry in zip(segment.arrived, segment.local)}
    waiting = [w for w in segment.words if w[3] <= cleared < w[0]]
    while_clear = [c for c in choices if cleared <= c.fragment.header_cycle < restored]
    after = [c for c in choices if c.fragment.header_cycle >= restored]
    dut._log.info("%s; ENABLE cleared in cycle %d with %d copies still to leave, set in cycle %d; %d main "
                  "fragments while clear; LDQ_COPIED %d after the clear, %d before the set", summary(run),
                  cleared, sum(1 for c in queued if taken[c.index] > cleared), restored, len(while_clear),
                  marks["copied_at_clear"], copied_before_set)
    assert len(in_transfer) == 1 and in_transfer[0].index in arrived, "the copy in progress did not leave whole"
    assert waiting, "no local word waited at the clear"
    assert sum(1 for c in queued if taken[c.index] > cleared) >= 3, "fewer than three copies queued at the clear"
    assert len(while_clear) >= 5 and not any(c.selected or c.index in arrived for c in while_clear)
    assert marks["copied_at_clear"] == copied_before_set, "a fragment was copied while ENABLE was clear"
    assert after and after[0].index in arrived, "the first header after the set was not copied"
