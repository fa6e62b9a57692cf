from dataclasses import dataclass

NUM_SLOTS = 160
NUM_TOWERS = 32
SLOTS_PER_TOWER = 5
NUM_RAW_STRIPS = 160
FILT_MAX = 65535
ET_MAX = 65535
CET_MAX = 255
ERROR_HOLD = 8


def fir(taps, history, five_tap, shift):
    """history[i] is x[n - i]; returns (y, f)."""
    count = 5 if five_tap else 6
    y = sum(taps[i] * history[i] for i in range(count))
    return y, min(max(y >> shift, 0), FILT_MAX)


def peak(f_prev2, f_prev, f_now):
    return f_prev if f_prev > f_prev2 and f_prev >= f_now else 0


def compress(et, segments):
    chosen = None
    for index, segment in enumerate(segments):
        if segment.start <= et:
            chosen = index
    if chosen is None:
        return 0
    segment = segments[chosen]
    return min(CET_MAX, segment.base + (((et - segment.start) * segment.slope) >> 8))


def fine_grain(peaks, et, ratio, fg_min):
    best = max(peaks[i] + peaks[i + 1] for i in range(SLOTS_PER_TOWER - 1))
    return et > fg_min and 256 * best < ratio * et


@dataclass
class TowerResult:
    et: list
    tower_error: list
    fine_grain: list
    cet: list
    peaks: list
    filtered: list


class PrimitiveGenerator:
    """Per-slot histories and the per-crossing tower computation."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.samples = [[0] * 6 for _ in range(NUM_SLOTS)]
        self.filtered = [[0, 0] for _ in range(NUM_SLOTS)]
        self.flags = [[False] * ERROR_HOLD for _ in range(NUM_SLOTS)]

    def step(self, strips, link_flags, config):
        """strips: 160 raw strips, link_flags: 32 link flags."""
        peaks = [0] * NUM_SLOTS
        filtered_now = [0] * NUM_SLOTS
        for slot in range(NUM_SLOTS):
            raw = config.strip_map[slot]
            if raw < NUM_RAW_STRIPS:
                sample, flag = strips[raw], link_flags[raw // 5]
            else:
                sample, flag = 0, False
            history = self.samples[slot]
            history.insert(0, sample)
            history.pop()
            _, value = fir(config.taps, history, config.five_tap, config.shift)
            f_prev, f_prev2 = self.filtered[slot]
            peaks[slot] = peak(f_prev2, f_prev, value)
            self.filtered[slot] = [value, f_prev]
            filtered_now[slot] = value
            flags = self.flags[slot]
            flags.insert(0, bool(flag))
            flags.pop()
        result = TowerResult([], [], [], [], peaks, filtered_now)
        for tower in range(NUM_TOWERS):
            tower_peaks = peaks[5 * tower:5 * tower + 5]
            et = min(ET_MAX, sum(tower_peaks))
            result.et.append(et)
            result.tower_error.append(any(any(self.flags[s]) for s in range(5 * tower, 5 * tower + 5)))
            result.fine_grain.append(fine_grain(tower_peaks, et, config.fg_ratio, config.fg_min))
            result.cet.append(compress(et, config.segments))
        return result


QUADRANT_TOWERS = (
    (0, 1, 2, 3, 8, 9, 10, 11),
    (4, 5, 6, 7, 12, 13, 14, 15),
    (16, 17, 18, 19, 24, 25, 26, 27),
    (20, 21, 22, 23, 28, 29, 30, 31),
)
TOTAL_MAX = (1 << 21) - 1


def total_energy(et, config):
    quadrant = [sum(et[t] for t in towers) for towers in QUADRANT_TOWERS]
    total = min(max(sum(quadrant) - config.tet_offset, 0), TOTAL_MAX)
    above_min = total > config.tet_min
    above_max = total > config.tet_max
    return dict(
        quadrant=quadrant,
        total=total,
        above_min=above_min,
        above_max=above_max,
        in_window=above_min and not above_max,
    )


CLASS_LOW, CLASS_MEDIUM, CLASS_HIGH = 0, 1, 2


def classes(et, config):
    result = []
    for tower in range(NUM_TOWERS):
        if et[tower] > config.srp_high[tower]:
            result.append(CLASS_HIGH)
        elif et[tower] > config.srp_low[tower]:
            result.append(CLASS_MEDIUM)
        else:
            result.append(CLASS_LOW)
    return result


def halo_out(high_interest):
    """Edge bits of the eight out ports, n ne e se s sw w nw, from the set H by tower."""

    def h(row, col):
        return int(bool(high_interest[8 * row + col]))

    return dict(
        n=sum(h(0, k) << k for k in range(8)),
        ne=h(0, 7),
        e=sum(h(k, 7) << k for k in range(4)),
        se=h(3, 7),
        s=sum(h(3, k) << k for k in range(8)),
        sw=h(3, 0),
        w=sum(h(k, 0) << k for k in range(4)),
        nw=h(0, 0),
    )
