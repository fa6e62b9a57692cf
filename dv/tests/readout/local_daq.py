import os
from dataclasses import dataclass, field

from gt_model.ldq import (
    EVERY_KIND, WORDS_PER_BEAT, Admission, LdqConfig, counted, local_fragments, main_fragments, match, pair_releases,
    select,
)
from gt_model.regs import REGS

# a word of a pair that has reached the buffer is presented within this many cycles of the pair's last beat
PRESENT_BOUND = 8


def default_local():
    """LDQ_CFG fields and local sink (mode, stall percent) that READOUT_LDQ gives every readout run:
    unset leaves the port alone, a number selects every kind with that much random backpressure."""
    text = os.environ.get("READOUT_LDQ")
    if not text:
        return None, None
    stall = int(text)
    return dict(EVERY_KIND), (1 if stall else 0, stall)


@dataclass
class Segment:
    """What one reset epoch of a run shows on both ports."""

    main: list
    words: list
    last: bool
    choices: list = None
    admission: Admission = None
    local: list = None
    tail: list = None
    arrived: list = field(default_factory=list)
    matched: bool = True


class LocalDaqCheck:
    """The local port of one readout run against its main port and the local-DAQ model."""

    def __init__(self, run, exact=True, ready_from=None, open_end=False, draining=False):
        self.run = run
        self.draining = draining
        self.exact = exact
        self.ready_from = ready_from
        self.open_end = open_end
        self.failures = []
        since = run.since
        writes = [a for a in run.accesses() if a.write and not a.error]
        self.config = LdqConfig(writes, run.resets())
        main = [[b for b in segment if b[0] > since] for segment in run.env.beats()]
        words = [[w for w in segment if w[0] > since] for segment in run.env.ldq_words()]
        if len(main) != len(words):
            self.failures.append(f"{len(main)} reset epochs in the main log, {len(words)} in the local one")
        count = min(len(main), len(words))
        self.segments = [Segment(main[k], words[k], k == count - 1) for k in range(count)
                         if main[k] or words[k] or k == count - 1]

    @property
    def final(self):
        return self.segments[-1]

    def check(self):
        for segment in self.segments:
            self._segment(segment)
        return self.failures

    def _segment(self, segment):
        frags = main_fragments(segment.main)
        segment.choices = select(frags, self.config)
        segment.local, segment.tail = local_fragments(segment.words)
        segment.arrived, failures = match(segment.local, segment.choices)
        self.failures += failures
        segment.matched = not failures
        seen = set(segment.arrived)
        releases = pair_releases(segment.local, segment.tail)
        segment.admission = Admission(segment.choices, releases, observed=lambda index: index in seen).run()
        self.failures += segment.admission.failures
        admitted = [c.index for c in segment.admission.admitted if c.fragment.complete]
        if self.exact and admitted != segment.arrived:
            self._explain(segment, admitted)
        self._tail(segment)
        # the cycles of the main beats are known only for local fragments that matched
        if segment.last and self.ready_from is not None and segment.matched:
            self._timing(segment)

    def _explain(self, segment, admitted):
        copied, arrived = set(admitted), set(segment.arrived)
        capacity = segment.admission.capacity
        # admitted fragments after the last one seen may still wait in the buffer at a reset, or at the
        # end with the port stopped
        waiting = max(arrived, default=-1) if not segment.last or self.open_end else None
        for choice in segment.choices:
            if choice.index in copied and choice.index not in arrived:
                if waiting is not None and choice.index > waiting:
                    continue
                self.failures.append(f"{choice.fragment.name()} admitted (fill {choice.fill[1]} of "
                                     f"{capacity} before it), not seen on the local port")
            elif choice.index in arrived and choice.index not in copied:
                self.failures.append(f"{choice.fragment.name()} seen on the local port, the model drops it "
                                     f"(fill {choice.fill[1]} of {capacity} before its {choice.size} beats)")

    def _tail(self, segment):
        if not segment.tail:
            return
        if segment.last and not self.open_end:
            self.failures.append(f"{len(segment.tail)} local words after the last tlast, from cycle "
                                 f"{segment.tail[0][0]}")
            return
        words = [w[1] for w in segment.tail]
        after = max(segment.arrived, default=-1)
        following = [c for c in segment.admission.admitted if c.index > after]
        if not following or following[0].fragment.words[:len(words)] != words:
            self.failures.append(f"{len(words)} local words without tlast from cycle {segment.tail[0][0]} are no "
                                 "prefix of the next admitted fragment")

    def _timing(self, segment):
        """With tready high from `ready_from`: the words of a pair in consecutive cycles, and a pair's first
        word as soon as the word before it has gone or within 8 cycles of the pair's last beat."""
        by_index = {c.index: c.fragment for c in segment.choices}
        start = self.ready_from
        previous = None
        late = []
        for entries, index in zip(segment.local, segment.arrived):
            frag = by_index[index]
            beats = len(frag.beats)
            for position, entry in enumerate(entries):
                taken = entry[0]
                bound = start if previous is None else max(previous + 1, start)
                if position % (2 * WORDS_PER_BEAT) == 0:
                    pair_end = min(position // WORDS_PER_BEAT + 1, beats - 1)
                    bound = max(bound, frag.cycles[pair_end] + PRESENT_BOUND)
                if taken >= start and taken > bound:
                    late.append(f"{frag.name()} word {position} taken in cycle {taken}, due by {bound}")
                previous = taken
        self.failures += late[:5] + ([f"... {len(late) - 5} more late words"] if len(late) > 5 else [])

    # registers at the end of the run

    def clears(self, name, field_name):
        address = REGS.address(name)
        return [a.cycle for a in self.run.accesses()
                if a.write and not a.error and a.address == address and REGS[name].decode(a.data)[field_name]]

    async def read_registers(self, env):
        segment = self.final
        failures = []
        admission = segment.admission
        counter_clears = self.clears("CMD", "COUNTER_CLEAR")
        irq_clears = self.clears("IRQ_STATUS", "LDQ_DROP")
        arrived = [c for c in admission.choices if c.index in set(segment.arrived)]
        missing = [c for c in admission.choices if c.selected and c.index not in set(segment.arrived)]
        if segment.last and self.open_end:
            missing = [c for c in missing if not c.admitted]
            arrived += [c for c in admission.admitted if c.index not in set(segment.arrived)]
        copied = await env.read_field("LDQ_COPIED", "VALUE")
        dropped = await env.read_field("LDQ_DROPPED", "VALUE")
        irq = await env.read_field("IRQ_STATUS", "LDQ_DROP")
        status = REGS["LDQ_STATUS"].decode(await env.read_reg("LDQ_STATUS"))
        read_cycle = env.apb_log[-1].cycle
        expected = dict(
            copied=counted(arrived, counter_clears),
            dropped=counted(missing, counter_clears),
            irq=tuple(int(n > 0) for n in counted(missing, irq_clears)),
            fill=admission.fill_after(read_cycle),
            high_water=admission.high_water,
        )
        seen = dict(copied=copied, dropped=dropped, irq=irq, fill=status["FILL"], high_water=status["HIGH_WATER"])
        # words still leave while the registers are read
        if self.draining:
            expected["fill"] = (0, expected["fill"][1])
        # any write of LDQ_STATUS clears the high-water mark
        if any(a.write and a.address == REGS.address("LDQ_STATUS") for a in self.run.accesses()):
            del expected["high_water"]
        for key, (least, most) in expected.items():
            if not least <= seen[key] <= most:
                span = f"{least}" if least == most else f"{least} to {most}"
                failures.append(f"register {key} {seen[key]}, expected {span}")
        self.registers = seen
        return failures

    def summary(self):
        segment = self.final
        selected = [c for c in segment.choices if c.selected]
        open_ones = [c for c in selected if c.open]
        text = (f"{len(segment.choices)} main fragments, {len(selected)} selected, {len(segment.arrived)} copied, "
                f"{len(selected) - len(segment.arrived)} not copied, {len(segment.words)} local words")
        if open_ones:
            text += f", {len(open_ones)} decisions left open"
        return ("still sending at the end, " if self.draining else "") + text
