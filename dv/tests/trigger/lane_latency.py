LATENCY = 32
NUM_LANES = 3
SEARCH = 200
RECORD_LEAD = 2


def reference_words(traffic, delays):
    """Last input word of every crossing from a link at delay 0 whose record completes in the capture cycle.

    delays maps a crossing to the link delays in use. The frame of capture m on such a link is the
    one the aligned crossing m takes, so the cycles from its last word to the first word of the
    crossing's output frame are the latency.
    """
    words = {}
    for index, capture in enumerate(traffic.captures):
        if capture.cycle + 40 >= traffic.end or index not in delays:
            continue
        for link, delay in enumerate(delays[index]):
            last = traffic.placed.get((link, index))
            if delay == 0 and last == capture.cycle - RECORD_LEAD:
                words[index] = last
                break
    return words


def frame_starts(observed):
    """First cycles of the observed lane frames: runs of valid cycles cut into eights."""
    valid = sorted(c for c, entry in observed.items() if entry[0] == "11")
    starts = []
    for cycle in valid:
        if cycle - 1 not in observed or (starts and cycle - starts[-1] == 8):
            starts.append(cycle)
    return starts


def lane_latencies(observed, model, last_words):
    """Per lane, the cycles from the last input word of a crossing to its first output word.

    Each lane is found on its own by its eight words. A crossing whose words on a lane equal those
    of another crossing near it cannot be told apart on that lane and is left out there.
    """
    starts = frame_starts(observed)
    frames = {frame.index: frame for frame in model.frames}
    figures = {lane: {} for lane in range(NUM_LANES)}
    for index, last_word in last_words.items():
        frame = frames.get(index)
        if frame is None:
            continue
        for lane in range(NUM_LANES):
            near = [frames[i].lanes[lane] for i in range(index - 30, index + 30) if i != index and i in frames]
            if frame.lanes[lane] in near:
                continue
            for start in (s for s in starts if last_word < s < last_word + SEARCH):
                words = [int(observed[start + w][lane + 1], 16) for w in range(8) if start + w in observed]
                if words == frame.lanes[lane]:
                    figures[lane][index] = start - last_word
                    break
    return figures


def latency_failures(figures, expected_crossings, log, title=""):
    """Every lane at exactly LATENCY cycles, lanes 0 and 2 on every crossing.

    Lane 1 has no bunch count, so quiet crossings repeat on it and only the others are measured,
    which in a quiet run can be none.
    """
    failures = []
    for lane, values in figures.items():
        seen = sorted(set(values.values()))
        log.info("%slane %d latency %s cycles on %d of %d crossings", title, lane, seen, len(values),
                 expected_crossings)
        if set(seen) - {LATENCY}:
            failures.append(f"lane {lane} latency {seen} cycles")
        if lane != 1 and len(values) < expected_crossings:
            failures.append(f"lane {lane} latency measured on {len(values)} of {expected_crossings} crossings")
    return failures


def write_figures(figures, title="", path="latency.txt"):
    with open(path, "a") as handle:
        for lane, values in figures.items():
            handle.write(f"{title}lane {lane} latency {sorted(set(values.values()))} cycles measured on "
                         f"{len(values)} crossings\n")


def check_latency(env, traffic, model, log, title=""):
    """Measure every lane of a finished run and return its failures."""
    delays = {frame.index: frame.config.delays for frame in model.frames}
    last_words = reference_words(traffic, delays)
    figures = lane_latencies(env.lanes(), model, last_words)
    title = title or f"run from cycle {traffic.first}: "
    write_figures(figures, title)
    return latency_failures(figures, len(last_words), log, title)
