from dataclasses import dataclass, field

ROWS = 4
COLUMNS = 8
NUM_TOWERS = ROWS * COLUMNS
MAX_CANDIDATES = 8
ET_MAX = 65535
ENERGY_MAX = 255


@dataclass(frozen=True)
class Candidate:
    tower: int
    energy: int
    fine_grain: bool
    isolation: bool
    error: bool
    cluster_et: int = 0
    core: int = 0
    saturated: bool = False

    @property
    def word(self):
        return (
            (self.tower & 0x1F) << 11
            | int(self.fine_grain) << 10
            | int(self.isolation) << 9
            | int(self.error) << 8
            | (self.energy & 0xFF)
        )


@dataclass
class ClusterResult:
    seeds: list = field(default_factory=list)
    candidates: list = field(default_factory=list)

    @property
    def count(self):
        return len(self.candidates)

    @property
    def words(self):
        """The eight 16-bit positions, unused ones zero."""
        return [c.word for c in self.candidates] + [0] * (MAX_CANDIDATES - self.count)


def tower_index(row, column):
    return COLUMNS * row + column


def in_tile(row, column):
    return 0 <= row < ROWS and 0 <= column < COLUMNS


def on_edge(row, column):
    return row in (0, ROWS - 1) or column in (0, COLUMNS - 1)


def neighbours(row, column):
    """In-tile neighbours as (row, column, before), before meaning earlier in tower order."""
    result = []
    for d_row in (-1, 0, 1):
        for d_column in (-1, 0, 1):
            if (d_row, d_column) == (0, 0):
                continue
            r, c = row + d_row, column + d_column
            if in_tile(r, c):
                result.append((r, c, (d_row, d_column) < (0, 0)))
    return result


def is_seed(et, row, column, threshold):
    own = et[tower_index(row, column)]
    if own <= threshold:
        return False
    for r, c, before in neighbours(row, column):
        other = et[tower_index(r, c)]
        if before and not own > other:
            return False
        if not before and own < other:
            return False
    return True


def cluster_candidate(et, tower_error, fine_grain, row, column, shift, iso_frac):
    def value(r, c):
        return et[tower_index(r, c)] if in_tile(r, c) else 0

    block = [(row, column)] + [(r, c) for r, c, _ in neighbours(row, column)]
    total = sum(value(r, c) for r, c in block)
    saturated = any(value(r, c) == ET_MAX for r, c in block)
    energy = ENERGY_MAX if saturated else min(ENERGY_MAX, total >> shift)

    cores = []
    for rows in ((row - 1, row), (row, row + 1)):
        for columns in ((column - 1, column), (column, column + 1)):
            cores.append(sum(value(r, c) for r in rows for c in columns))
    core = max(cores)

    isolation = not on_edge(row, column) and 256 * (total - core) < iso_frac * total
    error = any(tower_error[tower_index(r, c)] for r, c in block)
    return Candidate(
        tower=tower_index(row, column),
        energy=energy,
        fine_grain=bool(fine_grain[tower_index(row, column)]),
        isolation=isolation,
        error=bool(error),
        cluster_et=total,
        core=core,
        saturated=saturated,
    )


def find_clusters(et, tower_error, fine_grain, config):
    """Candidates of one aligned crossing in tower order."""
    result = ClusterResult()
    for row in range(ROWS):
        for column in range(COLUMNS):
            if not is_seed(et, row, column, config.clu_seed):
                continue
            result.seeds.append(tower_index(row, column))
            result.candidates.append(
                cluster_candidate(et, tower_error, fine_grain, row, column, config.clu_shift, config.clu_iso_frac)
            )
    if result.count > MAX_CANDIDATES:
        raise AssertionError(f"{result.count} seeds in one tile")
    return result
