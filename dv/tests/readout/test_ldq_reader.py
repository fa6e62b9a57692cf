import cocotb
from cocotb.triggers import FallingEdge

from gt_model.fragments import NORMAL, REJECTED
from gt_model.ldq import EVERY_KIND
from gt_model.timing import L1A
from harness import Setup, run_seed
from plan import poisson_crossings, seeded
from readout_env import SINK_HOLD, SINK_RANDOM, SINK_READY
from scenarios import check_counters, start_sink_schedule, summary, traffic_run
from test_ldq_port import LengthSource, local_summary

ORBIT = 128
WORDS_PER_PAIR = 8
# a pair whose last beat is taken on the main port in cycle T is written by T + 4
WRITE_BOUND = 4
HOLD_LIMIT = 12


def report(run, failures):
    run.log.info("%s; local-DAQ port: %s; %s", summary(run), run.local.summary(), local_summary(run))
    for text in failures[:20]:
        run.log.error("  %s", text)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"
    assert run.model.checked == len(run.model.events), \
        f"{run.model.checked} of {len(run.model.events)} fragments compared"


class LocalPort:
    """Drives ldq_axis_tready from falling edges and follows both ports, so that a hold can start at a
    chosen word of a pair and end in a chosen cycle after a pair has been taken on the main port."""

    def __init__(self, run, until):
        self.run = run
        self.dut = run.env.dut
        self.until = until
        # words taken of the local fragment in transfer, beats taken of the main one
        self.position = 0
        self.beat = 0
        self.pair_taken = []
        self.holds = []

    def set(self, mode):
        self.dut.ldq_sink_mode.value = mode
        self.mode = mode

    async def tick(self):
        await FallingEdge(self.dut.clk)
        return int(self.dut.cycle.value)

    def follow(self, cycle):
        """Book the transfers that the coming rising edge makes on both ports."""
        dut = self.dut
        if str(dut.m_axis_tvalid.value) == "1" and str(dut.m_axis_tready.value) == "1":
            last = str(dut.m_axis_tlast.value) == "1"
            if self.beat % 2 == 1 or last:
                self.pair_taken.append(cycle)
            self.beat = 0 if last else self.beat + 1
        if str(dut.ldq_axis_tvalid.value) == "1" and self.mode == SINK_READY:
            self.position = 0 if str(dut.ldq_axis_tlast.value) == "1" else self.position + 1

    def presented(self):
        return str(self.dut.ldq_axis_tvalid.value) == "1"

    async def next_cycle(self):
        """The next cycle, or None from `until` on, where the sink is left ready."""
        cycle = await self.tick()
        if cycle >= self.until:
            self.set(SINK_READY)
            self.run.ldq_ready_from = cycle
            return None
        return cycle

    async def toggle(self):
        """Ready in every other cycle until `until`, then ready."""
        while True:
            cycle = await self.next_cycle()
            if cycle is None:
                return
            self.set(SINK_READY if cycle % 2 else SINK_HOLD)
            self.follow(cycle)

    async def pair_stalls(self, rng):
        """Ready, with holds that start at word 0 of a pair or inside one and end 0 to 5 cycles after the
        next pair taken on the main port, at most HOLD_LIMIT cycles after they start."""
        self.set(SINK_READY)
        hold = None
        quiet = 0
        while True:
            cycle = await self.next_cycle()
            if cycle is None:
                return
            if hold is None:
                boundary = self.position % WORDS_PER_PAIR == 0
                chance = 0.4 if boundary else 0.05
                if self.presented() and quiet <= 0 and rng.random() < chance:
                    hold = dict(start=cycle, boundary=boundary, position=self.position, release=None,
                                delay=rng.randrange(WRITE_BOUND + 2), after=len(self.pair_taken))
                    self.set(SINK_HOLD)
            else:
                if hold["release"] is None and len(self.pair_taken) > hold["after"]:
                    hold["release"] = self.pair_taken[hold["after"]] + hold["delay"]
                    hold["paired"] = True
                if hold["release"] is None and cycle - hold["start"] >= HOLD_LIMIT:
                    hold["release"] = cycle
                    hold["paired"] = False
                if hold["release"] is not None and cycle >= hold["release"]:
                    self.set(SINK_READY)
                    self.holds.append(hold)
                    hold = None
                    quiet = rng.randint(2, 10)
            quiet -= 1
            self.follow(cycle)


