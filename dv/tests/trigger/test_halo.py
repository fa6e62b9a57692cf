import cocotb

from gt_model.config import DirectConfig, TriggerConfig
from gt_model.halo import PORTS, HaloInputs, out_offset, score_out_words
from gt_model.regs import REGS
from gt_model.settings import RegisterTimeline
from gt_model.stimulus import LinkSetup, PulseSource
from gt_model.timing import BC0, CYCLES_PER_XING
from halo_bench import (HaloScript, compare_halo_registers, read_halo_registers, read_log, register_writes,
                        write_lookups)
from scenarios import run_seed, seeded
from traffic import configure, finish, start_traffic
from trigger_env import TriggerEnv

ORBIT = 128
DEADLINE = 6
# the south-east port is at the detector's edge
ENABLE = 0xFF & ~(1 << PORTS.index("se"))
EDGE_LINKS = (0, 7, 24, 31, 3, 12, 20, 27)


def edge_config():
    return TriggerConfig(
        orbit_len=ORBIT,
        bx_offset=2,
        taps=(0, 1, 2, 1, 0, 0),
        srp_low=(300,) * 32,
        srp_high=(2000,) * 32,
    )


def script_for(count, rng):
    """On-time words everywhere, then each fault once, as (entry, port, what)."""
    script = HaloScript(count, rng, lateness=(1, 7), edge_rate=0.3)
    last = CYCLES_PER_XING * DEADLINE
    planned = []

    def fault(entry, port, what, **changes):
        if changes:
            script.set(entry, port, what, **changes)
        planned.append((entry, port, what))

    fault(140, "n", "late", lateness=last + 3)
    fault(141, "ne", "at the lookup cycle", lateness=last)
    fault(142, "nw", "the cycle before the lookup", lateness=last - 1)
    script.drop(150, "e")
    fault(150, "e", "dropped")
    fault(160, "s", "stamped one bunch ahead", stamp_offset=1)
    fault(170, "sw", "stamped past the orbit length", stamp_offset=ORBIT)
    # a disabled port counts nothing, whatever it is sent
    fault(180, "se", "late on a disabled port", lateness=last + 9)
    script.drop(181, "se")
    # a port that falls silent for 40 crossings and then comes back
    for entry in range(200, 240):
        script.drop(entry, "w")
    planned += [(entry, "w", "silent") for entry in range(200, 240)]
    # words of other crossings never land on the cycles of the faults
    taken = {}
    for entry, port, _ in planned:
        action = script.get(entry, port)
        if action.send:
            taken.setdefault(port, set()).add(CYCLES_PER_XING * entry + action.lateness)
    for entry in range(count):
        for port, cycles in taken.items():
            action = script.get(entry, port)
            if (entry, port) in {(e, p) for e, p, _ in planned} or not action.send:
                continue
            if CYCLES_PER_XING * entry + action.lateness in cycles:
                script.set(entry, port, lateness=1 if action.lateness > 1 else 2)
    return script, planned


@cocotb.test(timeout_time=60, timeout_unit="us")
async def halo_ports(dut):
    """Neighbour words on every port with late, dropped, wrongly stamped and silent ones; the out
    words, the missing-halo counters, the sticky status and the interrupt bit scored."""
    seed = run_seed()
    rng = seeded(seed, 21)
    env = TriggerEnv(dut)
    await env.reset()
    links = [LinkSetup(0, rng.randint(0, 7)) for _ in range(32)]
    await configure(env, edge_config(), DirectConfig(halo_deadline=DEADLINE, halo_enable=ENABLE))
    crossings = 3 * ORBIT

    # bad frames on edge links put their towers in error, which sets their out bits
    def mutate(link, index, words, valid):
        if link in EDGE_LINKS and index % 37 == EDGE_LINKS.index(link) + 5:
            words[7] ^= 0x1
        return None

    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=crossings, links=links,
                                  source=PulseSource(seed, occupancy=0.12, amplitude=(100, 3000)), mutate=mutate)
    script, planned = script_for(len(traffic.captures), rng)
    await env.load_halo(script)

    # status cleared in mid-run, then everything read again at the end
    await env.until(traffic.first + CYCLES_PER_XING * 190)
    reads = await read_halo_registers(env)
    for name, fields in (("HALO_MISSING", dict(VALUE=0xFF)), ("IRQ_STATUS", dict(HALO_MISSING=1)),
                         ("CMD", dict(COUNTER_CLEAR=1))):
        await env.write(REGS.address(name), REGS[name].encode(**fields))
    reads += await read_halo_registers(env)
    await env.until(traffic.end - 40 * CYCLES_PER_XING)
    reads += await read_halo_registers(env)
    model = await finish(env, traffic, dut._log)
    await env.load_halo(None)

    # halo lookups from the words that the neighbour model sent
    out_words, sent, unknown = read_log()
    out_words = [w for w in out_words if w[0] >= traffic.first]
    sent = [w for w in sent if w.cycle >= traffic.first]
    failures = [text for cycle, text in unknown if cycle is None or cycle >= traffic.first]
    frames = [f for f in model.frames if f.capture >= traffic.first]
    offset, problems = out_offset(frames, out_words, last=traffic.end - 64)
    failures += problems
    assert offset is not None, f"out words not found: {problems[:3]}"
    failures += score_out_words(frames, out_words, offset, last=traffic.end - 64)
    bc0 = [c.start for c in model.crossings if c.commands & BC0]
    writes = [a for a in env.apb_log if a.write and not a.error]
    registers = RegisterTimeline(writes, bc0, env.resets)

    def srp_cfg(cycle):
        return (registers.field("SRP_CFG", "HALO_DEADLINE", cycle), registers.field("SRP_CFG", "HALO_ENABLE", cycle))

    halo = HaloInputs(frames, sent, offset, srp_cfg, env.resets, register_writes(env.apb_log),
                      end=traffic.end).run()
    write_lookups(halo)
    failures += compare_halo_registers(halo, reads)

    # the faults as the halo model finds them
    lookups = {result.capture: result for result in halo.lookups}
    states = {}
    for entry, port, what in planned:
        result = lookups.get(traffic.captures[entry].cycle)
        state = "none" if result is None else "missing" if port in result.missing_ports else \
            "on time" if port in result.on_time else "disabled"
        states.setdefault((what, state), []).append(entry)
    dut._log.info("out words %d cycles after the capture; faults: %s", offset,
                  {f"{what}: {state}": len(entries) for (what, state), entries in states.items()})
    counts = {name: halo.count(port, traffic.end) for port, name in enumerate(PORTS)}
    dut._log.info("missing halos after the counter clear (model): %s", counts)
    for text in failures[:20]:
        dut._log.error("  %s", text)

    assert set(states) == {
        ("late", "missing"), ("at the lookup cycle", "missing"), ("the cycle before the lookup", "on time"),
        ("dropped", "missing"), ("stamped one bunch ahead", "missing"), ("stamped past the orbit length", "missing"),
        ("late on a disabled port", "disabled"), ("silent", "missing"),
    }, f"faults not as planned: {states}"
    assert counts["se"] == 0 and counts["w"] >= 40
    assert any(frame.halo[name] for frame in frames for name in PORTS), "no out bit was ever set"
    assert not traffic.failures, f"{len(traffic.failures)} mismatches, first: {traffic.failures[0]}"
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
