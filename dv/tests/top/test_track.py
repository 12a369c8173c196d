from dataclasses import dataclass, field

import cocotb
import pytest
from pyuvm import test

from env import coverage
from env.env import LurioTest
from env.scenario import default_config, drain_until_idle, write_config
from env.sweep_check import check_job_end, split_report
from model import registers as regs
from model.descriptor import JOB_TRACK, Descriptor
from model.feedline import Resonator
from model.records import CAUSE_ABORT, STATUS_ABORT, TYPE_DIP, TYPE_ERROR, TYPE_SEGMENT, TYPE_TRACE
from tests.top.top_runner import run_top

MASK32 = 0xFFFFFFFF
AMPLITUDE = 16000
STEP_HZ = 25e3
TYPE_TRACK = 0x07
DIP_UNRELIABLE = 1 << 6
SEGMENT_UNLOCK_SEEN = 1 << 10

HOLD = 0
RETUNE = 1
LOST = 2


def hz_to_word(build, hz):
    return int(round(hz / build.sample_rate * 2**32)) & MASK32


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value & (1 << 31) else value


# SPECIFICATION MODEL
# Written from Interface specification, section Tracking decisions.
def candidate_frequency(freq, frac, step):
    return (freq + ((frac * step + (1 << 15)) >> 16)) & MASK32


def retune_angle(angle, drift, delay):
    return (angle - ((drift * delay + (1 << 23)) >> 24)) & 0xFFFF


@dataclass
class Candidate:
    freq: int
    frac: int
    depth: int
    flags: int
    order: int


@dataclass
class Window:
    slot: int
    points: int
    segments: list = field(default_factory=list)
    candidates: list = field(default_factory=list)

    @property
    def unlocked(self):
        return any(body & SEGMENT_UNLOCK_SEEN for body in self.segments)


def choose(window, f0, step):
    """The reliable candidate nearest f0, then the deeper, then the first. Returns (candidate, drift) or None."""
    best = None
    for candidate in window.candidates:
        if candidate.flags & DIP_UNRELIABLE:
            continue
        drift = signed32(candidate_frequency(candidate.freq, candidate.frac, step) - f0)
        key = (abs(drift), -candidate.depth, candidate.order)
        if best is None or key < best[0]:
            best = (key, candidate, drift)
    return None if best is None else (best[1], best[2])


def expected_decision(windows, entry, step, points, threshold, capture, delay):
    """Decision of one slot from its windows in measurement order: outcome, flags and the record."""
    f0, amplitude, angle, level = entry
    wide = remeasured = unlock_lost = False
    plan = [points]
    for index, window in enumerate(windows):
        last = index == len(windows) - 1
        picked = choose(window, f0, step)
        if window.unlocked:
            if not remeasured:
                remeasured = True
                plan.append(window.points)
                continue
            unlock_lost = True
            outcome = LOST
        elif picked is None or abs(picked[1]) > capture:
            outcome = LOST
            if not wide:
                wide = True
                plan.append(2 * points)
                continue
        elif abs(picked[1]) < threshold:
            outcome = HOLD
        else:
            outcome = RETUNE
        assert last, "windows measured after the slot's final decision"
        break
    else:
        return None
    drift = picked[1] if picked else 0
    new_freq = (f0 + drift) & MASK32 if outcome == RETUNE else f0
    new_angle = retune_angle(angle, drift, delay) if outcome == RETUNE else angle
    info = outcome | (wide << 2) | (remeasured << 3) | (unlock_lost << 4) | ((picked is not None) << 6)
    body1 = f0 | (new_freq << 32)
    body2 = (drift & MASK32) | (len(windows[-1].candidates) << 40) | (new_angle << 48)
    if picked is not None:
        body2 |= picked[0].flags << 32
    return {
        "outcome": outcome,
        "info": info,
        "body": [body1, body2],
        "entry": (new_freq, amplitude, new_angle, level),
        "plan": plan,
        "drift": drift,
    }


def split_windows(report, points):
    """Windows per slot in measurement order, with their segment words and candidates."""
    windows = {}
    current = {}
    order = 0
    for record in report:
        if record.kind == TYPE_SEGMENT:
            slot = record.header.aux
            if record.header.info == 0:
                current[slot] = Window(slot, 0)
                windows.setdefault(slot, []).append(current[slot])
            window = current[slot]
            window.segments.append(record.body[0])
            window.points = 16 * len(window.segments)
        elif record.kind == TYPE_DIP:
            first, second, third = record.body
            slot = (third >> 16) & 0xF
            current[slot].candidates.append(Candidate(first & MASK32, (first >> 32) & 0xFFFF, second & MASK32, (third >> 24) & 0xFF, order))
            order += 1
    return windows


