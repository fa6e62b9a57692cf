import cocotb

from gt_model.regs import ACTIVE_OFFSET, REGS
from met_bench import (
    COEF_MAX,
    COEF_MIN,
    ORBIT,
    XING,
    MetRun,
    alternating,
    burst_writes,
    coefficients,
    describe_met,
    geometry,
    met_cfg_word,
    met_config,
    read_met_copies,
    round_half_up,
    spread_tile,
    switch_detected,
    tower,
)
from cluster_bench import showers

ET_MAX = 65535
SUM_MAX = (1 << 23) - 1
SUM_MIN = -(1 << 23)
# a write issued here in orbit k lands at the BC0 of orbit k + 1
MID_ORBIT = 40


async def write_in_orbit(run, orbit, writes):
    await run.env.until(run.traffic.first + XING * (ORBIT * orbit + MID_ORBIT))
    await run.env.write_all(writes)
    written = await run.env.now()
    assert written < run.traffic.first + XING * ORBIT * (orbit + 1) - 16, "writes ran into the BC0"
    return written


def tagged_after(model, cycle):
    return min((f for f in model.frames if f.bc0_tag and f.capture > cycle), key=lambda f: f.capture)


@cocotb.test(timeout_time=30, timeout_unit="us")
async def one_tower_coefficients(dut):
    """One tower at a time under the coefficients 1,024, -1,024, -2,048 and 2,047, the other towers
    with coefficients and no energy."""
    run = MetRun(dut, 60)
    rng = run.rng
    unit, extreme = tower(1, 2), tower(2, 6)
    pairs = {t: (rng.randint(COEF_MIN, COEF_MAX), rng.randint(COEF_MIN, COEF_MAX)) for t in range(32)}
    pairs[unit] = (1024, -1024)
    pairs[extreme] = (-2048, 2047)
    config = met_config(**coefficients(pairs))
    energies = [rng.randint(1, 60000), ET_MAX - 1, 1, rng.randint(1, 3000)]
    events = {}
    for number, et in enumerate(energies):
        events[8 + 8 * number] = {unit: et}
        events[12 + 8 * number] = {extreme: et}
    events[44] = {unit: energies[0], extreme: energies[3]}
    await run.start(config, events)
    await run.finish()

    for number, et in enumerate(energies):
        run.check_sums(8 + 8 * number, full_x=1024 * et, full_y=-1024 * et, ex=et, ey=-et,
                       saturated_x=False, saturated_y=False, error=False, enable=True)
        run.check_sums(12 + 8 * number, full_x=-2048 * et, full_y=2047 * et, ex=-2 * et,
                       ey=round_half_up(2047 * et, 10), saturated_x=False, saturated_y=False)
    run.check_sums(44, ex=round_half_up(1024 * energies[0] - 2048 * energies[3], 10),
                   ey=round_half_up(-1024 * energies[0] + 2047 * energies[3], 10))
    run.done()


@cocotb.test(timeout_time=30, timeout_unit="us")
async def half_steps_round_up(dut):
    """Exact half steps of both signs round up, at shift 10 and then at shift 1."""
    run = MetRun(dut, 61)
    halves, small, quarter, other_quarter, single = tower(0, 3), tower(3, 1), tower(1, 6), tower(1, 7), tower(2, 2)
    pairs = {halves: (512, -512), small: (100, -100), quarter: (256, -256), other_quarter: (256, -256),
             single: (1, -1)}
    first = met_config(**coefficients(pairs))
    second = first.with_changes(met_shift=1)
    events = {
        8: {halves: 1}, 12: {halves: 3}, 16: {halves: 5}, 20: {small: 3}, 24: {quarter: 1, other_quarter: 1},
        28: {halves: 2}, 32: {halves: 7, small: 2},
        72: {single: 1}, 76: {single: 3}, 80: {single: 4}, 84: {halves: 1},
    }
    await run.start(first, events)
    await write_in_orbit(run, 0, [(REGS.address("MET_CFG"), met_cfg_word(second))])
    await run.finish()

    # +0.5 gives 1 and -0.5 gives 0, +1.5 gives 2 and -1.5 gives -1
    run.check_sums(8, full_x=512, ex=1, ey=0)
    run.check_sums(12, ex=2, ey=-1)
    run.check_sums(16, ex=3, ey=-2)
    # a floor would give -1 for -0.29
    run.check_sums(20, full_y=-300, ex=0, ey=0)
    run.check_sums(24, full_x=512, full_y=-512, ex=1, ey=0)
    run.check_sums(28, ex=1, ey=-1)
    run.check_sums(32, full_x=3784, ex=4, ey=-4)
    run.check_sums(72, full_x=1, ex=1, ey=0)
    run.check_sums(76, ex=2, ey=-1)
    run.check_sums(80, ex=2, ey=-2)
    run.check_sums(84, ex=256, ey=-256)
    run.done()


