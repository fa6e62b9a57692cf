import random

import cocotb
import numpy as np
from scipy.signal import convolve2d, lfilter

from gt_model.config import Segment, TriggerConfig
from gt_model.crc import crc16, crc16_bitwise, crc16_words
from gt_model.cluster import find_clusters
from gt_model.frames import (
    OutputFrame,
    link_frame,
    pack_cluster_lane,
    pack_output_frame,
    unpack_cluster_lane,
    unpack_output_frame,
)
from gt_model.lrx import LinkReceiver
from gt_model.met import MetSettings, sum_word, transverse_sums, unpack_sum_word
from gt_model.timing import BC0, RESYNC, Timing
from gt_model.tpg import PrimitiveGenerator, compress
from met_reference import FAULTS as MET_FAULTS, reference_met

NUM_SLOTS = 160


def crc16_bits(words, width):
    crc = 0xFFFF
    for word in words:
        crc = crc16_bitwise(crc, word, width)
    return crc


def run_slots(config, samples):
    """samples[n][slot]; returns filtered and peaks per crossing from the model."""
    generator = PrimitiveGenerator()
    filtered, peaks = [], []
    for crossing in samples:
        result = generator.step(list(crossing), [False] * 32, config)
        filtered.append(result.filtered)
        peaks.append(result.peaks)
    return np.array(filtered), np.array(peaks)


def reference_filter(taps, five_tap, shift, x):
    taps = list(taps)
    if five_tap:
        taps[5] = 0
    y = lfilter(np.array(taps, dtype=float), [1.0], x.astype(float), axis=0)
    y = np.rint(y).astype(np.int64)
    return np.clip(y >> shift, 0, 65535)


def reference_peaks(f):
    previous = np.vstack([np.zeros((1, f.shape[1]), dtype=np.int64), f[:-1]])
    before = np.vstack([np.zeros((2, f.shape[1]), dtype=np.int64), f[:-2]])
    return np.where((previous > before) & (previous >= f), previous, 0)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def crc16_check_value(dut):
    assert crc16(b"123456789") == 0x29B1
    assert crc16_bits(b"123456789", 8) == 0x29B1
    rng = random.Random(11)
    for _ in range(300):
        words = [rng.getrandbits(32) for _ in range(rng.randint(1, 9))]
        assert crc16_words(words) == crc16_bits(words, 32), words


@cocotb.test(timeout_time=20, timeout_unit="us")
async def fir_matches_lfilter(dut):
    rng = np.random.default_rng(12)
    crossings = 120
    cases = [((1, 0, 0, 0, 0, 0), False, 0)]
    cases += [((-512, 511, -1, 0, 3, -7), False, 0), ((5, 20, 50, 20, 5, -300), True, 2)]
    for _ in range(12):
        taps = tuple(int(t) for t in rng.integers(-512, 512, 6))
        cases.append((taps, bool(rng.integers(0, 2)), int(rng.integers(0, 16))))
    for taps, five_tap, shift in cases:
        config = TriggerConfig(taps=taps, five_tap=five_tap, shift=shift)
        x = rng.integers(0, 1 << 14, (crossings, NUM_SLOTS))
        x[rng.random((crossings, NUM_SLOTS)) < 0.5] = 0
        filtered, peaks = run_slots(config, x)
        expected = reference_filter(taps, five_tap, shift, x)
        assert np.array_equal(filtered, expected), f"FIR taps {taps} five {five_tap} shift {shift}"
        assert np.array_equal(peaks, reference_peaks(expected)), f"peaks taps {taps}"
        if five_tap:
            six = reference_filter(taps, False, shift, x)
            assert taps[5] == 0 or not np.array_equal(six, expected), "five-tap mode not exercised"


@cocotb.test(timeout_time=20, timeout_unit="us")
async def peak_reports_previous_crossing(dut):
    config = TriggerConfig()
    x = np.zeros((10, NUM_SLOTS), dtype=np.int64)
    x[4, 7] = 900
    x[4, 8] = 300
    x[5, 8] = 700
    _, peaks = run_slots(config, x)
    assert peaks[5, 7] == 900 and peaks[:, 7].sum() == 900
    assert peaks[6, 8] == 700 and peaks[:, 8].sum() == 700
    plateau = np.zeros((8, NUM_SLOTS), dtype=np.int64)
    plateau[2:4, 3] = 500
    _, peaks = run_slots(config, plateau)
    assert peaks[3, 3] == 500 and peaks[:, 3].sum() == 500, "equal neighbours report the first"