# TONE PLAN
class TrackPlan:
    """Windows a track job may play, for the tone tracker.

    Labels are (slot, points, step, attenuation). Each slot has its first window of P points
    and its wide window of 2P points, both centred on its entry.
    """

    def __init__(self, descriptor, build, centres, amplitude):
        self.descriptor = descriptor
        self.build = build
        self.amplitude = amplitude
        points = descriptor.points
        self.windows = {}
        for slot, centre in centres.items():
            self.windows[(slot, points)] = (centre - (points // 2) * descriptor.step) & MASK32
            self.windows[(slot, 2 * points)] = (centre - points * descriptor.step) & MASK32

    def settings(self, slot, points, step, attenuation):
        word = (self.windows[(slot, points)] + step * self.descriptor.step) & MASK32
        return {slot: (word, self.amplitude, attenuation)}

    def relabel(self, label):
        return label

    def successors(self, label):
        options = []
        if label not in (None, "silence"):
            slot, points, step, attenuation = label
            first = step - step % 16
            if step + 1 < points:
                options += [(slot, points, step + 1, attenuation), (slot, points, step + 1, 0)]
            options += [(slot, points, first, min(attenuation + 1, 3)), (slot, points, first, attenuation)]
            options += [(slot, points, step, min(attenuation + 1, 3)), (slot, points, step, 0)]
        options += [(slot, points, 0, 0) for slot, points in self.windows]
        seen = []
        for option in options:
            if option not in seen:
                seen.append(option)
        return [(option, self.settings(*option)) for option in seen]


# SCENARIO
class TrackTest(LurioTest):
    """One track job over chosen slots, checked against the specification model."""

    points = 64
    dwell = 32
    threshold_steps = 2
    capture_steps = 20
    aborted = False

    def slots(self):
        """Slot to (centre in Hz, resonator offset in steps or None)."""
        raise NotImplementedError

    def arm(self, plan):
        """Hook for faults during the job."""

    async def set_entry(self, slot, entry):
        base = regs.TONE_STAGE + 0x10 * slot
        freq, amplitude, angle, level = entry
        await self.apb.write(base, freq)
        await self.apb.write(base + 4, amplitude)
        await self.apb.write(base + 8, angle)
        await self.apb.write(base + 12, level & MASK32)

    async def read_entry(self, slot):
        base = regs.TONE_ACTIVE + 0x10 * slot
        return tuple([await self.apb.read(base + 4 * index) for index in range(4)])

    async def body(self):
        board = self.scoreboard
        build = self.build
        step = hz_to_word(build, STEP_HZ)
        self.feedline.gain = 0.5
        self.feedline.cable_delay = 20e-9
        self.feedline.noise_rms = 1.0
        await self.host.setup_rings()

        # TONE TABLE AND FEEDLINE
        layout = self.slots()
        untouched = 2 if 2 not in layout else 5
        entries = {}
        resonators = []
        mask = 0
        for slot, (centre_hz, offset_steps) in layout.items():
            entries[slot] = (hz_to_word(build, centre_hz), AMPLITUDE, (0x1234 + 0x2111 * slot) & 0xFFFF, -1000 * slot - 7)
            mask |= 1 << slot
            if offset_steps is not None:
                resonators.append(Resonator(frequency=centre_hz + offset_steps * STEP_HZ, loaded_q=40_000, coupling_q=40_000 / 0.6, mismatch=0.1))
        entries[untouched] = (hz_to_word(build, 50e6), 1234, 0x4321, 99)
        for slot, entry in entries.items():
            await self.set_entry(slot, entry)
        await self.apb.write(regs.TONE_COMMIT, mask | (1 << untouched))
        self.feedline.resonators = resonators
        await self.host.wait_cycles(4)
        for slot, entry in entries.items():
            board.check(await self.read_entry(slot) == tuple(v & MASK32 for v in entry), f"slot {slot} entry not active before the job")
        self.expected_entries = {slot: tuple(v & MASK32 for v in entry) for slot, entry in entries.items()}

        # CONFIGURATION
        descriptor = Descriptor(job_type=JOB_TRACK, tag=0x3C, slot_mask=mask, points=self.points, start=0, step=step, settle=24, dwell=self.dwell, trace=True)
        config = default_config(self, descriptor, AMPLITUDE, divide=False)
        await write_config(self, config)
        delay = config["delay"]
        threshold = self.threshold_steps * step
        capture = self.capture_steps * step
        await self.apb.write(regs.RETUNE_THRESHOLD, threshold)
        await self.apb.write(regs.CAPTURE_RANGE, capture)

        # JOB
        plan = TrackPlan(descriptor, build, {slot: entries[slot][0] for slot in layout}, AMPLITUDE)
        self.loop.tracker.plan = plan
        first_event = len(self.loop.tracker.events)
        self.arm(plan)
        await self.host.push(descriptor)
        limit = 3 * len(layout) * 2 * self.points * descriptor.step_cycles(build) * 4 + 60_000
        trace, report = await drain_until_idle(self, limit)
        kinds = split_report(report)
        if self.aborted:
            self.check_abort(board, report, kinds, descriptor, entries)
            return

        # RECORD ORDER
        tracks = kinds.get(TYPE_TRACK, [])
        board.check([record.header.aux for record in tracks] == sorted(layout), f"TRACK records for slots {[r.header.aux for r in tracks]}, expected {sorted(layout)}")
        positions = [index for index, record in enumerate(report) if record.kind == TYPE_TRACK]
        board.check(positions and positions == list(range(len(report) - 2 - len(tracks), len(report) - 2)), "TRACK records are not the last records before error and done")
        board.check(all(record.header.length == 3 and record.header.tag == descriptor.tag for record in tracks), "TRACK record length or tag")

        # DECISIONS
        windows = split_windows(report, self.points)
        measured = sum(window.points for slot_windows in windows.values() for window in slot_windows)
        check_job_end(board, report, descriptor.tag, 0, None, self.get_name(), descriptor)
        self.decisions = {}
        for record in tracks:
            slot = record.header.aux
            slot_windows = windows.get(slot, [])
            expected = expected_decision(slot_windows, entries[slot], step, self.points, threshold, capture, delay)
            if not board.check(expected is not None, f"slot {slot}: windows {[w.points for w in slot_windows]} end with no final decision"):
                continue
            self.decisions[slot] = (record, expected)
            board.check([window.points for window in slot_windows] == expected["plan"], f"slot {slot}: windows of {[w.points for w in slot_windows]} points, expected {expected['plan']}")
            board.check(record.header.info == expected["info"], f"slot {slot}: TRACK information {record.header.info:#x}, expected {expected['info']:#x}")
            board.check(record.body == expected["body"], f"slot {slot}: TRACK body {[hex(w) for w in record.body]}, expected {[hex(w) for w in expected['body']]}")
            active = await self.read_entry(slot)
            board.check(active == tuple(v & MASK32 for v in expected["entry"]), f"slot {slot}: active entry {[hex(v) for v in active]}, expected {[hex(v & MASK32) for v in expected['entry']]}")
            coverage.sample_event(("track_hold", "track_retune", "track_lost")[expected["outcome"]])
            if expected["info"] & (1 << 2):
                coverage.sample_event("track_wide_research")
            if expected["info"] & (1 << 3):
                coverage.sample_event("track_unlock_remeasure")
        board.check(await self.read_entry(untouched) == tuple(v & MASK32 for v in entries[untouched]), f"slot {untouched} outside the job changed")
        pending = await self.apb.read(regs.TONE_PENDING)
        board.check(pending == 0, f"TONE_PENDING {pending:#x} after the job")

        # WINDOW POINTS
        traces = [record for record in trace if record.kind == TYPE_TRACE]
        board.check(len(traces) == measured, f"{len(traces)} trace records for {measured} window points")
        done = report[-1].done() if report and report[-1].kind == 0x06 else None
        board.check(done is not None and done["points"] == measured, f"done record counts {done and done['points']} points, {measured} measured")
        labels = {event.label[:2] for event in self.loop.tracker.events[first_event:] if isinstance(event.label, tuple)}
        for slot in layout:
            if slot in self.decisions:
                for points in set(self.decisions[slot][1]["plan"]):
                    board.check((slot, points) in labels, f"slot {slot}: no window of {points} points on the DAC port")
        self.check_scenario(board, step)

    def check_scenario(self, board, step):
        """Outcomes the scenario was built for, beyond agreement with the model."""

    def check_abort(self, board, report, kinds, descriptor, entries):
        """A halted job writes no TRACK record and commits nothing."""


def expect(test, board, slot, outcome, flags=0):
    entry = test.decisions.get(slot)
    if not board.check(entry is not None, f"slot {slot} has no decision"):
        return None
    record, expected = entry
    board.check(expected["outcome"] == outcome, f"slot {slot}: outcome {expected['outcome']}, the scenario expects {outcome}")
    board.check(record.header.info & flags == flags, f"slot {slot}: TRACK information {record.header.info:#x} lacks {flags:#x}")
    return expected


@test(timeout_time=60, timeout_unit="ms")
class HoldAndRetune(TrackTest):
    """A slot that holds, two that retune, one of them on a dip in the first 32 points of its window, and a slot outside the job."""

    capture_steps = 25

    def slots(self):
        return {1: (10e6, 0.4), 3: (20e6, 6.3), 5: (30e6, -19.3)}

    def check_scenario(self, board, step):
        expect(self, board, 1, HOLD, 1 << 6)
        for slot, offset in ((3, 6.3), (5, -19.3)):
            retuned = expect(self, board, slot, RETUNE, 1 << 6)
            if retuned:
                drift_steps = retuned["drift"] / step
                board.check(abs(drift_steps - offset) < 0.5, f"slot {slot} retuned by {drift_steps:.2f} steps, the resonator is {offset} steps off")


@test(timeout_time=120, timeout_unit="ms")
class LostAndWide(TrackTest):
    """A dip only the wide window finds, one beyond the capture range, and none at all."""

    points = 160
    capture_steps = 110

    def slots(self):
        return {0: (10e6, 100.2), 2: (20e6, 120.4), 4: (30e6, None)}

    def check_scenario(self, board, step):
        found = expect(self, board, 0, RETUNE, (1 << 2) | (1 << 6))
        if found:
            board.check(abs(found["drift"] / step - 100.2) < 0.5, f"slot 0 retuned by {found['drift'] / step:.2f} steps")
        expect(self, board, 2, LOST, (1 << 2) | (1 << 6))
        expect(self, board, 4, LOST, 1 << 2)


@test(timeout_time=120, timeout_unit="ms")
class UnlockDuringTrack(TrackTest):
    """LO unlock in one slot's window, and in both windows of another."""

    def slots(self):
        return {1: (10e6, 3.3), 5: (20e6, -4.6)}

    def arm(self, plan):
        fired = {}

        def listener(event):
            if not isinstance(event.label, tuple):
                return
            slot, points, step, attenuation = event.label
            if step != 20 or attenuation != 0:
                return
            times = fired.setdefault(slot, [])
            # slot 1 loses lock once, slot 5 in its first window and again in its re-measure
            if (slot == 1 and not times) or (slot == 5 and len(times) < 2 and (not times or event.cycle - times[-1] > 3000)):
                times.append(event.cycle)
                self.loop.lock_low.update(range(event.cycle + 5, event.cycle + 400))
                coverage.sample_event("lo_unlock")

        self.loop.tracker.listeners.append(listener)
        self.fired = fired

    def check_scenario(self, board, step):
        board.check(len(self.fired.get(1, [])) == 1 and len(self.fired.get(5, [])) == 2, f"unlocks fired {self.fired}")
        expect(self, board, 1, RETUNE, 1 << 3)
        expect(self, board, 5, LOST, (1 << 3) | (1 << 4))


@test(timeout_time=60, timeout_unit="ms")
class AbortDuringWideWindow(TrackTest):
    """A host abort while a wide re-search is measured."""

    def slots(self):
        return {1: (10e6, 40.2)}

    def arm(self, plan):
        wide = 2 * self.points

        def listener(event):
            if isinstance(event.label, tuple) and event.label[1] == wide and event.label[2] == 20 and not self.aborted:
                self.aborted = True
                cocotb.start_soon(self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT))
                coverage.sample_event("host_abort")

        self.loop.tracker.listeners.append(listener)

    def check_abort(self, board, report, kinds, descriptor, entries):
        check_job_end(board, report, descriptor.tag, STATUS_ABORT, None, self.get_name(), descriptor)
        errors = kinds.get(TYPE_ERROR, [])
        board.check(bool(errors) and errors[-1].error()["causes"] & CAUSE_ABORT, "error record lacks the abort cause")
        board.check(not kinds.get(TYPE_TRACK), f"{len(kinds.get(TYPE_TRACK, []))} TRACK records after an abort")

    async def body(self):
        await super().body()
        board = self.scoreboard
        board.check(self.aborted, "the wide window never reached the DAC port")
        for slot in (1, 2):
            active = await self.read_entry(slot)
            board.check(active == self.expected_entries[slot], f"slot {slot}: active entry {[hex(v) for v in active]} changed by an aborted job")
        pending = await self.apb.read(regs.TONE_PENDING)
        board.check(pending == 0, f"TONE_PENDING {pending:#x} after an aborted job")


@pytest.mark.parametrize("case", ["HoldAndRetune", "LostAndWide", "UnlockDuringTrack", "AbortDuringWideWindow"])
@pytest.mark.parametrize("small", [0, 1])
def test_track(small, case):
    run_top("test_track", small, testcase=case)
