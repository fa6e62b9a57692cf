import cocotb

from bxa_bench import BC0, LINKS, STRIPS, Bench, split

OCCUPIED = (0, 50, 0, 0, 0)
QUIET = (3, 0, 0, 0, 0)


def occupied(record, level):
    unlocked, error, _, strips = record
    return not (unlocked or error) and any(strip > level for strip in strips)


def masked(entry, length):
    """HIST_MASK as active in the capture's cycle."""
    cfg = entry["cfg"]
    return bool(cfg["mask_enable"]) and (entry["bunch"] - cfg["mask_start"]) % length < cfg["mask_length"]


def histogram_model(bench, command_cycle):
    """Phases by the specification, with a pass beginning at window index 0."""
    start = next(e for e in bench.log
                 if e["n"] >= command_cycle and e["begins"] and e["strobe"] and e["cmd"] & BC0)
    cfg = start["cfg"]
    length = min(max(cfg["orbit_len"], 64), 4096)
    width = min(256, length)
    window_start = cfg["window_start"] % length
    orbits = cfg["orbits"] or 1
    counts = {}
    run = [0] * LINKS
    found = [None] * LINKS
    end = None
    for entry in bench.expected_captures():
        if entry["n"] < start["n"]:
            continue
        end = entry["n"]
        index = (entry["bunch"] - window_start) % length
        run_pass = entry["orbit"] - start["orbit"] - (entry["bunch"] < window_start)
        if run_pass >= orbits or (run_pass == orbits - 1 and index >= width):
            break
        if run_pass < 0 or index >= width:
            continue
        occupancy = [occupied(r, cfg["occupancy_level"]) for r in entry["records"]]
        if masked(entry, length):
            occupancy = [False] * LINKS
        if run_pass == 0:
            counts[index] = [int(o) for o in occupancy]
        else:
            counts[index] = [min(255, c + o) for c, o in zip(counts[index], occupancy)]
        if run_pass == orbits - 1:
            for link in range(LINKS):
                if counts[index][link] <= cfg["near_empty"]:
                    run[link] += 1
                else:
                    if found[link] is None and run[link] >= cfg["gap_len"]:
                        found[link] = index
                    run[link] = 0
            if index == width - 1:
                break
    return start, found, end


def run_position(bench, command, entry):
    """Pass and window index of a capture in the run that a command starts, None before it."""
    start = next((e for e in bench.log
                  if e["n"] >= command and e["begins"] and e["strobe"] and e["cmd"] & BC0), None)
    if start is None or entry["n"] < start["n"]:
        return None
    cfg = start["cfg"]
    length = min(max(cfg["orbit_len"], 64), 4096)
    window_start = cfg["window_start"] % length
    run_pass = entry["orbit"] - start["orbit"] - (entry["bunch"] < window_start)
    return run_pass, (entry["bunch"] - window_start) % length


