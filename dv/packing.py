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
