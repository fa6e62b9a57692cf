import cocotb

from bench import Bench
from structs import BUSY, EMPTY, FLUSHED, LOST, NORMAL, WARNING


@cocotb.test(timeout_time=360, timeout_unit="us")
async def normal_flow(dut):
    """Random L1As with busy spells, random pops and slow releases that time out."""
    bench = Bench(dut, seed=11, latency=20, timeout=12)
    xing = 30
    while xing < 330:
        bench.commands[xing] = {"l1a"}
        xing += bench.rng.randint(3, 12)
    for xing in range(120, 150):
        bench.throttle[xing] = BUSY
    for xing in range(200, 230):
        bench.throttle[xing] = WARNING
    bench.commands[250] = {"l1a", "ecr"}
    await bench.start()
    await bench.run(340)
    await bench.drain()
    types = [kind for kind, _ in bench.popped]
    assert types.count(NORMAL) > 20 and types.count(EMPTY) > 2, types
    assert bench.bcasts == types.count(NORMAL)
    assert bench.timeouts > 3, bench.timeouts
    assert bench.counts["stale"] == 0


async def short_timeout(dut, field, seed):
    bench = Bench(dut, seed=seed, latency=20, timeout=field)
    xing = 30
    while xing < 200:
        bench.commands[xing] = {"l1a"}
        xing += bench.rng.randint(3, 8)
    await bench.start()
    await bench.run(210)
    await bench.drain()
    types = [kind for kind, _ in bench.popped]
    assert bench.bcasts == types.count(NORMAL)
    assert bench.timeouts > 3, bench.timeouts


@cocotb.test(timeout_time=360, timeout_unit="us")
async def timeout_zero_acts_as_two(dut):
    """A time-out field of 0 closes slots two crossings after their L1A."""
    await short_timeout(dut, 0, 21)


@cocotb.test(timeout_time=360, timeout_unit="us")
async def timeout_one_acts_as_two(dut):
    """A time-out field of 1 closes slots two crossings after their L1A."""
    await short_timeout(dut, 1, 22)


@cocotb.test(timeout_time=360, timeout_unit="us")
async def stale_and_ecc(dut):
    """Unwritten rows, injected single and double errors in all three parts and a wrong stamp after the wrap."""
    bench = Bench(dut, seed=12, latency=30, timeout=40)
    bench.commands[5] = {"l1a"}
    bench.injects[40] = dict(target=1, bit_a=5, bit_b=5)
    bench.commands[67] = {"l1a"}
    bench.injects[50] = dict(target=1, bit_a=9, bit_b=60)
    bench.commands[77] = {"l1a"}
    bench.injects[60] = dict(target=2, bit_a=33, bit_b=33)
    bench.commands[85] = {"l1a"}
    bench.injects[70] = dict(target=2, bit_a=0, bit_b=71)
    bench.commands[95] = {"l1a"}
    bench.injects[80] = dict(target=1, bit_a=70, bit_b=70)
    bench.commands[107] = {"l1a"}
    # the candidates of crossing 86 or 87 take the next injection, so both are read
    bench.injects[90] = dict(target=5, bit_a=7, bit_b=7)
    bench.commands[116] = {"l1a"}
    bench.commands[117] = {"l1a"}
    bench.injects[100] = dict(target=5, bit_a=3, bit_b=50)
    bench.commands[126] = {"l1a"}
    bench.commands[127] = {"l1a"}
    bench.skip |= {1030, 1040}
    bench.commands[1060] = {"l1a"}
    bench.commands[1070] = {"l1a"}
    bench.commands[1080] = {"l1a"}
    await bench.start()
    await bench.run(1100)
    await bench.drain()
    assert bench.counts == dict(single=4, double=3, stale=9, empty=0, lost=0, tcd_lost=0, merge=0), \
        bench.counts


