"""Cycle-level bench for the latency buffer with an independent expectation model."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from packing import CAL_CROSSING, CAL_MARK, DESC, RECORD, TIMING, array_pack
from structs import (
    BCAST, BUSY, CANDS, EMPTY, EVENTS, FLUSHED, FORCED_FLAGS, INJECT, LOST, MET, MET_SUMS, NORMAL,
    PRIM,
    READOUT_CFG, READY, SRFLAGS, SUMS, TIME_SETTINGS, TIME_SETTINGS_OFF, TOWERS, WARNING,
)

ORBIT_LEN = 64
FIFO_DEPTH = 64
SLOTS = 8
RUN_DEPTH = 16
EVENT_MASK = (1 << 24) - 1
# trigger-path results of crossing X arrive in crossing X + 3, the flags in X + 5
PRIM_DELAY, PRIM_PHASE = 3, 5
FLAG_DELAY, FLAG_PHASE = 5, 3
# the candidates come 1 to 7 cycles after the primitives, before those of the next crossing
CAND_LAG_MAX = 7


class Bench:
    def __init__(self, dut, seed, latency=20, timeout=12, zs=(2, 140, 110)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.latency = latency
        # values below 2 act as 2
        self.timeout = max(timeout, 2)
        self.timeout_field = timeout
        self.zs = zs
        self.commands = {}
        # calibration crossings, marked in the cycle of their strobe: (step, pulse, amplitude)
        self.cal_marks = {}
        self.cal_open = None
        self.cal_zs_mode = 0
        self.outcomes_due = {}
        self.outcomes = []
        self.throttle = {}
        self.injects = {}
        self.skip = set()
        self.pop_chance = 0.5
        self.release_slow = 0.3
        self.cycle = 0
        self.phase = 0
        self.xing = -1
        self.records = {}
        self.prim_rows = {}
        self.flag_rows = {}
        self.cand_rows = {}
        # random sums only where a test asks for them, from a stream of their own
        self.met_sums = False
        self.met_rng = random.Random(seed + 1000)
        self.met = {}
        self.lookups = {}
        self.accepted = {}
        self.inject = None
        self.expected = deque()
        self.fifo_count = 0
        self.lost = False
        self.next_event = 0
        self.slots = deque()
        self.slot_head = 0
        self.bcast_due = {}
        self.timeout_due = {}
        self.releases = deque()
        self.last_release = 0
        self.counts = dict(single=0, double=0, stale=0, empty=0, lost=0, tcd_lost=0, merge=0)
        self.seen = dict(single=0, double=0, stale=0, empty=0, lost=0, tcd_lost=0, merge=0)
        # run queue as the specification states it, oldest run first
        self.runs = []
        self.run_open = False
        self.append_due = None
        self.full_cycles = 0
        self.popped = []
        self.popped_entries = []
        self.cal_bcasts = 0
        self.marked = []
        self.bcasts = 0
        self.timeouts = 0

    # setup

    async def start(self, clock=True, settle=3):
        dut = self.dut
        if clock:
            Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        dut.tcd_timing.value = 0
        dut.tcd_throttle.value = READY
        dut.cal_l1b_crossing.value = 0
        dut.csr_readout_cfg.value = READOUT_CFG.pack(
            latency=self.latency, zs_mode=self.zs[0], zs_normal=self.zs[1],
            zs_minimal=self.zs[2], timeout=self.timeout_field, time_cfg=TIME_SETTINGS,
            cal_zs_mode=self.cal_zs_mode)
        dut.csr_inject.value = 0
        for name in ("tpg_l1b", "tet_l1b", "srp_l1b", "clu_l1b", "met_l1b"):
            getattr(dut, name + "_valid").value = 0
        dut.tpg_l1b_prim.value = 0
        dut.tet_l1b_sums.value = 0
        dut.srp_l1b_flags.value = 0
        dut.clu_l1b_cand.value = 0
        dut.met_l1b_sums.value = 0
        dut.evb_l1b_release.value = 0
        dut.evb_l1b_desc_pop.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(settle):
            await FallingEdge(dut.clk)

    # trigger path

    def record_of(self, xing):
        if xing not in self.records:
            rng = self.rng
            bunch = xing % ORBIT_LEN
            self.records[xing] = dict(
                cet=[rng.getrandbits(8) for _ in range(TOWERS)],
                fine_grain=rng.getrandbits(32), tower_error_prim=rng.getrandbits(32),
                bc0_tag=int(bunch == 0), bunch=bunch,
                quadrant=[rng.getrandbits(19) for _ in range(4)], total=rng.getrandbits(21),
                window=rng.getrandbits(3),
                flag=[rng.getrandbits(2) for _ in range(TOWERS)],
                class_code=[rng.randrange(3) for _ in range(TOWERS)],
                tower_error=rng.getrandbits(32), halo_missing=rng.getrandbits(8),
            )
            count = rng.randint(0, 8)
            cands = [rng.getrandbits(16) for _ in range(count)] + [0] * (8 - count)
            self.records[xing].update(cand_count=count, cand=cands,
                                      cand_lag=rng.randint(1, CAND_LAG_MAX))
        return self.records[xing]

    def met_of(self, xing):
        if not self.met_sums:
            return {}
        if xing not in self.met:
            rng = self.met_rng
            self.met[xing] = dict(enable=1, error=rng.getrandbits(1),
                                  saturated_x=rng.getrandbits(1), saturated_y=rng.getrandbits(1),
                                  ex=rng.getrandbits(24), ey=rng.getrandbits(24))
        return self.met[xing]

    def inject_kind(self, target):
        if self.inject is None or self.inject["target"] != target:
            return None
        # codeword 3 of the candidate part does not exist, so nothing is flipped
        if target == 5 and self.inject.get("word", 0) == 3:
            return None
        if self.inject["bit_a"] >= 72 and self.inject["bit_b"] >= 72:
            return None
        same = self.inject["bit_a"] == self.inject["bit_b"]
        one_outside = (self.inject["bit_a"] >= 72) != (self.inject["bit_b"] >= 72)
        return "single" if same or one_outside else "double"

    def drive_trigger(self):
        dut = self.dut
        dut.tpg_l1b_valid.value = 0
        dut.tet_l1b_valid.value = 0
        dut.srp_l1b_valid.value = 0
        dut.clu_l1b_valid.value = 0
        dut.met_l1b_valid.value = 0
        prim_x = self.xing - PRIM_DELAY
        if prim_x >= 0 and prim_x not in self.skip:
            rec = self.record_of(prim_x)
            tag = dict(tag_bc0=rec["bc0_tag"], tag_bunch=rec["bunch"], tag_xing=prim_x & 0xFFFF)
            if self.phase == PRIM_PHASE:
                dut.tpg_l1b_prim.value = PRIM.pack(
                    **tag, tower_error=rec["tower_error_prim"], fine_grain=rec["fine_grain"],
                    cet=rec["cet"])
                dut.tpg_l1b_valid.value = 1
                self.prim_rows[prim_x % 1024] = dict(xing=prim_x, inject=self.inject_kind(1))
            elif self.phase == PRIM_PHASE + 1:
                dut.tet_l1b_sums.value = SUMS.pack(
                    **tag, quadrant=rec["quadrant"], total=rec["total"],
                    above_min=rec["window"] & 1, above_max=(rec["window"] >> 1) & 1,
                    in_window=rec["window"] >> 2)
                dut.tet_l1b_valid.value = 1
        # a crossing runs from phase 1 to phase 0, and a lag past its end lands in the next one
        offset = (self.phase - 1) % 8
        for late, cand_x in enumerate((self.xing - PRIM_DELAY, self.xing - PRIM_DELAY - 1)):
            if cand_x < 0 or cand_x in self.skip:
                continue
            rec = self.record_of(cand_x)
            if (PRIM_PHASE - 1) + rec["cand_lag"] == offset + 8 * late:
                dut.clu_l1b_cand.value = CANDS.pack(
                    tag_bc0=rec["bc0_tag"], tag_bunch=rec["bunch"], tag_xing=cand_x & 0xFFFF,
                    count=rec["cand_count"], cand=rec["cand"])
                dut.clu_l1b_valid.value = 1
                self.cand_rows[cand_x % 1024] = dict(xing=cand_x, inject=self.inject_kind(5))
            # The sums, zero as with the feature off, come 0 to 6 cycles after the candidates
            # within the same limit. Their lag comes from the crossing number, so the random
            # stream stays as it was.
            met_lag = rec["cand_lag"] + cand_x % (CAND_LAG_MAX - rec["cand_lag"] + 1)
            if (PRIM_PHASE - 1) + met_lag == offset + 8 * late:
                dut.met_l1b_sums.value = MET.pack(
                    tag_bc0=rec["bc0_tag"], tag_bunch=rec["bunch"], tag_xing=cand_x & 0xFFFF,
                    **self.met_of(cand_x))
                dut.met_l1b_valid.value = 1
        flag_x = self.xing - FLAG_DELAY
        if flag_x >= 0 and flag_x not in self.skip and self.phase == FLAG_PHASE:
            rec = self.record_of(flag_x)
            dut.srp_l1b_flags.value = SRFLAGS.pack(
                tag_bc0=rec["bc0_tag"], tag_bunch=rec["bunch"], tag_xing=flag_x & 0xFFFF,
                halo_missing=rec["halo_missing"], tower_error=rec["tower_error"],
                class_code=rec["class_code"], flag=rec["flag"])
            dut.srp_l1b_valid.value = 1
            self.flag_rows[flag_x % 1024] = dict(xing=flag_x, inject=self.inject_kind(2))

    def read_lookup(self):
        tag = (self.xing - self.latency) & 0xFFFF
        status = dict(prim_single=0, prim_bad=0, flag_single=0, flag_bad=0, cand_single=0,
                      cand_bad=0)
        counts = dict(single=0, double=0, stale=0)
        record = dict(flag=FORCED_FLAGS)
        prim = self.prim_rows.get(tag % 1024)
        if prim is None or (prim["inject"] != "double" and (prim["xing"] >> 10) & 63 != tag >> 10):
            status["prim_bad"] = 1
            counts["stale"] += 1
        elif prim["inject"] == "double":
            status["prim_bad"] = 1
            counts["double"] += 1
        else:
            if prim["inject"] == "single":
                status["prim_single"] = 1
                counts["single"] += 1
            rec = self.record_of(prim["xing"])
            record.update(
                cet=array_pack(rec["cet"], 8), fine_grain=rec["fine_grain"],
                bc0_tag=rec["bc0_tag"], bunch=rec["bunch"],
                quadrant=array_pack(rec["quadrant"], 19), total=rec["total"],
                above_min=rec["window"] & 1, above_max=(rec["window"] >> 1) & 1,
                in_window=rec["window"] >> 2)
        flag = self.flag_rows.get(tag % 1024)
        if flag is None or (flag["inject"] != "double" and (flag["xing"] >> 10) & 63 != tag >> 10):
            status["flag_bad"] = 1
            counts["stale"] += 1
        elif flag["inject"] == "double":
            status["flag_bad"] = 1
            counts["double"] += 1
        else:
            if flag["inject"] == "single":
                status["flag_single"] = 1
                counts["single"] += 1
            rec = self.record_of(flag["xing"])
            record.update(flag=array_pack(rec["flag"], 2),
                          class_code=array_pack(rec["class_code"], 2),
                          tower_error=rec["tower_error"], halo_missing=rec["halo_missing"])
        cand = self.cand_rows.get(tag % 1024)
        if cand is None or (cand["inject"] != "double" and (cand["xing"] >> 10) & 63 != tag >> 10):
            status["cand_bad"] = 1
            counts["stale"] += 1
        elif cand["inject"] == "double":
            status["cand_bad"] = 1
            counts["double"] += 1
        else:
            if cand["inject"] == "single":
                status["cand_single"] = 1
                counts["single"] += 1
            rec = self.record_of(cand["xing"])
            record.update(cand_count=rec["cand_count"], cand=array_pack(rec["cand"], 16),
                          met=MET_SUMS.pack(**self.met_of(cand["xing"])))
        self.lookups[self.xing] = dict(record=RECORD.pack(**status, **record), flag=record["flag"])
        # the counters see every L1A that takes a FIFO entry
        for _ in range(self.accepted.pop(self.xing, 0)):
            for name, value in counts.items():
                self.counts[name] += value

    # fast commands and the expected event stream

    def timing_word(self, commands):
        start = self.phase == 1
        return TIMING.pack(
            running=int(self.xing >= 0), xing_start=int(start), phase=self.phase,
            bunch=max(self.xing, 0) % ORBIT_LEN, orbit=max(self.xing, 0) // ORBIT_LEN,
            xing=max(self.xing, 0) & 0xFFFF, bc0=int("bc0" in commands),
            l1a=int("l1a" in commands), resync=int("resync" in commands),
            ecr=int("ecr" in commands))

    def apply_commands(self, commands, throttle):
        self.append_due = None
        if "resync" in commands:
            for run in self.runs:
                run["flushed"] = True
            self.run_open = False
            self.expected = deque(dict(type=FLUSHED, number=e["number"]) for e in self.expected)
            self.fifo_count = 0
            self.lost = False
            self.next_event = 0
            self.slots.clear()
            self.slot_head = 0
            self.bcast_due.clear()
            self.timeout_due.clear()
            self.releases.clear()
        if "ecr" in commands and ("resync" in commands or not self.lost):
            self.next_event = 0
            self.run_open = False
        if "l1a" not in commands:
            return
        number = self.next_event
        self.next_event = (number + 1) & EVENT_MASK
        self.append_due = number
        cal = self.cal_marks.get(self.xing)
        if self.lost or self.fifo_count == FIFO_DEPTH:
            if cal is not None:
                self.outcomes_due[self.cycle + 1] = True
            self.expected.append(dict(type=LOST, number=number))
            self.counts["lost"] += 1
            self.counts["tcd_lost"] += 1
            self.lost = True
            return
        open_throttle = "resync" in commands or throttle in (READY, WARNING)
        normal = open_throttle and len(self.slots) < SLOTS
        entry = dict(type=NORMAL if normal else EMPTY, number=number,
                     bunch=self.xing % ORBIT_LEN, orbit=self.xing // ORBIT_LEN, xing=self.xing,
                     slot=0)
        if cal is not None:
            entry["cal"] = dict(calibration=1, step=cal[0], pulse=cal[1], amplitude=cal[2])
            self.outcomes_due[self.cycle + 1] = not normal
        if normal:
            slot = (self.slot_head + len(self.slots)) % SLOTS
            entry["slot"] = slot
            self.slots.append(dict(slot=slot, number=number, xing=self.xing,
                                   bunch=self.xing % ORBIT_LEN, broadcast=False,
                                   calibration=cal is not None))
        else:
            self.counts["empty"] += 1
        self.fifo_count += 1
        self.accepted[self.xing] = self.accepted.get(self.xing, 0) + 1
        self.expected.append(entry)

    def run_take(self, entry, number):
        """The output takes one fragment from the oldest run."""
        run = self.runs[0]
        run["first"] = (number + 1) & EVENT_MASK
        run["count"] -= 1
        if run["count"] == 0:
            self.runs.pop(0)
            if not self.runs:
                self.run_open = False

    def run_append(self):
        """The L1A of this cycle, after the resync, ECR and fragment taken."""
        if self.append_due is None:
            return
        if self.run_open:
            self.runs[-1]["count"] += 1
            return
        self.run_open = True
        if len(self.runs) == RUN_DEPTH:
            self.counts["merge"] += 1
            if self.runs[1]["flushed"]:
                self.runs[0]["count"] += self.runs[1]["count"]
                self.runs[0]["renumbered"] = True
                self.runs.pop(1)
            else:
                self.runs[-1]["count"] += 1
                self.runs[-1]["renumbered"] = True
                return
        self.runs.append(dict(first=self.append_due, count=1, flushed=False, renumbered=False))

    # registered outputs, checked against the state after the previous cycle

    def check_registered(self):
        dut = self.dut
        full = len(self.runs) == RUN_DEPTH
        assert int(dut.l1b_tcd_runs_full.value) == int(full), \
            f"cycle {self.cycle}: run queue full {int(dut.l1b_tcd_runs_full.value)}, {len(self.runs)} runs"
        self.full_cycles += int(full)
        assert int(dut.l1b_tcd_fifo_count.value) == self.fifo_count, \
            f"cycle {self.cycle}: fifo count {int(dut.l1b_tcd_fifo_count.value)} != {self.fifo_count}"
        assert int(dut.l1b_tcd_open_slots.value) == len(self.slots), \
            f"cycle {self.cycle}: open slots {int(dut.l1b_tcd_open_slots.value)} != {len(self.slots)}"
        assert int(dut.l1b_csr_next_event.value) == self.next_event, f"cycle {self.cycle}: next event"
        events = EVENTS.unpack(int(dut.l1b_csr_events.value))
        for name, field in (("single", "ecc_single"), ("double", "ecc_double"),
                            ("stale", "stale"), ("empty", "empty_event"), ("lost", "lost_event"),
                            ("merge", "run_merge")):
            self.seen[name] += events[field]
        self.seen["tcd_lost"] += int(dut.l1b_tcd_lost.value)
        if int(dut.l1b_csr_inject_done.value):
            assert self.inject is not None, "inject done without a request"
            self.inject = None
            dut.csr_inject.value = 0

        due = self.bcast_due.pop(self.cycle, None)
        valid = int(dut.l1b_rin_bcast_valid.value)
        assert valid == (due is not None), f"cycle {self.cycle}: broadcast {valid}, expected {due}"
        if valid:
            got = BCAST.unpack(int(dut.l1b_rin_bcast.value))
            want = dict(slot=due["slot"], event_number=due["number"], bunch=due["bunch"],
                        flag=self.lookups[due["xing"]]["flag"], zs_mode=self.zs[0],
                        zs_normal=self.zs[1], zs_minimal=self.zs[2], time_cfg=TIME_SETTINGS,
                        calibration=0)
            if due.get("calibration"):
                # the calibration mode stands in for the mode, and channel timing is off
                want.update(zs_mode=self.cal_zs_mode, time_cfg=TIME_SETTINGS_OFF, calibration=1)
                self.cal_bcasts += 1
            assert got == want, f"cycle {self.cycle}: broadcast {got} != {want}"
            due["broadcast"] = True
            self.bcasts += 1
            self.schedule_release(due)

        outcome = int(dut.l1b_cal_outcome.value)
        due = self.outcomes_due.pop(self.cycle, None)
        want = 0 if due is None else 2 | int(due)
        assert outcome == want, f"cycle {self.cycle}: calibration outcome {outcome:02b}, expected {want:02b}"
        if due is not None:
            self.outcomes.append(due)

        due = self.timeout_due.pop(self.cycle, None)
        valid = int(dut.l1b_rin_timeout.value)
        assert valid == (due is not None), f"cycle {self.cycle}: time-out {valid}, expected {due}"
        if valid:
            assert int(dut.l1b_rin_timeout_slot.value) == due["slot"], "time-out slot"
            self.timeouts += 1

    def schedule_release(self, slot):
        crossings = (self.rng.randint(1, max(1, self.timeout - 3)) if self.rng.random() >
                     self.release_slow else self.rng.randint(self.timeout + 2, self.timeout + 5))
        when = max(self.cycle + 8 * crossings, self.last_release + 1)
        self.last_release = when
        self.releases.append((when, slot))

    # evb emulation

    def check_desc(self, entry):
        got = DESC.unpack(int(self.dut.l1b_evb_desc.value))
        assert got["event_type"] == entry["type"], \
            f"cycle {self.cycle}: type {got['event_type']} != {entry}"
        assert self.runs, f"cycle {self.cycle}: descriptor with an empty run queue"
        run = self.runs[0]
        assert got["renumbered"] == int(run["renumbered"]), \
            f"cycle {self.cycle}: renumbered {got['renumbered']}, run {run}"
        number = entry["number"]
        if entry["type"] in (LOST, FLUSHED):
            # numbered on from the fragment before it in its run
            number = run["first"]
            assert run["renumbered"] or number == entry["number"], \
                f"cycle {self.cycle}: unmarked run {run} for {entry}"
        assert got["event_number"] == number, \
            f"cycle {self.cycle}: number {got['event_number']} != {number} {entry}, after {self.popped[-6:]}"
        if got["event_number"] != entry["number"]:
            assert got["renumbered"], f"cycle {self.cycle}: wrong number without the mark {entry}"
        self.marked.append(got["renumbered"])
        self.run_take(entry, number)
        if entry["type"] in (NORMAL, EMPTY):
            lookup = self.lookups[entry["xing"]]
            want = dict(renumbered=int(run["renumbered"]), event_type=entry["type"],
                        event_number=entry["number"],
                        bunch=entry["bunch"], orbit=entry["orbit"], slot=entry["slot"],
                        cal=CAL_MARK.pack(**entry.get("cal", {})), record=lookup["record"])
            if got != want:
                diff = {k: (hex(got[k]), hex(want[k])) for k in want if got[k] != want[k]}
                if "record" in diff:
                    g, w = RECORD.unpack(got["record"]), RECORD.unpack(want["record"])
                    diff["record"] = {k: (hex(g[k]), hex(w[k])) for k in w if g[k] != w[k]}
                raise AssertionError(f"cycle {self.cycle}: descriptor {diff}")
        else:
            assert got["bunch"] == 0 and got["orbit"] == 0 and got["record"] == 0 \
                and got["cal"] == 0, \
                f"cycle {self.cycle}: lost or flushed descriptor carries data"
        self.popped.append((entry["type"], got["event_number"]))
        self.popped_entries.append(entry)

    # one crossing phase per cycle

    async def step(self, pop_enable=True):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.check_registered()

        self.phase = (self.phase + 1) % 8
        if self.phase == 1:
            self.xing += 1
        commands = self.commands.get(self.xing, ()) if self.phase == 1 else ()
        throttle = self.throttle.get(self.xing, READY)
        dut.tcd_timing.value = self.timing_word(commands)
        # the sequencer's compare register at the crossing start, and its first-cycle register,
        # still open without an L1A, in the cycle after
        cal = self.cal_marks.get(self.xing) if self.phase == 1 else None
        word = cal or self.cal_open
        dut.cal_l1b_crossing.value = 0 if word is None else CAL_CROSSING.pack(
            begins=int(cal is not None), open=int(cal is None), step=word[0], pulse=word[1],
            amplitude=word[2])
        self.cal_open = cal if cal is not None and "l1a" not in commands else None
        dut.tcd_throttle.value = throttle
        if self.xing >= 0 and self.phase == 1 and self.xing in self.injects:
            self.inject = dict(self.injects[self.xing])
            dut.csr_inject.value = INJECT.pack(**self.inject)
        self.drive_trigger()
        if self.xing >= 0 and self.phase == 2:
            self.read_lookup()

        # broadcasts go out at phase 4 of the crossing after the L1A
        if self.phase == 3:
            for slot in self.slots:
                if not slot.get("scheduled") and slot["xing"] < self.xing:
                    slot["scheduled"] = True
                    self.bcast_due[self.cycle + 1] = slot
                    break
        if self.phase == 1:
            for slot in self.slots:
                if slot["xing"] + self.timeout == self.xing and slot.get("scheduled"):
                    self.timeout_due[self.cycle + 1] = slot

        self.apply_commands(commands, throttle)

        await Timer(1, unit="ns")
        pop = 0
        if pop_enable and int(dut.l1b_evb_desc_valid.value) and self.rng.random() < self.pop_chance:
            assert self.expected, f"cycle {self.cycle}: descriptor with nothing expected"
            entry = self.expected.popleft()
            self.check_desc(entry)
            if entry["type"] in (NORMAL, EMPTY):
                self.fifo_count -= 1
            pop = 1
        dut.evb_l1b_desc_pop.value = pop
        self.run_append()

        release = 0
        if self.releases and self.releases[0][0] <= self.cycle and self.phase != 1:
            _, slot = self.releases.popleft()
            assert self.slots and self.slots[0] is slot
            self.slots.popleft()
            self.slot_head = (self.slot_head + 1) % SLOTS
            release = 1
        dut.evb_l1b_release.value = release

    async def run(self, crossings, pop_enable=True):
        for _ in range(8 * crossings):
            await self.step(pop_enable)

    async def drain(self, limit=4000):
        self.pop_chance = 1.0
        for _ in range(limit):
            if not self.expected and not self.slots:
                break
            await self.step()
        for _ in range(16):
            await self.step()
        assert not self.expected, f"{len(self.expected)} descriptors never shown"
        assert not self.runs, f"runs left after the drain: {self.runs}"
        assert self.counts == self.seen, f"counters {self.seen} != {self.counts}"