@cocotb.test(timeout_time=30, timeout_unit="us")
async def saturated_tile(dut):
    """Every tower at 65,535 under the largest coefficients: clamped at shift 0, saturated by the towers
    alone at shift 10."""
    run = MetRun(dut, 62)
    largest = coefficients({}, default=(COEF_MAX, COEF_MIN))
    first = met_config(met_shift=0, **largest)
    second = first.with_changes(met_shift=10)
    full = {t: ET_MAX for t in range(32)}
    below = {t: ET_MAX - 1 for t in range(32)}
    events = {8: full, 16: below, 24: {tower(2, 3): ET_MAX}, 72: full, 80: below, 88: {tower(2, 3): ET_MAX},
              96: {tower(0, 0): ET_MAX - 1}}
    await run.start(first, events)
    await write_in_orbit(run, 0, [(REGS.address("MET_CFG"), met_cfg_word(second))])
    await run.finish()

    run.check_sums(8, ex=SUM_MAX, ey=SUM_MIN, saturated_x=True, saturated_y=True,
                   full_x=32 * COEF_MAX * ET_MAX, full_y=32 * COEF_MIN * ET_MAX)
    run.check_sums(16, ex=SUM_MAX, ey=SUM_MIN, saturated_x=True, saturated_y=True)
    run.check_sums(24, ex=SUM_MAX, ey=SUM_MIN, saturated_x=True, saturated_y=True)
    run.check_sums(72, ex=4192192, ey=-4194240, saturated_x=True, saturated_y=True)
    run.check_sums(80, ex=4192128, ey=-4194176, saturated_x=False, saturated_y=False)
    run.check_sums(88, ex=round_half_up(COEF_MAX * ET_MAX, 10), ey=-2 * ET_MAX, saturated_x=True,
                   saturated_y=True)
    run.check_sums(96, ex=round_half_up(COEF_MAX * (ET_MAX - 1), 10), saturated_x=False, saturated_y=False)
    run.done()


@cocotb.test(timeout_time=30, timeout_unit="us")
async def threshold_is_strict(dut):
    """A tower at MET_MIN takes no part and one count above it does; at MET_MIN 65,535 no tower does."""
    run = MetRun(dut, 63)
    level = run.rng.randint(300, 60000)
    first = met_config(met_min=level, **coefficients({}, default=(1024, -512)))
    second = first.with_changes(met_min=ET_MAX)
    a, b, c = tower(0, 0), tower(1, 4), tower(3, 7)
    events = {
        8: {a: level}, 12: {a: level + 1}, 16: {a: level, b: level + 1, c: level - 1},
        20: {t: level for t in range(32)}, 24: {t: level + 1 for t in range(32)},
        72: {t: ET_MAX for t in range(32)}, 76: {b: ET_MAX - 1},
    }
    await run.start(first, events)
    await write_in_orbit(run, 0, [(REGS.address("MET_CFG"), met_cfg_word(second))])
    await run.finish()

    run.check_sums(8, ex=0, ey=0, full_x=0)
    run.check_sums(12, ex=level + 1, ey=round_half_up(-512 * (level + 1), 10))
    run.check_sums(16, full_x=1024 * (level + 1))
    run.check_sums(20, ex=0, ey=0)
    run.check_sums(24, ex=32 * (level + 1))
    run.check_sums(72, ex=0, ey=0, saturated_x=False, saturated_y=False, enable=True)
    run.check_sums(76, ex=0, ey=0)
    run.done()