@cocotb.test(timeout_time=360, timeout_unit="us")
async def candidate_codeword_select(dut):
    """Random sums in the candidate part, and injections into each codeword select: word 1 and
    word 2 of the candidate part, word 3 that flips nothing, and a primitive part that keeps word 0."""
    bench = Bench(dut, seed=19, latency=30, timeout=40)
    bench.met_sums = True
    # the candidates of the third or fourth crossing before an injection take it, so both are read
    injects = {
        40: dict(target=5, word=1, bit_a=7, bit_b=7),
        50: dict(target=5, word=2, bit_a=3, bit_b=50),
        60: dict(target=5, word=2, bit_a=70, bit_b=70),
        70: dict(target=5, word=2, bit_a=20, bit_b=20),
        80: dict(target=5, word=3, bit_a=1, bit_b=2),
        90: dict(target=1, word=2, bit_a=5, bit_b=5),
    }
    bench.injects.update(injects)
    for xing in injects:
        for read in (xing - 4, xing - 3):
            bench.commands[read + bench.latency] = {"l1a"}
    for xing in range(30, 140, 7):
        bench.commands.setdefault(xing, {"l1a"})
    await bench.start()
    await bench.run(150)
    await bench.drain()
    assert bench.counts["single"] == 4 and bench.counts["double"] == 1, bench.counts
    assert bench.counts["stale"] == 0, bench.counts


@cocotb.test(timeout_time=360, timeout_unit="us")
async def lost_resync_ecr(dut):
    """FIFO overflow, deferred ECR, resync with an L1A and flushed runs from two resyncs."""
    bench = Bench(dut, seed=13, latency=20, timeout=200)
    bench.release_slow = 0.0
    for xing in range(30, 111):
        bench.commands[xing] = {"l1a"}
    bench.commands[100] = {"l1a", "ecr"}
    bench.commands[120] = {"l1a", "resync"}
    bench.commands[125] = {"l1a"}
    bench.commands[128] = {"ecr"}
    bench.commands[130] = {"l1a"}
    for xing in (170, 173, 176, 180, 183, 195, 205):
        bench.commands[xing] = {"l1a"}
    bench.commands[178] = {"ecr"}
    bench.commands[190] = {"l1a", "resync"}
    bench.commands[200] = {"resync"}
    await bench.start()
    bench.pop_chance = 0.0
    await bench.run(140)
    bench.pop_chance = 1.0
    # a descriptor is shown again two cycles after the pop of the one before
    await bench.run(30)
    assert not bench.expected
    bench.pop_chance = 0.0
    await bench.run(60)
    await bench.drain()
    first = bench.popped[:81]
    assert first == [(FLUSHED, number) for number in range(81)], first
    assert bench.popped[81:84] == [(NORMAL, 0), (NORMAL, 1), (NORMAL, 0)], bench.popped[81:84]
    tail = bench.popped[84:]
    assert tail == [(FLUSHED, n) for n in (1, 2, 3, 0, 1, 0, 1)] + [(NORMAL, 0)], tail
    assert bench.counts["lost"] == 17 and bench.counts["tcd_lost"] == 17
    assert LOST not in [kind for kind, _ in bench.popped]


