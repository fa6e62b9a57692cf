from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from gt_model.trigger import ApbAccess


class TopEnv:
    """Reset, register bus and log flush of a testbench built around gt_top."""

    def __init__(self, dut):
        self.dut = dut
        self.clk = dut.clk
        self.apb_log = []
        self.resets = []
        self.log = dut._log

    async def now(self):
        await FallingEdge(self.clk)
        return int(self.dut.cycle.value)

    async def until(self, cycle):
        current = await self.now()
        if cycle > current:
            await ClockCycles(self.clk, cycle - current)
            current = await self.now()
        return current

    def reset_asserted(self, cycle):
        pass

    async def reset(self, length=6, assert_cycle=None):
        cycle = await self.now() if assert_cycle is None else await self.until(assert_cycle)
        self.dut.rst_n.value = 0
        self.reset_asserted(cycle)
        release = await self.until(cycle + length)
        self.dut.rst_n.value = 1
        self.resets.append((cycle, release))
        return cycle, release

    async def access(self, write, address, data=0, strobe=0xF, setup_cycle=None, immediate=False):
        """One APB transfer. With immediate, the setup phase starts at the falling edge the caller is at."""
        dut = self.dut
        if immediate:
            pass
        elif setup_cycle is None:
            await FallingEdge(self.clk)
        else:
            await self.until(setup_cycle)
        setup = int(dut.cycle.value)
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
        record.setup = setup
        self.apb_log.append(record)
        return record

    async def write(self, address, data, strobe=0xF):
        record = await self.access(True, address, data, strobe)
        assert not record.error, f"write to {address:#06x} answered with pslverr"
        return record

    async def write_all(self, writes):
        for address, data in writes:
            await self.write(address, data)

    async def flush(self):
        await FallingEdge(self.clk)
        self.dut.log_flush.value = 1 - int(self.dut.log_flush.value)
        await Timer(1, unit="ps")
