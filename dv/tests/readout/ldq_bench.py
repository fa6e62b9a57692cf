from cocotb.triggers import FallingEdge

from gt_model.fragments import words_of
from gt_model.ldq import BUFFER_BEATS, reservation
from readout_env import SINK_HOLD, SINK_READY

# the spare reservation of a truncated copy counts for headers transferred this many cycles after its trailer
FREE_AFTER = 2


class MainControl:
    """Holds and releases the main port from falling edges, so that a header is transferred or a fragment
    is held in a chosen cycle. It drives the sink's mode itself, READY or HOLD only, and books every beat
    that the next rising edge takes."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.mode = int(env.dut.sink_mode.value)
        self.cycle = None
        # beats taken of the fragment in transfer, 0 between fragments
        self.taken = 0
        self.headers = []

    def set(self, mode):
        self.dut.sink_mode.value = mode
        self.mode = mode

    @property
    def presented(self):
        return str(self.dut.m_axis_tvalid.value) == "1"

    async def tick(self):
        await FallingEdge(self.dut.clk)
        self.cycle = int(self.dut.cycle.value)
        return self.cycle

    def taking(self):
        return self.mode == SINK_READY

    def book(self):
        """Account for the beat that the coming rising edge takes; True when it is a last beat."""
        if not self.taking() or not self.presented:
            return False
        if self.taken == 0:
            self.headers.append((self.cycle, words_of(int(self.dut.m_axis_tdata.value))[3] & 0xFFFF))
        self.taken += 1
        if str(self.dut.m_axis_tlast.value) == "1":
            self.taken = 0
            return True
        return False

    async def hold_at(self, cycle):
        while await self.tick() < cycle:
            self.book()
        self.set(SINK_HOLD)

    async def wait_presented(self):
        """Under HOLD, the cycle in which the next beat is first seen presented."""
        while True:
            await self.tick()
            if self.presented:
                return self.cycle

    async def release_at(self, cycle):
        """READY from the rising edge of `cycle` on, booking beats from there."""
        while await self.tick() < cycle:
            self.book()
        self.set(SINK_READY)
        return self.book()

    async def pass_fragment(self, at=None):
        """Let the fragment at the port through and hold again behind its last beat; returns its header cycle."""
        last = await self.release_at(at or self.cycle + 1)
        header = self.headers[-1][0]
        while not last:
            await self.tick()
            last = self.book()
        await self.tick()
        self.set(SINK_HOLD)
        return header

    async def follow(self, until, hold_after=None, after=0):
        """Book beats until cycle `until`, or hold once `hold_after` beats of a fragment whose header was
        taken after cycle `after` have gone; returns True when it held."""
        while await self.tick() < until:
            if hold_after is not None and self.taken >= hold_after and self.headers[-1][0] > after:
                self.set(SINK_HOLD)
                return True
            self.book()
        return False


class MainWatch(MainControl):
    """Books the beats of the main port as its sink takes them, whatever drives the sink."""

    def taking(self):
        return str(self.dut.m_axis_tready.value) == "1"

    async def run(self):
        while True:
            await self.tick()
            self.book()


def spec_admission(choices, before):
    """Admission of the selected fragments with headers before cycle `before` while the local port takes
    no word: admitted when the fill plus S is at most 1,024, where the spare reservation of a truncated
    copy leaves the fill for headers from FREE_AFTER cycles after its trailer on. Returns per index
    (admitted, fits only because a spare has left, fill seen)."""
    reserved, frees, result = 0, [], {}
    for choice in choices:
        frag = choice.fragment
        if not choice.selected or frag.header_cycle >= before:
            continue
        header = frag.header_cycle
        freed = sum(beats for trailer, beats in frees if trailer + FREE_AFTER <= header)
        fill = reserved - freed
        admitted = fill + choice.size <= BUFFER_BEATS
        late = any(fill + beats + choice.size > BUFFER_BEATS for trailer, beats in frees
                   if trailer + FREE_AFTER <= header)
        result[choice.index] = (admitted, admitted and late, fill)
        if not admitted:
            continue
        reserved += choice.size
        sent = reservation(len(frag.beats))
        if frag.truncated and sent < choice.size:
            frees.append((frag.trailer_cycle, choice.size - sent))
    return result, reserved - sum(beats for _, beats in frees)


def relative_stream(run):
    """Main beats taken in the run as (cycle from the plan's first, data, last)."""
    first = run.plan.first
    return [(b[0] - first, b[1], b[2]) for segment in run.env.beats() for b in segment if b[0] >= first]


def relative_throttle(run):
    first = run.plan.first
    return [(c - first, s) for c, s in run.env.throttle() if c >= first]
