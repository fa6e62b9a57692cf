import random

import cocotb
from cocotb.triggers import FallingEdge

from packing import pack
from unit_reset import start_in_reset

TOWERS = 32
# from the capture inside the block, a cycle behind the capture phase at the ports
CAPTURE_TO_OUTPUT = 29
# arrival window of primitives, sums, candidates and transverse-energy sums after the capture
EARLIEST, LATEST = 18, 25


def crc16(words_and_widths):
    crc = 0xFFFF
    for value, width in words_and_widths:
        for index in reversed(range(width)):
            feedback = ((crc >> 15) ^ (value >> index)) & 1
            crc = (crc << 1) & 0xFFFF
            if feedback:
                crc ^= 0x1021
    return crc


def random_crossing(rng, xing, bunch):
    count = rng.randint(0, 8)
    # the sums unit gives zero sums and bits while disabled
    met = dict(met_bits=rng.getrandbits(4), ex=rng.getrandbits(24), ey=rng.getrandbits(24))
    if not met["met_bits"] >> 3:
        met = dict(met_bits=0, ex=0, ey=0)
    return dict(bc0=int(bunch == 0), bunch=bunch, xing=xing,
                error=rng.getrandbits(32), fine_grain=rng.getrandbits(32),
                cet=[rng.getrandbits(8) for _ in range(TOWERS)],
                quadrant=[rng.getrandbits(19) for _ in range(4)], total=rng.getrandbits(21),
                above_min=rng.getrandbits(1), above_max=rng.getrandbits(1),
                in_window=rng.getrandbits(1), count=count,
                cand=[rng.getrandbits(16) if k < count else 0 for k in range(8)], **met)


def tag_fields(c):
    return [(c["bc0"], 1), (c["bunch"], 12), (c["xing"], 16)]


def prim_word(c):
    return pack(tag_fields(c) + [(c["error"], 32), (c["fine_grain"], 32)]
                + [(v, 8) for v in reversed(c["cet"])])


def sums_word(c):
    return pack(tag_fields(c) + [(q, 19) for q in reversed(c["quadrant"])]
                + [(c["total"], 21), (c["above_min"], 1), (c["above_max"], 1),
                   (c["in_window"], 1)])


def cand_word(c):
    return pack(tag_fields(c) + [(c["count"], 4)] + [(v, 16) for v in reversed(c["cand"])])


def met_word(c):
    return pack(tag_fields(c) + [(c["met_bits"], 4), (c["ex"], 24), (c["ey"], 24)])


def sum_words(c):
    """Lane 2 words 5 and 6: enable, error, the saturation bit of the sum, five zeros, the sum."""
    enable, error, saturated_x, saturated_y = ((c["met_bits"] >> (3 - k)) & 1 for k in range(4))
    return [pack([(enable, 1), (error, 1), (saturated, 1), (0, 5), (value, 24)])
            for saturated, value in ((saturated_x, c["ex"]), (saturated_y, c["ey"]))]


def expected_frame(c):
    cet = c["cet"]
    lanes = []
    for lane in range(2):
        words = [pack([(cet[16 * lane + 4 * w + j], 8) for j in reversed(range(4))])
                 for w in range(4)]
        if lane == 0:
            words += [c["fine_grain"],
                      pack([(c["bc0"], 1), (c["bunch"], 12), (c["quadrant"][0], 19)]),
                      pack([(c["in_window"], 1), (c["above_max"], 1), (c["above_min"], 1),
                            (0, 10), (c["quadrant"][1], 19)])]
        else:
            words += [c["total"], c["quadrant"][2], c["quadrant"][3]]
        error_half = (c["error"] >> (16 * lane)) & 0xFFFF
        crc = crc16([(w, 32) for w in words] + [(error_half, 16)])
        words.append((error_half << 16) | crc)
        lanes.append(words)
    words = [pack([(c["bc0"], 1), (c["bunch"], 12), (0, 15), (c["count"], 4)])]
    words += [(c["cand"][2 * w + 1] << 16) | c["cand"][2 * w] for w in range(4)] + sum_words(c)
    words.append(crc16([(w, 32) for w in words] + [(0, 16)]))
    lanes.append(words)
    return list(zip(*lanes))


