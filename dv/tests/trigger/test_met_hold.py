import copy

import cocotb

from gt_model.config import trigger_writes
from gt_model.met import transverse_sums
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.trigger import TriggerModel
from met_bench import (
    COEF_MAX,
    COEF_MIN,
    ORBIT,
    XING,
    MetRun,
    burst_writes,
    coefficients,
    geometry,
    met_cfg_word,
    met_config,
    read_met_copies,
    set_hold,
)
from scenarios import random_map, random_taps

# setup cycle less the cycle in which a write completes
APB_WAITS = 1
BURST_CYCLES = 4 * 33


def bc0_cycles(run, orbits):
    return [run.traffic.first + XING * ORBIT * k for k in range(orbits + 1)]


def every_crossing(rng, crossings):
    """Even towers on even crossings and odd towers on odd ones, so that every tower peaks every second
    crossing and every crossing carries energy on half the tile."""
    return {c: {t: rng.randint(200, 12000) for t in range(c % 2, 32, 2)} for c in range(2, crossings - 2)}


def without_hold(stimulus):
    """The same run with every write to CTRL left out, as a design that ignored the hold would see it."""
    other = copy.copy(stimulus)
    other.apb = [a for a in stimulus.apb if not (a.write and a.address == REGS.address("CTRL"))]
    return TriggerModel().run(other)


def mixed_config(old, new, written):
    """old with the coefficient words that were written taken from new."""
    coef_x, coef_y = list(old.met_coef_x), list(old.met_coef_y)
    for index in written:
        coef_x[index], coef_y[index] = new.met_coef_x[index], new.met_coef_y[index]
    return old.with_changes(met_coef_x=tuple(coef_x), met_coef_y=tuple(coef_y))


def tagged_frames(model):
    return sorted((f for f in model.frames if f.bc0_tag), key=lambda f: f.index)


def check_switch(model, old, new, switch_index, settings):
    """Every crossing from the first tagged one uses old before switch_index and new from it, whole."""
    start = tagged_frames(model)[0].index
    for frame in model.frames:
        if frame.index < start:
            continue
        want = new if frame.index >= switch_index else old
        assert settings(frame.config) == settings(want), (
            f"crossing {frame.xing} (index {frame.index}) does not use the "
            f"{'new' if want is new else 'old'} settings whole")


def met_fields(config):
    return config.met


