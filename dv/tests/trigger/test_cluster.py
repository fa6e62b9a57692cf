import cocotb

from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.trigger import TriggerModel
from cluster_bench import (
    ET_MAX,
    ORBIT,
    ClusterRun,
    candidate,
    cluster_config,
    compare_passes,
    recompute,
    settings_of,
    tower,
    write_settings,
)

XING = 8


def seeds_of(frame):
    return frame.clusters.seeds


@cocotb.test(timeout_time=30, timeout_unit="us")
async def equal_neighbours(dut):
    """Of two equal neighbours only the lower index is a seed, in every direction."""
    run = ClusterRun(dut, 31)
    level = run.rng.randint(1000, 20000)
    lines = {
        tower(1, 1): level, tower(1, 2): level,
        tower(1, 5): level - 400, tower(2, 5): level - 400,
        tower(3, 1): level // 2, tower(3, 2): level // 2, tower(3, 3): level // 2,
    }
    diagonals = {
        tower(0, 1): level, tower(1, 2): level,
        tower(0, 6): level - 300, tower(1, 5): level - 300,
        tower(2, 7): level // 3, tower(3, 6): level // 3,
    }
    await run.start(cluster_config(), {8: lines, 12: diagonals})
    await run.finish()

    frame = run.check_towers(8)
    run.describe(frame)
    assert seeds_of(frame) == [tower(1, 1), tower(1, 5), tower(3, 1)], seeds_of(frame)
    frame = run.check_towers(12)
    run.describe(frame)
    assert seeds_of(frame) == [tower(0, 1), tower(0, 6), tower(2, 7)], seeds_of(frame)


@cocotb.test(timeout_time=30, timeout_unit="us")
async def flat_plateau(dut):
    """A flat 2 x 2 gives one seed at its first tower, with the whole plateau as its core."""
    run = ClusterRun(dut, 32)
    inner = run.rng.randint(300, 16000)
    edge = run.rng.randint(300, 16000)
    plateaus = {t: (inner, True) for t in (tower(1, 3), tower(1, 4), tower(2, 3), tower(2, 4))}
    plateaus.update({t: edge for t in (tower(0, 6), tower(0, 7), tower(1, 6), tower(1, 7))})
    await run.start(cluster_config(), {8: plateaus})
    await run.finish()

    frame = run.check_towers(8)
    run.describe(frame)
    assert seeds_of(frame) == [tower(0, 6), tower(1, 3)], seeds_of(frame)
    middle = candidate(frame, tower(1, 3))
    assert middle.cluster_et == 4 * inner and middle.core == 4 * inner and middle.isolation
    corner = candidate(frame, tower(0, 6))
    assert corner.core == 4 * edge and not corner.isolation


def eight_seeds(rng, seed_rows, columns, spread_phase):
    entries = {}
    for row in range(4):
        for column in range(8):
            entries[tower(row, column)] = rng.randint(1, 40)
    for number, (row, column) in enumerate((r, c) for r in seed_rows for c in columns):
        entries[tower(row, column)] = (rng.randint(2000, 30000), number % 2 == spread_phase)
    return entries


@cocotb.test(timeout_time=30, timeout_unit="us")
async def eight_seeds_per_tile(dut):
    """Every second tower of rows 0 and 2, and then of rows 1 and 3, above its neighbours."""
    run = ClusterRun(dut, 33)
    even = eight_seeds(run.rng, (0, 2), (0, 2, 4, 6), 0)
    odd = eight_seeds(run.rng, (1, 3), (1, 3, 5, 7), 1)
    await run.start(cluster_config(clu_shift=run.rng.randint(6, 8)), {8: even, 18: odd})
    await run.finish()

    for crossing, rows, columns in ((8, (0, 2), (0, 2, 4, 6)), (18, (1, 3), (1, 3, 5, 7))):
        frame = run.check_towers(crossing)
        run.describe(frame)
        assert frame.clusters.count == 8
        assert seeds_of(frame) == [tower(r, c) for r in rows for c in columns], seeds_of(frame)
        assert {c.fine_grain for c in frame.clusters.candidates} == {False, True}
    assert any(c.isolation for c in run.frame(18).clusters.candidates), "no isolated inner seed"


