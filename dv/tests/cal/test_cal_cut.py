import random

import cocotb

from test_cal import Bench, cut_calibration_crossing, make_cfg, run


@cocotb.test(timeout_time=400, timeout_unit="us")
async def resync_cut_after_calibration_l1a(dut):
    """An L1A strobe at phase 1 at the ports of a calibration crossing, then a resync strobe at
    phase 2: the L1A is the calibration event and the pulse is not missed."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 7)
    cfg = make_cfg(rng, steps=3, loop_enable=1, period=1, fire_bunch=12, delay=4)
    bench = Bench(dut, cfg, 64, rng.getrandbits(32))
    await bench.reset()
    await run(bench, 3 + 64, starts=(0,), ecrs=(1,))
    assert await cut_calibration_crossing(bench, 2, 2) == (1, 0)
