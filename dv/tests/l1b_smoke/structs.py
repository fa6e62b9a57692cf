"""Bit layouts of the packed structs at the latency-buffer ports, first field highest."""

TOWERS = 32


class Layout:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            if isinstance(value, (list, tuple)):
                value = array_pack(value, width // len(value))
            assert 0 <= value < 1 << width, name
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


def array_pack(elements, width):
    """Packed array [n-1:0][width-1:0], element 0 in the low bits."""
    word = 0
    for index, element in enumerate(elements):
        assert 0 <= element < 1 << width
        word |= element << (index * width)
    return word


def array_unpack(word, count, width):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


TIMING = Layout(
    ("running", 1), ("xing_start", 1), ("phase", 3), ("bunch", 12), ("orbit", 32),
    ("xing", 16), ("bc0", 1), ("l1a", 1), ("resync", 1), ("ecr", 1),
)
TAG = [("tag_bc0", 1), ("tag_bunch", 12), ("tag_xing", 16)]
PRIM = Layout(*TAG, ("tower_error", 32), ("fine_grain", 32), ("cet", 256))
SUMS = Layout(*TAG, ("quadrant", 76), ("total", 21), ("above_min", 1), ("above_max", 1),
              ("in_window", 1))
SRFLAGS = Layout(*TAG, ("halo_missing", 8), ("tower_error", 32), ("class_code", 64),
                 ("flag", 64))
CANDS = Layout(*TAG, ("count", 4), ("cand", 128))
READOUT_CFG = Layout(
    ("latency", 10), ("zs_mode", 2), ("zs_normal", 16), ("zs_minimal", 16),
    ("force_mask", 32 * 25), ("timeout", 8), ("filter_enable", 1), ("filter_min", 28),
    ("filter_max", 28), ("filter_pedestal", 16), ("filter_thr_loss", 16),
)
INJECT = Layout(("target", 3), ("link", 5), ("bit_a", 7), ("bit_b", 7))
RECORD = Layout(
    ("prim_single", 1), ("prim_bad", 1), ("flag_single", 1), ("flag_bad", 1),
    ("cand_single", 1), ("cand_bad", 1), ("cand_count", 4), ("cand", 128), ("cet", 256), ("fine_grain", 32), ("tower_error", 32), ("in_window", 1),
    ("above_max", 1), ("above_min", 1), ("bc0_tag", 1), ("bunch", 12), ("total", 21),
    ("quadrant", 76), ("flag", 64), ("class_code", 64), ("halo_missing", 8),
)
DESC = Layout(("renumbered", 1), ("event_type", 3), ("event_number", 24), ("bunch", 12), ("orbit", 32),
              ("slot", 3), ("record", RECORD.width))
BCAST = Layout(("slot", 3), ("event_number", 24), ("bunch", 12), ("flag", 64),
               ("zs_mode", 2), ("zs_normal", 16), ("zs_minimal", 16))
EVENTS = Layout(("ecc_single", 1), ("ecc_double", 1), ("stale", 1), ("empty_event", 1),
                ("lost_event", 1), ("run_merge", 1))

NORMAL, EMPTY, REJECTED, LOST, FLUSHED = range(5)
READY, WARNING, BUSY, FULL, OUT_OF_SYNC = range(5)
FORCED_FLAGS = array_pack([3] * TOWERS, 2)
