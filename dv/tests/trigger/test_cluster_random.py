import cocotb

from gt_model.trigger import TriggerModel
from cluster_bench import (
    FAULTS,
    ISO_FRAC_MAX,
    ORBIT,
    SEED_MAX,
    SHIFT_MAX,
    ClusterRun,
    case_counts,
    cluster_config,
    fault_hits,
    faulty_clusters,
    random_settings,
    random_tile,
    settings_of,
    write_settings,
)

XING = 8
ORBITS = 16
EXTREMES = (
    dict(clu_seed=0), dict(clu_seed=SEED_MAX), dict(clu_shift=0), dict(clu_shift=SHIFT_MAX),
    dict(clu_iso_frac=0), dict(clu_iso_frac=ISO_FRAC_MAX),
)
UNLOCK_FRAMES = 4


def orbit_of(source_crossing):
    """Orbit whose settings a tile sent in this crossing is found with.

    The peak of source crossing s is in aligned crossing s + 1, whose bunch count is s - 1 with the
    front-end offset of 2, so the settings applied at BC0 k hold from source crossing 64 k + 1.
    """
    return max(source_crossing - 1, 0) // ORBIT


def tile_crossings():
    """Every second crossing, so that each tile peaks alone, and the BC0-tagged crossing too.

    The tiles next to BC0 share strips with their neighbours in time, so their Et is not the one
    drawn, but both crossings around every settings change carry energy.
    """
    return sorted(set(range(2, ORBITS * ORBIT - 2, 2)) | {ORBIT * orbit + 1 for orbit in range(1, ORBITS)})


def plan_settings(rng):
    settings = [random_settings(rng) for _ in range(ORBITS)]
    order = list(EXTREMES)
    rng.shuffle(order)
    for orbit, extreme in enumerate(order, start=1):
        settings[orbit].update(extreme)
    return settings


def plan_errors(rng):
    """Bunch mismatches and broken CRCs on random links, and one link unlocked by a run of bad frames."""
    crossings = ORBITS * ORBIT
    mismatches = {(rng.randrange(32), rng.randrange(4, crossings - 4)) for _ in range(2 * ORBITS)}
    bad_crc = {(rng.randrange(32), rng.randrange(4, crossings - 4)) for _ in range(ORBITS)}
    victim, start = rng.randrange(32), rng.randrange(ORBIT, crossings - 2 * ORBIT)
    bad_crc |= {(victim, start + k) for k in range(UNLOCK_FRAMES)}
    return mismatches - bad_crc, bad_crc


@cocotb.test(timeout_time=120, timeout_unit="us")
async def random_tiles_and_settings(dut):
    """Random dense and sparse tiles on every second crossing, with the seed threshold, energy shift and
    isolation fraction written mid-orbit and changed at every BC0, lane 2 scored on every crossing."""
    run = ClusterRun(dut, 50)
    rng = run.rng
    settings = plan_settings(rng)
    events = {source: random_tile(rng, settings[orbit_of(source)]) for source in tile_crossings()}
    mismatches, bad_crc = plan_errors(rng)
    traffic = await run.start(cluster_config(**settings[0]), events, errors=mismatches, bad_crc=bad_crc,
                              orbits=ORBITS)
    env = run.env

    # each orbit stages the next one's settings, now and then over a decoy written earlier
    for orbit in range(ORBITS - 1):
        bc0 = traffic.first + XING * ORBIT * orbit
        old, new = cluster_config(**settings[orbit]), cluster_config(**settings[orbit + 1])
        if rng.random() < 0.3:
            await env.until(bc0 + XING * rng.randint(6, 24))
            await write_settings(env, cluster_config(**random_settings(rng)))
            seed, energy = True, True
        else:
            seed = new.clu_seed != old.clu_seed or rng.random() < 0.2
            energy = (new.clu_shift, new.clu_iso_frac) != (old.clu_shift, old.clu_iso_frac) or rng.random() < 0.2
        await env.until(bc0 + XING * rng.randint(30, 54))
        await write_settings(env, new, seed=seed, energy=energy)
    model = await run.finish()

    frames = model.frames
    in_force = [settings_of(f) for f in frames]
    planned = {(s["clu_seed"], s["clu_shift"], s["clu_iso_frac"]) for s in settings}
    dut._log.info("%d frames, %d with candidates, %d settings in force", len(frames),
                  sum(1 for f in frames if f.clusters.count), len(set(in_force)))
    assert set(in_force) >= planned, f"settings {sorted(planned - set(in_force))} never in force"
    assert sum(model.lock_losses) >= 1 and sum(model.bad_frames) > UNLOCK_FRAMES, "links not in error as planned"

    # the independent rules agree with the model, and every misreading of them changes lane 2
    for frame in frames:
        towers = frame.towers
        assert faulty_clusters(towers.et, towers.tower_error, towers.fine_grain, frame.config) == (
            frame.clusters.count, frame.clusters.words), f"crossing {frame.xing}: model and rules differ"
    hits = fault_hits(frames)
    dut._log.info("frames that each misreading would change: %s", hits)
    missed = [fault for fault in FAULTS if not hits[fault]]
    assert not missed, f"faults the stimulus cannot tell: {missed}"

    counts = case_counts(frames)
    dut._log.info("cases reached: %s", counts)
    assert all(counts.values()), f"cases not reached: {[case for case, count in counts.items() if not count]}"

    # a switch one crossing early or late changes lane 2 around most BC0s
    by_index = {f.index: f for f in frames}
    switches = [f for f in frames if f.bc0_tag and f.index - 1 in by_index
                and settings_of(by_index[f.index - 1]) != settings_of(f)]
    for offset in (-1, 1):
        shifted = {f.index: f.lanes[2] for f in TriggerModel(switch_offset=offset).run(traffic.stimulus).frames}
        seen = [s.xing for s in switches if any(shifted.get(i) != by_index[i].lanes[2]
                                                 for i in range(s.index - 2, s.index + 3) if i in by_index)]
        dut._log.info("switch %+d crossing: lane 2 differs around %d of %d changes at BC0", offset, len(seen),
                      len(switches))
        assert len(switches) >= ORBITS - 4 and 2 * len(seen) >= len(switches), (
            f"a switch {offset:+d} crossing off shows at {len(seen)} of {len(switches)} changes")
