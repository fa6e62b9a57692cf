import cocotb

from gt_model.met import SHIFT_MAX
from met_bench import (
    COEF_MAX,
    COEF_MIN,
    ORBIT,
    XING,
    MetRun,
    astuple,
    burst_writes,
    geometry,
    met_cfg_word,
    met_config,
    set_hold,
)
from gt_model.regs import REGS
from cluster_bench import flat_tile, full_range, near_saturation, showers, sparse
from met_reference import FAULTS, reference_met

ORBITS = 14
ET_MAX = 65535
UNLOCK_FRAMES = 4


def orbit_of(source_crossing):
    """Orbit whose settings a tile sent in this crossing is found with (as in the cluster cases)."""
    return max(source_crossing - 1, 0) // ORBIT


def random_coefficients(rng):
    style = rng.choice(("geometry", "uniform", "sparse", "extreme", "small"))
    if style == "geometry":
        values = geometry(rng.uniform(0, 6.28), tuple(rng.uniform(0.3, 1.9) for _ in range(4)))
        return list(values["met_coef_x"]), list(values["met_coef_y"])
    coef_x, coef_y = [], []
    for _ in range(32):
        if style == "uniform":
            pair = (rng.randint(COEF_MIN, COEF_MAX), rng.randint(COEF_MIN, COEF_MAX))
        elif style == "sparse":
            pair = tuple(rng.choice((0, 0, rng.randint(COEF_MIN, COEF_MAX))) for _ in range(2))
        elif style == "extreme":
            pair = tuple(rng.choice((COEF_MIN, COEF_MAX, -1, 1, 0)) for _ in range(2))
        else:
            pair = (rng.randint(-8, 8), rng.randint(-8, 8))
        coef_x.append(pair[0])
        coef_y.append(pair[1])
    return coef_x, coef_y


def random_met(rng):
    coef_x, coef_y = random_coefficients(rng)
    # dead or masked towers, whose errors must not reach the error bit
    if rng.random() < 0.5:
        for index in rng.sample(range(32), 8):
            coef_x[index] = coef_y[index] = 0
    return dict(
        met_enable=True,
        met_min=rng.choice((0, rng.randint(1, 100), rng.randint(100, 5000), rng.randint(5000, ET_MAX - 1), ET_MAX)),
        met_shift=rng.choice((0, SHIFT_MAX, 10, rng.randint(0, SHIFT_MAX))),
        met_coef_x=tuple(coef_x),
        met_coef_y=tuple(coef_y),
    )


def plan_settings(rng):
    settings = [random_met(rng) for _ in range(ORBITS)]
    # field extremes and one orbit with the sums off, each in its own orbit
    extremes = [dict(met_shift=0, met_min=0), dict(met_shift=SHIFT_MAX, met_min=0), dict(met_enable=False),
                dict(met_min=0, met_shift=10, met_coef_x=(COEF_MAX,) * 32, met_coef_y=(COEF_MIN,) * 32)]
    orbits = rng.sample(range(1, ORBITS), len(extremes))
    for orbit, extreme in zip(orbits, extremes):
        settings[orbit].update(extreme)
    return settings


def half_step(rng, settings):
    """One tower whose product is an exact half step at the orbit's shift, where one exists."""
    shift = settings["met_shift"]
    odd = [t for t in range(32) if settings["met_coef_x"][t] % 2]
    if shift == 0 or not odd:
        return showers(rng, settings["met_min"])
    for _ in range(8):
        et = (1 << (shift - 1)) * rng.choice((1, 3, 5, 7))
        if settings["met_min"] < et <= ET_MAX:
            chosen = rng.choice(odd)
            return [et if t == chosen else 0 for t in range(32)]
    return showers(rng, settings["met_min"])


def at_threshold(rng, settings):
    """Towers at MET_MIN and one count above it."""
    level = settings["met_min"]
    return [min(ET_MAX, level + rng.choice((0, 1))) if rng.random() < 0.4 else 0 for _ in range(32)]


def lone_saturated(rng, settings):
    """One tower at 65,535, where one exists one with a single zero coefficient."""
    pairs = list(zip(settings["met_coef_x"], settings["met_coef_y"]))
    single = [t for t, pair in enumerate(pairs) if (pair[0] == 0) != (pair[1] == 0)]
    chosen = rng.choice(single or list(range(32)))
    return [ET_MAX if t == chosen else 0 for t in range(32)]


OWN_PATTERNS = (half_step, at_threshold, lone_saturated)


def random_tile(rng, settings):
    pattern = rng.choice((showers, showers, full_range, near_saturation, flat_tile, sparse) + OWN_PATTERNS)
    if pattern in OWN_PATTERNS:
        et = pattern(rng, settings)
    else:
        et = pattern(rng, settings["met_min"])
    return {index: (value, rng.random() < 0.5) for index, value in enumerate(et) if value}


def plan_errors(rng):
    crossings = ORBITS * ORBIT
    mismatches = {(rng.randrange(32), rng.randrange(4, crossings - 4)) for _ in range(2 * ORBITS)}
    bad_crc = {(rng.randrange(32), rng.randrange(4, crossings - 4)) for _ in range(ORBITS)}
    victim, start = rng.randrange(32), rng.randrange(ORBIT, crossings - 2 * ORBIT)
    bad_crc |= {(victim, start + k) for k in range(UNLOCK_FRAMES)}
    return mismatches - bad_crc, bad_crc


