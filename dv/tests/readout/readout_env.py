from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from gt_model.fragments import split_fragments
from gt_model.regs import REGS
from gt_model.trigger import ApbAccess

STIM_DIR = Path("stim")
SINK_READY, SINK_RANDOM, SINK_HOLD = 0, 1, 2


class ReadoutEnv:
    """Reset, register bus, stimulus loading and logs of gt_readout_tb."""

    def __init__(self, dut):
        self.dut = dut
        self.clk = dut.clk
        self.apb_log = []
        self.resets = []
        self.log = dut._log
        STIM_DIR.mkdir(exist_ok=True)

    async def now(self):
        await FallingEdge(self.clk)
        return int(self.dut.cycle.value)

    async def until(self, cycle):
        current = await self.now()
        if cycle > current:
            await ClockCycles(self.clk, cycle - current)
            current = await self.now()
        return current

    async def reset(self, length=6, assert_cycle=None):
        cycle = await self.now() if assert_cycle is None else await self.until(assert_cycle)
        self.dut.rst_n.value = 0
        release = await self.until(cycle + length)
        self.dut.rst_n.value = 1
        self.resets.append((cycle, release))
        return cycle, release

    async def access(self, write, address, data=0, strobe=0xF, setup_cycle=None):
        dut = self.dut
        if setup_cycle is None:
            await FallingEdge(self.clk)
        else:
            await self.until(setup_cycle)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = data if write else 0
        dut.pstrb.value = strobe if write else 0
        await FallingEdge(self.clk)
        dut.penable.value = 1
        waits = 0
        while True:
            await ReadOnly()
            if str(dut.pready.value) == "1":
                break
            waits += 1
            if waits > 64:
                raise AssertionError(f"APB access to {address:#06x} never completed")
            await FallingEdge(self.clk)
        cycle = int(dut.cycle.value)
        read_data = None if write else int(dut.prdata.value)
        error = str(dut.pslverr.value) == "1"
        await FallingEdge(self.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        record = ApbAccess(cycle, write, address, data, strobe, read_data, error)
        record.waits = waits
        self.apb_log.append(record)
        return record

    async def write(self, address, data, strobe=0xF):
        record = await self.access(True, address, data, strobe)
        assert not record.error, f"write to {address:#06x} answered with pslverr"
        return record

    async def write_reg(self, name, index=0, **fields):
        return await self.write(REGS.address(name, index), REGS[name].encode(**fields))

    async def write_all(self, writes):
        for address, data in writes:
            await self.write(address, data)

    async def read_reg(self, name, index=0):
        record = await self.access(False, REGS.address(name, index))
        assert not record.error, f"read of {name}[{index}] answered with pslverr"
        return record.read_data

    async def read_field(self, name, field, index=0):
        return REGS[name].decode(await self.read_reg(name, index))[field]

    async def command(self, **bits):
        await self.write_reg("CMD", **bits)

    # stream sink

    async def sink(self, mode, stall_percent=0, seed=1):
        await FallingEdge(self.clk)
        self.dut.sink_mode.value = mode
        self.dut.sink_stall_percent.value = stall_percent
        self.dut.sink_seed.value = seed
        self.dut.sink_seed_load.value = 1
        await FallingEdge(self.clk)
        self.dut.sink_seed_load.value = 0

    # stimulus files

    async def load_timing(self, strobes):
        lines = [f"{cycle:08x}{command:01x}" for cycle, command in sorted(strobes.items())]
        (STIM_DIR / "timing.hex").write_text("\n".join(lines) + "\n")
        await self._pulse("stim_load")

    async def load_bank(self, kind, bank, chunks):
        """chunks[link]: lines of one bank for every link."""
        for link, lines in enumerate(chunks):
            (STIM_DIR / f"{kind}{link}_{bank}.hex").write_text("\n".join(lines) + "\n")
        signal = getattr(self.dut, f"{kind}_load")
        await FallingEdge(self.clk)
        signal.value = int(signal.value) | (1 << bank)
        await FallingEdge(self.clk)
        signal.value = int(signal.value) & ~(1 << bank)

    async def stop_stimulus(self):
        """Silence the timing receiver and every link player left running by an earlier test."""
        (STIM_DIR / "timing.hex").write_text("")
        await self._pulse("stim_load")
        await self._pulse("stim_restart")

    async def restart_players(self):
        await self._pulse("stim_restart")

    def switches(self, kind):
        return int(getattr(self.dut, f"{kind}_switches_min").value)

    async def _pulse(self, name):
        signal = getattr(self.dut, name)
        await FallingEdge(self.clk)
        signal.value = 1
        await FallingEdge(self.clk)
        signal.value = 0

    async def flush(self):
        await FallingEdge(self.clk)
        self.dut.log_flush.value = 1 - int(self.dut.log_flush.value)
        await Timer(1, unit="ps")

    # logs

    def beats(self):
        """Taken beats (cycle, data, last, first valid cycle), split at every reset."""
        segments = [[]]
        for line in Path("beats.txt").read_text().splitlines():
            parts = line.split()
            if parts[0] == "R":
                segments.append([])
            else:
                cycle, first, last, data = int(parts[1]), int(parts[2]), parts[3] == "1", int(parts[4], 16)
                segments[-1].append((cycle, data, last, first))
        return segments

    def fragments(self, since=0):
        """Whole fragments after cycle since, and the beats left without tlast at the end."""
        result, rest = [], []
        for segment in self.beats():
            frags, rest = split_fragments([beat for beat in segment if beat[0] > since])
            result += frags
        return result, len(rest)

    def throttle(self):
        changes = []
        for line in Path("readout_events.txt").read_text().splitlines():
            parts = line.split()
            if parts[1] == "throttle":
                changes.append((int(parts[0]), int(parts[2])))
        return changes

    def reset_rows(self, first, last):
        rows = {}
        for line in Path("readout_events.txt").read_text().splitlines():
            parts = line.split()
            if parts[1] == "reset" and first <= int(parts[0]) <= last:
                rows[int(parts[0])] = dict(zip(parts[2::2], parts[3::2]))
        return rows


def start_soon(coroutine):
    return cocotb.start_soon(coroutine)
