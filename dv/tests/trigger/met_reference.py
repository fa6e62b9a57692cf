import numpy as np

SUM_MIN = -(1 << 23)
SUM_MAX = (1 << 23) - 1
ET_MAX = 65535

# the rules with one plausible misreading each
FAULTS = (
    "floor", "halves_away_from_zero", "threshold_inclusive", "no_clamp", "saturation_without_coefficient",
    "no_tower_saturation", "error_of_every_tower", "error_of_taking_part", "enable_ignored", "shift_off_by_one",
)


def reference_met(et, error, enable, min_et, shift, coef_x, coef_y, fault=None):
    """The sums on whole arrays with numpy integers: (EX, EY, sat_x, sat_y, error)."""
    if not enable and fault != "enable_ignored":
        return 0, 0, False, False, False
    et = np.array(et, dtype=np.int64)
    coefs = np.array([coef_x, coef_y], dtype=np.int64)
    part = et >= min_et if fault == "threshold_inclusive" else et > min_et
    full = (coefs * np.where(part, et, 0)).sum(axis=1)
    if fault == "shift_off_by_one":
        shift = min(shift + 1, 15)
    if fault == "floor" or shift == 0:
        value = full >> shift
    elif fault == "halves_away_from_zero":
        magnitude = (np.abs(full) + (1 << (shift - 1))) >> shift
        value = np.sign(full) * magnitude
    else:
        # floor of (full / 2**shift + 1/2) rounds to nearest with halves up
        value = np.floor_divide(2 * full + (1 << shift), 1 << (shift + 1))
    if fault == "no_clamp":
        clamped = (value + (1 << 23)) % (1 << 24) - (1 << 23)
        acted = np.zeros(2, dtype=bool)
    else:
        clamped = np.clip(value, SUM_MIN, SUM_MAX)
        acted = clamped != value
    weighted = np.ones_like(coefs, dtype=bool) if fault == "saturation_without_coefficient" else coefs != 0
    from_towers = (weighted & part & (et == ET_MAX)).any(axis=1)
    if fault == "no_tower_saturation":
        from_towers[:] = False
    saturated = acted | from_towers
    flagged = np.array(error, dtype=bool)
    if fault == "error_of_every_tower":
        in_error = bool(flagged.any())
    elif fault == "error_of_taking_part":
        in_error = bool((flagged & (coefs != 0).any(axis=0) & part).any())
    else:
        in_error = bool((flagged & (coefs != 0).any(axis=0)).any())
    return int(clamped[0]), int(clamped[1]), bool(saturated[0]), bool(saturated[1]), in_error