async def reset(dut):
    await start_in_reset(dut, ("bxa_capture", "tpg_ttx_valid", "tet_ttx_valid", "tpg_ttx_prim", "tet_ttx_sums",
                               "clu_ttx_valid", "clu_ttx_cand", "met_ttx_valid", "met_ttx_sums"),
                         cycles_after=0)
    await FallingEdge(dut.clk)


async def run_frames(dut, rng, captures, spacing):
    """Captures at the given spacing, results at random times in the window."""
    schedule = {}
    expected = {}
    capture_cycles = []
    cycle = 0
    capture = 10
    for index in range(captures):
        capture_cycles.append(capture)
        capture += spacing(rng)
    for index, capture in enumerate(capture_cycles):
        c = random_crossing(rng, index & 0xFFFF, index % 64)
        schedule.setdefault(capture, {})["capture"] = 1
        schedule.setdefault(capture + rng.randint(EARLIEST, LATEST), {})["prim"] = prim_word(c)
        schedule.setdefault(capture + rng.randint(EARLIEST, LATEST), {})["sums"] = sums_word(c)
        schedule.setdefault(capture + rng.randint(EARLIEST, LATEST), {})["cand"] = cand_word(c)
        schedule.setdefault(capture + rng.randint(EARLIEST, LATEST), {})["met"] = met_word(c)
        for word, pair in enumerate(expected_frame(c)):
            expected[capture + CAPTURE_TO_OUTPUT + word] = pair

    end = capture_cycles[-1] + CAPTURE_TO_OUTPUT + 12
    words = 0
    while cycle < end:
        await FallingEdge(dut.clk)
        cycle += 1
        valid = int(dut.ttx_lane_valid.value)
        if cycle in expected:
            assert valid == 3, f"cycle {cycle}: valid {valid}, a frame word is due"
            data = int(dut.ttx_lane_data.value)
            got = tuple((data >> (32 * lane)) & 0xFFFFFFFF for lane in range(3))
            want = expected.pop(cycle)
            assert got == want, f"cycle {cycle}: lanes {got[0]:08x} {got[1]:08x} {got[2]:08x}, " \
                f"want {want[0]:08x} {want[1]:08x} {want[2]:08x}"
            words += 1
        else:
            assert valid == 0, f"cycle {cycle}: valid outside a frame"

        events = schedule.pop(cycle, {})
        dut.bxa_capture.value = events.get("capture", 0)
        dut.tpg_ttx_valid.value = int("prim" in events)
        dut.tet_ttx_valid.value = int("sums" in events)
        dut.clu_ttx_valid.value = int("cand" in events)
        dut.met_ttx_valid.value = int("met" in events)
        dut.tpg_ttx_prim.value = events.get("prim", rng.getrandbits(349))
        dut.tet_ttx_sums.value = events.get("sums", rng.getrandbits(129))
        dut.clu_ttx_cand.value = events.get("cand", rng.getrandbits(161))
        dut.met_ttx_sums.value = events.get("met", rng.getrandbits(81))
    assert not expected
    return words


@cocotb.test(timeout_time=20, timeout_unit="us")
async def regular_frames(dut):
    """One capture per crossing, results anywhere in the arrival window."""
    rng = random.Random(cocotb.RANDOM_SEED)
    await reset(dut)
    words = await run_frames(dut, rng, 300, lambda r: 8)
    assert words == 300 * 8


@cocotb.test(timeout_time=20, timeout_unit="us")
async def shifted_frames(dut):
    """Captures further apart, as after a resync phase shift."""
    rng = random.Random(cocotb.RANDOM_SEED + 100)
    await reset(dut)
    words = await run_frames(dut, rng, 200, lambda r: 8 if r.random() < 0.7 else r.randint(9, 20))
    assert words == 200 * 8


@cocotb.test(timeout_time=20, timeout_unit="us")
async def crc_check_value(dut):
    """The lane crc follows CRC-16/IBM-3740."""
    assert crc16([(b, 8) for b in b"123456789"]) == 0x29B1