@cocotb.test(timeout_time=60, timeout_unit="us")
async def burst_across_bc0_under_hold(dut):
    """33 coefficient words written with a BC0 inside the burst under the hold: no crossing shows part of
    the new geometry, and all of it is used from the BC0-tagged crossing after the hold is cleared."""
    run = MetRun(dut, 70)
    rng = run.rng
    orbits = 5
    old = met_config(**geometry(rng.uniform(0, 6.28), (1.0, 0.9, 0.8, 0.7)))
    new = old.with_changes(met_shift=rng.randint(7, 11), met_min=rng.randint(0, 150),
                           **coefficients({t: (rng.randint(COEF_MIN, COEF_MAX), rng.randint(COEF_MIN, COEF_MAX))
                                           for t in range(32)}))
    await run.start(old, every_crossing(rng, orbits * ORBIT), orbits=orbits)
    env = run.env
    bc0 = bc0_cycles(run, orbits)

    await env.until(bc0[0] + XING * 10)
    await set_hold(env, True)
    await env.until(bc0[1] - BURST_CYCLES // 2)
    for address, data in burst_writes(new):
        await env.write(address, data)
    burst = env.apb_log[-33:]
    assert [a.address for a in burst] == [w[0] for w in burst_writes(new)]
    # the apply takes the words completed up to the strobe cycle
    before_bc0 = [REGS.lookup(a.address)[1] for a in burst[:32] if a.cycle <= bc0[1]]
    dut._log.info("burst from cycle %d to %d, BC0 strobe in cycle %d after %d words", burst[0].cycle,
                  burst[-1].cycle, bc0[1], len(before_bc0))
    assert 8 <= len(before_bc0) <= 25, "the BC0 is not inside the burst"
    await read_met_copies(env, before_bc0[0])
    await read_met_copies(env, 31)
    await env.until(bc0[2] + XING * 12)
    await read_met_copies(env, before_bc0[0])
    await env.until(bc0[2] + XING * 30)
    cleared = await set_hold(env, False)
    await env.until(bc0[3] + XING * 6)
    await read_met_copies(env, before_bc0[0])
    await read_met_copies(env, 31)
    await env.read(REGS.address("CTRL"))
    model = await run.finish()

    tagged = tagged_frames(model)
    switch = min((f for f in tagged if f.capture > cleared.cycle), key=lambda f: f.capture)
    dut._log.info("hold cleared in cycle %d, new geometry from crossing %d (tagged crossings %s)", cleared.cycle,
                  switch.xing, [f.xing for f in tagged])
    assert switch.capture > bc0[3], "the new geometry came before the BC0 after the hold"
    check_switch(model, old, new, switch.index, met_fields)

    # half of the geometry, had the BC0 inside the burst applied it, shows in the sums
    half = mixed_config(old, new, before_bc0)
    between = [f for f in model.frames if tagged[1].index <= f.index < switch.index]
    visible = sum(1 for f in between if model_words(f, half) != model_words(f, old))
    dut._log.info("half the geometry would change lane 2 on %d of %d held crossings", visible, len(between))
    assert 2 * visible > len(between), "a half geometry would not show on most held crossings"
    ignored = {f.index: f.lanes[2] for f in without_hold(run.traffic.stimulus).frames}
    differ = [f.index for f in between if ignored.get(f.index) != f.lanes[2]]
    assert differ, "a design that ignored the hold would give the same lanes"
    run.done()


def model_words(frame, config):
    return transverse_sums(frame.towers.et, frame.towers.tower_error, config.met).words


def trigger_fields(config):
    return (config.taps, config.shift, config.strip_map, config.met)


@cocotb.test(timeout_time=60, timeout_unit="us")
async def taps_and_map_under_hold(dut):
    """FIR taps, the strip map and the coefficients written under the hold across two BC0s change
    nothing until the hold is cleared, and then all change at the same BC0-tagged crossing."""
    run = MetRun(dut, 71)
    rng = run.rng
    orbits = 5
    old = met_config(**geometry(rng.uniform(0, 6.28)))
    new = old.with_changes(taps=random_taps(rng), shift=rng.randint(7, 9), strip_map=random_map(rng),
                           **geometry(rng.uniform(0, 6.28), (0.8, 0.8, 0.9, 0.9)))
    await run.start(old, every_crossing(rng, orbits * ORBIT), orbits=orbits)
    env = run.env
    bc0 = bc0_cycles(run, orbits)
    writes = trigger_writes(new, old)
    taps = [w for w in writes if REGS.lookup(w[0])[0].name in ("TPG_TAP", "TPG_CFG")]
    strip_map = [w for w in writes if REGS.lookup(w[0])[0].name == "STRIP_MAP"]
    met = [w for w in writes if REGS.lookup(w[0])[0].name.startswith("MET_")]
    assert taps and strip_map and met and len(taps) + len(strip_map) + len(met) == len(writes)

    await env.until(bc0[0] + XING * 10)
    await set_hold(env, True)
    await env.until(bc0[0] + XING * 40)
    await env.write_all(taps)
    await env.until(bc0[1] + XING * 8)
    await env.write_all(strip_map)
    await env.read(ACTIVE_OFFSET + REGS.address("TPG_TAP", 1))
    await env.until(bc0[2] + XING * 8)
    await env.write_all(met)
    await env.read(ACTIVE_OFFSET + REGS.address("STRIP_MAP", 3))
    await env.until(bc0[3] + XING * 10)
    await env.read(ACTIVE_OFFSET + REGS.address("TPG_TAP", 1))
    await read_met_copies(env, 5)
    cleared = await set_hold(env, False)
    await env.until(bc0[4] + XING * 6)
    await env.read(ACTIVE_OFFSET + REGS.address("TPG_TAP", 1))
    await env.read(ACTIVE_OFFSET + REGS.address("STRIP_MAP", 3))
    await read_met_copies(env, 5)
    model = await run.finish()

    tagged = tagged_frames(model)
    switch = min((f for f in tagged if f.capture > cleared.cycle), key=lambda f: f.capture)
    assert switch.capture > bc0[4], "the settings changed before the BC0 after the hold"
    check_switch(model, old, new, switch.index, trigger_fields)
    ignored = {f.index: f.lanes for f in without_hold(run.traffic.stimulus).frames}
    held = [f for f in model.frames if tagged[1].index <= f.index < switch.index]
    differ = [f.index for f in held if ignored.get(f.index) != f.lanes]
    dut._log.info("without the hold %d of %d held crossings would differ", len(differ), len(held))
    assert 2 * len(differ) > len(held), "a design that ignored the hold would give the same lanes"
    run.done()


@cocotb.test(timeout_time=60, timeout_unit="us")
async def hold_written_in_apply_cycle(dut):
    """The apply uses the hold as it was before a write in the apply cycle: clearing it then leaves the
    staged word for the next BC0, and setting it then still lets that BC0 apply."""
    run = MetRun(dut, 72)
    rng = run.rng
    orbits = 5
    first = met_config(**geometry(rng.uniform(0, 6.28)))
    second = first.with_changes(met_shift=first.met_shift + 2)
    third = second.with_changes(met_min=rng.randint(2000, 9000))
    fourth = third.with_changes(met_enable=False)
    await run.start(first, every_crossing(rng, orbits * ORBIT), orbits=orbits)
    env = run.env
    bc0 = bc0_cycles(run, orbits)
    address = REGS.address("MET_CFG")

    await env.until(bc0[0] + XING * 30)
    await set_hold(env, True)
    await env.write(address, met_cfg_word(second))
    late_clear = await set_hold(env, False, setup_cycle=bc0[1] - APB_WAITS)
    await env.until(bc0[2] + XING * 30)
    await env.write(address, met_cfg_word(third))
    late_set = await set_hold(env, True, setup_cycle=bc0[3] - APB_WAITS)
    await env.until(bc0[3] + XING * 30)
    await env.write(address, met_cfg_word(fourth))
    await env.until(bc0[4] + XING * 6)
    await env.read(address + ACTIVE_OFFSET)
    await env.read(REGS.address("CTRL"))
    model = await run.finish()

    assert late_clear.cycle == bc0[1] + 1 and late_set.cycle == bc0[3] + 1, "hold writes missed the apply cycle"
    tagged = tagged_frames(model)
    in_force = {f.index: f.config.met for f in tagged}
    orbit_of = {f.index: (f.capture - bc0[0]) // (XING * ORBIT) for f in tagged}
    for frame in tagged:
        orbit = orbit_of[frame.index]
        want = {0: first, 1: first, 2: second, 3: third, 4: third}.get(orbit, third)
        dut._log.info("tagged crossing %d in orbit %d: enable %d shift %d min %d", frame.xing, orbit,
                      frame.config.met_enable, frame.config.met_shift, frame.config.met_min)
        assert in_force[frame.index] == want.met, f"orbit {orbit} uses the wrong MET_CFG"
    run.done()
