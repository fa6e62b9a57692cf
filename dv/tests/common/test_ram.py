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
    # Verilator has no unknown value, so only a four-state simulator can show it
    four_state = not cocotb.SIM_NAME.lower().startswith("verilator")
    if four_state:
        assert not dut.rdata.value.is_resolvable, "unwritten word read as known"
    await FallingEdge(dut.clk)

    # fill, then random reads, writes and idle cycles
    ops = [("write", a) for a in range(depth)]
    for _ in range(4000):
        kind = rng.choice(["write", "read", "read", "idle"])
        ops.append((kind, rng.randrange(depth)))
    # read data is promised only in the cycle after its read: unknown after an idle
    # cycle, and after a write either unknown or the written word's old content
    reads = idles = 0
    for kind, addr in ops:
        old = model.get(addr)
        dut.ce.value = kind != "idle"
        dut.we.value = kind == "write"
        dut.addr.value = addr
        if kind == "write":
            model[addr] = rng.getrandbits(width)
            dut.wdata.value = model[addr]
        else:
            dut.wdata.value = rng.getrandbits(width)
        await FallingEdge(dut.clk)
        if kind == "read":
            assert int(dut.rdata.value) == model[addr], f"read {addr}"
            reads += 1
        elif four_state and kind == "idle":
            assert not dut.rdata.value.is_resolvable, f"read data known after an idle cycle at {addr}"
            idles += 1
        elif four_state and dut.rdata.value.is_resolvable:
            assert old is not None and int(dut.rdata.value) == old, f"write {addr} shows other data"
    assert reads > 1000
    assert not four_state or idles > 500


@cocotb.test(timeout_time=70, timeout_unit="us")
async def ram_mapping(dut):
    bits = len(dut.wdata) * int(dut.DEPTH.value)
    names = {child._name for child in dut}
    assert ("g_macros" in names) == (bits > 4096), sorted(names)
