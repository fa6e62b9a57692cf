import cocotb

from test_tcd import BC0, FULL, L1A, L1A_FIFO_DEPTH, READY, RESYNC, TIMING, Bench, unpack


class Strobes:
    """Crossings in step with the unit, with a BC0 at every wrap of the bunch count."""

    def __init__(self, bench):
        self.bench = bench

    def bc0(self):
        model = self.bench.model
        return BC0 if model.running and model.bunch == self.bench.orbit_len - 1 else 0

    async def to_strobe(self):
        # idle up to the cycle in which the next strobe is expected
        while self.bench.model.port_phase != 0:
            await self.bench.cycle()

    async def strobe(self, cmd):
        await self.to_strobe()
        return await self.bench.cycle(1, cmd | self.bc0())

    async def crossings(self, count):
        for _ in range(count):
            await self.strobe(0)
            for _ in range(7):
                await self.bench.cycle()

    def throttle(self, since):
        return [state for _, _, state in self.bench.seen[since:]]


def broadcast_l1a(dut):
    return unpack(TIMING, int(dut.tcd_timing.value))["l1a"]


async def resync_after_loss(bench, strobes, place):
    """An L1A strobe that finds the L1A FIFO full, then a resync strobe placed by the outputs.
    Returns the index of the resync cycle."""
    bench.levels["l1a_fifo"] = L1A_FIFO_DEPTH
    await strobes.strobe(L1A)
    if place == "broadcast":
        # the cycle in which the unit broadcasts the L1A, so the loss is reported in the next one
        while not broadcast_l1a(bench.dut):
            await bench.cycle()
    else:
        # the cycle in which the latency buffer reports the loss
        while bench.lost_report is None:
            await bench.cycle()
    resync = len(bench.seen)
    await bench.cycle(1, RESYNC)

    # the latency buffer frees its FIFO at the resync
    await bench.cycle()
    bench.levels["l1a_fifo"] = 0
    reported = bench.reported.index(True, resync) - resync
    assert reported == (1 if place == "broadcast" else 0), \
        f"loss reported {reported} cycles after the resync"
    return resync


async def check_loss_holds_full(bench, strobes, crossings):
    """An L1A strobe that finds the L1A FIFO full gives FULL from the loss report on."""
    bench.levels["l1a_fifo"] = L1A_FIFO_DEPTH
    start = len(bench.seen)
    await strobes.strobe(L1A)
    await strobes.crossings(crossings)
    reported = bench.reported.index(True, start) - start
    trace = strobes.throttle(start)
    assert FULL not in trace[:reported] and set(trace[reported:]) == {FULL}, trace


@cocotb.test(timeout_time=30, timeout_unit="us")
async def resync_around_lost_report(dut):
    """A loss reported around a resync belongs to the sequence before it and leaves FULL clear."""
    bench = Bench(dut, 11)
    await bench.reset()
    await bench.cycle()
    strobes = Strobes(bench)
    await strobes.crossings(70)
    assert int(dut.tcd_csr_synced.value) and int(dut.tcd_throttle.value) == READY

    # without a resync a loss gives FULL from its report on, held to the next resync
    await check_loss_holds_full(bench, strobes, 3)
    bench.levels["l1a_fifo"] = 0
    await strobes.strobe(RESYNC)
    await strobes.crossings(2)
    assert strobes.throttle(-16) == [READY] * 16

    # resync strobe right after the strobe of the lost L1A, then in the cycle of its report
    for place in ("broadcast", "report"):
        resync = await resync_after_loss(bench, strobes, place)
        await strobes.crossings(2)
        trace = strobes.throttle(resync)
        assert FULL not in trace, f"FULL after the resync: {trace}"
        assert trace[-8:] == [READY] * 8, trace

    # an L1A of the first crossing after the resync is lost in the new sequence
    await resync_after_loss(bench, strobes, "broadcast")
    await check_loss_holds_full(bench, strobes, 1)

    # an L1A in the strobe of the resync finds the FIFO emptied and is not lost
    start = len(bench.seen)
    await strobes.strobe(L1A | RESYNC)
    bench.levels["l1a_fifo"] = 0
    await strobes.crossings(2)
    trace = strobes.throttle(start)
    assert not any(bench.reported[start:]) and FULL not in trace and trace[-8:] == [READY] * 8, trace