async def histogram_run(bench, orbit_len, window_start, orbits, gap_start, gap_length, late,
                        gap_len=4, near_empty=0, auto_align=1, no_gap=(), pulses=(), mask=None,
                        restart=None):
    """pulses: record bunches occupied on every link even inside the gap. mask: HIST_MASK
    (enable, start, length) in the capture cycles, with random values in every other cycle.
    restart: a second command in the last pass of the run, given as ("index", i) for the cycle
    after the capture of window index i or ("end", k) for k cycles after the capture that ends
    the run. The run is then abandoned, and the results are those of the run that the second
    command starts."""
    rng = bench.rng
    bench.cfg.update(orbit_len=orbit_len, window_start=window_start, orbits=orbits, gap_len=gap_len,
                     near_empty=near_empty, auto_align=auto_align)
    length = bench.orbit_length()
    complete = (bench.cfg["capture_phase"] - 1) % 8
    command = first_command = restart_at = None
    write = applied_seen = None
    busy_ok = True
    results_kept = True
    width = min(256, length)
    n = 0
    while True:
        strobe = cmd = 0
        phase = bench.next_phase(0, 0)
        if phase in (None, 0):
            strobe, cmd = bench.placed_strobe()
        phase = bench.next_phase(strobe, cmd)
        if mask is not None:
            if phase == bench.cfg["capture_phase"]:
                settings = mask
            else:
                settings = (rng.randrange(2), rng.randrange(4096), rng.randrange(4096))
            bench.cfg.update(zip(("mask_enable", "mask_start", "mask_length"), settings))
        if phase == complete:
            for link in range(LINKS):
                bunch = (bench.timing.bunch - late[link]) % length
                in_gap = (bunch - gap_start) % length < gap_length and link not in no_gap
                in_gap = in_gap and bunch not in pulses
                record = (0, 0, bunch, QUIET if in_gap else OCCUPIED)
                if rng.random() < 0.01:
                    record = (0, 1, 0, (0,) * STRIPS)
                bench.records[link] = record
        hist_start = int(n == 37 + length * 8 or bench.cycle_index == restart_at)
        entry = await bench.cycle(strobe, cmd, hist_start)
        if hist_start:
            command = entry["n"]
            if first_command is None:
                first_command = command
                kept = (int(bench.dut.hist_phase.value), int(bench.dut.hist_no_gap.value))
        out = entry["out"]
        if first_command is not None and entry["n"] > first_command and not out["done"]:
            busy_ok &= bool(out["busy"])
        if restart is not None and first_command is not None and not out["done"]:
            results_kept &= kept == (int(bench.dut.hist_phase.value),
                                     int(bench.dut.hist_no_gap.value))
        if restart is not None and command is not None and command == first_command \
                and entry["capture"]:
            position = run_position(bench, command, entry)
            if position is not None and position[0] == max(orbits, 1) - 1:
                if restart[0] == "index" and position[1] == restart[1]:
                    restart_at = entry["n"] + 1
                elif restart[0] == "end" and position[1] == width - 1:
                    restart_at = entry["n"] + restart[1]
        if out["delay_write"]:
            write = entry
        if write is not None and out["applied"] and applied_seen is None:
            applied_seen = entry["n"]
        if applied_seen is not None or (write is None and out["done"] and not auto_align):
            break
        n += 1
        assert n < length * 8 * (orbits + 6) * (2 if restart else 1), "histogram run did not finish"

    if restart is not None:
        assert command != first_command, "no second command"
        assert results_kept, "results of the previous run replaced before the new run ended"
        # the abandoned run ends nothing and stages nothing
        between = [e for e in bench.log if first_command < e["n"] and e["n"] <= command]
        assert not any(e["out"]["done"] or e["out"]["delay_write"] for e in between), \
            "abandoned run finished"
    start, found, end = histogram_model(bench, command)
    done_at = next(e["n"] for e in bench.log if e["n"] > command and e["out"]["done"])
    final = bench.log[-1]["out"]
    dut = bench.dut
    phases = split(int(dut.hist_phase.value), 8, LINKS)
    no_gap_bits = int(dut.hist_no_gap.value)
    out_of_range_bits = int(dut.hist_out_of_range.value)
    assert busy_ok, "busy dropped before done"
    assert not final["busy"] and final["done"]
    for link in range(LINKS):
        assert (no_gap_bits >> link) & 1 == int(found[link] is None), f"link {link} no-gap"
        assert phases[link] == (found[link] or 0), f"link {link} phase {phases[link]} != {found[link]}"
    latest = max((f for f in found if f is not None), default=0)
    expected_delays, expected_range = [], 0
    active = write["delays"] if write else bench.delays
    for link in range(LINKS):
        shift = latest - found[link] if found[link] is not None else None
        if shift is not None and shift > 15:
            expected_range |= 1 << link
        expected_delays.append(shift if shift is not None and shift <= 15 else active[link])
    assert out_of_range_bits == (expected_range if auto_align else 0), "out of range"
    if auto_align:
        assert write["n"] == done_at, "delay write and done in different cycles"
        assert write["out"]["delay"] == expected_delays, f"{write['out']['delay']} != {expected_delays}"
        # The run ends at a capture, and the next apply is the first in or after the cycle before
        # it, because the fast command reaches the timing unit a cycle ahead of the capture. With
        # BX_OFFSET 0 an apply in that cycle does not count, because the capture that ends the run
        # is then its BC0-tagged crossing. An apply more than a cycle before the write takes the
        # delays as they are written, and sets APPLIED with DONE.
        first = end - 1 if bench.cfg["bx_offset"] else end
        bc0 = next((e for e in bench.log if e["n"] >= first and e["strobe"] and e["cmd"] & BC0), None)
        assert bc0 is not None, (
            f"applied in cycle {applied_seen}, run ended in cycle {end}, delays written in cycle "
            f"{write['n']}, before any BC0 that may apply them")
        late = bc0["n"] <= write["n"] - 2
        bench.late_apply = late
        assert write["out"]["delay_apply"] == int(late), "late apply flag"
        assert applied_seen == (done_at if late else bc0["n"] + 2), (
            f"applied in cycle {applied_seen}, run ended in cycle {end}, delays written in cycle "
            f"{write['n']}, BC0 in cycle {bc0['n']}")
    return found, expected_delays, expected_range


