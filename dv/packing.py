def pack(fields):
    """Pack (value, width) pairs, first pair in the highest bits, each value cut to its width."""
    value = 0
    for field, width in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def tag_word(tag):
    return pack([(tag["bc0"], 1), (tag["bunch"], 12), (tag["xing"], 16)])


def et_word(tag, error, et):
    """Crossing tag, tower error bits and the 16-bit tower energies, tower 0 lowest."""
    return pack([(tag_word(tag), 29), (error, 32)] + [(e, 16) for e in reversed(et)])


def array_pack(elements, width):
    """Packed array [n-1:0][width-1:0], element 0 in the low bits."""
    word = 0
    for index, element in enumerate(elements):
        assert 0 <= element < 1 << width
        word |= element << (index * width)
    return word


class Layout:
    """A packed struct, first field in the highest bits."""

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


# layouts seen by both the latency buffer and the event builder
TIMING = Layout(
    ("running", 1), ("xing_start", 1), ("phase", 3), ("bunch", 12), ("orbit", 32),
    ("xing", 16), ("bc0", 1), ("l1a", 1), ("resync", 1), ("ecr", 1),
)
RECORD = Layout(
    ("prim_single", 1), ("prim_bad", 1), ("flag_single", 1), ("flag_bad", 1),
    ("cand_single", 1), ("cand_bad", 1), ("met", 52), ("cand_count", 4), ("cand", 128),
    ("cet", 256), ("fine_grain", 32), ("tower_error", 32), ("in_window", 1), ("above_max", 1),
    ("above_min", 1), ("bc0_tag", 1), ("bunch", 12), ("total", 21), ("quadrant", 76),
    ("flag", 64), ("class_code", 64), ("halo_missing", 8),
)
CAL_MARK = Layout(("calibration", 1), ("step", 3), ("pulse", 8), ("amplitude", 12))
CAL_CROSSING = Layout(("begins", 1), ("open", 1), ("step", 3), ("pulse", 8), ("amplitude", 12))
DESC = Layout(("renumbered", 1), ("event_type", 3), ("event_number", 24), ("bunch", 12),
              ("orbit", 32), ("slot", 3), ("cal", CAL_MARK.width), ("record", RECORD.width))