@cocotb.test(timeout_time=360, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset with events, slots and lost runs pending, then a clean run from the first cycle."""
    bench = Bench(dut, seed=14, latency=20, timeout=12)
    for xing in range(20, 110):
        bench.commands[xing] = {"l1a"}
    await bench.start()
    bench.pop_chance = 0.0
    await bench.run(100)
    assert bench.counts["lost"] > 0 and bench.expected

    bench = Bench(dut, seed=15, latency=12, timeout=12)
    xing = 0
    while xing < 150:
        bench.commands[xing] = {"l1a"}
        xing += bench.rng.randint(1, 6)
    await bench.start(clock=False, settle=0)
    await bench.run(160)
    await bench.drain()
    assert bench.popped[0] == (NORMAL, 0), bench.popped[0]
    assert bench.counts["stale"] >= 2


@cocotb.test(timeout_time=360, timeout_unit="us")
async def run_queue_overflow(dut):
    """More ECR segments than runs: one descriptor per L1A in order, own numbers kept."""
    bench = Bench(dut, seed=16, latency=20, timeout=200)
    bench.release_slow = 0.0
    for base in (30, 90):
        for xing in (0, 4, 8, 12, 16, 18, 22):
            bench.commands[base + xing] = {"l1a"}
        for xing in (2, 6, 10, 14, 20):
            bench.commands[base + xing] = {"ecr"}
    bench.commands[120] = {"l1a", "resync"}
    bench.commands[124] = {"l1a"}
    await bench.start()
    bench.pop_chance = 0.0
    await bench.run(60)
    bench.pop_chance = 1.0
    await bench.run(20)
    bench.pop_chance = 0.0
    await bench.run(50)
    await bench.drain()
    numbers = [0, 0, 0, 0, 0, 1, 0]
    assert bench.popped[:7] == [(NORMAL, number) for number in numbers], bench.popped
    assert [kind for kind, _ in bench.popped[7:14]] == [FLUSHED] * 7, bench.popped
    assert bench.popped[14:] == [(NORMAL, 0), (NORMAL, 1)], bench.popped


@cocotb.test(timeout_time=360, timeout_unit="us")
async def run_queue_limit_merges_flushed(dut):
    """Resyncs with the output held fill the run queue, then merges mark every fragment they touch."""
    bench = Bench(dut, seed=17, latency=20, timeout=200)
    bench.release_slow = 0.0
    bench.commands[30] = {"l1a"}
    for pair in range(1, 21):
        bench.commands[30 + 4 * pair] = {"l1a", "resync"}
        bench.commands[32 + 4 * pair] = {"l1a"}
    await bench.start()
    bench.pop_chance = 0.0
    await bench.run(130)
    assert len(bench.runs) == 16 and bench.full_cycles > 8 * 35, (len(bench.runs), bench.full_cycles)
    assert bench.counts["merge"] == 5, bench.counts
    await bench.drain()
    assert bench.seen["merge"] == 5

    # the first L1A and five pairs merged into one marked run of eleven, numbered on
    numbers = [number for _, number in bench.popped]
    assert [kind for kind, _ in bench.popped] == [FLUSHED] * 39 + [NORMAL] * 2, bench.popped
    assert numbers[:11] == list(range(11)), numbers
    assert bench.marked == [1] * 11 + [0] * 30, bench.marked
    assert numbers[11:] == [0, 1] * 15, numbers


@cocotb.test(timeout_time=360, timeout_unit="us")
async def run_queue_limit_joins_newest(dut):
    """ECRs with the output held fill the run queue, and a lost L1A joining the newest run is marked."""
    bench = Bench(dut, seed=18, latency=20, timeout=200)
    bench.release_slow = 0.0
    for xing in range(30, 46):
        bench.commands[xing] = {"l1a", "ecr"}
    for xing in range(46, 94):
        bench.commands[xing] = {"l1a"}
    bench.commands[94] = {"l1a", "ecr"}
    bench.commands[95] = {"l1a"}
    bench.commands[96] = {"l1a", "ecr"}
    await bench.start()
    bench.pop_chance = 0.0
    await bench.run(100)
    assert len(bench.runs) == 16 and bench.runs[-1]["renumbered"], bench.runs[-2:]
    assert bench.counts["merge"] == 1 and bench.counts["lost"] == 3, bench.counts
    await bench.drain()

    # the lost fragments continue the numbers of the joined run, not their own 0, 1 and 2
    kinds = [kind for kind, _ in bench.popped]
    assert kinds.count(LOST) == 3 and kinds[-3:] == [LOST] * 3, kinds
    assert [number for _, number in bench.popped[-3:]] == [49, 50, 51], bench.popped[-4:]
    assert bench.marked == [0] * 15 + [1] * 52, bench.marked


@cocotb.test(timeout_time=360, timeout_unit="us")
async def calibration_events(dut):
    """Marked L1As: normal and empty calibration events, a resync in the calibration crossing,
    a mark without L1A and physics L1As around them."""
    bench = Bench(dut, seed=21, latency=20, timeout=12)
    bench.cal_zs_mode = 0
    for xing in range(30, 200, 5):
        bench.commands[xing] = {"l1a"}
    marks = {40: (0, 0, 0x123), 55: (1, 7, 0xFFF), 80: (2, 255, 0x800), 120: (7, 1, 0x001),
             150: (3, 2, 0x456)}
    bench.cal_marks.update(marks)
    # a calibration crossing without an L1A gives no outcome
    del bench.commands[170]
    bench.cal_marks[170] = (4, 4, 0x777)
    for xing in range(118, 124):
        bench.throttle[xing] = BUSY
    bench.commands[150] = {"l1a", "resync"}
    await bench.start()
    await bench.run(220)
    await bench.drain()
    marked = [e for e in bench.popped_entries if "cal" in e]
    assert [e["xing"] for e in marked] == sorted(marks), marked
    assert [e["type"] for e in marked] == [NORMAL, NORMAL, NORMAL, EMPTY, NORMAL], marked
    assert marked[3]["cal"] == dict(calibration=1, step=7, pulse=1, amplitude=0x001)
    assert next(e for e in marked if e["xing"] == 150)["number"] == 0
    assert bench.outcomes == [False, False, False, True, False], bench.outcomes
    assert bench.cal_bcasts == 4, bench.cal_bcasts
