from cocotb.clock import Clock
from cocotb.triggers import RisingEdge


async def start_in_reset(dut, inputs, cycles_after=3):
    """Drive the named inputs to 0 under reset, start the 2 ns clock, release reset after three
    rising edges and return cycles_after rising edges later."""
    dut.rst_n.value = 0
    for name in inputs:
        getattr(dut, name).value = 0
    Clock(dut.clk, 2, unit="ns").start()
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(cycles_after):
        await RisingEdge(dut.clk)
