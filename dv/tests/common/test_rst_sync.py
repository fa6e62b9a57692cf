import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer


@cocotb.test(timeout_time=20, timeout_unit="us")
async def assert_async_release_sync(dut):
    stages = int(dut.STAGES.value)
    dut.rst_n.value = 0
    Clock(dut.clk, 2, unit="ns").start()
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.rst_sync_n.value) == 0

    # release only after STAGES rising edges
    dut.rst_n.value = 1
    for _ in range(stages - 1):
        await FallingEdge(dut.clk)
        assert int(dut.rst_sync_n.value) == 0
    await FallingEdge(dut.clk)
    assert int(dut.rst_sync_n.value) == 1

    # assertion between edges takes effect at once
    await Timer(300, unit="ps")
    dut.rst_n.value = 0
    await Timer(10, unit="ps")
    assert int(dut.rst_sync_n.value) == 0
    await Timer(100, unit="ps")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.rst_sync_n.value) == 0
