import cocotb

from bxa_bench import BC0, L1A, LINKS, RESYNC, STRIPS, Bench, check_aligned


@cocotb.test(timeout_time=30, timeout_unit="us")
async def aligned_crossings(dut):
    bench = Bench(dut, int(cocotb.RANDOM_SEED))
    rng = bench.rng
    capture_phase = rng.choice([0, 2, 5, 7])
    bench.cfg.update(orbit_len=rng.choice([64, 80]), capture_phase=capture_phase,
                     bx_offset=rng.randint(1, 10))
    bench.delays = [rng.randint(0, 15) for _ in range(LINKS)]
    early = [rng.randint(0, 4) for _ in range(LINKS)]
    complete = [rng.randint(0, 7) for _ in range(LINKS)]
    # one record completes in the capture cycle and one just after it
    complete[0] = capture_phase
    complete[1] = (capture_phase + 1) % 8
    await bench.reset()
    for _ in range(3):
        await bench.cycle()

    resyncs = sorted(rng.sample(range(600, 2600), 3))
    apply_at = None
    for n in range(3000):
        strobe = cmd = 0
        phase = bench.next_phase(0, 0)
        if phase in (None, 0):
            strobe, cmd = bench.placed_strobe()
            cmd |= L1A if rng.random() < 0.2 else 0
        elif resyncs and n >= resyncs[0]:
            resyncs.pop(0)
            strobe, cmd = 1, RESYNC
        phase = bench.next_phase(strobe, cmd)

        # the register block applies new delays in the cycle after a BC0 strobe
        if apply_at == n:
            bench.delays = [rng.randint(0, 15) for _ in range(LINKS)]
        if strobe and cmd & BC0 and rng.random() < 0.5:
            apply_at = n + 2

        length = bench.orbit_length()
        for link in range(LINKS):
            if phase == complete[link]:
                aligned = (bench.timing.bunch - bench.cfg["bx_offset"] + early[link]) % length
                draw = rng.random()
                if draw < 0.05:
                    bench.records[link] = (0, 1, 0, (0,) * STRIPS)
                elif draw < 0.08:
                    bench.records[link] = (1, 0, 0, (0,) * STRIPS)
                else:
                    strips = tuple(rng.getrandbits(14) for _ in range(STRIPS))
                    bench.records[link] = (0, 0, aligned, strips)
        await bench.cycle(strobe, cmd)

    captures = bench.check_captures()
    assert len(captures) > 300
    checked = check_aligned(bench)
    tags = sum(1 for e in bench.log if e["out"]["valid"] and e["out"]["tag"])
    assert checked == len(captures) and tags >= 4
