import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

PHASES = [
    ("fill", 300, 0.9, 0.2),
    ("drain", 300, 0.2, 0.9),
    ("balanced", 600, 0.5, 0.5),
    ("streaming", 600, 1.0, 1.0),
    ("fill", 2500, 0.8, 0.3),
    ("bursts", 1500, 0.3, 0.3),
    ("drain", 2500, 0.1, 0.9),
]


class FifoBench:
    def __init__(self, dut):
        self.dut = dut
        self.width = len(dut.push_data)
        self.depth = int(dut.DEPTH.value)
        self.almost_full = int(dut.ALMOST_FULL.value)
        self.ram_mode = self.width * self.depth > 4096
        self.model = deque()
        self.empty_run = 0
        self.rng = random.Random(30 + self.depth)

    def check(self):
        dut, model = self.dut, self.model
        assert int(dut.count.value) == len(model), "count"
        assert int(dut.full.value) == (len(model) == self.depth), "full"
        assert int(dut.almost_full.value) == (len(model) >= self.almost_full), "almost_full"
        empty = int(dut.empty.value)
        if not model:
            assert empty, "empty with nothing stored"
        elif not self.ram_mode:
            assert not empty, "empty with data stored"
        self.empty_run = self.empty_run + 1 if empty and model else 0
        assert self.empty_run <= 4, "data stored but not shown"
        if not empty:
            assert int(dut.pop_data.value) == model[0], "pop_data"
        return empty

    async def cycle(self, push_chance, pop_chance):
        dut = self.dut
        empty = self.check()
        push = self.rng.random() < push_chance and not int(dut.full.value)
        pop = self.rng.random() < pop_chance and not empty
        data = self.rng.getrandbits(self.width)
        dut.push.value = push
        dut.pop.value = pop
        dut.push_data.value = data
        if pop:
            self.model.popleft()
        if push:
            self.model.append(data)
        await FallingEdge(dut.clk)
        return pop

    async def reset(self, cycles=2):
        dut = self.dut
        dut.push.value = 0
        dut.pop.value = 0
        dut.rst_n.value = 0
        self.model.clear()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.check()
        dut.rst_n.value = 1


@cocotb.test(timeout_time=80, timeout_unit="us")
async def fifo_against_deque(dut):
    bench = FifoBench(dut)
    dut.push.value = 0
    dut.pop.value = 0
    dut.push_data.value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, 2, unit="ns").start()
    await FallingEdge(dut.clk)
    await bench.reset()

    saw_full = saw_empty = False
    for name, cycles, push_chance, pop_chance in PHASES:
        pops = 0
        for _ in range(cycles):
            pops += await bench.cycle(push_chance, pop_chance)
            saw_full |= len(bench.model) == bench.depth
            saw_empty |= not bench.model
        if name == "streaming":
            assert pops >= cycles * 0.95, f"streaming rate {pops}/{cycles}"
    assert saw_full and saw_empty

    # reset in mid-traffic, then traffic from the first cycle after it
    for _ in range(3):
        for _ in range(bench.rng.randint(20, 200)):
            await bench.cycle(0.7, 0.4)
        assert bench.model, "reset should meet stored data"
        await bench.reset()
        for _ in range(300):
            await bench.cycle(0.6, 0.6)