@cocotb.test(timeout_time=100, timeout_unit="us")
async def gap_across_bc0(dut):
    """Gap at bunches 85 to 99 of a 100-crossing orbit, ending at 0 to 3 with the link skews."""
    bench = Bench(dut, 7)
    await bench.reset()
    late = [link % 4 for link in range(LINKS)]
    found, delays, out_of_range = await histogram_run(bench, 100, 80, 3, 85, 15, late)
    assert found == [20 + skew for skew in late]
    assert delays == [3 - skew for skew in late] and not out_of_range


@cocotb.test(timeout_time=100, timeout_unit="us")
async def partial_window_and_limits(dut):
    """Window of 256 out of 300 crossing BC0, links out of range and without a gap."""
    bench = Bench(dut, 8)
    await bench.reset()
    late = [(link * 7) % 23 for link in range(LINKS)]
    found, _, out_of_range = await histogram_run(bench, 300, 250, 2, 280, 30, late, no_gap=(5, 9))
    assert found[5] is None and found[9] is None and out_of_range
    assert sum(f is not None for f in found) == LINKS - 2


@cocotb.test(timeout_time=100, timeout_unit="us")
async def short_orbit_single_pass(dut):
    """One orbit, window start past the orbit length, no auto-align."""
    bench = Bench(dut, 9)
    bench.cfg["capture_phase"] = 0
    await bench.reset()
    late = [bench.rng.randint(0, 5) for _ in range(LINKS)]
    found, _, _ = await histogram_run(bench, 64, 100, 0, 10, 6, late, gap_len=3, auto_align=0)
    assert all(f is not None for f in found)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def reset_in_run(dut):
    """Reset in the middle of a run, then a whole run from the stale histogram."""
    bench = Bench(dut, 10)
    await bench.reset()
    bench.cfg.update(orbit_len=64, window_start=5, orbits=3, auto_align=1)
    for n in range(64 * 8 * 2):
        strobe = cmd = 0
        if bench.next_phase(0, 0) in (None, 0):
            strobe, cmd = bench.placed_strobe()
        if n % 8 == 3:
            bench.records = [(0, 0, 0, OCCUPIED if (n + link) % 3 else QUIET) for link in range(LINKS)]
        await bench.cycle(strobe, cmd, int(n == 100))
    assert bench.log[-1]["out"]["busy"]

    bench = Bench(dut, 11)
    await bench.reset(start_clock=False)
    assert not int(dut.hist_busy.value) and not int(dut.hist_done.value)
    late = [link % 6 for link in range(LINKS)]
    found, delays, _ = await histogram_run(bench, 64, 5, 2, 40, 8, late)
    assert all(f is not None for f in found) and max(delays) == 5