@cocotb.test(timeout_time=20, timeout_unit="us")
async def compression_table(dut):
    reset = TriggerConfig().segments
    for et in range(0, 65536, 7):
        assert compress(et, reset) == et >> 8
    segments = [Segment(0xFFFF, 0, 0)] * 16
    assert compress(100, segments) == 0
    segments = [Segment(1000, 10, 256)] + [Segment(0xFFFF, 0, 0)] * 14 + [Segment(5000, 200, 64)]
    assert compress(1200, segments) == 10 + 200
    assert compress(4999, segments) == 255, "clamped at 255"
    assert compress(5100, segments) == 200 + 25, "largest qualifying index wins"
    assert compress(65535, segments) == 255
    assert compress(999, segments) == 0


@cocotb.test(timeout_time=20, timeout_unit="us")
async def fine_grain_ratio(dut):
    config = TriggerConfig(fg_min=100)
    generator = PrimitiveGenerator()
    narrow = [0] * NUM_SLOTS
    narrow[0], narrow[1] = 600, 400
    wide = [0] * NUM_SLOTS
    wide[5:10] = [200, 200, 200, 200, 200]
    idle = [0] * NUM_SLOTS
    results = [generator.step(sample, [False] * 32, config) for sample in (narrow, idle, wide, idle)]
    assert results[1].et[0] == 1000 and not results[1].fine_grain[0]
    assert results[3].et[1] == 1000 and results[3].fine_grain[1]
    assert results[1].cet[0] == 1000 >> 8
    assert not any(results[0].fine_grain + results[2].fine_grain)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def output_frame_packing(dut):
    rng = random.Random(13)
    for _ in range(50):
        frame = OutputFrame(
            bunch=rng.getrandbits(12),
            bc0_tag=rng.random() < 0.5,
            cet=[rng.getrandbits(8) for _ in range(32)],
            fine_grain=[rng.random() < 0.5 for _ in range(32)],
            tower_error=[rng.random() < 0.5 for _ in range(32)],
            quadrant=[rng.getrandbits(19) for _ in range(4)],
            total=rng.getrandbits(21),
            above_min=rng.random() < 0.5,
            above_max=rng.random() < 0.5,
            in_window=rng.random() < 0.5,
        )
        lanes = pack_output_frame(frame)
        for lane in lanes:
            stream = lane[:7]
            crc = crc16_bits(stream, 32)
            crc = crc16_bitwise(crc, lane[7] >> 16, 16)
            assert crc == lane[7] & 0xFFFF
        fields = unpack_output_frame(lanes)
        assert fields["cet"] == frame.cet and fields["total"] == frame.total
        assert fields["quadrant"] == frame.quadrant and fields["bunch"] == frame.bunch
        assert fields["tower_error"] == [int(e) for e in frame.tower_error]
        assert fields["fine_grain"] == [int(f) for f in frame.fine_grain]


def feed(receiver, frames, unlock_count=4, drop=None):
    records = []
    cycle = 0
    for index, words in enumerate(frames):
        for offset, word in enumerate(words):
            cycle += 1
            if drop == (index, offset):
                continue
            record = receiver.word(cycle, word, unlock_count)
            if record is not None:
                records.append((index, record))
    return records