def edge_cluster(entries, row, column, seed_et, around):
    entries[tower(row, column)] = seed_et
    for d_row in (-1, 0, 1):
        for d_column in (-1, 0, 1):
            r, c = row + d_row, column + d_column
            if (d_row, d_column) != (0, 0) and 0 <= r < 4 and 0 <= c < 8:
                entries[tower(r, c)] = around


EDGE_SEEDS = {
    8: [(0, 3), (3, 7), (3, 0)],
    12: [(0, 0), (0, 7), (3, 4)],
    16: [(2, 0), (1, 7), (0, 4)],
}
INNER_SEEDS = {20: [(1, 3), (2, 6)]}


@cocotb.test(timeout_time=30, timeout_unit="us")
async def edge_seeds_not_isolated(dut):
    """Edge and corner seeds whose in-tile 3 x 3 passes the isolation compare get isolation 0."""
    run = ClusterRun(dut, 34)
    events = {}
    # the inner seeds keep little enough around them to be isolated
    for crossings, around in ((EDGE_SEEDS, (50, 100)), (INNER_SEEDS, (20, 60))):
        for crossing, seeds in crossings.items():
            events[crossing] = {}
            for row, column in seeds:
                edge_cluster(events[crossing], row, column, run.rng.randint(4000, 6000), run.rng.randint(*around))
    config = cluster_config()
    await run.start(config, events)
    await run.finish()

    for crossing, seeds in EDGE_SEEDS.items():
        frame = run.check_towers(crossing)
        run.describe(frame)
        assert seeds_of(frame) == sorted(tower(r, c) for r, c in seeds), seeds_of(frame)
        for row, column in seeds:
            found = candidate(frame, tower(row, column))
            assert compare_passes(found, config.clu_iso_frac), "the in-tile 3 x 3 should look isolated"
            assert not found.isolation, f"edge seed ({row}, {column}) isolated"
    for crossing, seeds in INNER_SEEDS.items():
        frame = run.check_towers(crossing)
        run.describe(frame)
        for row, column in seeds:
            assert candidate(frame, tower(row, column)).isolation, f"inner seed ({row}, {column}) not isolated"


def corner_hit(entries, row, column, d_row, d_column, total):
    """Seed 40%, its two edge neighbours towards the corner 25% each, the diagonal one 10%."""
    entries[tower(row, column)] = total * 40 // 100
    entries[tower(row + d_row, column)] = total * 25 // 100
    entries[tower(row, column + d_column)] = total * 25 // 100
    entries[tower(row + d_row, column + d_column)] = total * 10 // 100


CORNER_HITS = {
    8: [(1, 2, 1, 1), (2, 5, -1, -1)],
    12: [(1, 5, -1, 1), (2, 1, 1, -1)],
}


@cocotb.test(timeout_time=30, timeout_unit="us")
async def corner_hit_keeps_isolation(dut):
    """A shower on a tower corner keeps its energy in the 2 x 2 core, in all four directions."""
    run = ClusterRun(dut, 35)
    events = {}
    for crossing, hits in CORNER_HITS.items():
        events[crossing] = {}
        for row, column, d_row, d_column in hits:
            corner_hit(events[crossing], row, column, d_row, d_column, 100 * run.rng.randint(50, 300))
    # a little energy outside the core of the first
    events[8][tower(0, 1)] = 60
    config = cluster_config()
    await run.start(config, events)
    await run.finish()

    for crossing, hits in CORNER_HITS.items():
        frame = run.check_towers(crossing)
        run.describe(frame)
        assert seeds_of(frame) == sorted(tower(r, c) for r, c, _, _ in hits), seeds_of(frame)
        for row, column, d_row, d_column in hits:
            found = candidate(frame, tower(row, column))
            et = frame.towers.et
            pair = et[tower(row, column)] + max(et[tower(row + d_row, column)], et[tower(row, column + d_column)])
            narrow = 256 * (found.cluster_et - pair) < config.clu_iso_frac * found.cluster_et
            assert found.isolation and not narrow, "the seed with one neighbour as core would not be isolated"


