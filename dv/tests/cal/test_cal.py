import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

STEPS = 8

# packed layouts, most significant field first
TIMING = [("running", 1), ("xing_start", 1), ("phase", 3), ("bunch", 12), ("orbit", 32),
          ("xing", 16), ("bc0", 1), ("l1a", 1), ("resync", 1), ("ecr", 1)]
STEP = [("amplitude", 12), ("count", 8), ("tower_mask", 32)]
CFG = [("steps", 4), ("loop_enable", 1), ("zs_mode", 2), ("period", 8), ("fire_bunch", 12),
       ("delay", 10)]
CROSSING = [("begins", 1), ("open", 1), ("step", 3), ("pulse", 8), ("amplitude", 12)]
STATUS = [("armed", 1), ("running", 1), ("done", 1), ("pending", 1), ("step", 3), ("pulse", 8),
          ("passes", 16)]
EVENTS = [("fired", 1), ("read_out", 1), ("refused", 1), ("missed", 1), ("skipped", 1),
          ("done", 1)]
NO_EVENTS = {name: 0 for name, _ in EVENTS}
# fast-command bits
FC_L1A, FC_BC0, FC_RESYNC, FC_ECR = 1, 2, 4, 8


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


def pack_cfg(cfg):
    value = pack(CFG, cfg)
    for step in reversed(range(STEPS)):
        value = (value << 52) | pack(STEP, cfg["step"][step])
    return value


class Sequencer:
    """The calibration schedule as the specification states it, one decision per crossing."""

    def __init__(self, cfg, orbit_len):
        self.cfg = cfg
        self.orbit_len = orbit_len
        self.armed = self.running = self.done = self.finishing = False
        self.step = self.pulse = self.passes = 0
        self.pending = None
        self.orbits_left = 0
        self.firing_orbit = False
        self.command = None
        self.sync_seen = False

    def status(self):
        return dict(armed=int(self.armed), running=int(self.running), done=int(self.done),
                    pending=int(self.pending is not None), step=self.step, pulse=self.pulse,
                    passes=self.passes)

    def decide(self, bunch, xing, l1a, sync_prior, cut=False):
        """Phase 3 at the ports: returns the test pulse (or None) and the counter pulses. A crossing
        that a resync strobe cut short before its phase 3 only decides its pending calibration
        crossing, and a start or stop waits for the next decision."""
        cfg = self.cfg
        events = dict(NO_EVENTS)
        pulse_out = None
        command = None
        if not cut:
            command, self.command = self.command, None
        was_armed = self.armed
        if command is not None:
            self.running = self.finishing = self.firing_orbit = False
            self.armed = command == "start"
            if command == "start":
                self.done = False
                self.step = self.pulse = self.passes = 0

        # the pending calibration crossing first
        if self.pending is not None and self.pending["xing"] == xing:
            events["missed"] = int(not l1a)
            self.pending = None
            if self.finishing:
                self.running = self.finishing = False
                self.done = True
                events["done"] = 1
        if cut:
            return None, events

        # then a due firing
        starting = command is None and was_armed and sync_prior and bunch == 0
        if starting:
            self.armed = False
            self.running = True
        if starting or (self.running and not self.finishing):
            late = cfg["fire_bunch"] >= self.orbit_len
            if bunch == 0:
                self.firing_orbit = starting or self.orbits_left == 0
                if self.firing_orbit:
                    self.orbits_left = max(cfg["period"], 1) - 1
                else:
                    self.orbits_left -= 1
            due = self.firing_orbit and ((bunch == 0 and late)
                                         or (not late and bunch == cfg["fire_bunch"]))
            if due:
                self.firing_orbit = False
                if late or self.pending is not None:
                    events["skipped"] = 1
                else:
                    step = cfg["step"][self.step]
                    pulse_out = (step["amplitude"], step["tower_mask"])
                    events["fired"] = 1
                    self.pending = dict(xing=(xing + max(cfg["delay"], 1)) & 0xFFFF,
                                        step=self.step, pulse=self.pulse,
                                        amplitude=step["amplitude"])
                    self.pulse += 1
                    if self.pulse >= max(step["count"], 1):
                        self.pulse = 0
                        self.step += 1
                        if self.step >= min(max(cfg["steps"], 1), STEPS):
                            self.step = 0
                            if cfg["loop_enable"]:
                                self.passes = (self.passes + 1) & 0xFFFF
                            else:
                                self.finishing = True
        else:
            self.firing_orbit = False
        return pulse_out, events


