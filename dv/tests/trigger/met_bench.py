import math
from fractions import Fraction

from gt_model.met import MetSettings, coefficient_field, transverse_sums
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.trigger import TriggerModel
from cluster_bench import ORBIT, ClusterRun, cluster_config, intended_et, tower
from lane_latency import check_latency
from met_reference import reference_met
from traffic import finish

XING = 8
NUM_TOWERS = 32
COEF_MIN = -2048
COEF_MAX = 2047
COEF_ONE = 1024
# the plan's tile spans 40 degrees of azimuth over its eight columns
TILE_SPAN = math.radians(40.0)


def met_config(**changes):
    """Exact tower Et as in the cluster cases, with the sums enabled at shift 10 and threshold 0."""
    values = dict(met_enable=True, met_min=0, met_shift=10)
    values.update(changes)
    return cluster_config(**values)


def coefficients(pairs, default=(0, 0)):
    """CX and CY tuples from {tower: (cx, cy)}, other towers at default."""
    coef_x = [default[0]] * NUM_TOWERS
    coef_y = [default[1]] * NUM_TOWERS
    for index, (cx, cy) in pairs.items():
        coef_x[index], coef_y[index] = cx, cy
    return dict(met_coef_x=tuple(coef_x), met_coef_y=tuple(coef_y))


def geometry(phi0, row_scale=(1.0, 1.0, 1.0, 1.0)):
    """cos and sin of each column's centre azimuth, times a scale per row."""
    coef_x, coef_y = [], []
    for index in range(NUM_TOWERS):
        row, column = divmod(index, 8)
        phi = phi0 + (column + 0.5) * TILE_SPAN / 8
        coef_x.append(min(COEF_MAX, max(COEF_MIN, round(COEF_ONE * row_scale[row] * math.cos(phi)))))
        coef_y.append(min(COEF_MAX, max(COEF_MIN, round(COEF_ONE * row_scale[row] * math.sin(phi)))))
    return dict(met_coef_x=tuple(coef_x), met_coef_y=tuple(coef_y))


def met_cfg_word(config):
    return REGS["MET_CFG"].encode(ENABLE=int(config.met_enable), MIN=config.met_min, SHIFT=config.met_shift)


def coefficient_word(config, index):
    return REGS["MET_COEF"].encode(CX=coefficient_field(config.met_coef_x[index]),
                                   CY=coefficient_field(config.met_coef_y[index]))


def burst_writes(config):
    """The 33-word set: every tower's coefficients in order, then MET_CFG."""
    writes = [(REGS.address("MET_COEF", index), coefficient_word(config, index)) for index in range(NUM_TOWERS)]
    writes.append((REGS.address("MET_CFG"), met_cfg_word(config)))
    return writes


def hold_word(hold):
    return REGS["CTRL"].encode(SHADOW_HOLD=int(hold))


async def set_hold(env, hold, setup_cycle=None):
    record = await env.access(True, REGS.address("CTRL"), hold_word(hold), setup_cycle=setup_cycle)
    assert not record.error, "write to CTRL answered with pslverr"
    return record


async def read_met_copies(env, tower_index):
    """Staging and active copies of MET_CFG and one tower's coefficients, scored by the model."""
    for address in (REGS.address("MET_CFG"), REGS.address("MET_COEF", tower_index)):
        await env.read(address)
        await env.read(ACTIVE_OFFSET + address)


def round_half_up(value, shift):
    """value / 2**shift rounded to nearest with halves up, in exact fractions."""
    return math.floor(Fraction(value, 1 << shift) + Fraction(1, 2))


def met_of(frame, config=None):
    """The model's sums of a frame, or those under another configuration."""
    if config is None:
        return frame.met
    return transverse_sums(frame.towers.et, frame.towers.tower_error, config.met)


def met_settings(frame):
    return frame.config.met


def describe_met(log, frame):
    sums = frame.met
    log.info("crossing %d bunch %d: EX %d EY %d sat %d%d err %d en %d, full %d %d, words %08x %08x",
             frame.xing, frame.bunch, sums.ex, sums.ey, sums.saturated_x, sums.saturated_y, sums.error,
             sums.enable, sums.full_x, sums.full_y, *sums.words)


def switch_detected(model, stimulus, tagged_indices, lane=None, reach=3):
    """For a switch one crossing early and late, the tagged crossings around which the lanes differ."""
    by_index = {f.index: f for f in model.frames}
    seen = {}
    for offset in (-1, 1):
        shifted = {f.index: f.lanes for f in TriggerModel(switch_offset=offset).run(stimulus).frames}
        seen[offset] = []
        for index in tagged_indices:
            window = [i for i in range(index - reach, index + reach + 1) if i in by_index]
            if any((shifted.get(i) if lane is None else (shifted.get(i) or [None] * 3)[lane])
                   != (by_index[i].lanes if lane is None else by_index[i].lanes[lane]) for i in window):
                seen[offset].append(index)
    return seen


class MetRun(ClusterRun):
    """A cluster-style run whose model cases are checked before the lanes, so that a stimulus that misses
    its case is told apart from a design that differs from the model."""

    async def finish(self):
        traffic = self.traffic
        self.model = await finish(self.env, traffic, self.log)
        traffic.failures += check_latency(self.env, traffic, self.model, self.log)
        if traffic.checked < len(traffic.captures) - 8:
            traffic.failures.append(f"only {traffic.checked} frames compared")
        return self.model

    def check_sums(self, source_crossing, **want):
        """The model's sums of a crossing with exactly the tower Et asked for, against hand values."""
        frame = self.check_towers(source_crossing)
        describe_met(self.log, frame)
        sums = frame.met
        for name, value in want.items():
            assert getattr(sums, name) == value, (
                f"source crossing {source_crossing}: model {name} {getattr(sums, name)}, case wants {value}")
        expected = reference_met(frame.towers.et, frame.towers.tower_error, *astuple(frame.config.met))
        assert (sums.ex, sums.ey, sums.saturated_x, sums.saturated_y, sums.error) == expected, (
            f"source crossing {source_crossing}: model and array sums differ")
        return frame

    def done(self):
        failures = self.traffic.failures
        assert not failures, f"{len(failures)} mismatches against the model, first: {failures[0]}"


def astuple(settings):
    return (settings.enable, settings.min_et, settings.shift, settings.coef_x, settings.coef_y)


def alternating(groups, first, last):
    """Tower events on every crossing from first to last, the groups in turn so that every crossing peaks."""
    return {crossing: dict(groups[crossing % len(groups)]) for crossing in range(first, last + 1)}


def spread_tile(rng, low, high, every=1):
    """Every tower (or every n-th) with a random Et."""
    return {index: rng.randint(low, high) for index in range(0, NUM_TOWERS, every)}