@cocotb.test(timeout_time=30, timeout_unit="us")
async def seed_at_threshold(dut):
    """Et equal to CLU_SEED is no seed, one above is."""
    run = ClusterRun(dut, 36)
    level = run.rng.randint(300, 60000)
    events = {
        8: {tower(1, 1): level, tower(1, 5): level + 1, tower(3, 3): level - 1, tower(2, 7): level + 2},
        12: {tower(0, 0): level, tower(3, 7): level + 1, tower(0, 7): level - 1},
    }
    await run.start(cluster_config(clu_seed=level), events)
    await run.finish()

    frame = run.check_towers(8)
    run.describe(frame)
    assert seeds_of(frame) == [tower(1, 5), tower(2, 7)], seeds_of(frame)
    frame = run.check_towers(12)
    run.describe(frame)
    assert seeds_of(frame) == [tower(3, 7)], seeds_of(frame)


@cocotb.test(timeout_time=30, timeout_unit="us")
async def seed_threshold_zero(dut):
    """With CLU_SEED 0 a tower at Et 1 is a seed."""
    run = ClusterRun(dut, 37)
    events = {8: {tower(1, 1): 1, tower(2, 6): (5, True), tower(0, 4): 1, tower(0, 5): 1}}
    await run.start(cluster_config(clu_seed=0, clu_shift=0), events)
    await run.finish()

    frame = run.check_towers(8)
    run.describe(frame)
    assert seeds_of(frame) == [tower(0, 4), tower(1, 1), tower(2, 6)], seeds_of(frame)
    assert candidate(frame, tower(2, 6)).energy == 5 and candidate(frame, tower(1, 1)).energy == 1


@cocotb.test(timeout_time=30, timeout_unit="us")
async def error_inside_cluster(dut):
    """A tower in error anywhere in the 3 x 3 sets the candidate's error bit, and one outside does not."""
    run = ClusterRun(dut, 38)
    energy = run.rng.randint(2000, 9000)
    events = {
        8: {
            tower(1, 4): energy, tower(2, 5): 500, tower(1, 3): 300,
            tower(1, 1): energy, tower(2, 1): 200,
            tower(1, 7): energy, tower(2, 7): 400,
        },
        20: {tower(2, 2): energy, tower(2, 6): energy, tower(3, 5): 100, tower(0, 4): energy},
    }
    # a wrong bunch count keeps the strips and flags the link, which is the tower with the identity map
    errors = {(tower(2, 5), 8), (tower(2, 2), 20), (tower(3, 6), 20)}
    await run.start(cluster_config(), events, errors=errors)
    await run.finish()

    frame = run.check_towers(8)
    run.describe(frame)
    assert seeds_of(frame) == [tower(1, 1), tower(1, 4), tower(1, 7)], seeds_of(frame)
    assert frame.towers.tower_error[tower(2, 5)]
    assert [candidate(frame, t).error for t in seeds_of(frame)] == [False, True, False]
    frame = run.check_towers(20)
    run.describe(frame)
    assert seeds_of(frame) == [tower(0, 4), tower(2, 2), tower(2, 6)], seeds_of(frame)
    assert frame.towers.tower_error[tower(2, 2)] and frame.towers.tower_error[tower(3, 6)]
    assert frame.towers.et[tower(3, 6)] == 0, "the second error tower is empty"
    assert [candidate(frame, t).error for t in seeds_of(frame)] == [False, True, True]