@cocotb.test(timeout_time=30, timeout_unit="us")
async def error_bit_needs_a_coefficient(dut):
    """A tower in error sets the error bit only when one of its coefficients is not zero, whatever its Et."""
    run = MetRun(dut, 64)
    masked, only_y, only_x = tower(1, 1), tower(2, 4), tower(0, 6)
    pairs = {masked: (0, 0), only_y: (0, 700), only_x: (-300, 0), tower(3, 3): (900, 900)}
    config = met_config(**coefficients(pairs))
    events = {8: {masked: 3000, tower(3, 3): 1000}, 40: {only_x: 2000}, 56: {tower(3, 3): 1500}}
    # a wrong bunch count keeps the strips and flags the link, which is the tower with the identity map
    errors = {(masked, 8), (only_y, 24), (only_x, 40)}
    await run.start(config, events, errors=errors, orbits=2)
    await run.finish()

    frame = run.check_sums(8, error=False, ex=round_half_up(900 * 1000, 10))
    assert frame.towers.tower_error[masked] and frame.towers.et[masked] == 3000
    frame = run.frame(24)
    describe_met(run.log, frame)
    assert frame.towers.tower_error[only_y] and frame.towers.et[only_y] == 0
    assert frame.met.error and frame.met.ex == frame.met.ey == 0, "error bit at Et 0"
    frame = run.check_sums(40, error=True, ex=round_half_up(-300 * 2000, 10), ey=0)
    assert frame.towers.tower_error[only_x]
    frame = run.check_sums(56, error=False)
    run.done()


@cocotb.test(timeout_time=40, timeout_unit="us")
async def bad_frames_and_unlock(dut):
    """Broken CRCs, bunch mismatches and an unlocked link on towers that take part."""
    run = MetRun(dut, 65)
    rng = run.rng
    config = met_config(met_shift=rng.randint(4, 10), **geometry(rng.uniform(0, 6.28), (1.0, 0.9, 0.8, 0.7)))
    events = {crossing: spread_tile(rng, 500, 20000) for crossing in range(4, 2 * ORBIT - 4, 4)}
    hit, mismatched, unlocked = rng.sample(range(32), 3)
    bad_crc = {(hit, 12), (hit, 36)} | {(unlocked, crossing) for crossing in range(48, 52)}
    errors = {(mismatched, 20), (mismatched, 68)}
    await run.start(config, events, errors=errors, bad_crc=bad_crc)
    await run.finish()

    model = run.model
    assert model.lock_losses[unlocked] == 1 and model.bad_frames[hit] == 2, "links not in error as planned"
    for crossing in (12, 36):
        frame = run.frame(crossing)
        describe_met(run.log, frame)
        assert frame.towers.et[hit] == 0 and frame.towers.tower_error[hit] and frame.met.error
    frame = run.check_sums(20, error=True)
    assert frame.towers.tower_error[mismatched]
    # the fourth bad frame unlocks the link, and the next frame is taken while it hunts
    for crossing in (48, 52):
        frame = run.frame(crossing)
        describe_met(run.log, frame)
        assert frame.towers.et[unlocked] == 0 and frame.towers.tower_error[unlocked] and frame.met.error
    clean = [run.frame(crossing) for crossing in range(88, 2 * ORBIT - 8, 4)]
    assert clean and not any(f.met.error for f in clean), "the error bit outlived the errors"
    run.done()


GROUP_A = {tower(0, 1): 4000, tower(1, 3): 900, tower(2, 5): 12000, tower(3, 7): 300}
GROUP_B = {tower(0, 6): 7000, tower(1, 0): 2500, tower(2, 2): 600, tower(3, 4): 15000}


@cocotb.test(timeout_time=40, timeout_unit="us")
async def enable_cleared_and_set(dut):
    """MET_ENABLE cleared mid-orbit and set again: the words are zero exactly from the BC0-tagged
    crossing after the clear to the one after the set."""
    run = MetRun(dut, 66)
    on = met_config(**geometry(run.rng.uniform(0, 6.28)))
    off = on.with_changes(met_enable=False)
    events = alternating((GROUP_A, GROUP_B), 2, 3 * ORBIT - 2)
    await run.start(on, events, orbits=3)
    written = [await write_in_orbit(run, 0, [(REGS.address("MET_CFG"), met_cfg_word(off))])]
    await read_met_copies(run.env, 0)
    written.append(await write_in_orbit(run, 1, [(REGS.address("MET_CFG"), met_cfg_word(on))]))
    await read_met_copies(run.env, 0)
    model = await run.finish()

    switches = [tagged_after(model, cycle) for cycle in written]
    by_index = {f.index: f for f in model.frames}
    for switch, enabled in zip(switches, (False, True)):
        before, at = by_index[switch.index - 1], switch
        describe_met(run.log, before)
        describe_met(run.log, at)
        assert before.met.enable != enabled and at.met.enable == enabled
    disabled = [f for f in model.frames if switches[0].index <= f.index < switches[1].index]
    assert len(disabled) == ORBIT and all(f.lanes[2][5:7] == [0, 0] for f in disabled)
    assert all(f.met.ex or f.met.ey for f in model.frames if f.met.enable and any(f.towers.et))
    seen = switch_detected(model, run.traffic.stimulus, [s.index for s in switches], lane=2)
    assert all(len(found) == 2 for found in seen.values()), f"a switch one crossing off is not seen: {seen}"
    run.done()


