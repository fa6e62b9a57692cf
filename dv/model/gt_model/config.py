from dataclasses import dataclass, replace

from .met import MetSettings, coefficient_field
from .regs import REGS, ACTIVE_OFFSET

NUM_LINKS = 32
NUM_TOWERS = 32
NUM_SLOTS = 160
NUM_TAPS = 6
NUM_SEGMENTS = 16
ORBIT_LEN_MIN = 64
ORBIT_LEN_MAX = 4096


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@dataclass(frozen=True)
class Segment:
    start: int
    base: int
    slope: int


@dataclass(frozen=True)
class TriggerConfig:
    # shadowed, applied at BC0
    orbit_len: int = 3564
    capture_phase: int = 2
    bx_offset: int = 0
    delays: tuple = (0,) * NUM_LINKS
    shift: int = 0
    five_tap: bool = False
    fg_ratio: int = 230
    fg_min: int = 0
    taps: tuple = (1, 0, 0, 0, 0, 0)
    strip_map: tuple = tuple(range(NUM_SLOTS))
    segments: tuple = tuple(Segment(4096 * j, 16 * j, 1) for j in range(NUM_SEGMENTS))
    tet_offset: int = 0
    tet_min: int = 0
    tet_max: int = 0x1FFFFF
    srp_low: tuple = (0xFFFF,) * NUM_TOWERS
    srp_high: tuple = (0xFFFF,) * NUM_TOWERS
    clu_seed: int = 256
    clu_shift: int = 8
    clu_iso_frac: int = 26
    met_enable: bool = False
    met_min: int = 0
    met_shift: int = 10
    met_coef_x: tuple = (0,) * NUM_TOWERS
    met_coef_y: tuple = (0,) * NUM_TOWERS

    @property
    def met(self):
        return MetSettings(self.met_enable, self.met_min, self.met_shift, self.met_coef_x, self.met_coef_y)

    @property
    def orbit_length(self):
        return min(max(self.orbit_len, ORBIT_LEN_MIN), ORBIT_LEN_MAX)

    def with_changes(self, **changes):
        return replace(self, **changes)


@dataclass(frozen=True)
class DirectConfig:
    # not shadowed, used as written
    unlock_count: int = 4
    hist_auto_align: bool = False
    hist_orbits: int = 16
    hist_window_start: int = 0
    hist_gap_len: int = 8
    hist_near_empty: int = 0
    hist_occ_level: int = 16
    halo_deadline: int = 2
    halo_enable: int = 0