@cocotb.test(timeout_time=30, timeout_unit="us")
async def saturated_tower(dut):
    """A 3 x 3 with a tower at 65,535 gives energy 255 whatever the shift."""
    run = ClusterRun(dut, 39)
    shift = run.rng.randint(10, 15)
    events = {
        # five full strips clamp the tower sum to 65,535
        8: {tower(1, 3): (65535, True), tower(1, 4): 5 * 16383, tower(1, 5): 60000,
            tower(2, 0): (65534, True), tower(3, 0): 65000},
        12: {tower(3, 3): (65535, True), tower(0, 6): 1000},
    }
    await run.start(cluster_config(clu_shift=shift), events)
    await run.finish()

    frame = run.check_towers(8)
    run.describe(frame)
    assert seeds_of(frame) == [tower(1, 3), tower(2, 0)], seeds_of(frame)
    forced = candidate(frame, tower(1, 3))
    assert forced.saturated and forced.energy == 255 and forced.cluster_et >> shift < 255
    control = candidate(frame, tower(2, 0))
    assert not control.saturated and control.energy == control.cluster_et >> shift < 255
    frame = run.check_towers(12)
    run.describe(frame)
    alone = candidate(frame, tower(3, 3))
    assert alone.saturated and alone.energy == 255 and 65535 >> shift < 255
    assert candidate(frame, tower(0, 6)).energy == 1000 >> shift


# two groups of towers in turn, so that every crossing peaks
GROUP_A = {tower(1, 2): 1500, tower(1, 3): 300, tower(2, 5): 5000, tower(1, 4): 500, tower(3, 6): 500,
           tower(1, 6): 500}
GROUP_B = {tower(2, 2): 1500, tower(2, 3): 300, tower(1, 5): 5000, tower(0, 4): 500, tower(2, 6): 500,
           tower(0, 6): 500}


@cocotb.test(timeout_time=60, timeout_unit="us")
async def settings_change_at_bc0(dut):
    """CLU_SEED and CLU_CFG written mid-orbit take effect on the BC0-tagged crossing."""
    run = ClusterRun(dut, 40)
    first = cluster_config()
    second = first.with_changes(clu_seed=2000, clu_shift=3, clu_iso_frac=200)
    third = second.with_changes(clu_seed=0xFFFF)
    events = {}
    for orbit in (2, 3):
        for crossing in range(orbit * ORBIT - 6, orbit * ORBIT + 8):
            events[crossing] = dict(GROUP_A if crossing % 2 else GROUP_B)
    traffic = await run.start(first, events, orbits=4)
    env = run.env
    bc0 = [traffic.first + XING * ORBIT * k for k in range(4)]

    written = []
    for orbit, config in ((1, second), (2, third)):
        await env.until(bc0[orbit] + XING * 20)
        await env.write(REGS.address("CLU_SEED"), REGS["CLU_SEED"].encode(VALUE=config.clu_seed))
        await env.write(REGS.address("CLU_CFG"),
                        REGS["CLU_CFG"].encode(SHIFT=config.clu_shift, ISO_FRAC=config.clu_iso_frac))
        await env.read(REGS.address("CLU_SEED"))
        await env.read(REGS.address("CLU_CFG"))
        await env.read(ACTIVE_OFFSET + REGS.address("CLU_SEED"))
        await env.read(ACTIVE_OFFSET + REGS.address("CLU_CFG"))
        written.append(await env.now())
        await env.until(bc0[orbit + 1] + XING * 6)
        await env.read(ACTIVE_OFFSET + REGS.address("CLU_SEED"))
        await env.read(ACTIVE_OFFSET + REGS.address("CLU_CFG"))
    model = await run.finish()

    # the first BC0-tagged crossing after each write
    switches = [min((f for f in model.frames if f.bc0_tag and f.capture > cycle), key=lambda f: f.capture)
                for cycle in written]
    by_index = {f.index: f for f in model.frames}
    for switch, (old, new) in zip(switches, ((first, second), (second, third))):
        for frame, want in ((by_index[switch.index - 1], old), (switch, new)):
            other = new if want is old else old
            run.describe(frame)
            assert frame.clusters == recompute(frame, want), "frame not found with the settings it should use"
            assert recompute(frame, other) != recompute(frame, want), (
                f"crossing {frame.xing} does not tell the settings apart")
    for shift in (-1, 1):
        shifted = TriggerModel(switch_offset=shift).run(traffic.stimulus)
        lanes = {f.index: f.lanes for f in shifted.frames}
        for switch in switches:
            window = range(switch.index - 3, switch.index + 4)
            differ = [i for i in window if lanes.get(i) != by_index[i].lanes]
            dut._log.info("switching %+d crossing around crossing %d changes frames %s", shift, switch.index, differ)
            assert differ, "the test cannot tell a switch one crossing off"