def taken_gaps(words, until):
    cycles = [w[0] for w in words if w[0] < until]
    return [b - a for a, b in zip(cycles, cycles[1:])]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def ready_toggling(dut):
    """Every kind selected and ldq_axis_tready toggling every cycle under Poisson traffic with filter
    rejects and 25% backpressure on the main port, then ready until the buffer has drained."""
    crossings = 640
    cfg = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255, filter_enable=True,
                filter_min=1500, filter_max=60000, pedestal=90, threshold_loss=3, force_mask={4: 0x3},
                ldq=dict(EVERY_KIND), ldq_sink=(SINK_HOLD, 0))
    run = await traffic_run(dut, cfg, salt=511, crossings=crossings, mean=20, stall=25, quiet=120)
    port = LocalPort(run, run.plan.cycle(crossings - 100))
    cocotb.start_soon(port.toggle())
    await run.finish()
    failures = run.failures + await check_counters(run)

    segment = run.local.final
    gaps = taken_gaps(segment.words, port.until)
    alternate = sum(1 for gap in gaps if gap == 2)
    kinds = {segment.choices[i].fragment.kind for i in segment.arrived}
    run.log.info("local words taken two cycles apart %d of %d before the port was made ready", alternate,
                 len(gaps))
    report(run, failures)
    assert len(gaps) >= 1000 and alternate >= 0.8 * len(gaps), f"{alternate} of {len(gaps)} gaps of two cycles"
    assert {NORMAL, REJECTED} <= kinds, kinds


@cocotb.test(timeout_time=400, timeout_unit="us")
async def pair_stalls(dut):
    """Fragments of odd and even length, back to back behind main-port holds, every kind selected, and
    ldq_axis_tready held low for a few cycles at word 0 of a pair and inside a pair, released from the
    cycle in which a pair is taken on the main port to 5 cycles after it, when the writer stores it."""
    crossings = 900
    lengths_rng = seeded(run_seed(), 513)
    lengths = {ordinal: lengths_rng.randint(22, 48) for ordinal in range(200)}
    cfg = Setup(orbit_length=ORBIT, latency=60, zs_mode=1, rin_timeout=255, ldq=dict(EVERY_KIND),
                ldq_sink=(SINK_READY, 0))

    def commands(plan, rng):
        for index in poisson_crossings(rng, 76, crossings - 80, mean=20):
            plan.add(index, L1A)

    # the main port held for 40 crossings in every 100, so that the fragments queued meanwhile leave back
    # to back on both ports
    run = await traffic_run(dut, cfg, salt=512, crossings=crossings, commands=commands, stall=10,
                            source=LengthSource(lengths), marks=False)
    steps = []
    for start in range(100, crossings - 100, 100):
        steps += [(run.plan.cycle(start), SINK_HOLD, 0), (run.plan.cycle(start + 40), SINK_RANDOM, 10)]
    start_sink_schedule(run, steps)
    port = LocalPort(run, run.plan.cycle(crossings - 40))
    cocotb.start_soon(port.pair_stalls(run.rng))
    await run.finish()
    failures = run.failures + await check_counters(run)

    segment = run.local.final
    copied = [len(segment.choices[i].fragment.beats) for i in segment.arrived]
    odd_even = sum(1 for a, b in zip(copied, copied[1:]) if a % 2 != b % 2)
    odd = sum(1 for n in copied if n % 2)
    boundary = [h for h in port.holds if h["boundary"]]
    inside = [h for h in port.holds if not h["boundary"]]
    paired = {d: sum(1 for h in port.holds if h.get("paired") and h["delay"] == d) for d in range(WRITE_BOUND + 2)}
    run.log.info("%d holds at word 0 of a pair, %d inside a pair; released after a main pair by delay %s; "
                 "%d copies, %d of odd length, %d odd-even neighbours", len(boundary), len(inside), paired,
                 len(copied), odd, odd_even)
    report(run, failures)
    assert len(boundary) >= 40 and len(inside) >= 40, (len(boundary), len(inside))
    assert all(count >= 5 for count in paired.values()), paired
    assert odd >= 10 and odd_even >= 10, (odd, odd_even)