@cocotb.test(timeout_time=20, timeout_unit="us")
async def link_lock_and_slip(dut):
    frames = [link_frame(b, [b, 1, 2, 3, 4]) for b in range(20)]
    assert crc16_bits(frames[0][:7], 32) == frames[0][7]
    receiver = LinkReceiver()
    records = feed(receiver, frames[:6])
    assert [i for i, _ in records] == [2, 3, 4, 5], "lock on the third good frame"
    assert all(not r.error and r.bunch == i for i, r in records)

    receiver = LinkReceiver()
    records = feed(receiver, frames, unlock_count=15, drop=(8, 3))
    good = [i for i, r in records if not r.error]
    bad = [i for i, r in records if r.error]
    assert receiver.locked and receiver.lock_losses == 0
    assert bad == [9, 10, 11], bad
    assert good == list(range(2, 8)) + list(range(11, 20)), good
    assert 8 not in good + bad, "the slipped frame gives no record" 

    receiver = LinkReceiver()
    corrupt = [list(f) for f in frames]
    corrupt[7][3] ^= 0x10
    records = feed(receiver, corrupt, unlock_count=15)
    assert [i for i, r in records if r.error] == [7] and receiver.bad_frames == 1

    receiver = LinkReceiver()
    corrupt = [list(f) for f in frames]
    for index in (6, 7):
        corrupt[index][7] ^= 1
    records = feed(receiver, corrupt, unlock_count=2)
    flags = {i: (r.error, r.unlocked) for i, r in records}
    assert flags[6] == (True, False) and flags[7] == (True, True)
    assert 8 not in flags and 9 not in flags and flags[10] == (False, False)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def timing_bc0_checks(dut):
    timing = Timing()
    cycle = 0
    for crossing in range(3 * 64 + 5):
        commands = BC0 if crossing % 64 == 0 and crossing != 64 else 0
        timing.step(cycle, True, commands, 64)
        for _ in range(7):
            cycle += 1
            timing.step(cycle, False, 0, 64)
        cycle += 1
    causes = [cause for _, cause in timing.oos_log]
    assert causes == ["BC0_MISSING"], causes
    timing.step(cycle + 3, True, RESYNC, 64)
    assert not timing.out_of_sync and timing.phase == 0


def reference_clusters(et, error, fine_grain, config):
    """The cluster rules on whole 4 x 8 arrays, with the tile padded by zeros."""
    grid = np.array(et, dtype=np.int64).reshape(4, 8)
    padded = np.pad(grid, 1)

    def moved(d_row, d_column):
        return padded[1 + d_row:5 + d_row, 1 + d_column:9 + d_column]

    seed = grid > config.clu_seed
    for d_row, d_column in ((-1, -1), (-1, 0), (-1, 1), (0, -1)):
        seed &= grid > moved(d_row, d_column)
    for d_row, d_column in ((0, 1), (1, -1), (1, 0), (1, 1)):
        seed &= grid >= moved(d_row, d_column)
    box = np.ones((3, 3), dtype=np.int64)
    total = convolve2d(grid, box, mode="same")
    saturated = convolve2d((grid == 65535).astype(np.int64), box, mode="same") > 0
    in_error = convolve2d(np.array(error, dtype=np.int64).reshape(4, 8), box, mode="same") > 0
    # the 2 x 2 sum at (r, c) covers rows r - 1, r and columns c - 1, c
    quads = convolve2d(np.pad(grid, 1), np.ones((2, 2), dtype=np.int64), mode="valid")
    core = np.maximum.reduce([quads[0:4, 0:8], quads[0:4, 1:9], quads[1:5, 0:8], quads[1:5, 1:9]])
    inner = np.zeros((4, 8), dtype=bool)
    inner[1:3, 1:7] = True
    isolated = inner & (256 * (total - core) < config.clu_iso_frac * total)
    energy = np.where(saturated, 255, np.minimum(255, total >> config.clu_shift))
    words = []
    for index in np.flatnonzero(seed.ravel()):
        row, column = divmod(int(index), 8)
        words.append(int(index) << 11 | int(bool(fine_grain[index])) << 10 | int(isolated[row, column]) << 9
                     | int(in_error[row, column]) << 8 | int(energy[row, column]))
    return words


@cocotb.test(timeout_time=60, timeout_unit="us")
async def clusters_match_arrays(dut):
    """The per-tower cluster loop against the same rules on whole arrays, on random and flat tiles."""
    rng = np.random.default_rng(14)
    counts = set()
    for trial in range(3000):
        config = TriggerConfig(clu_seed=int(rng.choice([0, rng.integers(0, 3000), 65535])),
                               clu_shift=int(rng.integers(0, 16)), clu_iso_frac=int(rng.integers(0, 256)))
        levels = rng.choice([4, 40, 4000, 65536])
        et = rng.integers(0, levels, 32)
        et[rng.random(32) < 0.3] = 0
        if trial % 5 == 0:
            et[rng.random(32) < 0.4] = 65535
        if trial % 7 == 0:
            et[:] = rng.integers(1, 3)
        error = rng.random(32) < 0.05
        fine_grain = rng.random(32) < 0.5
        result = find_clusters([int(e) for e in et], list(error), list(fine_grain), config)
        want = reference_clusters(et, error, fine_grain, config)
        assert [c.word for c in result.candidates] == want, f"Et {et.tolist()}"
        counts.add(result.count)
    assert counts >= set(range(9)), f"seed counts {sorted(counts)}"