@cocotb.test(timeout_time=40, timeout_unit="us")
async def opposite_tile_positions(dut):
    """The same deposits under the coefficients of a tile and of the tile opposite in azimuth give sums
    that are negatives within one step."""
    run = MetRun(dut, 67)
    rng = run.rng
    phi0 = rng.uniform(0, 6.28)
    scale = tuple(rng.uniform(0.5, 1.0) for _ in range(4))
    shift = rng.choice((0, 3, 10))
    here = met_config(met_shift=shift, met_min=rng.randint(0, 50), **geometry(phi0, scale))
    there = here.with_changes(**geometry(phi0 + 3.141592653589793, scale))
    assert [-c for c in here.met_coef_x] == list(there.met_coef_x), "the coefficients are not exact negatives"
    deposits = {crossing: showers(rng, 0) for crossing in range(4, ORBIT - 8, 4)}
    deposits[ORBIT - 6] = {t: ET_MAX for t in range(32)}
    events = {}
    for crossing, et in deposits.items():
        entry = {t: e for t, e in enumerate(et) if e} if isinstance(et, list) else et
        events[crossing] = entry
        events[crossing + ORBIT] = entry
    await run.start(here, events)
    await write_in_orbit(run, 0, burst_writes(there))
    await read_met_copies(run.env, 31)
    await run.finish()

    steps = []
    for crossing in deposits:
        first, second = run.frame(crossing), run.frame(crossing + ORBIT)
        assert first.towers.et == second.towers.et, f"crossing {crossing}: the deposits differ"
        assert first.config.met_coef_x == here.met_coef_x and second.config.met_coef_x == there.met_coef_x
        a, b = first.met, second.met
        steps.append((a.ex + b.ex, a.ey + b.ey))
        assert abs(a.ex + b.ex) <= 1 and abs(a.ey + b.ey) <= 1, f"crossing {crossing}: {a} and {b}"
        assert (a.saturated_x, a.saturated_y) == (b.saturated_x, b.saturated_y)
    run.log.info("EX and EY sums of the two positions: %s", steps)
    assert any(run.frame(c).met.ex for c in deposits), "no deposit gave a sum"
    run.done()


@cocotb.test(timeout_time=40, timeout_unit="us")
async def coefficients_written_mid_orbit(dut):
    """A new geometry of 33 words written mid-orbit is used from the BC0-tagged crossing on, whole."""
    run = MetRun(dut, 68)
    rng = run.rng
    old = met_config(**geometry(rng.uniform(0, 6.28)))
    new = old.with_changes(met_min=rng.randint(0, 200), met_shift=rng.randint(6, 12),
                           **coefficients({t: (rng.randint(COEF_MIN, COEF_MAX), rng.randint(COEF_MIN, COEF_MAX))
                                           for t in range(32)}))
    events = alternating((GROUP_A, GROUP_B, spread_tile(rng, 300, 9000, 3)), 2, 2 * ORBIT - 2)
    await run.start(old, events)
    env = run.env
    written = await write_in_orbit(run, 0, burst_writes(new))
    await read_met_copies(env, 0)
    await read_met_copies(env, 31)
    await env.until(run.traffic.first + XING * (ORBIT + 6))
    await read_met_copies(env, 0)
    await read_met_copies(env, 31)
    model = await run.finish()

    switch = tagged_after(model, written)
    start = min(f.index for f in model.frames if f.bc0_tag)
    for frame in (f for f in model.frames if f.index >= start):
        want = new if frame.index >= switch.index else old
        assert frame.config.met == want.met, f"crossing {frame.xing} uses a mixed or wrong geometry"
    seen = switch_detected(model, run.traffic.stimulus, [switch.index], lane=2)
    assert all(seen.values()), f"a switch one crossing off is not seen: {seen}"
    reads = [a for a in env.apb_log if not a.write and a.address == ACTIVE_OFFSET + REGS.address("MET_COEF", 31)]
    run.log.info("active MET_COEF31 read %s", [hex(a.read_data) for a in reads])
    run.done()