def isolation_boundary(entries, row, column, d_row, d_column, outside):
    """A seed of 1,000 whose 2 x 2 core towards (d_row, d_column) holds 2,800, with `outside` spread
    over the other five towers of its 3 x 3, so that E - core equals the core at 2,800."""
    entries[tower(row, column)] = 1000
    for r, c in ((row + d_row, column), (row, column + d_column), (row + d_row, column + d_column)):
        entries[tower(r, c)] = 600
    others = [(row + a, column + b) for a in (-1, 0, 1) for b in (-1, 0, 1)
              if a not in (0, d_row) or b not in (0, d_column)]
    for k, (r, c) in enumerate(others):
        entries[tower(r, c)] = outside // 5 + (1 if k < outside % 5 else 0)


# one orbit per setting, each with tiles that need it
EXTREMES = (
    dict(clu_seed=0, clu_shift=0, clu_iso_frac=0),
    dict(clu_seed=0xFFFF, clu_shift=15, clu_iso_frac=255),
    dict(clu_seed=0xFFFE, clu_shift=15, clu_iso_frac=255),
    dict(clu_seed=40000, clu_shift=15, clu_iso_frac=255),
    dict(clu_seed=100, clu_shift=8, clu_iso_frac=128),
)
TILE_CROSSINGS = (10, 20, 30)


def extreme_tiles(rng):
    tiles = []
    # threshold 0, shift 0, fraction 0: Et 1 seeds, a clamp at 255 and lone inner seeds not isolated
    lone = {tower(1, 2): 1, tower(2, 5): 1, tower(0, 7): 1}
    small = {tower(1, 1): 100, tower(0, 1): 20, tower(2, 2): 30, tower(3, 6): 5000}
    tiles.append((lone, small, {}))
    # threshold 65,535: no seed in a full tile
    full = {t: (ET_MAX, True) for t in range(32)}
    mixed = {t: ET_MAX if t % 3 else rng.randint(1, ET_MAX) for t in range(32)}
    tiles.append((full, mixed, {}))
    # threshold 65,534: only a tower at 65,535, among towers at 65,534
    peak = {t: ET_MAX - 1 for t in range(32)}
    peak[tower(1, 3)] = ET_MAX
    corner = {tower(3, 7): ET_MAX, tower(3, 6): ET_MAX - 1, tower(2, 7): ET_MAX - 1}
    tiles.append((peak, corner, dict(full)))
    # shift 15 and fraction 255 on the largest sum without saturation
    big = {tower(1, 3): ET_MAX - 1}
    for d_row in (-1, 0, 1):
        for d_column in (-1, 0, 1):
            if (d_row, d_column) != (0, 0):
                big[tower(1 + d_row, 3 + d_column)] = ET_MAX - 2
    big.update({tower(2, 6): 50000, tower(1, 6): 1000, tower(3, 7): 1000, tower(3, 0): 40001})
    tiles.append((big, {tower(2, 1): 40000, tower(2, 5): 40001}, {}))
    # fraction 128: 256 (E - core) equal to 128 E is not isolated, one count less outside is
    boundary = {}
    isolation_boundary(boundary, 1, 2, 1, 1, 2800)
    isolation_boundary(boundary, 2, 5, 1, 1, 2799)
    tiles.append((boundary, {}, {}))
    return tiles


