from dataclasses import dataclass

NUM_TOWERS = 32
ET_MAX = 65535
COEF_WIDTH = 12
COEF_FRACTION = 10
COEF_MIN = -(1 << (COEF_WIDTH - 1))
COEF_MAX = (1 << (COEF_WIDTH - 1)) - 1
SUM_WIDTH = 24
SUM_MIN = -(1 << (SUM_WIDTH - 1))
SUM_MAX = (1 << (SUM_WIDTH - 1)) - 1
SUM_MASK = (1 << SUM_WIDTH) - 1
SHIFT_MAX = 15
SHIFT_RESET = 10


@dataclass(frozen=True)
class MetSettings:
    enable: bool = False
    min_et: int = 0
    shift: int = SHIFT_RESET
    coef_x: tuple = (0,) * NUM_TOWERS
    coef_y: tuple = (0,) * NUM_TOWERS


def sum_word(enable, error, saturated, value):
    """{enable, error, saturated, 5'b0, E[23:0]} with E in two's complement."""
    return int(bool(enable)) << 31 | int(bool(error)) << 30 | int(bool(saturated)) << 29 | (value & SUM_MASK)


def unpack_sum_word(word):
    value = word & SUM_MASK
    if value >> (SUM_WIDTH - 1):
        value -= 1 << SUM_WIDTH
    return dict(enable=word >> 31 & 1, error=word >> 30 & 1, saturated=word >> 29 & 1,
                reserved=word >> SUM_WIDTH & 0x1F, value=value)


@dataclass(frozen=True)
class MetSums:
    enable: bool = False
    error: bool = False
    saturated_x: bool = False
    saturated_y: bool = False
    ex: int = 0
    ey: int = 0
    full_x: int = 0
    full_y: int = 0

    @property
    def word_x(self):
        return sum_word(self.enable, self.error, self.saturated_x, self.ex)

    @property
    def word_y(self):
        return sum_word(self.enable, self.error, self.saturated_y, self.ey)

    @property
    def words(self):
        return (self.word_x, self.word_y)


DISABLED = MetSums()


def round_shift(full, shift):
    """Round to nearest with halves up, shift arithmetically, clamp; returns (value, clamped)."""
    rounded = full + (1 << (shift - 1)) if shift > 0 else full
    value = rounded >> shift
    clamped = min(max(value, SUM_MIN), SUM_MAX)
    return clamped, clamped != value


def transverse_sums(et, tower_error, settings):
    """EX, EY and their bits for one aligned crossing."""
    if not settings.enable:
        return DISABLED
    full = [0, 0]
    saturated = [False, False]
    error = False
    for tower in range(NUM_TOWERS):
        coefs = (settings.coef_x[tower], settings.coef_y[tower])
        if tower_error[tower] and any(coefs):
            error = True
        if et[tower] <= settings.min_et:
            continue
        for axis, coef in enumerate(coefs):
            full[axis] += coef * et[tower]
            if coef and et[tower] == ET_MAX:
                saturated[axis] = True
    ex, clamp_x = round_shift(full[0], settings.shift)
    ey, clamp_y = round_shift(full[1], settings.shift)
    return MetSums(
        enable=True,
        error=error,
        saturated_x=saturated[0] or clamp_x,
        saturated_y=saturated[1] or clamp_y,
        ex=ex,
        ey=ey,
        full_x=full[0],
        full_y=full[1],
    )


def coefficient_field(value):
    """A signed coefficient as its 12-bit register field."""
    if not COEF_MIN <= value <= COEF_MAX:
        raise ValueError(f"coefficient {value} out of range")
    return value & ((1 << COEF_WIDTH) - 1)
