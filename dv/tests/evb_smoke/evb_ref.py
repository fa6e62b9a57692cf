"""Expected blocks and filter decisions of the event builder, from the specification."""

from dataclasses import dataclass, field

LINKS = 32
BUILDERS = 4
LINKS_PER_BUILDER = 8
CHANNELS = 25
SLOTS = 8
OK, MISSING, TIMEOUT, ERROR = range(4)
ENERGY_MAX = (1 << 28) - 1
TIME_OFF, TIME_FLAG, TIME_SUPPRESS, TIME_SUPPRESS_ALT = range(4)
TIME_CFG_W = 52
SLOT_BCAST_W = 190
# fields below the timing settings: the calibration bit of a broadcast, the calibration mode of the settings
BCAST_TAIL_W = 1
CFG_TAIL_W = 2


@dataclass
class Link:
    status: int = OK
    flag: int = 0
    mask: int = 0
    # late mask as the readout input reports it, with timing on
    late: int = 0
    entries: list = field(default_factory=list)
    doubles: list = field(default_factory=list)
    kept_sum: int = 0
    forced: int = 0
    other: int = 0


@dataclass
class Config:
    enable: int = 0
    minimum: int = 0
    maximum: int = ENERGY_MAX
    pedestal: int = 0
    thr_loss: int = 0
    # TIME_CFG.MODE in force when a slot is broadcast
    time_mode: int = TIME_OFF


def decide(links, cfg, calibration=False):
    """Decision fields as the output handler reads them. A calibration event is never rejected."""
    ok = [link for link in links if link.status == OK]
    kept = sum(link.kept_sum for link in ok)
    forced = sum(link.forced for link in ok)
    other = sum(link.other for link in ok)
    energy = min(max(kept - forced * cfg.pedestal + other * cfg.thr_loss, 0), ENERGY_MAX)
    above_min = int(energy > cfg.minimum)
    above_max = int(energy > cfg.maximum)
    in_window = int(above_min and not above_max)
    incomplete = int(len(ok) != len(links))
    reject = int(cfg.enable and not incomplete and not in_window and not calibration)
    return dict(reject=reject, incomplete=incomplete, filter_enable=cfg.enable,
                above_min=above_min, above_max=above_max, in_window=in_window,
                energy=energy, forced_count=forced, other_count=other)


def block_beats(builder, links, timing=False):
    """Beats of the data block of one builder, as 128-bit integers.

    With timing (a version 2 fragment) the eight tower words are followed by
    eight timing words, and a link closed with an error status has an empty
    late mask as it has an empty kept mask.
    """
    row = links[builder * LINKS_PER_BUILDER:(builder + 1) * LINKS_PER_BUILDER]
    status = 0
    towers = []
    timings = []
    channels = []
    for j, link in enumerate(row):
        status |= link.status << (2 * j)
        ded = int(any(link.doubles))
        towers.append((link.flag << 30) | (ded << 29) | link.mask)
        timings.append(link.late if link.status == OK else 0)
        for samples in link.entries:
            for k in range(3):
                channels.append(samples[2 * k] | (samples[2 * k + 1] << 16))
    if not timing:
        timings = []
    words = 1 + len(towers) + len(timings) + len(channels)
    beats = (words + 3) // 4
    header = ((0xB0 + builder) << 24) | (beats << 16) | status
    stream = [header] + towers + timings + channels
    stream += [0] * (4 * beats - len(stream))
    return [sum(stream[4 * b + k] << (32 * k) for k in range(4)) for b in range(beats)]


def random_late(rng, mask):
    """Late channels: some kept (flagged) and some not kept (dropped)."""
    late = 0
    for channel in range(CHANNELS):
        kept = (mask >> channel) & 1
        if rng.random() < (0.3 if kept else 0.1):
            late |= 1 << channel
    return late


def random_link(rng, style, status=OK, timing=False):
    link = Link(status=status, flag=rng.randrange(4))
    if status != OK:
        # a link closed without data may report any late mask, the block shows none
        if timing:
            link.late = rng.getrandbits(CHANNELS)
        return link
    if style == "full":
        mask = (1 << CHANNELS) - 1
    elif style == "empty":
        mask = 0
    elif style == "dense":
        mask = rng.getrandbits(CHANNELS)
    else:
        mask = 0
        for _ in range(rng.choice((0, 0, 1, 1, 2, 3, 5, 9))):
            mask |= 1 << rng.randrange(CHANNELS)
    link.mask = mask
    if timing:
        link.late = random_late(rng, mask)
    count = bin(mask).count("1")
    link.entries = [[rng.randrange(0x8000) for _ in range(6)] for _ in range(count)]
    link.doubles = [rng.random() < 0.02 for _ in range(count)]
    link.kept_sum = sum(max(samples) for samples in link.entries)
    link.forced = rng.randint(0, count)
    link.other = count - link.forced
    return link


