import random
import zlib

import cocotb
from cocotb.triggers import Timer


def crc16_bitwise(crc, value, width):
    for index in reversed(range(width)):
        feedback = ((crc >> 15) ^ (value >> index)) & 1
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= 0x1021
    return crc


def crc16_bytes(data):
    crc = 0xFFFF
    for byte in data:
        crc = crc16_bitwise(crc, byte, 8)
    return crc


async def settle():
    await Timer(1, unit="ns")


async def chain(crc_in, data, out, crc, values):
    """Feed the values in turn, each with the result of the one before as the running CRC."""
    for value in values:
        crc_in.value = crc
        data.value = value
        await settle()
        crc = int(out.value)
    return crc


@cocotb.test(timeout_time=20, timeout_unit="us")
async def crc16_w32_random(dut):
    assert crc16_bytes(b"123456789") == 0x29B1, "reference model"
    rng = random.Random(1)
    crc = 0xFFFF
    words = [0, 0xFFFFFFFF, 0x80000000, 1] + [rng.getrandbits(32) for _ in range(2000)]
    for word in words:
        dut.crc16_in.value = crc
        dut.data32.value = word
        await settle()
        expected = crc16_bitwise(crc, word, 32)
        assert int(dut.crc16_w32_out.value) == expected, f"word {word:08x}"
        crc = expected if rng.random() < 0.9 else rng.getrandbits(16)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def crc16_w32_matches_bytes(dut):
    rng = random.Random(2)
    for _ in range(50):
        words = [rng.getrandbits(32) for _ in range(rng.randint(1, 12))]
        crc = await chain(dut.crc16_in, dut.data32, dut.crc16_w32_out, 0xFFFF, words)
        stream = b"".join(w.to_bytes(4, "big") for w in words)
        assert crc == crc16_bytes(stream)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def crc16_w16_random(dut):
    rng = random.Random(3)
    for _ in range(2000):
        crc, half = rng.getrandbits(16), rng.getrandbits(16)
        dut.crc16_in.value = crc
        dut.data16.value = half
        await settle()
        assert int(dut.crc16_w16_out.value) == crc16_bitwise(crc, half, 16)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def crc32_w128_zlib(dut):
    rng = random.Random(4)
    for length in [1, 2, 3] + [rng.randint(1, 40) for _ in range(60)]:
        beats = [rng.getrandbits(128) for _ in range(length)]
        crc = await chain(dut.crc32_in, dut.data128, dut.crc32_w128_out, 0xFFFFFFFF, beats)
        expected = zlib.crc32(b"".join(b.to_bytes(16, "little") for b in beats))
        assert int(dut.crc32_w128_final.value) == expected, f"{length} beats"
        assert crc ^ 0xFFFFFFFF == expected


@cocotb.test(timeout_time=20, timeout_unit="us")
async def crc32_w32_zlib(dut):
    rng = random.Random(5)
    for length in [1] + [rng.randint(1, 64) for _ in range(60)]:
        words = [rng.getrandbits(32) for _ in range(length)]
        crc = await chain(dut.crc32_in, dut.data32, dut.crc32_w32_out, 0xFFFFFFFF, words)
        expected = zlib.crc32(b"".join(w.to_bytes(4, "little") for w in words))
        assert int(dut.crc32_w32_final.value) == expected
