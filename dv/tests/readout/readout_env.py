from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from gt_model.fragments import split_fragments
from gt_model.regs import REGS
from halo_bench import write_script
from top_env import TopEnv

STIM_DIR = Path("stim")
SINK_READY, SINK_RANDOM, SINK_HOLD = 0, 1, 2
# local sink only: tready high in every odd cycle
SINK_TOGGLE = 3


class ReadoutEnv(TopEnv):
    """Reset, register bus, stimulus loading and logs of gt_readout_tb."""

    def __init__(self, dut):
        super().__init__(dut)
        STIM_DIR.mkdir(exist_ok=True)

    async def write_reg(self, name, index=0, **fields):
        return await self.write(REGS.address(name, index), REGS[name].encode(**fields))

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

    async def ldq_sink(self, mode, stall_percent=0, seed=1):
        """Set the local-DAQ sink; returns the cycle from which it applies."""
        await FallingEdge(self.clk)
        self.dut.ldq_sink_mode.value = mode
        self.dut.ldq_sink_stall_percent.value = stall_percent
        self.dut.ldq_sink_seed.value = seed
        self.dut.ldq_sink_seed_load.value = 1
        cycle = int(self.dut.cycle.value)
        await FallingEdge(self.clk)
        self.dut.ldq_sink_seed_load.value = 0
        return cycle

    def ldq_valid_cycles(self):
        return int(self.dut.ldq_valid_cycles.value)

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
        """Silence the timing receiver, the neighbour tiles and every link player left running by an
        earlier test."""
        (STIM_DIR / "timing.hex").write_text("")
        await self._pulse("stim_load")
        await self._pulse("stim_restart")
        await self.load_halo(None)

    async def load_halo(self, script):
        """Answer the tile's out words from the next one on, or send nothing without a script."""
        write_script(STIM_DIR, script)
        await self._pulse("halo_load")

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

    def ldq_words(self):
        """Taken local-DAQ words (cycle, data, last, first valid cycle), split at every reset."""
        segments = [[]]
        for line in Path("ldq_words.txt").read_text().splitlines():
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
