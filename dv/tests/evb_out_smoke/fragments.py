"""Port layouts of the output handler and the fragments expected from them."""

import zlib

from packing import Layout, array_pack

TOWERS = 32
BUILDERS = 4
CANDIDATES = 8
VERSION = 1
NORMAL, EMPTY, REJECTED, LOST, FLUSHED = range(5)
MASK32 = (1 << 32) - 1


def words_to_beat(words):
    return array_pack([w & MASK32 for w in words], 32)


def beat_words(beat):
    return [(beat >> (32 * k)) & MASK32 for k in range(4)]


MET = Layout(("enable", 1), ("error", 1), ("saturated_x", 1), ("saturated_y", 1), ("ex", 24),
             ("ey", 24))

DECISION = Layout(
    ("reject", 1), ("incomplete", 1), ("filter_enable", 1), ("above_min", 1),
    ("above_max", 1), ("in_window", 1), ("energy", 28), ("forced_count", 16),
    ("other_count", 16),
)


def random_record(rng):
    # a bad candidate part comes from the latency buffer as count 0, zero positions and zero sums
    cand_bad = int(rng.random() < 0.2)
    count = 0 if cand_bad else rng.randint(0, CANDIDATES)
    cands = [rng.getrandbits(16) for _ in range(count)] + [0] * (CANDIDATES - count)
    return dict(
        prim_single=rng.getrandbits(1), prim_bad=rng.getrandbits(1),
        flag_single=rng.getrandbits(1), flag_bad=rng.getrandbits(1),
        cand_single=int(not cand_bad and rng.random() < 0.2), cand_bad=cand_bad,
        cand_count=count, cand=cands, met=0 if cand_bad else rng.getrandbits(MET.width),
        cet=[rng.getrandbits(8) for _ in range(TOWERS)],
        fine_grain=rng.getrandbits(32), tower_error=rng.getrandbits(32),
        in_window=rng.getrandbits(1), above_max=rng.getrandbits(1),
        above_min=rng.getrandbits(1), bc0_tag=rng.getrandbits(1), bunch=rng.getrandbits(12),
        total=rng.getrandbits(21), quadrant=[rng.getrandbits(19) for _ in range(4)],
        flag=[rng.getrandbits(2) for _ in range(TOWERS)],
        class_code=[rng.randrange(3) for _ in range(TOWERS)],
        halo_missing=rng.getrandbits(8),
    )


def random_decision(rng, reject):
    return dict(
        reject=int(reject), incomplete=rng.getrandbits(1), filter_enable=rng.getrandbits(1),
        above_min=rng.getrandbits(1), above_max=rng.getrandbits(1),
        in_window=rng.getrandbits(1), energy=rng.getrandbits(28),
        forced_count=rng.getrandbits(16), other_count=rng.getrandbits(16),
    )


def random_block(rng, builder, length):
    """A block of `length` beats whose first word is the block header."""
    beats = [rng.getrandbits(128) for _ in range(length)]
    header = (0xB0 + builder) << 24 | length << 16 | rng.getrandbits(16)
    beats[0] = (beats[0] & ~MASK32) | header
    return beats


def record_status(record):
    enable = MET.unpack(record["met"])["enable"]
    return (record["prim_single"] | record["prim_bad"] << 1 | record["flag_single"] << 2
            | record["flag_bad"] << 3 | record["cand_single"] << 10 | record["cand_bad"] << 11
            | enable << 13)


def sum_words(met):
    """The sum words of EX and EY."""
    sums = MET.unpack(met)
    head = sums["enable"] << 31 | sums["error"] << 30
    return [head | sums["saturated_x"] << 29 | sums["ex"],
            head | sums["saturated_y"] << 29 | sums["ey"]]


def decision_status(decision):
    return (decision["filter_enable"] << 4 | decision["above_min"] << 5
            | decision["above_max"] << 6 | decision["in_window"] << 7
            | decision["incomplete"] << 8)


def header_beat(event_number, event_type, bunch, orbit, status, length):
    return words_to_beat([
        0xF0 << 24 | event_number,
        event_type << 29 | VERSION << 25 | bunch,
        orbit,
        status << 16 | length,
    ])


def trigger_beats(record):
    cet = record["cet"]
    window = (record["in_window"] << 31 | record["above_max"] << 30 | record["above_min"] << 29
              | record["bc0_tag"] << 12 | record["bunch"])
    return [
        array_pack(cet[:16], 8),
        array_pack(cet[16:], 8),
        words_to_beat([record["fine_grain"], record["tower_error"], window, record["total"]]),
        words_to_beat(record["quadrant"]),
    ]


def cal_word(mark):
    """Calibration word {5'b0, step[2:0], pulse[7:0], 4'b0, amplitude[11:0]}, zero for other events."""
    if not mark:
        return 0
    return mark["step"] << 24 | mark["pulse"] << 16 | mark["amplitude"]


def flag_beats(record, decision, mark=None):
    return [
        array_pack(record["flag"] + record["class_code"], 2),
        words_to_beat([decision["energy"],
                       decision["forced_count"] << 16 | decision["other_count"],
                       record["halo_missing"], cal_word(mark)]),
    ]


def cand_beats(record):
    return [
        words_to_beat([0xC0 << 24 | record["cand_count"], *sum_words(record["met"]), 0]),
        array_pack(record["cand"], 16),
    ]


def beat_bytes(beats):
    return b"".join(beat.to_bytes(16, "little") for beat in beats)


def trailer_beat(sent, truncated=False):
    """Trailer after the beats `sent`, with their zlib CRC-32."""
    crc = zlib.crc32(beat_bytes(sent))
    return words_to_beat([crc, 0xF1 << 24 | (len(sent) + 1), int(truncated), 0])


def expected_fragment(desc, decision=None, blocks=None):
    """Beats of the fragment for a descriptor, its decision and blocks."""
    kind = desc["event_type"]
    record = desc["record"]
    number = desc["event_number"]
    marked = desc.get("renumbered", 0) << 9
    mark = desc.get("cal_mark")
    calibration = int(mark is not None) << 12
    if kind == NORMAL and decision["reject"]:
        status = record_status(record) | decision_status(decision) | marked
        beats = [header_beat(number, REJECTED, desc["bunch"], desc["orbit"], status, 2)]
    elif kind == NORMAL:
        status = record_status(record) | decision_status(decision) | marked | calibration
        data = [beat for block in blocks for beat in block]
        length = 1 + 4 + 2 + 2 + len(data) + 1
        beats = [header_beat(number, NORMAL, desc["bunch"], desc["orbit"], status, length)]
        beats += (trigger_beats(record) + flag_beats(record, decision, mark) + cand_beats(record)
                  + data)
    elif kind == EMPTY:
        beats = [header_beat(number, EMPTY, desc["bunch"], desc["orbit"],
                             record_status(record) | marked | calibration, 2)]
    else:
        beats = [header_beat(number, kind, 0, 0, marked, 2)]
    return beats + [trailer_beat(beats)]
