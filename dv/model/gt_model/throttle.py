from bisect import bisect_right
from itertools import groupby

READY, WARNING, BUSY, FULL, OUT_OF_SYNC = range(5)
STATE_NAMES = ("READY", "WARNING", "BUSY", "FULL", "OUT_OF_SYNC")
OCCUPANCIES = ("SLOTS", "L1A_FIFO", "BLOCK_BEATS")


def level_trace(changes, warn, busy, margin, resyncs=()):
    """Warning and busy levels with hysteresis, as (cycle, READY, WARNING or BUSY) at every change.

    changes holds (cycle, occupancy, value) for the occupancies of OCCUPANCIES, warn, busy and margin
    map every occupancy to its field of THROTTLE_WARN, THROTTLE_BUSY and THROTTLE_HYST, and resyncs
    holds the strobe cycles of resyncs, in which no level is kept by its margin. A level is held when
    an occupancy reaches its threshold, or when it was held in the previous cycle and an occupancy is
    within its margin of the threshold.
    """
    values = {name: 0 for name in OCCUPANCIES}
    thresholds = {WARNING: warn, BUSY: busy}
    held = {WARNING: False, BUSY: False}
    steps = sorted([(cycle, name, value) for cycle, name, value in changes]
                   + [(cycle, None, None) for cycle in resyncs], key=lambda step: step[0])
    resync_cycles = set(resyncs)
    trace, state = [], READY
    for cycle, group in groupby(steps, key=lambda step: step[0]):
        for _, name, value in group:
            if name is not None:
                values[name] = value
        for level in (WARNING, BUSY):
            limit = thresholds[level]
            reached = any(values[n] >= limit[n] for n in OCCUPANCIES)
            near = any(values[n] + margin[n] >= limit[n] for n in OCCUPANCIES)
            held[level] = reached or (held[level] and near and cycle not in resync_cycles)
        new = BUSY if held[BUSY] else WARNING if held[WARNING] else READY
        if new != state:
            trace.append((cycle, new))
            state = new
    return trace


def throttle_trace(levels, full=(), out_of_sync=(), early=()):
    """The shown state: the highest of the levels, FULL and OUT_OF_SYNC.

    levels is a level trace, full and out_of_sync hold (first, end) cycle intervals (end None for
    open), and early maps a boundary cycle to the number of cycles by which the design may change
    state before it. Returns (cycle, state, early) at every change of state.
    """
    def inside(intervals, cycle):
        return any(first <= cycle and (end is None or cycle < end) for first, end in intervals)

    level_at = dict(levels)
    bounds = set(level_at)
    for first, end in list(full) + list(out_of_sync):
        bounds.add(first)
        if end is not None:
            bounds.add(end)
    trace, level, state = [], READY, READY
    for cycle in sorted(bounds):
        level = level_at.get(cycle, level)
        new = OUT_OF_SYNC if inside(out_of_sync, cycle) else FULL if inside(full, cycle) else level
        if new != state:
            trace.append((cycle, new, early.get(cycle, 0)))
            state = new
    return trace


def interval_trace(intervals, state):
    """A condition that shows state inside (first, end) intervals, as (cycle, state) changes."""
    trace = []
    for first, end in sorted(intervals):
        trace.append((first, state))
        if end is not None:
            trace.append((end, READY))
    return trace


def _values(trace, first, last):
    """States that a (cycle, state) trace takes in cycles first to last."""
    cycles = [cycle for cycle, _ in trace]
    position = bisect_right(cycles, first) - 1
    values = {trace[position][1] if position >= 0 else READY}
    for cycle, state in trace[position + 1:]:
        if cycle > last:
            break
        values.add(state)
    return values


def check_trace(observed, conditions, first, last, lag):
    """Observed (cycle, state) changes of throttle_o against its conditions, cycle by cycle.

    conditions holds (trace, early) for the levels, FULL and OUT_OF_SYNC, each trace a list of
    (cycle, state) changes. Every condition may take effect up to lag cycles after its change and
    early cycles before it, each on its own, so in every cycle from first to last the observed state
    must be the highest of some values that the conditions take within those windows. A toggle that
    the conditions do not give, or a change that does not come, fails. Returns failures.
    """
    failures = []
    for cycle in range(first, last + 1):
        seen = _values(observed, cycle, cycle).pop()
        allowed = {READY}
        for trace, early in conditions:
            allowed = {max(a, b) for a in allowed for b in _values(trace, cycle - lag, cycle + early)}
        if seen not in allowed:
            failures.append(f"cycle {cycle}: {STATE_NAMES[seen]}, the conditions give "
                            + " or ".join(STATE_NAMES[state] for state in sorted(allowed)))
            if len(failures) >= 5:
                break
    return failures