class Bench:
    def __init__(self, dut, cfg, orbit_len, seed):
        self.dut = dut
        self.cfg = cfg
        self.orbit_len = orbit_len
        self.rng = random.Random(seed)
        self.model = Sequencer(cfg, orbit_len)
        self.bunch = orbit_len - 3
        self.xing = 0
        self.status = self.model.status()
        # decisions on their way to the outputs, as [cycles left, test pulse, counter pulses, status]
        self.decisions = []
        self.outcomes = []
        self.counts = dict(NO_EVENTS, fired=0, marked=0)
        self.firings = []
        self.new_cfg = None
        # commands of the strobe that begins the next crossing, drawn in the last cycle before it
        self.upcoming = None
        self.queued = []
        self.draw = lambda ahead: dict(l1a_phase=None, ecr=False, resync=False)

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tcd_timing.value = 0
        dut.fc_cal_strobe.value = 0
        dut.fc_cal_cmd.value = 0
        dut.csr_cal_start.value = 0
        dut.csr_cal_stop.value = 0
        dut.l1b_cal_outcome.value = 0
        dut.csr_timing_cfg.value = self.orbit_len << 15
        dut.csr_cal_cfg.value = pack_cfg(self.cfg)
        Clock(dut.clk, 2, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def cycle(self, timing, strobe=None, start=0, stop=0, outcome=0):
        """One cycle: the broadcast, the port register of the fast commands (None without a
        strobe), the command pulses and the outcome of the latency buffer."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tcd_timing.value = pack(TIMING, timing)
        dut.fc_cal_strobe.value = int(strobe is not None)
        dut.fc_cal_cmd.value = strobe or 0
        dut.csr_cal_start.value = start
        dut.csr_cal_stop.value = stop
        dut.l1b_cal_outcome.value = outcome
        if self.new_cfg is not None:
            dut.csr_cal_cfg.value = pack_cfg(self.new_cfg)
            self.new_cfg = None
        await ReadOnly()
        # the latency buffer takes the first register at a crossing start and the second after it
        crossing = unpack(CROSSING, int(dut.cal_l1b_crossing.value))
        mark = dict(crossing, calibration=crossing["begins" if timing["xing_start"] else "open"])
        return dict(tp_valid=int(dut.tp_valid_o.value), tp_amplitude=int(dut.tp_amplitude_o.value),
                    tp_mask=int(dut.tp_tower_mask_o.value), mark=mark,
                    status=unpack(STATUS, int(dut.cal_csr_status.value)),
                    events=unpack(EVENTS, int(dut.cal_csr_events.value)))

    def next_start(self, ahead):
        """Commands of the crossing that begins next (ahead 1) or now (ahead 0), a queued set
        first. l1a_phase is the broadcast phase of its L1A, 1 for the strobe that begins it."""
        return self.queued.pop(0) if self.queued else self.draw(ahead)

    async def crossing(self, start_phase=None, stop_phase=None, cut=None):
        """One crossing as the timing unit broadcasts it: phases 1 to 7, then phase 0, whose cycle
        holds the next strobe in the port register. cut is the phase at the ports (1 to 7) of a
        resync strobe that ends the crossing in the cycle of broadcast phase cut and begins the
        next one. The broadcast runs a cycle behind the port register."""
        model = self.model
        begin = self.upcoming or self.next_start(0)
        self.upcoming = None
        self.bunch = 0 if self.bunch + 1 >= self.orbit_len else self.bunch + 1
        self.xing = (self.xing + 1) & 0xFFFF
        calibration = model.pending is not None and model.pending["xing"] == self.xing
        record = model.pending
        l1a_seen = False
        sync_prior = model.sync_seen
        last = 8 if cut is None else cut
        for step in range(1, last + 1):
            phase = step % 8
            timing = dict(running=1, phase=phase, bunch=self.bunch, xing=self.xing,
                          xing_start=int(step == 1), bc0=int(step == 1 and self.bunch == 0),
                          ecr=int(step == 1 and begin["ecr"]),
                          resync=int(step == 1 and begin["resync"]),
                          l1a=int(begin["l1a_phase"] == step))

            # the port register: a misplaced L1A strobe, and in the last cycle the next strobe
            strobe = None
            if step == last:
                self.upcoming = self.next_start(1)
                following = 0 if self.bunch + 1 >= self.orbit_len else self.bunch + 1
                self.upcoming["resync"] = self.upcoming["resync"] or cut is not None
                strobe = ((FC_L1A if self.upcoming["l1a_phase"] == 1 else 0)
                          | (FC_BC0 if following == 0 else 0)
                          | (FC_ECR if self.upcoming["ecr"] else 0)
                          | (FC_RESYNC if self.upcoming["resync"] else 0))
            elif begin["l1a_phase"] == step + 1:
                strobe = FC_L1A

            start = int(step == start_phase)
            stop = int(step == stop_phase)
            outcome = 0
            if self.outcomes and self.outcomes[0][0] <= 0:
                outcome = 2 | self.outcomes.pop(0)[1]
            self.outcomes = [(wait - 1, refused) for wait, refused in self.outcomes]
            seen = await self.cycle(timing, strobe, start, stop, outcome)

            # calibration mark in the first two cycles, up to the first L1A
            mark_expected = calibration and step in (1, 2) and not l1a_seen
            assert seen["mark"]["calibration"] == int(mark_expected), \
                f"mark at xing {self.xing} phase {phase}"
            if mark_expected:
                assert (seen["mark"]["step"], seen["mark"]["pulse"], seen["mark"]["amplitude"]) \
                    == (record["step"], record["pulse"], record["amplitude"])
                if timing["l1a"]:
                    l1a_seen = True
                    self.counts["marked"] += 1
                    self.outcomes.append((self.rng.randint(3, 20), self.rng.getrandbits(1)))

            # registered results of a decision, seen in the cycle after it
            for decision in self.decisions:
                decision[0] -= 1
            ready = [decision for decision in self.decisions if decision[0] == 0]
            self.decisions = [decision for decision in self.decisions if decision[0] > 0]
            assert len(ready) <= 1
            pulse, events = None, dict(NO_EVENTS)
            if ready:
                _, pulse, events, self.status = ready[0]
            assert seen["tp_valid"] == int(pulse is not None), f"test pulse at xing {self.xing}"
            if pulse is not None:
                assert (seen["tp_amplitude"], seen["tp_mask"]) == pulse
                self.firings.append(self.xing)
            expected = {k: v for k, v in events.items() if k not in ("read_out", "refused")}
            got = {k: v for k, v in seen["events"].items() if k not in ("read_out", "refused")}
            assert got == expected, f"events at xing {self.xing} phase {phase}: {got} != {expected}"
            assert seen["status"] == self.status, f"status {seen['status']} != {self.status}"
            for name in ("fired", "missed", "skipped", "done"):
                self.counts[name] += seen["events"][name]
            self.counts["read_out"] += seen["events"]["read_out"]
            self.counts["refused"] += seen["events"]["refused"]

            # the timing broadcast of this cycle feeds the model
            if start:
                model.command = "start"
                model.sync_seen = False
            elif stop:
                model.command = "stop"
            elif timing["ecr"] or timing["resync"]:
                model.sync_seen = True
            l1a = l1a_seen or bool(timing["l1a"])
            if step == 2:
                # phase 3 at the ports, cut short when the resync strobe is in the port register
                pulse, events = model.decide(self.bunch, self.xing, l1a, sync_prior, cut=cut == 2)
                self.decisions.append([1, pulse, events, model.status()])
            elif step == 1 and cut == 1:
                # the pending crossing is decided in the cycle after its start all the same
                pulse, events = model.decide(self.bunch, self.xing, l1a, sync_prior, cut=True)
                self.decisions.append([2, pulse, events, model.status()])


def make_cfg(rng, **fields):
    cfg = dict(steps=3, loop_enable=0, zs_mode=0, period=1, fire_bunch=60, delay=10)
    cfg.update(fields)
    cfg["step"] = [dict(amplitude=rng.getrandbits(12), count=rng.randint(0, 3),
                        tower_mask=rng.getrandbits(32)) for _ in range(STEPS)]
    return cfg


async def run(bench, crossings, calibration_l1a=0.8, physics_l1a=0.05, starts=(), stops=(),
              ecrs=(), cuts=0.0, resyncs=0.0):
    """crossings crossings with random L1As, the start and stop pulses and ECRs of the listed
    crossings, and resync strobes that cut a crossing short (cuts) or begin one in place (resyncs)
    at the given rates. The commands of a crossing's strobe are drawn in the crossing before it, so
    the first crossing of a call takes those drawn by the call before."""
    rng = bench.rng
    assert 0 not in ecrs
    position = 0

    def draw(ahead):
        model = bench.model
        target = model.pending is not None and model.pending["xing"] == ((bench.xing + 1) & 0xFFFF)
        l1a_phase = None
        if target and rng.random() < calibration_l1a:
            l1a_phase = rng.choice([1, 1, 2, 3])
        elif rng.random() < physics_l1a:
            l1a_phase = rng.choice([1, 2, 3, 5])
        return dict(l1a_phase=l1a_phase, ecr=position + ahead in ecrs, resync=rng.random() < resyncs)

    bench.draw = draw
    for position in range(crossings):
        cut = rng.choice([1, 2, 2, 3, 6]) if cuts and rng.random() < cuts else None
        await bench.crossing(start_phase=5 if position in starts else None,
                             stop_phase=6 if position in stops else None, cut=cut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def single_sequence(dut):
    """Three steps, PERIOD 2, DELAY across BC0, a start armed mid-orbit that waits for the ECR."""
    rng = random.Random(int(cocotb.RANDOM_SEED))
    cfg = make_cfg(rng, steps=3, period=2, fire_bunch=60, delay=10)
    bench = Bench(dut, cfg, 64, rng.getrandbits(32))
    await bench.reset()
    await run(bench, 20 + 64 * 24, starts=(10,), ecrs=(5, 40))
    counts = bench.counts
    expected_pulses = sum(max(cfg["step"][step]["count"], 1) for step in range(3))
    assert counts["fired"] == expected_pulses and counts["done"] == 1
    assert counts["missed"] + counts["marked"] == expected_pulses
    assert counts["read_out"] + counts["refused"] == counts["marked"]
    assert bench.status["done"] and not bench.status["running"]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def loop_with_stop(dut):
    """A loop with STEPS and counts of 0, DELAY equal to PERIOD x N, then a stop with a crossing pending."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 1)
    cfg = make_cfg(rng, steps=0, loop_enable=1, period=1, fire_bunch=5, delay=64)
    for step in cfg["step"]:
        step["count"] = 0
    bench = Bench(dut, cfg, 64, rng.getrandbits(32))
    await bench.reset()
    await run(bench, 3 + 64 * 8, starts=(0,), ecrs=(1,))
    assert bench.counts["skipped"] == 0 and bench.status["passes"] >= 5
    # stop one crossing after a firing, the pending crossing still decides
    while not bench.status["pending"] or bench.bunch != 5:
        await run(bench, 1)
    await run(bench, 1 + 64 + 2, stops=(0,))
    assert not bench.status["running"] and not bench.status["pending"]
    fired = bench.counts["fired"]
    await run(bench, 64 * 2)
    assert bench.counts["fired"] == fired


@cocotb.test(timeout_time=400, timeout_unit="us")
async def skipped_firings(dut):
    """FIRE_BUNCH at and past the orbit length, then a DELAY longer than PERIOD x N."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 2)
    cfg = make_cfg(rng, steps=8, loop_enable=1, period=1, fire_bunch=64, delay=10)
    bench = Bench(dut, cfg, 64, rng.getrandbits(32))
    await bench.reset()
    await run(bench, 3 + 64 * 4, starts=(0,), ecrs=(1,))
    assert bench.counts["fired"] == 0 and bench.counts["skipped"] >= 3
    assert bench.status["step"] == 0 and bench.status["pulse"] == 0

    # a new start with DELAY 100 skips every other firing orbit
    cfg["fire_bunch"] = 20
    cfg["delay"] = 100
    bench.new_cfg = cfg
    skipped = bench.counts["skipped"]
    await run(bench, 64 * 8, starts=(0,), ecrs=(2,))
    assert bench.counts["fired"] >= 3 and bench.counts["skipped"] > skipped


@cocotb.test(timeout_time=400, timeout_unit="us")
async def settings_mid_run(dut):
    """Settings written between a firing and its calibration crossing, then STEPS and a count lowered."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 3)
    cfg = make_cfg(rng, steps=4, period=1, fire_bunch=30, delay=40)
    for step in cfg["step"]:
        step["count"] = 3
    bench = Bench(dut, cfg, 64, rng.getrandbits(32))
    await bench.reset()
    await run(bench, 3 + 64 * 2, starts=(0,), ecrs=(1,))
    while bench.counts["fired"] < 4 or bench.bunch != 30:
        await run(bench, 1)

    # the record keeps the amplitude and mask of its firing
    new_cfg = dict(cfg, step=[dict(step) for step in cfg["step"]])
    new_cfg["step"][bench.model.step]["amplitude"] ^= 0xFFF
    new_cfg["step"][bench.model.pending["step"]]["amplitude"] ^= 0x5A5
    new_cfg["delay"] = 7
    bench.cfg = bench.model.cfg = bench.new_cfg = new_cfg
    await run(bench, 64 * 2)

    # a pulse count and STEPS below the position end the step and the pass at the next firing
    lowered = dict(new_cfg, steps=1, step=[dict(step, count=1) for step in new_cfg["step"]])
    bench.cfg = bench.model.cfg = bench.new_cfg = lowered
    fired = bench.counts["fired"]
    await run(bench, 64 * 3)
    assert bench.counts["fired"] == fired + 1 and bench.counts["done"] == 1
    assert bench.status["step"] == 0 and bench.status["pulse"] == 0 and bench.status["done"]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def resync_cut_firing_crossing(dut):
    """Resync strobes at phase 2, 1 and 3 at the ports of the FIRE_BUNCH crossing of a loop with
    PERIOD 1. The first two cut the crossing short and fire nothing in that orbit, the third does
    not, and neither does an L1A strobe at phase 2."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 4)
    cfg = make_cfg(rng, steps=2, loop_enable=1, period=1, fire_bunch=20, delay=5)
    bench = Bench(dut, cfg, 64, rng.getrandbits(32))
    await bench.reset()
    await run(bench, 3 + 64 * 2, starts=(0,), ecrs=(1,))
    assert bench.status["running"] and bench.counts["fired"] >= 2
    for cut, l1a_phase, fires in ((2, None, False), (1, None, False), (3, None, True),
                                  (None, 3, True), (2, None, False)):
        while bench.bunch != cfg["fire_bunch"] - 2:
            await run(bench, 1, physics_l1a=0)
        bench.queued.append(dict(l1a_phase=l1a_phase, ecr=False, resync=False))
        await run(bench, 1, physics_l1a=0)
        fired = bench.counts["fired"]
        await bench.crossing(cut=cut)
        await run(bench, 64 - cfg["fire_bunch"], physics_l1a=0)
        assert bench.counts["fired"] == fired + int(fires), \
            f"resync strobe at phase {cut}, L1A at phase {l1a_phase}"
    await run(bench, 64)
    assert bench.status["running"]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def resync_cut_bunch_zero(dut):
    """Resync strobes at phase 2 at the ports of bunch-0 crossings with PERIOD 2: the start crossing
    of an armed sequencer moves an orbit later, as do the firing orbits of a running one, while a
    resync strobe at phase 3 leaves them in place. A start written in the crossing before a cut
    crossing waits for the next decision."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 5)
    cfg = make_cfg(rng, steps=4, loop_enable=1, period=2, fire_bunch=10, delay=3)
    bench = Bench(dut, cfg, 64, rng.getrandbits(32))
    await bench.reset()

    # armed in the crossing of bunch 62, the ECR in the one of bunch 63
    await run(bench, 2, starts=(0,), ecrs=(1,))
    assert bench.bunch == 63
    await bench.crossing(cut=2)
    await run(bench, 1)
    assert bench.status["armed"] and not bench.status["running"]
    while bench.bunch != 0:
        await run(bench, 1)
    assert bench.status["running"] and not bench.status["armed"]
    start = bench.xing

    # an orbit not counted moves the next firing orbit by one
    await run(bench, 63)
    await bench.crossing(cut=2)
    while len(bench.firings) < 2:
        await run(bench, 1)
    assert [(xing - start) & 0xFFFF for xing in bench.firings] == [10, 10 + 3 * 64], bench.firings

    # a resync strobe at phase 3 of a bunch-0 crossing leaves the orbit counted
    while bench.bunch != 63:
        await run(bench, 1)
    await bench.crossing(cut=3)
    while len(bench.firings) < 3:
        await run(bench, 1)
    assert (bench.firings[2] - bench.firings[1]) & 0xFFFF == 2 * 64, bench.firings

    # the start waits through the cut crossing and re-arms at the decision after it
    await bench.crossing(start_phase=5)
    await bench.crossing(cut=2)
    assert bench.model.command == "start" and bench.model.running
    await run(bench, 1)
    assert bench.status["armed"] and not bench.status["running"]


async def cut_calibration_crossing(bench, cut, l1a_phase):
    """Runs the next calibration crossing with an L1A at the given broadcast phase and a resync
    strobe at phase cut at the ports. Returns the marked and missed pulses that it added."""
    while not (bench.model.pending is not None
               and bench.model.pending["xing"] == (bench.xing + 2) & 0xFFFF):
        await run(bench, 1, physics_l1a=0)
    bench.queued.append(dict(l1a_phase=l1a_phase, ecr=False, resync=False))
    await run(bench, 1, physics_l1a=0)
    marked, missed = bench.counts["marked"], bench.counts["missed"]
    await bench.crossing(cut=cut)
    await run(bench, 2, physics_l1a=0)
    assert not bench.status["pending"]
    return bench.counts["marked"] - marked, bench.counts["missed"] - missed


@cocotb.test(timeout_time=400, timeout_unit="us")
async def resync_cut_calibration_crossing(dut):
    """Calibration crossings cut short by a resync strobe at phase 1 or 2 at the ports are still
    decided: marked by the L1A of the strobe that begins them, or missed without it. A resync
    strobe at phase 3 leaves the crossing whole."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 6)
    cfg = make_cfg(rng, steps=3, loop_enable=1, period=1, fire_bunch=12, delay=4)
    bench = Bench(dut, cfg, 64, rng.getrandbits(32))
    await bench.reset()
    await run(bench, 3 + 64, starts=(0,), ecrs=(1,))
    for cut, l1a_phase, marked, missed in ((2, 1, 1, 0), (2, None, 0, 1), (1, 1, 1, 0),
                                           (1, None, 0, 1), (3, 2, 1, 0), (3, 3, 0, 1)):
        seen = await cut_calibration_crossing(bench, cut, l1a_phase)
        assert seen == (marked, missed), f"resync strobe at phase {cut}, L1A at phase {l1a_phase}"
    assert bench.status["running"]


@cocotb.test(timeout_time=600, timeout_unit="us")
async def random_resync_cuts(dut):
    """Resync strobes at random phases, in place and cutting crossings short, with random starts
    and stops, DELAY 1, 2 and 9 and PERIOD 1 and 2."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 8)
    cfg = make_cfg(rng, steps=3, loop_enable=1, period=1, fire_bunch=rng.randrange(64), delay=1)
    bench = Bench(dut, cfg, 64, rng.getrandbits(32))
    await bench.reset()
    await run(bench, 3, starts=(0,), ecrs=(1,))
    for delay, period in ((1, 1), (2, 2), (9, 1)):
        cfg.update(delay=delay, period=period, fire_bunch=rng.randrange(64))
        bench.new_cfg = cfg
        starts = set(rng.sample(range(64 * 5), 3))
        stops = set(rng.sample(range(64 * 5), 2))
        ecrs = {start + 2 for start in starts} | set(rng.sample(range(1, 64 * 6), 3))
        await run(bench, 64 * 6, starts=starts, stops=stops, ecrs=ecrs, cuts=0.1, resyncs=0.03)
    counts = bench.counts
    assert counts["fired"] >= 3 and counts["marked"] and counts["missed"], counts
    assert counts["read_out"] + counts["refused"] <= counts["marked"]
