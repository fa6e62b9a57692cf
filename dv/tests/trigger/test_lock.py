import cocotb

from gt_model.config import DirectConfig, TriggerConfig
from gt_model.crc import crc16_words
from gt_model.regs import REGS
from gt_model.stimulus import LinkSetup, PulseSource, random_links
from gt_model.trigger import TriggerModel
from lane_latency import check_latency
from scenarios import run_seed, seeded
from traffic import (READ_WINDOW, access_start, configure, counter_summary, finish, link_counters,
                     read_before_end, start_traffic)
from trigger_env import TriggerEnv

ORBIT = 64


def plain_config(links, orbit_length=ORBIT):
    latest = max(link.lag for link in links)
    return TriggerConfig(
        orbit_len=orbit_length,
        bx_offset=latest + 2,
        delays=tuple(latest - link.lag for link in links),
        taps=(0, 1, 2, 1, 0, 0),
        srp_low=(300,) * 32,
        srp_high=(2000,) * 32,
    )


def link_flags(model, link):
    return {frame.index: frame.aligned.links[link].flag for frame in model.frames}


def records(model, link):
    return {frame.index: frame.aligned.links[link] for frame in model.frames}


async def pulse_run(env, links, source_seed, reads, **options):
    """Two orbits of pulses, the given registers read before the end and the lanes scored."""
    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=2 * ORBIT, links=links,
                                  source=PulseSource(source_seed, occupancy=0.1, amplitude=(100, 3000)),
                                  **options)
    values = await read_before_end(env, traffic, reads)
    model = await finish(env, traffic, env.log)
    traffic.failures += check_latency(env, traffic, model, env.log)
    return traffic, model, values


def check_run(log, traffic, expected_counters=64):
    """No mismatch, and every read was scored against the model, the counters of all 32 links among them."""
    assert not traffic.failures, traffic.failures[0]
    counters, exact = counter_summary(traffic)
    log.info("%d register reads scored, %d of them link counters (%d against a single model value)",
             len(traffic.reads_scored), counters, exact)
    assert not traffic.reads_unscored, f"{len(traffic.reads_unscored)} reads without a model value"
    assert counters == expected_counters, f"{counters} link counter reads scored"


def clean_copy(stimulus, links_and_cycles):
    """The same stimulus with the given link words restored."""
    copy = type(stimulus)(stimulus.start, stimulus.end, strobes=stimulus.strobes,
                          resets=stimulus.resets, apb=stimulus.apb)
    copy.link_words = [dict(words) for words in stimulus.link_words]
    for link, cycle, word in links_and_cycles:
        copy.link_words[link][cycle] = word
    return copy