@cocotb.test(timeout_time=20, timeout_unit="us")
async def cluster_lane_packing(dut):
    rng = random.Random(15)
    for _ in range(50):
        count = rng.randint(0, 8)
        positions = [rng.getrandbits(16) for _ in range(count)] + [0] * (8 - count)
        bunch, bc0_tag = rng.getrandbits(12), rng.random() < 0.5
        sums = [rng.getrandbits(3) << 29 | rng.getrandbits(24) for _ in range(2)]
        lane = pack_cluster_lane(bunch, bc0_tag, count, positions, sums)
        crc = crc16_bits(lane[:7], 32)
        assert crc16_bitwise(crc, lane[7] >> 16, 16) == lane[7] & 0xFFFF
        assert lane[0] == (bc0_tag << 31) | (bunch << 19) | count and lane[5:7] == sums
        fields = unpack_cluster_lane(lane)
        assert [c["tower"] << 11 | c["fine_grain"] << 10 | c["isolation"] << 9 | c["error"] << 8 | c["energy"]
                for c in fields["candidates"]] == positions
        assert fields["crc_ok"] and fields["count"] == count and not any(fields["reserved"])
        assert pack_cluster_lane(bunch, bc0_tag, count, positions)[5:7] == [0, 0]


def met_case(et, coef_x, coef_y, shift=10, min_et=0, error=None, enable=True):
    error = error or [False] * 32
    settings = MetSettings(enable, min_et, shift, tuple(coef_x), tuple(coef_y))
    sums = transverse_sums(et, error, settings)
    want = reference_met(et, error, enable, min_et, shift, coef_x, coef_y)
    got = (sums.ex, sums.ey, sums.saturated_x, sums.saturated_y, sums.error)
    assert got == want, f"Et {et} CX {coef_x} CY {coef_y} shift {shift}: model {got} arrays {want}"
    return sums


def one_tower(tower, et, cx, cy=0):
    ets, xs, ys = [0] * 32, [0] * 32, [0] * 32
    ets[tower], xs[tower], ys[tower] = et, cx, cy
    return ets, xs, ys


@cocotb.test(timeout_time=20, timeout_unit="us")
async def met_directed_values(dut):
    # one tower, unit and extreme coefficients
    for cx, ex in ((1024, 4000), (-1024, -4000), (-2048, -8000), (2047, 7996)):
        sums = met_case(*one_tower(5, 4000, cx, cx))
        assert (sums.ex, sums.ey, sums.full_x) == (ex, ex, cx * 4000), sums
        assert not (sums.saturated_x or sums.saturated_y or sums.error) and sums.enable

    # halves round up, towards positive values
    for et, cx, ex in ((1, 512, 1), (1, -512, 0), (3, 512, 2), (3, -512, -1), (3, 100, 0), (3, -100, 0),
                       (5, 1536, 8), (5, -1536, -7)):
        assert met_case(*one_tower(9, et, cx)).ex == ex, (et, cx)
    assert met_case(*one_tower(9, 3, -1, 0), shift=1).ex == -1, "shift 1 half step"
    assert met_case(*one_tower(9, 3, 1, 0), shift=1).ex == 2, "shift 1 half step"
    assert met_case(*one_tower(9, 3, -1, 0), shift=0).ex == -3, "no rounding at shift 0"

    # every tower saturated with the largest coefficients
    full = [65535] * 32
    sums = met_case(full, [2047] * 32, [-2048] * 32, shift=0)
    assert (sums.ex, sums.ey) == ((1 << 23) - 1, -(1 << 23)) and sums.saturated_x and sums.saturated_y
    sums = met_case(full, [2047] * 32, [-2048] * 32, shift=10)
    assert (sums.ex, sums.ey) == (4192192, -4194240) and sums.saturated_x and sums.saturated_y
    assert (sums.full_x, sums.full_y) == (32 * 2047 * 65535, -32 * 2048 * 65535)
    sums = met_case(full, [2047] * 32, [0] * 32, shift=10)
    assert sums.saturated_x and not sums.saturated_y, "a zero coefficient never saturates"

    # the tile threshold is strict
    assert met_case(*one_tower(20, 100, 1024, 1024), shift=0, min_et=100).ex == 0
    sums = met_case(*one_tower(20, 101, 1024, -1024), shift=0, min_et=100)
    assert (sums.ex, sums.ey) == (103424, -103424)

    # error bit from towers with a coefficient, at any Et
    error = [False] * 32
    error[7] = True
    assert not met_case(*one_tower(7, 5000, 0, 0), error=error).error
    assert met_case(*one_tower(7, 0, 0, 3), error=error).error
    assert met_case(*one_tower(7, 0, -1, 0), error=error, min_et=1000).error

    # disabled gives zero words whatever the inputs
    sums = met_case(full, [2047] * 32, [-2048] * 32, shift=0, error=[True] * 32, enable=False)
    assert sums.words == (0, 0)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def met_word_packing(dut):
    assert sum_word(True, False, True, -1) == 0xA0FFFFFF
    assert sum_word(True, True, False, (1 << 23) - 1) == 0xC07FFFFF
    assert sum_word(False, False, False, -(1 << 23)) == 0x00800000
    rng = random.Random(16)
    for _ in range(200):
        fields = [rng.random() < 0.5 for _ in range(3)]
        value = rng.randint(-(1 << 23), (1 << 23) - 1)
        got = unpack_sum_word(sum_word(*fields, value))
        assert (got["enable"], got["error"], got["saturated"], got["value"]) == (*fields, value)
        assert got["reserved"] == 0