@cocotb.test(timeout_time=200, timeout_unit="us")
async def mask_hides_test_pulses(dut):
    """A test pulse in the gap moves the phases, and HIST_MASK over the skewed pulse restores
    them. A mask start past the orbit length wraps across BC0 and widens the gap."""
    late = [link % 4 for link in range(LINKS)]

    bench = Bench(dut, 12)
    await bench.reset()
    found, _, _ = await histogram_run(bench, 100, 80, 3, 85, 15, late, pulses=(90,),
                                      mask=(0, 90, 4))
    assert found == [10 + skew for skew in late], "mask enable clear still masked"

    bench = Bench(dut, 13)
    await bench.reset(start_clock=False)
    found, _, _ = await histogram_run(bench, 100, 80, 3, 85, 15, late, pulses=(90,),
                                      mask=(1, 90, 4))
    assert found == [20 + skew for skew in late], "masked pulse still split the gap"

    bench = Bench(dut, 14)
    await bench.reset(start_clock=False)
    found, _, _ = await histogram_run(bench, 100, 80, 2, 85, 15, late, auto_align=0,
                                      mask=(1, 195, 10))
    assert found == [25] * LINKS, "mask across BC0"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def window_end_positions(dut):
    """Windows ending at the last bunch of the orbit, at the bunch before it, at bunch 0 and
    across BC0, at capture phases 0, 1, 2 and 7: the delays apply at the BC0 that follows the
    end of the run."""
    skews = [link % 4 for link in range(LINKS)]
    seed = 20
    first = True
    late = set()
    for window_start, label in ((0, "ending at the last bunch"), (63, "ending at the bunch before"),
                                (1, "ending at bunch 0"), (40, "across BC0")):
        for phase in (0, 1, 2, 7):
            bench = Bench(dut, seed)
            seed += 1
            bench.cfg["capture_phase"] = phase
            await bench.reset(start_clock=first)
            first = False
            found, delays, _ = await histogram_run(bench, 64, window_start, 2, 20, 10, skews)
            dut._log.info("window %s, capture phase %d: phases %s", label, phase,
                          sorted(set(found)))
            if bench.late_apply:
                late.add((window_start, phase))
            assert all(f is not None for f in found), f"{label}, phase {phase}: link without a gap"
            assert delays == [3 - skew for skew in skews], f"{label}, phase {phase}: delays {delays}"
    # an apply that passed before the write only where the run ends within a crossing of it, and
    # not at the window ending at bunch 0 with capture phase 1, whose apply does not count
    assert late == {(0, 2), (0, 7), (1, 0)}, f"late applies {sorted(late)}"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def restart_in_last_pass(dut):
    """CMD.HIST_START in the last pass of a two-orbit run whose window crosses BC0, before that
    BC0 and up to the cycle before DONE would rise: the run is abandoned without DONE, results or
    delays, and the run started at the next BC0 gives the phases of the new skews."""
    bench = Bench(dut, 30)
    await bench.reset()
    first = [link % 4 for link in range(LINKS)]
    found, _, _ = await histogram_run(bench, 64, 32, 2, 40, 10, first)
    assert found == [18 + skew for skew in first]
    for seed, restart in enumerate((("index", 20), ("end", 1), ("end", 4), ("end", 6),
                                    ("end", 7)), 31):
        skews = [(link + seed) % 5 for link in range(LINKS)]
        found, delays, _ = await histogram_run(bench, 64, 32, 2, 40, 10, skews, restart=restart)
        dut._log.info("restart %s: phases %s", restart, sorted(set(found)))
        assert found == [18 + skew for skew in skews], f"restart {restart}"
        assert delays == [max(skews) - skew for skew in skews], f"restart {restart}"