@cocotb.test(timeout_time=20, timeout_unit="us")
async def lock_from_power_up(dut):
    rng = seeded(run_seed(), 11)
    env = TriggerEnv(dut)
    await env.reset()
    before = await env.read_reg("LRX_LOCKED")
    idle = await env.read_reg("STATUS")
    links = [LinkSetup(0, rng.randint(0, 7)) for _ in range(32)]
    await configure(env, plain_config(links))
    traffic, model, values = await pulse_run(env, links, 1, [REGS.address("LRX_LOCKED")] + link_counters(),
                                             lead=0)
    locked = values[0]

    first_good = {link: min(i for i, r in records(model, link).items() if not r.flag) for link in range(32)}
    dut._log.info("first clean aligned crossing per link: %s", sorted(set(first_good.values())))
    assert before == 0, f"LRX_LOCKED {before:#x} before any frame"
    assert idle == 0, f"STATUS {idle:#x} before the first strobe"
    assert locked == 0xFFFFFFFF, f"LRX_LOCKED {locked:#x}"
    assert set(first_good.values()) == {2}, "locks on the third good frame"
    check_run(dut._log, traffic)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def single_bad_frame(dut):
    """A CRC error, a bad marker and a bunch mismatch each cost only their own crossing."""
    rng = seeded(run_seed(), 12)
    env = TriggerEnv(dut)
    await env.reset()
    links = random_links(rng)
    await configure(env, plain_config(links), DirectConfig(unlock_count=1 + rng.randint(1, 14)))
    targets = {"crc": (rng.randrange(32), 40), "marker": (rng.randrange(32), 52), "bunch": (rng.randrange(32), 61)}
    targets["marker"] = ((targets["crc"][0] + 1 + rng.randrange(31)) % 32, 52)
    originals = []

    def mutate(link, index, words, valid):
        if (link, index) == targets["crc"]:
            originals.append((link, index, list(words)))
            words[1 + rng.randrange(5)] ^= 1 << rng.randrange(14)
        elif (link, index) == targets["marker"]:
            originals.append((link, index, list(words)))
            words[0] ^= 0x01000000
        elif (link, index) == targets["bunch"]:
            originals.append((link, index, list(words)))
            words[0] ^= 0x5
            words[7] = crc16_words(words[:7])

    traffic, model, values = await pulse_run(env, links, 2, link_counters() + [REGS.address("LRX_LOCKED")],
                                             mutate=mutate)
    locked = values[-1]

    restore = []
    for link, index, words in originals:
        first_word = traffic.placed[(link, index)] - 7
        restore += [(link, first_word + k, words[k]) for k in range(8)]
    clean = TriggerModel().run(clean_copy(traffic.stimulus, restore))
    for name, (link, index) in targets.items():
        aligned = index + (max(l.lag for l in links) - links[link].lag)
        bad = records(model, link)
        good = records(clean, link)
        differ = [i for i in bad if bad[i] != good.get(i)]
        dut._log.info("%s on link %d at capture %d: aligned crossings %s differ", name, link, index, differ)
        assert differ == [aligned], f"{name}: crossings {differ} differ from a clean run"
        if name == "bunch":
            assert bad[aligned].mismatch and bad[aligned].strips == good[aligned].strips
        else:
            assert bad[aligned].strips == (0,) * 5
    assert model.bad_frames[targets["crc"][0]] == 1 and model.lock_losses == [0] * 32
    assert locked == 0xFFFFFFFF
    check_run(dut._log, traffic)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def word_slip_relock(dut):
    """A lost word moves the frame position, and the lock follows on the third clean frame."""
    rng = seeded(run_seed(), 13)
    env = TriggerEnv(dut)
    await env.reset()
    links = random_links(rng)
    slipped = rng.sample(range(1, 32), 3)
    await configure(env, plain_config(links), DirectConfig(unlock_count=15))
    slip_at = {link: 30 + 9 * n for n, link in enumerate(slipped)}

    def mutate(link, index, words, valid):
        if slip_at.get(link) == index:
            valid[rng.randrange(8)] = False

    traffic, model, values = await pulse_run(env, links, 3, link_counters() + [REGS.address("LRX_LOCKED")],
                                             mutate=mutate)
    counters = {link: values[2 * link] for link in slipped}
    locked = values[-1]

    latest = max(l.lag for l in links)
    for link in slipped:
        flags = link_flags(model, link)
        start = slip_at[link] + latest - links[link].lag
        flagged = [i for i in flags if flags[i] and i > 20]
        dut._log.info("slip on link %d at aligned crossing %d: flagged crossings %s, relocked after %d",
                      link, start, flagged, len(flagged))
        assert flagged == [start, start + 1, start + 2], f"link {link} flagged {flagged}"
        assert len(flagged) <= 4
        assert counters[link] & 0xFFFF == 3 and counters[link] >> 16 == 0, f"TL_COUNT_A {counters[link]:#x}"
    assert locked == 0xFFFFFFFF and model.lock_losses == [0] * 32
    check_run(dut._log, traffic)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def unlock_and_relock(dut):
    rng = seeded(run_seed(), 14)
    env = TriggerEnv(dut)
    await env.reset()
    links = random_links(rng)
    victim, other = rng.sample(range(32), 2)
    await configure(env, plain_config(links), DirectConfig(unlock_count=2))

    def mutate(link, index, words, valid):
        if link == victim and index in (30, 31):
            words[7] ^= 0x100
        if link == other and index == 70:
            words[3] ^= 0x2

    # a third orbit leaves room to read every counter before and after the clear
    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=3 * ORBIT, links=links,
                                  source=PulseSource(4, occupancy=0.1, amplitude=(100, 3000)), mutate=mutate)
    await env.until(traffic.first + 8 * 50)
    await env.read_reg("LRX_LOCK_LOST")
    await env.read_reg("IRQ_STATUS")
    await env.read_reg("TL_COUNT_A", victim)
    await env.write(0x0048, 1 << victim)
    await env.read_reg("LRX_LOCK_LOST")
    # unlock count 0 acts as 1
    await env.write(0x0040, 0)
    counters = link_counters()
    await env.until(access_start(traffic, 2 * len(counters) + 3, idle=READ_WINDOW))
    for address in counters:
        await env.read(address)
    await env.read_reg("LRX_LOCK_LOST")
    await env.read_reg("LRX_LOCKED")
    clear = await env.write(REGS.address("CMD"), REGS["CMD"].encode(COUNTER_CLEAR=1))
    # reads from here on have only cleared values in their window
    await env.until(clear.cycle + READ_WINDOW)
    after_clear = [(await env.read(address)).read_data for address in counters]
    cleared = [after_clear[2 * link] for link in (victim, other)]
    model = await finish(env, traffic, dut._log)
    traffic.failures += check_latency(env, traffic, model, dut._log)

    flags = link_flags(model, victim)
    latest = max(l.lag for l in links)
    start = 30 + latest - links[victim].lag
    flagged = [i for i in flags if flags[i] and i > 20]
    dut._log.info("victim link %d flagged %s", victim, flagged)
    assert flagged == list(range(start, start + 4)), "unlock on the second bad frame, relock on the third good"
    assert model.links[victim].lock_losses == 1 and model.links[other].lock_losses == 1
    assert cleared == [0, 0], "CMD.COUNTER_CLEAR"
    check_run(dut._log, traffic, expected_counters=1 + 2 * len(counters))
