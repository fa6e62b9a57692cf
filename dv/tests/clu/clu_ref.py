"""Cluster finder as doc/interface.rst specifies it, for the unit bench."""

ROWS, COLS = 4, 8
TOWERS = ROWS * COLS
ET_MAX = 0xFFFF
MAX_CANDIDATES = 8


def in_tile(row, col):
    return 0 <= row < ROWS and 0 <= col < COLS


def neighbours(tower):
    """In-tile towers at most one row and one column away, without the tower."""
    row, col = divmod(tower, COLS)
    return [r * COLS + c for r in (row - 1, row, row + 1) for c in (col - 1, col, col + 1)
            if in_tile(r, c) and (r, c) != (row, col)]


def is_seed(et, tower, seed_thr):
    if et[tower] <= seed_thr:
        return False
    for other in neighbours(tower):
        if other < tower and not et[tower] > et[other]:
            return False
        if other > tower and not et[tower] >= et[other]:
            return False
    return True


def block_sum(et, rows, cols):
    return sum(et[r * COLS + c] for r in rows for c in cols if in_tile(r, c))


def candidate(et, error, fine_grain, tower, cfg):
    row, col = divmod(tower, COLS)
    block = [tower] + neighbours(tower)
    energy_sum = sum(et[t] for t in block)
    if any(et[t] == ET_MAX for t in block):
        energy = 255
    else:
        energy = min(255, energy_sum >> cfg["shift"])
    core = max(block_sum(et, rows, cols)
               for rows in ((row - 1, row), (row, row + 1))
               for cols in ((col - 1, col), (col, col + 1)))
    edge = row in (0, ROWS - 1) or col in (0, COLS - 1)
    isolated = not edge and 256 * (energy_sum - core) < cfg["iso_frac"] * energy_sum
    in_error = any((error >> t) & 1 for t in block)
    return (tower << 11) | (((fine_grain >> tower) & 1) << 10) | (int(isolated) << 9) \
        | (int(in_error) << 8) | energy


def candidates(et, error, fine_grain, cfg):
    """Count and the eight 16-bit positions, in tower order, unused ones zero."""
    seeds = [t for t in range(TOWERS) if is_seed(et, t, cfg["seed_thr"])]
    assert len(seeds) <= MAX_CANDIDATES
    words = [candidate(et, error, fine_grain, t, cfg) for t in seeds]
    return len(seeds), words + [0] * (MAX_CANDIDATES - len(words))
