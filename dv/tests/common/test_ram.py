import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge


@cocotb.test(timeout_time=70, timeout_unit="us")
async def ram_against_dict(dut):
    width, depth = len(dut.wdata), int(dut.DEPTH.value)
    rng = random.Random(20 + depth)
    model = {}
    dut.ce.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    Clock(dut.clk, 2, unit="ns").start()
    await FallingEdge(dut.clk)

    # a word never written reads unknown
    dut.ce.value = 1
    dut.addr.value = depth - 1
    await FallingEdge(dut.clk)
    dut.ce.value = 0
    await FallingEdge(dut.clk)
    # Verilator has no unknown value, so only a four-state simulator can show it
    if not cocotb.SIM_NAME.lower().startswith("verilator"):
        assert not dut.rdata.value.is_resolvable, "unwritten word read as known"

    # fill, then random reads, writes and idle cycles
    ops = [("write", a) for a in range(depth)]
    for _ in range(4000):
        kind = rng.choice(["write", "read", "read", "idle"])
        ops.append((kind, rng.randrange(depth)))
    expected = None
    reads = 0
    for kind, addr in ops:
        dut.ce.value = kind != "idle" or rng.random() < 0.1
        dut.we.value = kind == "write"
        dut.addr.value = addr
        if kind == "write":
            model[addr] = rng.getrandbits(width)
            dut.wdata.value = model[addr]
        else:
            dut.wdata.value = rng.getrandbits(width)
            if kind == "idle":
                dut.ce.value = 0
        await FallingEdge(dut.clk)
        if kind == "read":
            expected = model[addr]
            reads += 1
        if expected is not None:
            assert int(dut.rdata.value) == expected, f"{kind} {addr}"
    assert reads > 1000


@cocotb.test(timeout_time=70, timeout_unit="us")
async def ram_mapping(dut):
    bits = len(dut.wdata) * int(dut.DEPTH.value)
    names = {child._name for child in dut}
    assert ("g_macros" in names) == (bits > 4096), sorted(names)
