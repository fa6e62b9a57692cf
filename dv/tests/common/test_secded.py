import itertools
import random

import cocotb
from cocotb.triggers import Timer


async def decode(dut, data, mask):
    dut.data_in.value = data
    dut.error_mask.value = mask
    await Timer(1, unit="ns")
    return int(dut.data_out.value), int(dut.single_error.value), int(dut.double_error.value)


def widths(dut):
    data_width = len(dut.data_in)
    code_width = len(dut.code)
    assert (data_width, code_width) in [(64, 72), (104, 112)]
    return data_width, code_width


@cocotb.test(timeout_time=50, timeout_unit="us")
async def clean_words(dut):
    data_width, _ = widths(dut)
    rng = random.Random(10)
    for data in [0, (1 << data_width) - 1] + [rng.getrandbits(data_width) for _ in range(300)]:
        assert await decode(dut, data, 0) == (data, 0, 0)
        assert int(dut.code.value) & ((1 << data_width) - 1) == data, "systematic code"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def every_single_error(dut):
    data_width, code_width = widths(dut)
    rng = random.Random(11)
    for data in [0, (1 << data_width) - 1] + [rng.getrandbits(data_width) for _ in range(6)]:
        for position in range(code_width):
            result = await decode(dut, data, 1 << position)
            assert result == (data, 1, 0), f"data {data:x} bit {position}: {result}"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def every_double_error(dut):
    data_width, code_width = widths(dut)
    rng = random.Random(12)
    for data in [rng.getrandbits(data_width) for _ in range(2)]:
        for first, second in itertools.combinations(range(code_width), 2):
            _, single, double = await decode(dut, data, (1 << first) | (1 << second))
            assert (single, double) == (0, 1), f"bits {first} {second}"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def random_double_errors(dut):
    data_width, code_width = widths(dut)
    rng = random.Random(13)
    for _ in range(3000):
        data = rng.getrandbits(data_width)
        first, second = rng.sample(range(code_width), 2)
        _, single, double = await decode(dut, data, (1 << first) | (1 << second))
        assert (single, double) == (0, 1), f"data {data:x} bits {first} {second}"