def cases_of(frame):
    sums = frame.met
    settings = frame.config.met
    et = frame.towers.et
    error = frame.towers.tower_error
    found = set()
    if not sums.enable:
        found.add("sums off")
        return found
    taking_part = [t for t in range(32) if et[t] > settings.min_et]
    weighted = [t for t in range(32) if settings.coef_x[t] or settings.coef_y[t]]
    for name, full, value, saturated, coefs in (("x", sums.full_x, sums.ex, sums.saturated_x, settings.coef_x),
                                               ("y", sums.full_y, sums.ey, sums.saturated_y, settings.coef_y)):
        tower_saturated = any(et[t] == ET_MAX and coefs[t] for t in taking_part)
        if value in ((1 << 23) - 1, -(1 << 23)) and saturated and not tower_saturated:
            found.add("clamp alone")
        if tower_saturated and value not in ((1 << 23) - 1, -(1 << 23)):
            found.add("saturated tower without clamp")
        if any(et[t] == ET_MAX and not coefs[t] for t in taking_part) and not saturated:
            found.add("saturated tower with a zero coefficient")
        if settings.shift and full % (1 << settings.shift) == 1 << (settings.shift - 1):
            found.add(f"exact half step, {'negative' if full < 0 else 'positive'}")
        if value < 0:
            found.add("negative sum")
        if value > 0:
            found.add("positive sum")
    if sums.error and not any(et[t] for t in weighted if error[t]):
        found.add("error bit at Et 0")
    if any(error[t] for t in range(32)) and not sums.error:
        found.add("error on towers without coefficients")
    if settings.min_et and any(et[t] == settings.min_et for t in weighted):
        found.add("tower at the threshold")
    if settings.shift in (0, SHIFT_MAX) and any(et):
        found.add(f"shift {settings.shift}")
    return found


CASES = (
    "sums off", "clamp alone", "saturated tower without clamp", "saturated tower with a zero coefficient",
    "exact half step, negative", "exact half step, positive", "negative sum", "positive sum", "error bit at Et 0",
    "error on towers without coefficients", "tower at the threshold", "shift 0", "shift 15",
)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def random_showers_and_coefficients(dut):
    """Random tiles on every second crossing with new coefficients, threshold and shift written every orbit,
    some under the shadow hold, and towers in error; lane 2 and its latency on every crossing."""
    run = MetRun(dut, 80)
    rng = run.rng
    settings = plan_settings(rng)
    configs = [met_config(**values) for values in settings]
    events = {source: random_tile(rng, settings[orbit_of(source)]) for source in range(2, ORBITS * ORBIT - 2, 2)}
    mismatches, bad_crc = plan_errors(rng)
    traffic = await run.start(configs[0], events, errors=mismatches, bad_crc=bad_crc, orbits=ORBITS)
    env = run.env

    held = 0
    for orbit in range(ORBITS - 1):
        bc0 = traffic.first + XING * ORBIT * orbit
        hold = rng.random() < 0.4
        await env.until(bc0 + XING * rng.randint(4, 16))
        if hold:
            await set_hold(env, True)
        if rng.random() < 0.3:
            # a decoy set that the right one overwrites before the BC0
            await env.write_all(burst_writes(met_config(**random_met(rng))))
        await env.write_all(burst_writes(configs[orbit + 1]))
        if hold:
            held += 1
            await set_hold(env, False)
        assert await env.now() < bc0 + XING * (ORBIT - 2), f"orbit {orbit}: writes ran into the BC0"
    await env.read(REGS.address("MET_CFG"))
    model = await run.finish()

    frames = model.frames
    start = min(f.index for f in frames if f.bc0_tag)
    frames = [f for f in frames if f.index >= start]
    in_force = {astuple(f.config.met) for f in frames}
    planned = {astuple(c.met) for c in configs}
    dut._log.info("%d frames, %d settings in force, %d orbits written under the hold", len(frames),
                  len(in_force), held)
    assert in_force >= planned, "some planned settings were never in force"
    assert sum(model.lock_losses) >= 1 and sum(model.bad_frames) > UNLOCK_FRAMES, "links not in error as planned"

    # the array form agrees with the model on every crossing, and every misreading changes lane 2
    hits = {fault: 0 for fault in FAULTS}
    for frame in frames:
        sums = frame.met
        arguments = (frame.towers.et, frame.towers.tower_error, *astuple(frame.config.met))
        got = (sums.ex, sums.ey, sums.saturated_x, sums.saturated_y, sums.error)
        assert reference_met(*arguments) == got, f"crossing {frame.xing}: model and array sums differ"
        for fault in FAULTS:
            hits[fault] += reference_met(*arguments, fault=fault) != got
    dut._log.info("crossings that each misreading would change: %s", hits)
    assert all(hits.values()), f"misreadings the stimulus cannot tell: {[f for f in FAULTS if not hits[f]]}"

    counts = {case: 0 for case in CASES}
    for frame in frames:
        for case in cases_of(frame):
            counts[case] += 1
    dut._log.info("cases reached: %s", counts)
    assert all(counts.values()), f"cases not reached: {[case for case, count in counts.items() if not count]}"
    run.done()
