import cocotb

from gt_model.config import DirectConfig
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.stimulus import PulseSource, random_links
from lane_latency import check_latency, frame_starts
from scenarios import run_seed, random_config, seeded
from traffic import configure, counter_summary, finish, link_counters, read_before_end, start_traffic
from trigger_env import TriggerEnv

LATENCY = 32


def measured_latencies(observed, model, last_words):
    """Cycles from the last input word of a crossing to the first lane word of its output frame."""
    starts = frame_starts(observed)
    frames = {frame.index: frame for frame in model.frames}
    figures = {}
    for index, last_word in last_words.items():
        if index not in frames:
            continue
        for start in (s for s in starts if last_word < s < last_word + 200):
            lanes = [[int(observed[start + w][k + 1], 16) for w in range(8)] for k in range(3)]
            if lanes == frames[index].lanes:
                figures[index] = start - last_word
                break
    return figures


@cocotb.test(timeout_time=50, timeout_unit="us")
async def random_traffic(dut):
    """Pulses on all 32 links with random word phases and lags, scored on every crossing."""
    seed = run_seed()
    rng = seeded(seed, 1)
    orbit_length = rng.choice([64, 100, 128, 160])
    crossings = 3 * orbit_length
    env = TriggerEnv(dut)
    await env.reset()

    links = random_links(rng, max_lag=(3, 15, 7)[seed % 3])
    capture_phase = (1, 5, 7, 2, 0)[seed % 5]
    config = random_config(rng, orbit_length, links, capture_phase=capture_phase)
    await configure(env, config, DirectConfig(unlock_count=rng.randint(1, 15)))
    source = PulseSource(seed, occupancy=0.08, amplitude=(30, 6000))

    # idle cycles inside frames on a few links; the last one takes its link past the capture
    idles = {}
    for link in rng.sample(range(1, 32), 3):
        steps = max(links[link].phase, 1)
        idles[link] = [(orbit_length // 2 + 20 * n, rng.randint(1, 7)) for n in range(steps)]
    idlest = max(idles, key=lambda link: len(idles[link]))
    idles[idlest].append((orbit_length + 10, rng.randint(1, 7)))
    traffic = await start_traffic(env, orbit_length=orbit_length, crossings=crossings, links=links,
                                  source=source, idles=idles)

    status = [REGS.address(name) for name in ("STATUS", "LRX_LOCKED", "OOS_CAUSE", "IRQ_STATUS", "BUNCH", "ORBIT")]
    await read_before_end(env, traffic, status + link_counters() + [ACTIVE_OFFSET + REGS.address("TPG_TAP", 2)])
    model = await finish(env, traffic, dut._log)
    counters, exact = counter_summary(traffic)

    # reference link 0 has delay 0 and its record completes in the capture cycle
    last_words = {
        index: traffic.placed[(0, index)]
        for index, capture in enumerate(traffic.captures)
        if capture.cycle + 40 < traffic.end
    }
    figures = measured_latencies(env.lanes(), model, last_words)
    values = sorted(set(figures.values()))
    dut._log.info("orbit %d, capture phase %d, %d crossings, latency %s cycles on %d crossings, "
                  "halo offset %s", orbit_length, capture_phase, crossings, values, len(figures),
                  sorted(traffic.halo_offsets))
    dut._log.info("%d register reads scored, %d of them link counters (%d against a single model value)",
                  len(traffic.reads_scored), counters, exact)
    with open("latency.txt", "w") as handle:
        handle.write(f"latency {values} cycles measured on {len(figures)} crossings\n")
    lane_failures = check_latency(env, traffic, model, dut._log)
    assert traffic.checked >= crossings - 8, f"only {traffic.checked} frames compared"
    assert not traffic.failures, f"{len(traffic.failures)} mismatches, first: {traffic.failures[0]}"
    assert values == [LATENCY], f"latency {values}"
    assert not lane_failures, lane_failures
    assert len(figures) >= crossings - 8, f"latency measured on {len(figures)} crossings"
    assert len(model.frames) >= crossings - 4
    assert not traffic.reads_unscored, f"{len(traffic.reads_unscored)} reads without a model value"
    assert counters == 64, f"{counters} link counter reads scored"
