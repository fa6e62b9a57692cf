from gt_model.cluster import COLUMNS, find_clusters
from gt_model.config import DirectConfig, TriggerConfig
from gt_model.crc import crc16_words
from gt_model.stimulus import LinkSetup
from lane_latency import check_latency
from scenarios import run_seed, seeded
from traffic import configure, finish, start_traffic
from trigger_env import TriggerEnv

ORBIT = 64
STRIP_MAX = (1 << 14) - 1
ET_MAX = 65535
FRONT_END_OFFSET = 2


def tower(row, column):
    return COLUMNS * row + column


def strips_for(et, spread):
    """Five strips whose sum is et: spread evenly, or packed into the first strips."""
    if et > 5 * STRIP_MAX:
        raise ValueError(f"tower Et {et} needs more than five strips")
    if spread:
        return [et // 5 + (1 if k < et % 5 else 0) for k in range(5)]
    strips = []
    for _ in range(5):
        strips.append(min(et, STRIP_MAX))
        et -= strips[-1]
    return strips


class TowerSource:
    """Strips that give each tower the Et asked for, one crossing after the pulse.

    events maps a source crossing to {tower: Et} or {tower: (Et, spread)}. With unit taps and the
    identity map, tower t is link t, and a one-crossing pulse peaks at its own value.
    """

    def __init__(self, events):
        self.events = events

    def strips(self, crossing, link):
        entry = self.events.get(crossing, {}).get(link)
        if entry is None:
            return [0] * 5
        et, spread = entry if isinstance(entry, tuple) else (entry, False)
        return strips_for(et, spread)


def intended_et(entries):
    et = [0] * 32
    for index, entry in entries.items():
        value = entry[0] if isinstance(entry, tuple) else entry
        et[index] = min(value, ET_MAX)
    return et


def cluster_config(**changes):
    """Unit taps, shift 0 and the identity map, so that tower Et is the strip sum."""
    base = TriggerConfig(orbit_len=ORBIT, bx_offset=FRONT_END_OFFSET, taps=(1, 0, 0, 0, 0, 0), shift=0)
    return base.with_changes(**changes)


class ClusterRun:
    """One run of gt_top with tower events, scored on every lane of every crossing."""

    def __init__(self, dut, salt):
        self.dut = dut
        self.log = dut._log
        self.rng = seeded(run_seed(), salt)
        self.env = None
        self.traffic = None
        self.model = None
        self.events = {}
        self.errors = set()

    async def start(self, config, events, errors=(), orbits=2):
        """errors holds (link, source crossing) pairs sent with a wrong bunch count."""
        self.events = events
        self.errors = set(errors)
        env = self.env = TriggerEnv(self.dut)
        await env.reset()
        links = [LinkSetup(0, self.rng.randint(0, 7)) for _ in range(32)]
        links[0] = LinkSetup(0, 0)
        await configure(env, config, DirectConfig())

        def mutate(link, index, words, valid):
            if (link, index) in self.errors:
                words[0] ^= 0x5
                words[7] = crc16_words(words[:7])

        self.traffic = await start_traffic(env, orbit_length=ORBIT, crossings=orbits * ORBIT, links=links,
                                           source=TowerSource(events), mutate=mutate)
        return self.traffic

    async def finish(self):
        traffic = self.traffic
        self.model = await finish(self.env, traffic, self.log)
        traffic.failures += check_latency(self.env, traffic, self.model, self.log)
        assert traffic.checked >= len(traffic.captures) - 8, f"only {traffic.checked} frames compared"
        assert not traffic.failures, f"{len(traffic.failures)} mismatches, first: {traffic.failures[0]}"
        return self.model

    def frame(self, source_crossing):
        """The model's frame that carries the tower Et of a pulse sent in source_crossing."""
        capture = self.traffic.captures[source_crossing + 1].cycle
        frames = [f for f in self.model.frames if f.capture == capture]
        assert len(frames) == 1, f"no frame for source crossing {source_crossing}"
        return frames[0]

    def check_towers(self, source_crossing):
        """Checks that the crossing has exactly the tower Et asked for, and returns its frame."""
        frame = self.frame(source_crossing)
        want = intended_et(self.events[source_crossing])
        assert frame.towers.et == want, (
            f"source crossing {source_crossing}: tower Et {frame.towers.et} instead of {want}")
        return frame

    def describe(self, frame):
        clusters = frame.clusters
        text = ", ".join(
            f"t{c.tower} E {c.cluster_et} core {c.core} energy {c.energy} fg {int(c.fine_grain)} "
            f"iso {int(c.isolation)} err {int(c.error)}"
            for c in clusters.candidates
        )
        self.log.info("crossing %d bunch %d: %d candidates: %s", frame.xing, frame.bunch, clusters.count, text)


def candidate(frame, index):
    found = [c for c in frame.clusters.candidates if c.tower == index]
    assert found, f"no candidate at tower {index}, seeds {frame.clusters.seeds}"
    return found[0]


def compare_passes(candidate_result, iso_frac):
    """The isolation compare alone, without the edge rule."""
    total = candidate_result.cluster_et
    return 256 * (total - candidate_result.core) < iso_frac * total


def recompute(frame, config):
    towers = frame.towers
    return find_clusters(towers.et, towers.tower_error, towers.fine_grain, config)