@cocotb.test(timeout_time=60, timeout_unit="us")
async def settings_extremes(dut):
    """Threshold 0, 65,534 and 65,535, shift 0 and 15 and fraction 0, 128 and 255, one orbit each,
    written mid-orbit and in force from the BC0-tagged crossing."""
    run = ClusterRun(dut, 41)
    configs = [cluster_config(**values) for values in EXTREMES]
    wanted = [(values["clu_seed"], values["clu_shift"], values["clu_iso_frac"]) for values in EXTREMES]
    tiles = extreme_tiles(run.rng)
    events = {}
    for orbit, orbit_tiles in enumerate(tiles):
        for crossing, entries in zip(TILE_CROSSINGS, orbit_tiles):
            if entries:
                events[ORBIT * orbit + crossing] = entries
    traffic = await run.start(configs[0], events, orbits=len(configs) + 1)
    for orbit, config in enumerate(configs[1:]):
        await run.env.until(traffic.first + XING * (ORBIT * orbit + 40))
        await write_settings(run.env, config)
    await run.finish()

    def frame_of(orbit, index):
        frame = run.check_towers(ORBIT * orbit + TILE_CROSSINGS[index])
        run.describe(frame)
        assert settings_of(frame) == wanted[orbit], f"orbit {orbit}: settings {settings_of(frame)} in force"
        return frame

    def energy(found, shift):
        return 255 if found.saturated else min(255, found.cluster_et >> shift)

    # threshold 0, shift 0, fraction 0
    frame = frame_of(0, 0)
    assert seeds_of(frame) == [tower(0, 7), tower(1, 2), tower(2, 5)], seeds_of(frame)
    assert all(c.energy == 1 and not c.isolation and c.core == c.cluster_et for c in frame.clusters.candidates)
    frame = frame_of(0, 1)
    assert seeds_of(frame) == [tower(1, 1), tower(3, 6)], seeds_of(frame)
    assert candidate(frame, tower(1, 1)).energy == 150 and candidate(frame, tower(3, 6)).energy == 255
    assert not candidate(frame, tower(1, 1)).isolation
    quiet = [f for f in run.model.frames if settings_of(f) == wanted[0] and not any(f.towers.et)]
    assert len(quiet) > 40 and not any(f.clusters.count for f in quiet), "an empty tile has a seed at threshold 0"

    # threshold 65,535
    for index in (0, 1):
        frame = frame_of(1, index)
        assert ET_MAX in frame.towers.et and frame.clusters.count == 0

    # threshold 65,534: one seed at 65,535 whatever its neighbours, energy 255 at shift 15
    frame = frame_of(2, 0)
    assert seeds_of(frame) == [tower(1, 3)], seeds_of(frame)
    found = candidate(frame, tower(1, 3))
    assert found.saturated and found.energy == 255 and found.cluster_et == ET_MAX + 8 * (ET_MAX - 1)
    assert found.isolation, "fraction 255 isolates every inner seed"
    frame = frame_of(2, 1)
    assert seeds_of(frame) == [tower(3, 7)] and not candidate(frame, tower(3, 7)).isolation
    frame = frame_of(2, 2)
    assert seeds_of(frame) == [tower(0, 0)], "of a flat tile only tower 0 is a seed"

    # threshold 40,000, shift 15, fraction 255
    frame = frame_of(3, 0)
    assert seeds_of(frame) == [tower(1, 3), tower(2, 6), tower(3, 0)], seeds_of(frame)
    found = candidate(frame, tower(1, 3))
    assert found.cluster_et == ET_MAX - 1 + 8 * (ET_MAX - 2) and not found.saturated
    assert found.energy == found.cluster_et >> 15 == 17 and found.isolation
    assert 256 * (found.cluster_et - found.core) >= 128 * found.cluster_et, "a fraction of 128 would isolate it"
    assert candidate(frame, tower(2, 6)).energy == 1 and candidate(frame, tower(2, 6)).isolation
    assert candidate(frame, tower(3, 0)).energy == 1 and not candidate(frame, tower(3, 0)).isolation
    frame = frame_of(3, 1)
    assert seeds_of(frame) == [tower(2, 5)], "40,000 is no seed at threshold 40,000"
    assert candidate(frame, tower(2, 5)).energy == 1

    # fraction 128 at the boundary of the compare
    frame = frame_of(4, 0)
    assert seeds_of(frame) == [tower(1, 2), tower(2, 5)], seeds_of(frame)
    equal, below = candidate(frame, tower(1, 2)), candidate(frame, tower(2, 5))
    assert equal.core == 2800 and equal.cluster_et == 5600 and not equal.isolation
    assert below.core == 2800 and below.cluster_et == 5599 and below.isolation
    for found in (equal, below):
        assert found.energy == energy(found, 8)