def trigger_writes(config, base=None):
    """Register writes (address, value) that set every shadowed trigger-path field."""
    writes = []

    def put(name, index=0, **values):
        writes.append((REGS.address(name, index), REGS[name].encode(**values)))

    if base is None or config.orbit_len != base.orbit_len:
        put("ORBIT_LEN", VALUE=config.orbit_len)
    if base is None or (config.capture_phase, config.bx_offset) != (base.capture_phase, base.bx_offset):
        put("TIMING_CFG", CAPTURE_PHASE=config.capture_phase, BX_OFFSET=config.bx_offset)
    for index in range(4):
        group = config.delays[8 * index:8 * index + 8]
        if base is None or group != base.delays[8 * index:8 * index + 8]:
            put("LINK_DELAY", index, DELAY=sum((d & 0xF) << (4 * j) for j, d in enumerate(group)))
    if base is None or (config.shift, config.five_tap, config.fg_ratio) != (base.shift, base.five_tap, base.fg_ratio):
        put("TPG_CFG", SHIFT=config.shift, FIVE_TAP=int(config.five_tap), FG_RATIO=config.fg_ratio)
    if base is None or config.fg_min != base.fg_min:
        put("TPG_FG_MIN", VALUE=config.fg_min)
    for index in range(NUM_TAPS):
        if base is None or config.taps[index] != base.taps[index]:
            put("TPG_TAP", index, VALUE=config.taps[index] & 0x3FF)
    for index in range(NUM_SLOTS // 4):
        group = config.strip_map[4 * index:4 * index + 4]
        if base is None or group != base.strip_map[4 * index:4 * index + 4]:
            put("STRIP_MAP", index, MAP=sum((s & 0xFF) << (8 * j) for j, s in enumerate(group)))
    for index, segment in enumerate(config.segments):
        old = None if base is None else base.segments[index]
        if old is None or (segment.start, segment.base) != (old.start, old.base):
            put("SEGMENT_A", index, START=segment.start, BASE=segment.base)
        if old is None or segment.slope != old.slope:
            put("SEGMENT_B", index, SLOPE=segment.slope)
    if base is None or config.tet_offset != base.tet_offset:
        put("TET_OFFSET", VALUE=config.tet_offset & 0x3FFFFF)
    if base is None or config.tet_min != base.tet_min:
        put("TET_MIN", VALUE=config.tet_min)
    if base is None or config.tet_max != base.tet_max:
        put("TET_MAX", VALUE=config.tet_max)
    for tower in range(NUM_TOWERS):
        pair = (config.srp_low[tower], config.srp_high[tower])
        if base is None or pair != (base.srp_low[tower], base.srp_high[tower]):
            put("SRP_THR", tower, LOW=pair[0], HIGH=pair[1])
    if base is None or config.clu_seed != base.clu_seed:
        put("CLU_SEED", VALUE=config.clu_seed)
    if base is None or (config.clu_shift, config.clu_iso_frac) != (base.clu_shift, base.clu_iso_frac):
        put("CLU_CFG", SHIFT=config.clu_shift, ISO_FRAC=config.clu_iso_frac)
    met = (config.met_enable, config.met_min, config.met_shift)
    if base is None or met != (base.met_enable, base.met_min, base.met_shift):
        put("MET_CFG", ENABLE=int(config.met_enable), MIN=config.met_min, SHIFT=config.met_shift)
    for tower in range(NUM_TOWERS):
        pair = (config.met_coef_x[tower], config.met_coef_y[tower])
        if base is None or pair != (base.met_coef_x[tower], base.met_coef_y[tower]):
            put("MET_COEF", tower, CX=coefficient_field(pair[0]), CY=coefficient_field(pair[1]))
    return writes


def direct_writes(config):
    return [
        (REGS.address("LRX_CFG"), REGS["LRX_CFG"].encode(UNLOCK_COUNT=config.unlock_count)),
        (
            REGS.address("HIST_CFG"),
            REGS["HIST_CFG"].encode(
                AUTO_ALIGN=int(config.hist_auto_align),
                ORBITS=config.hist_orbits,
                WINDOW_START=config.hist_window_start,
            ),
        ),
        (
            REGS.address("HIST_GAP"),
            REGS["HIST_GAP"].encode(
                GAP_LEN=config.hist_gap_len,
                NEAR_EMPTY=config.hist_near_empty,
                OCC_LEVEL=config.hist_occ_level,
            ),
        ),
        (
            REGS.address("SRP_CFG"),
            REGS["SRP_CFG"].encode(HALO_DEADLINE=config.halo_deadline, HALO_ENABLE=config.halo_enable),
        ),
    ]


def trigger_from_words(word):
    """Decode the trigger configuration, word(name, index) giving a register value."""

    def get(name, index=0):
        return REGS[name].decode(word(name, index))

    timing = get("TIMING_CFG")
    tpg = get("TPG_CFG")
    cluster = get("CLU_CFG")
    met = get("MET_CFG")
    coefs = [get("MET_COEF", t) for t in range(NUM_TOWERS)]
    delays = []
    for index in range(4):
        value = word("LINK_DELAY", index)
        delays += [(value >> (4 * j)) & 0xF for j in range(8)]
    strip_map = []
    for index in range(NUM_SLOTS // 4):
        value = word("STRIP_MAP", index)
        strip_map += [(value >> (8 * j)) & 0xFF for j in range(4)]
    segments = []
    for index in range(NUM_SEGMENTS):
        a = get("SEGMENT_A", index)
        segments.append(Segment(a["START"], a["BASE"], get("SEGMENT_B", index)["SLOPE"]))
    return TriggerConfig(
        orbit_len=get("ORBIT_LEN")["VALUE"],
        capture_phase=timing["CAPTURE_PHASE"],
        bx_offset=timing["BX_OFFSET"],
        delays=tuple(delays),
        shift=tpg["SHIFT"],
        five_tap=bool(tpg["FIVE_TAP"]),
        fg_ratio=tpg["FG_RATIO"],
        fg_min=get("TPG_FG_MIN")["VALUE"],
        taps=tuple(signed(get("TPG_TAP", i)["VALUE"], 10) for i in range(NUM_TAPS)),
        strip_map=tuple(strip_map),
        segments=tuple(segments),
        tet_offset=signed(get("TET_OFFSET")["VALUE"], 22),
        tet_min=get("TET_MIN")["VALUE"],
        tet_max=get("TET_MAX")["VALUE"],
        srp_low=tuple(get("SRP_THR", t)["LOW"] for t in range(NUM_TOWERS)),
        srp_high=tuple(get("SRP_THR", t)["HIGH"] for t in range(NUM_TOWERS)),
        clu_seed=get("CLU_SEED")["VALUE"],
        clu_shift=cluster["SHIFT"],
        clu_iso_frac=cluster["ISO_FRAC"],
        met_enable=bool(met["ENABLE"]),
        met_min=met["MIN"],
        met_shift=met["SHIFT"],
        met_coef_x=tuple(signed(c["CX"], 12) for c in coefs),
        met_coef_y=tuple(signed(c["CY"], 12) for c in coefs),
    )


def direct_from_words(word):
    def get(name):
        return REGS[name].decode(word(name, 0))

    hist, gap, srp = get("HIST_CFG"), get("HIST_GAP"), get("SRP_CFG")
    return DirectConfig(
        unlock_count=get("LRX_CFG")["UNLOCK_COUNT"],
        hist_auto_align=bool(hist["AUTO_ALIGN"]),
        hist_orbits=hist["ORBITS"],
        hist_window_start=hist["WINDOW_START"],
        hist_gap_len=gap["GAP_LEN"],
        hist_near_empty=gap["NEAR_EMPTY"],
        hist_occ_level=gap["OCC_LEVEL"],
        halo_deadline=srp["HALO_DEADLINE"],
        halo_enable=srp["HALO_ENABLE"],
    )


class RegisterFile:
    """Staging and active copies of the registers that the trigger model reads."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.staging = {}
        for reg in REGS.registers.values():
            if reg.name == "SPY_DATA":
                continue
            for index in range(reg.count):
                self.staging[reg.address(index)] = reg.reset_value(index)
        self.active = {
            address: value for address, value in self.staging.items() if REGS.lookup(address)[0].shadow
        }
        self._trigger = None
        self._direct = None

    def write(self, address, value, strobe=0xF):
        entry = REGS.lookup(address)
        if entry is None or entry[0].access in ("ro",):
            return False
        reg = entry[0]
        mask = sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1)
        if reg.access in ("rw", "wo"):
            self.staging[address] = (self.staging[address] & ~mask) | (value & mask)
            self._direct = None
        return True

    def load(self, address, value, active=False):
        """Write a staging word from the logic, and its active copy too when asked."""
        self.staging[address] = value
        self._direct = None
        if active:
            self.active[address] = value
            self._trigger = None

    def held(self):
        return bool(REGS["CTRL"].decode(self.staging[REGS.address("CTRL")])["SHADOW_HOLD"])

    def apply(self):
        for address in self.active:
            self.active[address] = self.staging[address]
        self._trigger = None

    def word(self, copy):
        source = self.active if copy == "active" else self.staging

        def get(name, index=0):
            address = REGS.address(name, index)
            return source.get(address, self.staging[address])

        return get

    def trigger(self, copy="active"):
        if copy != "active":
            return trigger_from_words(self.word(copy))
        if self._trigger is None:
            self._trigger = trigger_from_words(self.word("active"))
        return self._trigger

    def direct(self):
        if self._direct is None:
            self._direct = direct_from_words(self.word("staging"))
        return self._direct