def random_event(rng, style="sparse", bad_rate=0.0, timing=False):
    links = []
    for _ in range(LINKS):
        status = OK
        if rng.random() < bad_rate:
            status = rng.choice((MISSING, TIMEOUT, ERROR))
        link_style = style if style != "mixed" else rng.choice(("sparse", "sparse", "dense",
                                                                "empty"))
        links.append(random_link(rng, link_style, status, timing))
    return links


def close_word(slot, link):
    if link.status != OK:
        return (slot << 33) | (link.status << 31)
    return ((slot << 33) | (link.status << 31) | (link.kept_sum << 10) | (link.forced << 5)
            | link.other)


def meta_word(link):
    """gt_rin_meta_t: status, flag, kept mask and late mask."""
    mask = link.mask if link.status == OK else 0
    return (link.status << 52) | (link.flag << 50) | (mask << 25) | link.late


def bcast_word(slot, time_mode, calibration=False):
    """gt_slot_bcast_t with the slot, the timing mode and the calibration bit set and the rest zero."""
    return ((slot << (SLOT_BCAST_W - 3)) | (time_mode << (TIME_CFG_W - 2 + BCAST_TAIL_W))
            | int(calibration))


def entry_word(samples):
    return sum(s << (8 + 16 * k) for k, s in enumerate(samples))


def readout_cfg(cfg):
    """gt_readout_cfg_t with the filter fields and the timing mode set and the rest zero."""
    filter_fields = ((cfg.enable << 88) | (cfg.minimum << 60) | (cfg.maximum << 32)
                     | (cfg.pedestal << 16) | cfg.thr_loss)
    return ((filter_fields << (TIME_CFG_W + CFG_TAIL_W))
            | (cfg.time_mode << (TIME_CFG_W - 2 + CFG_TAIL_W)))


def decision_fields(value):
    return dict(reject=(value >> 65) & 1, incomplete=(value >> 64) & 1,
                filter_enable=(value >> 63) & 1, above_min=(value >> 62) & 1,
                above_max=(value >> 61) & 1, in_window=(value >> 60) & 1,
                energy=(value >> 32) & ENERGY_MAX, forced_count=(value >> 16) & 0xFFFF,
                other_count=value & 0xFFFF)


def check_reference():
    """The reference against a hand-worked block and energy."""
    link = Link(status=OK, flag=2, mask=0b101, entries=[[1, 2, 3, 4, 5, 6], [7, 8, 9, 10, 11, 12]],
                doubles=[False, True], kept_sum=18, forced=1, other=1)
    links = [Link() for _ in range(LINKS)]
    links[8] = link
    links[9] = Link(status=TIMEOUT)
    beats = block_beats(1, links)
    words = [(b >> (32 * k)) & 0xFFFFFFFF for b in beats for k in range(4)]
    assert len(beats) == 4
    assert words[0] == 0xB1040000 | (TIMEOUT << 2)
    assert words[1] == (2 << 30) | (1 << 29) | 0b101
    assert words[2] == 0
    assert words[9:15] == [0x20001, 0x40003, 0x60005, 0x80007, 0xA0009, 0xC000B]
    assert words[15] == 0
    cfg = Config(enable=1, minimum=10, maximum=100, pedestal=5, thr_loss=3)
    d = decide(links, cfg)
    assert d["incomplete"] == 1 and d["reject"] == 0 and d["energy"] == 16
    links[9] = Link()
    d = decide(links, cfg)
    assert d["in_window"] == 1 and d["reject"] == 0
    d = decide(links, Config(enable=1, minimum=16, maximum=100, pedestal=5, thr_loss=3))
    assert d["above_min"] == 0 and d["reject"] == 1
    d = decide(links, Config(enable=1, minimum=0, maximum=100, pedestal=40, thr_loss=3))
    assert d["energy"] == 0 and d["above_min"] == 0

    # the same block with timing: a late kept channel, a late dropped one, and
    # the timed-out link's stale late mask left out
    link.late = 0b11
    links[9] = Link(status=TIMEOUT, late=0x1FFFFFF)
    beats = block_beats(1, links, timing=True)
    words = [(b >> (32 * k)) & 0xFFFFFFFF for b in beats for k in range(4)]
    assert len(beats) == 6
    assert words[0] == 0xB1060000 | (TIMEOUT << 2)
    assert words[1] == (2 << 30) | (1 << 29) | 0b101
    assert words[9:17] == [0b11, 0, 0, 0, 0, 0, 0, 0]
    assert words[17:23] == [0x20001, 0x40003, 0x60005, 0x80007, 0xA0009, 0xC000B]
    assert words[23] == 0
    # timing adds exactly two beats whatever the number of channel words
    for kept in range(8):
        links[8] = Link(mask=(1 << kept) - 1, entries=[[0] * 6] * kept, doubles=[False] * kept)
        assert len(block_beats(1, links, True)) == len(block_beats(1, links)) + 2


check_reference()
