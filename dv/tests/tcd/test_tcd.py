import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

L1A, BC0, RESYNC, ECR = 1, 2, 4, 8
READY, WARNING, BUSY, FULL, OUT_OF_SYNC = range(5)
L1A_FIFO_DEPTH = 64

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
        self.warn_held = self.busy_held = False
        self.timing = dict(unpack(TIMING, 0))
        self.causes = set()
        self.throttle = READY
        self.apply = False
        # sequences since reset, one more at every resync strobe
        self.sequence = 0
        self.timing_sequence = 0

    def cycle(self, strobe, cmd, orbit_len, levels, warn, busy, hyst, lost, runs_full=0,
              lost_sequence=None):
        """One cycle. A lost report names the sequence of its L1A, None for the sequence in progress."""
        length = min(max(orbit_len, 64), 4096)
        resync = strobe and bool(cmd & RESYNC)
        if resync:
            self.sequence += 1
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
        # the register block applies its shadow copies in the strobe cycle of a placed BC0
        self.apply = carries_bc0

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

        # throttle, sticky states cleared by resync, FULL only by a loss of the sequence in progress
        if resync:
            self.full = self.oos = False
        if lost and lost_sequence in (None, self.sequence):
            self.full = True
        self.oos |= bool(causes)
        over = lambda limit: any(levels[k] >= limit[k] for k in levels)
        near = lambda limit: any(levels[k] + hyst[k] >= limit[k] for k in levels)
        self.warn_held = over(warn) or (self.warn_held and near(warn) and not resync)
        self.busy_held = over(busy) or (self.busy_held and near(busy) and not resync)
        if self.oos:
            self.throttle = OUT_OF_SYNC
        elif self.full or runs_full:
            self.throttle = FULL
        elif self.busy_held:
            self.throttle = BUSY
        elif self.warn_held:
            self.throttle = WARNING
        else:
            self.throttle = READY
        self.timing = timing
        self.timing_sequence = self.sequence
        self.causes = causes


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TimingModel()
        self.orbit_len = 64
        self.warn = dict(slots=6, l1a_fifo=32, block_beats=384)
        self.busy = dict(slots=8, l1a_fifo=48, block_beats=768)
        self.hyst = dict(slots=1, l1a_fifo=4, block_beats=32)
        self.levels = dict(slots=0, l1a_fifo=0, block_beats=0)
        self.cycle_count = 0
        self.seen = []
        # cycles with a lost report, in step with seen
        self.reported = []
        self.reset_buffer()

    def reset_buffer(self):
        # latency buffer side: lost since its last resync, and the report due in the next cycle
        self.buffer_lost = False
        self.lost_report = None

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.fc_tcd_strobe.value = 0
        dut.fc_tcd_cmd.value = 0
        dut.l1b_tcd_lost.value = 0
        dut.l1b_tcd_runs_full.value = 0
        self.drive_config()
        self.drive_levels()
        Clock(dut.clk, 2, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive_config(self):
        # capture phase and offset are not used by the timing unit
        self.dut.csr_tcd_timing_cfg.value = (self.orbit_len << 15) | (2 << 12) | 5
        self.dut.csr_tcd_throttle_cfg.value = ((pack(LEVEL, self.warn) << 44)
                                               | (pack(LEVEL, self.busy) << 22)
                                               | pack(LEVEL, self.hyst))

    def drive_levels(self):
        self.dut.l1b_tcd_open_slots.value = self.levels["slots"]
        self.dut.l1b_tcd_fifo_count.value = self.levels["l1a_fifo"]
        self.dut.evb_tcd_occupancy.value = self.levels["block_beats"]

    def classify(self):
        """Latency buffer: an L1A of the broadcast is lost while the L1A FIFO is full or after a
        loss since the last resync, and the loss is reported in the next cycle."""
        broadcast = unpack(TIMING, int(self.dut.tcd_timing.value))
        if broadcast["resync"]:
            self.buffer_lost = False
        full = not broadcast["resync"] and self.levels["l1a_fifo"] >= L1A_FIFO_DEPTH
        lost = bool(broadcast["l1a"]) and (self.buffer_lost or full)
        self.buffer_lost |= lost
        return self.model.timing_sequence if lost else None

    async def cycle(self, strobe=0, cmd=0, lost=0, runs_full=0):
        dut = self.dut
        report, self.lost_report = self.lost_report, None
        dut.fc_tcd_strobe.value = strobe
        dut.fc_tcd_cmd.value = cmd
        dut.l1b_tcd_lost.value = int(bool(lost) or report is not None)
        dut.l1b_tcd_runs_full.value = runs_full
        self.drive_levels()
        self.lost_report = self.classify()
        self.reported.append(report is not None)
        self.model.cycle(strobe, cmd, self.orbit_len, self.levels, self.warn, self.busy, self.hyst,
                         bool(lost) or report is not None, runs_full,
                         None if lost else report)
        # the apply and the next throttle state follow the inputs within the cycle
        await ReadOnly()
        assert int(dut.tcd_csr_apply.value) == int(self.model.apply), \
            f"cycle {self.cycle_count + 1}: apply {dut.tcd_csr_apply.value}"
        assert int(dut.tcd_throttle_next.value) == self.model.throttle, \
            f"cycle {self.cycle_count + 1}: next throttle {int(dut.tcd_throttle_next.value)}"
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

    async def crossing(self, cmd=0, strobe=True, lost_at=None, runs_full=0, hover=None):
        results = []
        for phase in range(8):
            if hover is not None:
                hover(phase)
            results.append(await self.cycle(int(strobe and phase == 0), cmd if phase == 0 else 0,
                                            int(lost_at == phase), runs_full))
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
    bench.hyst = rng.choice([dict(slots=0, l1a_fifo=0, block_beats=0), bench.hyst,
                             dict(slots=rng.randint(0, 15), l1a_fifo=rng.randint(0, 127),
                                  block_beats=rng.randint(0, 2047))])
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
            bench.levels = dict(slots=rng.randint(0, 8),
                                l1a_fifo=rng.choice([rng.randint(0, 63), L1A_FIFO_DEPTH]),
                                block_beats=rng.randint(0, 1024))
        await bench.cycle(strobe, cmd, runs_full=int(rng.random() < 0.01))
    states = {throttle for _, _, throttle in bench.seen}
    assert len(states) >= 3, f"throttle states seen {states}"
    assert FULL in states and any(bench.reported), "no L1A lost"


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
    bench.reset_buffer()

    # a strobe in the first cycle after reset starts crossing 0
    first = await bench.crossing(cmd=BC0 | L1A)
    assert first[0][0]["xing_start"] and first[0][0]["bc0"] and first[0][0]["xing"] == 0
    assert not first[0][1] and int(dut.tcd_csr_synced.value)
    for _ in range(64):
        await bench.crossing(cmd=BC0 if bench.model.bunch == 63 else 0)


def changes(states):
    return sum(1 for before, after in zip(states, states[1:]) if before != after)


@cocotb.test(timeout_time=30, timeout_unit="us")
async def hysteresis_settles(dut):
    """An occupancy hovering at a threshold keeps the throttle steady, FULL and OUT_OF_SYNC act at once."""
    bench = Bench(dut, 7)
    bench.orbit_len = 64
    bench.hyst = dict(slots=0, l1a_fifo=0, block_beats=0)
    await bench.reset()
    await bench.cycle()
    rng = bench.rng

    def hover(name, low, high):
        def step(_phase):
            bench.levels = dict(slots=0, l1a_fifo=0, block_beats=0)
            bench.levels[name] = rng.choice([low, high])
        return step

    def throttle_trace(count):
        return [state for _, _, state in bench.seen[-count:]]

    # without margins the hovering occupancy makes the throttle toggle
    for _ in range(8):
        await bench.crossing(hover=hover("slots", 5, 6))
    assert changes(throttle_trace(64)) > 10, throttle_trace(64)

    # with margins each hovering occupancy holds its level from the first crossing of the threshold
    bench.hyst = dict(slots=1, l1a_fifo=4, block_beats=32)
    bench.drive_config()
    cases = [("slots", 5, 6, WARNING), ("slots", 7, 8, BUSY), ("l1a_fifo", 28, 32, WARNING),
             ("l1a_fifo", 44, 48, BUSY), ("block_beats", 352, 384, WARNING),
             ("block_beats", 736, 768, BUSY)]
    for name, low, high, state in cases:
        bench.levels = dict(slots=0, l1a_fifo=0, block_beats=0)
        await bench.crossing()
        assert throttle_trace(8) == [READY] * 8, (name, throttle_trace(8))
        bench.levels[name] = high
        await bench.crossing()
        for _ in range(8):
            await bench.crossing(hover=hover(name, low, high))
        trace = throttle_trace(64)
        assert trace == [state] * 64, (name, trace)

        # a lost L1A and a full run queue show FULL in the next cycle, levels still held
        await bench.crossing(lost_at=3, hover=hover(name, low, high))
        assert bench.seen[-6][2] == state and bench.seen[-5][2] == FULL, throttle_trace(8)
        bench.levels[name] = high
        await bench.crossing(cmd=RESYNC)
        assert throttle_trace(8) == [state] * 8, (name, throttle_trace(8))
        await bench.crossing(runs_full=1, hover=hover(name, low, high))
        assert throttle_trace(8) == [FULL] * 8, throttle_trace(8)
        await bench.crossing(hover=hover(name, low, high))
        assert throttle_trace(8) == [state] * 8, throttle_trace(8)

        # one step below the margin releases the level at once
        bench.levels[name] = low - 1
        await bench.crossing()
        assert throttle_trace(8) == [state - 1] * 8, (name, throttle_trace(8))

    # a missing strobe is OUT_OF_SYNC at once, and a resync falls back to the levels
    bench.levels = dict(slots=6, l1a_fifo=0, block_beats=0)
    await bench.crossing()
    assert throttle_trace(8)[-1] == WARNING
    await bench.crossing(strobe=False)
    assert bench.seen[-8][2] == OUT_OF_SYNC, throttle_trace(8)
    await bench.crossing(cmd=RESYNC)
    assert bench.seen[-8][2] == WARNING and throttle_trace(8) == [WARNING] * 8

    # a resync releases a held level that its thresholds no longer set
    bench.levels = dict(slots=5, l1a_fifo=0, block_beats=0)
    await bench.crossing()
    assert throttle_trace(8) == [WARNING] * 8
    await bench.crossing(cmd=RESYNC)
    assert throttle_trace(8) == [READY] * 8, throttle_trace(8)
