import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

L1A, BC0, RESYNC, ECR = 1, 2, 4, 8
READY, WARNING, BUSY, FULL, OUT_OF_SYNC = range(5)

# packed layouts, most significant field first
TIMING = [("running", 1), ("xing_start", 1), ("phase", 3), ("bunch", 12), ("orbit", 32),
          ("xing", 16), ("bc0", 1), ("l1a", 1), ("resync", 1), ("ecr", 1)]
OOS = [("strobe_missing", 1), ("strobe_phase", 1), ("bc0_missing", 1), ("bc0_early", 1)]
LEVEL = [("slots", 4), ("l1a_fifo", 7), ("block_beats", 11)]


def unpack(layout, value):
    fields = {}
    for name, width in reversed(layout):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def pack(layout, fields):
    value = 0
    for name, width in layout:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


class TimingModel:
    """Timing and throttle as the specification states them, one cycle at a time."""

    def __init__(self):
        self.running = False
        self.port_phase = 0
        self.bunch = self.orbit = self.xing = 0
        self.synced = False
        self.full = self.oos = False
        self.timing = dict(unpack(TIMING, 0))
        self.causes = set()
        self.throttle = READY

    def cycle(self, strobe, cmd, orbit_len, levels, warn, busy, lost):
        length = min(max(orbit_len, 64), 4096)
        resync = strobe and bool(cmd & RESYNC)
        causes = set()
        begins = first = False
        if strobe and not self.running:
            begins = first = True
        elif self.running:
            if self.port_phase == 0:
                begins = True
                if not strobe:
                    causes.add("strobe_missing")
            elif strobe and not resync:
                causes.add("strobe_phase")
            if resync:
                begins = True
        placed = strobe and begins
        carries_bc0 = placed and bool(cmd & BC0)

        timing = dict(self.timing)
        timing.update(xing_start=int(begins), l1a=int(strobe and bool(cmd & L1A)),
                      bc0=int(carries_bc0), resync=int(resync), ecr=int(strobe and bool(cmd & ECR)))
        if begins:
            if first:
                self.bunch = self.orbit = self.xing = 0
            else:
                previous = self.bunch
                if carries_bc0:
                    self.bunch = 0
                    if self.synced and previous != length - 1:
                        causes.add("bc0_early")
                else:
                    self.bunch = 0 if previous >= length - 1 else previous + 1
                    if self.synced and self.bunch == 0:
                        causes.add("bc0_missing")
                if self.bunch == 0:
                    self.orbit = (self.orbit + 1) & 0xFFFFFFFF
                self.xing = (self.xing + 1) & 0xFFFF
            self.synced |= carries_bc0
            self.running = True
            self.port_phase = 0
        timing.update(running=int(self.running), bunch=self.bunch, orbit=self.orbit, xing=self.xing)
        self.port_phase = (self.port_phase + 1) % 8 if self.running else 0
        timing["phase"] = self.port_phase

        # throttle, sticky states cleared by resync
        if resync:
            self.full = self.oos = False
        self.full |= bool(lost)
        self.oos |= bool(causes)
        over = lambda limit: any(levels[k] >= limit[k] for k in levels)
        if self.oos:
            self.throttle = OUT_OF_SYNC
        elif self.full:
            self.throttle = FULL
        elif over(busy):
            self.throttle = BUSY
        elif over(warn):
            self.throttle = WARNING
        else:
            self.throttle = READY
        self.timing = timing
        self.causes = causes


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TimingModel()
        self.orbit_len = 64
        self.warn = dict(slots=6, l1a_fifo=32, block_beats=384)
        self.busy = dict(slots=8, l1a_fifo=48, block_beats=768)
        self.levels = dict(slots=0, l1a_fifo=0, block_beats=0)
        self.cycle_count = 0
        self.seen = []

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.fc_tcd_strobe.value = 0
        dut.fc_tcd_cmd.value = 0
        dut.l1b_tcd_lost.value = 0
        self.drive_config()
        self.drive_levels()
        Clock(dut.clk, 2, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive_config(self):
        # capture phase and offset are not used by the timing unit
        self.dut.csr_tcd_timing_cfg.value = (self.orbit_len << 15) | (2 << 12) | 5
        self.dut.csr_tcd_throttle_cfg.value = (pack(LEVEL, self.warn) << 22) | pack(LEVEL, self.busy)

    def drive_levels(self):
        self.dut.l1b_tcd_open_slots.value = self.levels["slots"]
        self.dut.l1b_tcd_fifo_count.value = self.levels["l1a_fifo"]
        self.dut.evb_tcd_occupancy.value = self.levels["block_beats"]

    async def cycle(self, strobe=0, cmd=0, lost=0):
        dut = self.dut
        dut.fc_tcd_strobe.value = strobe
        dut.fc_tcd_cmd.value = cmd
        dut.l1b_tcd_lost.value = lost
        self.drive_levels()
        self.model.cycle(strobe, cmd, self.orbit_len, self.levels, self.warn, self.busy, lost)
        await FallingEdge(dut.clk)
        self.cycle_count += 1
        got = unpack(TIMING, int(dut.tcd_timing.value))
        assert got == self.model.timing, f"cycle {self.cycle_count}: timing {got} != {self.model.timing}"
        causes = {k for k, v in unpack(OOS, int(dut.tcd_csr_oos_cause.value)).items() if v}
        assert causes == self.model.causes, f"cycle {self.cycle_count}: causes {causes} != {self.model.causes}"
        assert int(dut.tcd_throttle.value) == self.model.throttle, f"cycle {self.cycle_count}: throttle"
        assert int(dut.tcd_csr_running.value) == int(self.model.running)
        assert int(dut.tcd_csr_synced.value) == int(self.model.synced)
        self.seen.append((got, causes, int(dut.tcd_throttle.value)))
        return got, causes

    async def crossing(self, cmd=0, strobe=True, lost_at=None):
        results = []
        for phase in range(8):
            results.append(await self.cycle(int(strobe and phase == 0), cmd if phase == 0 else 0,
                                            int(lost_at == phase)))
        return results


@cocotb.test(timeout_time=30, timeout_unit="us")
async def counters_and_checks(dut):
    bench = Bench(dut, 1)
    bench.orbit_len = 10
    await bench.reset()
    for _ in range(5):
        await bench.cycle()

    # first strobe starts crossing 0, counts run and wrap unsynchronized
    first = await bench.crossing(cmd=L1A)
    assert first[0][0]["xing_start"] and first[0][0]["phase"] == 1 and first[0][0]["l1a"]
    for _ in range(63):
        await bench.crossing()
    wrapped = await bench.crossing()
    assert wrapped[0][0]["bunch"] == 0 and wrapped[0][0]["orbit"] == 1 and not wrapped[0][1]

    # BC0 in place synchronizes, then an early BC0 is out of sync
    for _ in range(63):
        await bench.crossing()
    synced = await bench.crossing(cmd=BC0)
    assert synced[0][0]["bc0"] and not synced[0][1] and int(dut.tcd_csr_synced.value)
    for _ in range(20):
        await bench.crossing()
    early = await bench.crossing(cmd=BC0 | L1A)
    assert early[0][1] == {"bc0_early"} and early[0][0]["bunch"] == 0
    assert int(dut.tcd_throttle.value) == OUT_OF_SYNC

    # resync at phase 3 redefines phase 0 and clears the throttle
    for _ in range(3):
        await bench.cycle()
    rephase = await bench.cycle(1, RESYNC | L1A)
    assert rephase[0]["phase"] == 1 and rephase[0]["resync"] and not rephase[1]
    assert int(dut.tcd_throttle.value) == READY
    for _ in range(7):
        await bench.cycle()

    # missing strobe, misplaced strobe, missing BC0 at the wrap
    await bench.crossing(strobe=False)
    assert bench.seen[-8][1] == {"strobe_missing"}
    await bench.cycle(1, 0)
    await bench.cycle(1, L1A)
    assert bench.seen[-1][1] == {"strobe_phase"} and bench.seen[-1][0]["l1a"]
    await bench.cycle(1, BC0)
    assert not bench.seen[-1][0]["bc0"]
    for _ in range(5):
        await bench.cycle()
    while bench.model.bunch != 63:
        await bench.crossing()
    missed = await bench.crossing()
    assert missed[0][1] == {"bc0_missing"}


@cocotb.test(timeout_time=30, timeout_unit="us")
async def random_commands_and_throttle(dut):
    seed = int(cocotb.RANDOM_SEED)
    bench = Bench(dut, seed)
    rng = bench.rng
    bench.orbit_len = rng.choice([64, 70, 100, 5000])
    await bench.reset()
    await bench.cycle()
    for _ in range(3000):
        strobe = 0
        if bench.model.running:
            strobe = int(bench.model.port_phase == 0)
        else:
            strobe = int(rng.random() < 0.3)
        if rng.random() < 0.01:
            strobe ^= 1
        cmd = rng.getrandbits(4) & rng.choice([L1A, L1A | BC0, 0xF, 0])
        if rng.random() < 0.8:
            cmd &= ~RESYNC
        if strobe and bench.model.running and bench.model.bunch == min(bench.orbit_len, 4096) - 1:
            cmd |= BC0 if rng.random() < 0.9 else 0
        if rng.random() < 0.05:
            bench.levels = dict(slots=rng.randint(0, 8), l1a_fifo=rng.randint(0, 64),
                                block_beats=rng.randint(0, 1024))
        await bench.cycle(strobe, cmd, int(rng.random() < 0.005))
    states = {throttle for _, _, throttle in bench.seen}
    assert len(states) >= 3, f"throttle states seen {states}"


@cocotb.test(timeout_time=30, timeout_unit="us")
async def reset_in_traffic(dut):
    bench = Bench(dut, 5)
    await bench.reset()
    await bench.cycle()
    for _ in range(70):
        await bench.crossing(cmd=BC0 if bench.model.bunch == 63 else 0)
    await bench.crossing(cmd=BC0)
    assert int(dut.tcd_throttle.value) == OUT_OF_SYNC

    # reset mid-crossing returns to the state before the first strobe
    for _ in range(3):
        await bench.cycle()
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.tcd_timing.value) == 0 and int(dut.tcd_throttle.value) == READY
    dut.rst_n.value = 1
    bench.model = TimingModel()

    # a strobe in the first cycle after reset starts crossing 0
    first = await bench.crossing(cmd=BC0 | L1A)
    assert first[0][0]["xing_start"] and first[0][0]["bc0"] and first[0][0]["xing"] == 0
    assert not first[0][1] and int(dut.tcd_csr_synced.value)
    for _ in range(64):
        await bench.crossing(cmd=BC0 if bench.model.bunch == 63 else 0)