def tile_coefficients(phi0, span=np.radians(40.0), scale=1024):
    """cos and sin of each column's centre azimuth, columns across the span."""
    column = np.arange(32) % 8
    phi = phi0 + (column + 0.5) * span / 8
    return (tuple(int(v) for v in np.clip(np.rint(scale * np.cos(phi)), -2048, 2047)),
            tuple(int(v) for v in np.clip(np.rint(scale * np.sin(phi)), -2048, 2047)))


@cocotb.test(timeout_time=60, timeout_unit="us")
async def met_matches_arrays(dut):
    """The tower loop against numpy sums over random tiles, settings and opposite tile positions."""
    rng = np.random.default_rng(17)
    seen = set()
    hits = {fault: 0 for fault in MET_FAULTS}
    for trial in range(4000):
        levels = rng.choice([8, 4000, 65536])
        et = rng.integers(0, levels, 32)
        et[rng.random(32) < 0.3] = 0
        if trial % 5 == 0:
            et[rng.random(32) < 0.3] = 65535
        coef_x = rng.integers(-2048, 2048, 32)
        coef_y = rng.integers(-2048, 2048, 32)
        if trial % 3 == 0:
            coef_x[rng.random(32) < 0.5] = 0
            coef_y[rng.random(32) < 0.5] = 0
        if trial % 11 == 0:
            coef_x[:] = rng.choice([-2048, 2047])
        shift = int(rng.integers(0, 16))
        min_et = int(rng.choice([0, rng.integers(0, levels), 65535]))
        error = list(rng.random(32) < 0.1)
        case = ([int(e) for e in et], error, trial % 13 != 0, min_et, shift, [int(c) for c in coef_x],
                [int(c) for c in coef_y])
        sums = met_case(case[0], case[5], case[6], shift, min_et, error, enable=case[2])
        seen.add((sums.saturated_x, sums.error, sums.ex < 0))
        got = (sums.ex, sums.ey, sums.saturated_x, sums.saturated_y, sums.error)
        for fault in MET_FAULTS:
            hits[fault] += reference_met(*case, fault=fault) != got
    assert len(seen) == 8, f"bit combinations {sorted(seen)}"
    assert all(hits.values()), f"misreadings the model never tells apart: {hits}"

    for trial in range(300):
        phi0 = rng.uniform(0, 2 * np.pi)
        et = [int(e) for e in rng.integers(0, 20000, 32)]
        shift = int(rng.integers(0, 16))
        here = met_case(et, *tile_coefficients(phi0), shift=shift)
        there = met_case(et, *tile_coefficients(phi0 + np.pi), shift=shift)
        assert abs(here.ex + there.ex) <= 1 and abs(here.ey + there.ey) <= 1, (phi0, here, there)
