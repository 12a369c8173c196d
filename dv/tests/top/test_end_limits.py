import pytest
from cocotb.triggers import ClockCycles, Event
from pyuvm import test

from env import research
from env.env import LurioTest
from env.job_end import WriteWatch, check_no_late_writes, check_ring_order
from env.research import dip_steps, load_design_list, pair_dips, read_active, run_assign_search, stage_entries, watchdog_cycles, write_assign_config
from env.scenario import default_config, set_sweep_amplitude, write_config
from env.sweep_check import SweepModel, expected_trace, normalized_values
from model import assign as am
from model.assign import Candidate
from model.start_window import dips_with_start
from model import registers as regs
from model import track as tm
from model.records import CAUSE_ABORT, CAUSE_CANDIDATES, CAUSE_WATCHDOG, STATUS_ABORT, STATUS_WATCHDOG
from tests.top.search_common import AMPLITUDE, STEP_HZ, hz_to_word, prepare, quiet_feedline, resonator_at, single_tone
from tests.top.test_track_limits import POINTS, WIDE_Q, LimitTest, centred_entry, start_dip_entry
from tests.top.top_runner import run_top
from tests.top.track_limits_common import check_limit_job, configure, limit_descriptor, run_job, start_job


class ResponseHold:
    """Holds back the write response of one chosen record until released.

    The memory answers its writes one at a time, so the record's data is in memory and its
    write is on the bus, but the head cannot pass it while the response is held.
    """

    def __init__(self, test, watch):
        self.watch = watch
        self.choose = None  # header -> True for the record to hold
        self.held = None  # the burst whose response is held
        self.released = Event()
        channel = test.memory.ram.write_if.b_channel
        original = channel.send

        async def send(response):
            waiting = [burst for burst in watch.in_flight() if burst.ident == int(response.bid)]
            burst = waiting[0] if waiting else None
            header = burst.header() if burst is not None else None
            if self.choose is not None and self.held is None and header is not None and self.choose(header):
                self.held = burst
                test.logger.info(f"holding the response of a record of type {header.kind:#x}, aux {header.aux} at {burst.address:#x} from cycle {test.loop.cycle}")
                await self.released.wait()
            await original(response)

        channel.send = send

    def release(self):
        self.released.set()


# HALT WHILE A TRACK RECORD IS ON THE BUS
class HaltWithTrackOnBus(LimitTest):
    """A track job of four slots, two of them retuned, is halted while the write of one of
    its TRACK records is on the bus. The record and the tone table must agree: a record in
    memory that reports a retune has its entry committed, and the record on the bus never
    lands and its retune is not made. Every slot before it keeps its commit, no slot after
    it changes."""

    tag = 0x80
    slots = (0, 1, 2, 3)
    retunes = (0, 3)
    held_slot = 0
    watchdog = 0
    status = STATUS_ABORT
    cause = CAUSE_ABORT

    def connect_phase(self):
        super().connect_phase()
        self.watch = WriteWatch(self.dut, self.loop)
        self.hold = ResponseHold(self, self.watch)

    def scene(self):
        build = self.build
        entries = {}
        resonators = []
        for index, slot in enumerate(self.slots):
            resonance = 12e6 + index * 8e6
            resonators.append(resonator_at(0, start_hz=resonance, loaded_q=WIDE_Q))
            entries[slot] = start_dip_entry(build, resonance, POINTS, slot) if slot in self.retunes else centred_entry(build, resonance, 0.3, slot)
        self.feedline.resonators = resonators
        return entries

    async def scenario(self):
        board = self.scoreboard
        build = self.build
        name = type(self).__name__
        step = hz_to_word(build, STEP_HZ)
        mask = sum(1 << slot for slot in self.slots)
        thresholds = (2 * step, 20 * step)
        entries = self.scene()

        # a normal run first, for the job's length and its outcomes
        descriptor = limit_descriptor(build, self.tag, mask, POINTS)
        config = await configure(self, descriptor)
        first = await run_job(self, descriptor, config, entries, thresholds, "normal run")
        wanted = [(slot, (tm.RETUNE if slot in self.retunes else tm.HOLD) | tm.CHOSEN) for slot in self.slots]
        self.expect(first, wanted, "normal run")
        report = first.report
        cycles = report[-1].done()["cycles"] if report else 20_000

        # the same job again, halted with the chosen TRACK record on the bus
        descriptor.tag = self.tag + 1
        descriptor.watchdog = cycles + 2000 if self.watchdog else 0
        self.hold.choose = lambda header: header.kind == tm.TYPE_TRACK and header.tag == descriptor.tag and header.aux == self.held_slot
        before, first_event = await start_job(self, descriptor, entries, thresholds)
        pushed = self.loop.cycle
        limit = pushed + 4 * cycles + 40_000
        while self.hold.held is None and self.loop.cycle < limit:
            await ClockCycles(self.dut.clk, 4)
        board.check(self.hold.held is not None, f"{name}: the TRACK record of slot {self.held_slot} never went on the bus")
        if self.watchdog:
            # released before twice the watchdog, so the end records can follow the halt
            while self.loop.cycle < pushed + descriptor.watchdog + 300:
                await ClockCycles(self.dut.clk, 16)
        else:
            await ClockCycles(self.dut.clk, 40)
            await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
            await ClockCycles(self.dut.clk, 300)
        pending = await self.apb.read(regs.TONE_PENDING)
        held_entry = await read_active(self)
        self.logger.info(f"{name}: response released in cycle {self.loop.cycle}, pending {pending:#x}")
        self.hold.release()

        trace = []
        report = []
        waited = 0
        while True:
            await ClockCycles(self.dut.clk, 200)
            waited += 200
            trace += await self.host.collect(regs.RING_TRACE)
            report += await self.host.collect(regs.RING_REPORT)
            status = await self.host.status()
            if not status & regs.STATUS_SWEEP_ACTIVE:
                break
            if self.loop.cycle > limit:
                board.fail(f"{name}: sweep side still active in cycle {self.loop.cycle}, pushed in {pushed}")
                break
        await ClockCycles(self.dut.clk, 200)
        trace += await self.host.collect(regs.RING_TRACE)
        report += await self.host.collect(regs.RING_REPORT)
        events = self.loop.tracker.events[first_event:]
        run = check_limit_job(self, descriptor, config, name, before, thresholds, events, trace, report, status=self.status, cut=True)
        error = report[-2].error() if len(report) >= 2 else {"causes": 0}
        board.check(error["causes"] & self.cause, f"{name}: error causes {error['causes']:#x} lack {self.cause:#x}")
        check_ring_order(board, first.report + report, [self.tag, descriptor.tag], name)
        check_no_late_writes(board, self.watch, regs.RING_REPORT, [descriptor.tag], name)

        # RECORDS AGAINST THE TONE TABLE
        after = await read_active(self)
        commits = dict(run.result.commits)
        written = {record.header.aux: record for record in run.tracks}
        for slot in self.slots:
            record = written.get(slot)
            if record is None:
                board.check(after[slot] == before[slot], f"{name}: slot {slot} without a TRACK record changed from {before[slot]} to {after[slot]}")
                continue
            outcome = record.header.info & 3
            if outcome == tm.RETUNE:
                board.check(after[slot] == commits.get(slot), f"{name}: slot {slot}'s TRACK record reports a retune to {commits.get(slot)}, the active entry is {after[slot]}")
            else:
                board.check(after[slot] == before[slot], f"{name}: slot {slot}'s TRACK record reports outcome {outcome}, the active entry changed to {after[slot]}")
        board.check(held_entry == after, f"{name}: active entries changed after the halt, {held_entry} then {after}")
        # a record whose write was on the bus at the halt never lands (Tracking decisions)
        board.check(self.held_slot not in written, f"{name}: the TRACK record of slot {self.held_slot}, on the bus at the halt, landed")
        self.logger.info(f"{name}: TRACK records {[(r.header.aux, hex(r.header.info)) for r in run.tracks]}, entries {after}")


@test(timeout_time=60, timeout_unit="ms")
class TrackAbortRetuneOnBus(HaltWithTrackOnBus):
    """A host abort while the first TRACK record, a retune, is on the bus."""


@test(timeout_time=60, timeout_unit="ms")
class TrackAbortLastOnBus(HaltWithTrackOnBus):
    """A host abort while the last TRACK record, a retune, is on the bus."""

    tag = 0x84
    held_slot = 3


@test(timeout_time=80, timeout_unit="ms")
class TrackWatchdogRetuneOnBus(HaltWithTrackOnBus):
    """The watchdog halts and ends the job while the first TRACK record, a retune, is on the bus."""

    tag = 0x88
    watchdog = 1
    status = STATUS_WATCHDOG
    cause = CAUSE_WATCHDOG


# RETUNE THRESHOLD ABOVE THE CAPTURE RANGE, AND BOTH AT ZERO
class LimitOrder(LimitTest):
    """Drifts from start candidates against limits in the less usual orders of the
    boundary table of *Tracking decisions*."""

    async def one(self, tag, thresholds, wanted, name, wide=False):
        build = self.build
        descriptor = limit_descriptor(build, tag, 1 << self.slot, POINTS)
        config = await configure(self, descriptor)
        resonance = 12e6 + 4e6
        self.feedline.resonators = [resonator_at(0, start_hz=resonance, loaded_q=WIDE_Q)]
        entry = start_dip_entry(build, resonance, POINTS, self.slot)
        run = await run_job(self, descriptor, config, {self.slot: entry}, thresholds, name)
        self.expect(run, [(self.slot, wanted)], name)
        drift = self.start_drift(config)
        if not wide:
            chosen = run.model.slots[self.slot].chosen_drift
            self.scoreboard.check(chosen == -drift, f"{name}: model drift {chosen}, start candidate gives {-drift}")
        return run, drift


@test(timeout_time=60, timeout_unit="ms")
class TrackThresholdAboveRange(LimitOrder):
    """RETUNE_THRESHOLD above CAPTURE_RANGE: a drift equal to the range holds, one word
    beyond it is lost, and nothing retunes."""

    async def scenario(self):
        step = hz_to_word(self.build, STEP_HZ)
        config = await configure(self, limit_descriptor(self.build, 0x90, 1 << self.slot, POINTS))
        drift = self.start_drift(config)
        await self.one(0x90, (drift + 5 * step, drift), tm.HOLD | tm.CHOSEN, "drift equal to the range, threshold above it")
        await self.one(0x91, (drift + 5 * step, drift - 1), tm.LOST | tm.WIDE_RAN | tm.CHOSEN, "drift one beyond the range, threshold above it", wide=True)
        await self.one(0x92, (drift + 1, drift), tm.HOLD | tm.CHOSEN, "threshold one above the range")


@test(timeout_time=60, timeout_unit="ms")
class TrackLimitsAtZero(LimitOrder):
    """RETUNE_THRESHOLD and CAPTURE_RANGE at their reset value of zero: a drift of any size
    is lost, after one wide re-search."""

    async def scenario(self):
        await self.one(0x94, (0, 0), tm.LOST | tm.WIDE_RAN | tm.CHOSEN, "both limits zero", wide=True)


# MATCH TOLERANCE AND THE RE-SEARCH DROP RULE
@test(timeout_time=80, timeout_unit="ms")
class AssignToleranceBoundary(LurioTest):
    """A re-search candidate exactly TOLERANCE from its missing design frequency joins the
    list and is assigned, one word further it is dropped (*Resonator assignment*).

    The design frequency lies 32 steps above a resonance that the sweep finds as an ordinary
    candidate, beyond the tolerance, so the design index is missing and gets a window of 64
    points that starts half a step below the resonance. The window is the detector's whole
    data for the slot, so the resonance is reported there only as a start candidate at the
    window's step h - 1 with no fraction, and its distance to the design frequency is exact
    whatever the noise.
    """

    points = 128
    window_start = 16  # first grid step of the window, 32 steps below the design frequency

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(self.window_start + 0.5, loaded_q=WIDE_Q)]
        await self.host.setup_rings()
        research.reference_dips = dips_with_start
        cases = [
            ("re-search candidate one word inside the tolerance", -1, am.MATCHED | am.ASSIGNED | am.RESEARCHED),
            ("re-search candidate at the tolerance", 0, am.MATCHED | am.ASSIGNED | am.RESEARCHED),
            ("re-search candidate one word beyond the tolerance", 1, am.MISSING | am.RESEARCHED),
        ]
        for index, (name, beyond, wanted) in enumerate(cases):
            descriptor = single_tone(build, 0x98 + index, points=self.points, expected=1, match_design=True)
            descriptor.slot_mask = 0x1
            descriptor.watchdog = watchdog_cycles(descriptor, build, 1)
            config = await prepare(self, descriptor)
            step = descriptor.step
            design = (descriptor.start + (self.window_start + 32) * step) & 0xFFFFFFFF
            late_cf = (descriptor.start + (self.window_start + config["half_taps"] - 1) * step) & 0xFFFFFFFF
            tolerance = ((design - late_cf) & 0xFFFFFFFF) - beyond
            await write_assign_config(self, tolerance, 0)
            await load_design_list(self, [design])
            await stage_entries(self, {0: (descriptor.start, AMPLITUDE, 0x1357, 1000)})
            result = await run_assign_search(self, descriptor, config, name, [design], tolerance, 0)

            # the scenario: one ordinary candidate beyond the tolerance, one window, its start candidate
            first = [Candidate.from_dip_body(record.body, order) for order, record in enumerate(result.first_pass)]
            board.check(len(first) == 1 and first[0].frac != 0, f"{name}: first-pass candidates {[(hex(c.freq), c.frac) for c in first]}, expected one ordinary candidate")
            windows = [(hex(window.start), window.points) for window in result.model.windows]
            board.check(windows == [(hex((descriptor.start + self.window_start * step) & 0xFFFFFFFF), 64)], f"{name}: model windows {windows}")
            late = [Candidate.from_dip_body(record.body, order) for order, record in enumerate(result.research)]
            board.check([(c.freq, c.frac) for c in late] == [(late_cf, 0)], f"{name}: re-search candidates {[(hex(c.freq), c.frac) for c in late]}, expected the start candidate at {late_cf:#x}")
            records = result.model.records
            board.check(records and records[0].flags & wanted == wanted, f"{name}: model outcome of the design index {[hex(r.flags) for r in records]}, scenario wants {wanted:#x}")
            joined = any(r.flags & am.FROM_RESEARCH for r in records)
            board.check(joined == (beyond <= 0), f"{name}: re-search candidate {'joined' if joined else 'dropped'}, model records {[hex(r.flags) for r in records]}")
            board.check(any(r.flags & am.EXTRA for r in records[1:]), f"{name}: the first candidate is not extra ({[hex(r.flags) for r in records]})")


# CANDIDATES BEYOND THE DETECTOR'S LIMIT IN A SEARCH
@test(timeout_time=80, timeout_unit="ms")
class AssignCandidatesDropped(LurioTest):
    """A search over 66 resonances 4 steps apart, without a design list and with no expected
    count, on two slots. The detector reports all 66 with their DIP records, and the bin
    assigner's keep rule drops 2, which the error record counts with the candidate overflow
    cause. The assigner works on the 64 kept candidates: two assigned, the rest counted with
    no slot."""

    points = 288  # the last resonance lies 20 steps before the end, away from the edge rules
    resonances = 66

    async def body(self):
        board = self.scoreboard
        build = self.build
        name = "66 candidates"
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(8.3 + 4 * k, loaded_q=60_000) for k in range(self.resonances)]
        await self.host.setup_rings()
        descriptor = single_tone(build, 0x9C, points=self.points, expected=0, match_design=False)
        descriptor.slot_mask = 0x3
        descriptor.watchdog = watchdog_cycles(descriptor, build, 0)
        await set_sweep_amplitude(self, descriptor, AMPLITUDE)
        config = default_config(self, descriptor, AMPLITUDE, divide=False, half_taps=2)
        await write_config(self, config)
        await write_assign_config(self, 0, 0)
        await stage_entries(self, {0: (descriptor.start, AMPLITUDE, 0x1357, 1000), 1: (descriptor.start + 0x10000, 1200, 0x2468, -700)})
        result = await run_assign_search(self, descriptor, config, name, (), 0, 0, main_dips=False)

        # every dip of the float model against the reported ones
        model = SweepModel(descriptor, build, self.loop, config)
        rows, _ = expected_trace(model, model.attempts(self.loop.tracker.events))
        values = normalized_values(rows, descriptor, config, {})
        mags = [abs(values[(step, 0)][0]) * 2.0 ** (24 - config["mag_shift"]) for step in range(descriptor.points) if (step, 0) in values]
        found = dips_with_start(mags, config["half_taps"], config["hysteresis"], config["prominence"])
        board.check(len(found) == self.resonances, f"{name}: the float model finds {len(found)} dips, the scenario places {self.resonances}")
        pair_dips(board, [dip.position for dip in found], dip_steps(result.first_pass, descriptor), 0.1, name)
        report = result.report
        board.check(len(result.first_pass) == len(found), f"{name}: {len(result.first_pass)} DIP records, expected {len(found)}")
        if len(report) >= 2 and report[-2].kind == 0x05:
            error = report[-2].error()
            lost = max(len(found) - 64, 0)
            board.check(error["dropped"] == lost and error["causes"] & CAUSE_CANDIDATES, f"{name}: error record counts {error['dropped']} dropped candidates with causes {error['causes']:#x}, model {lost} with the overflow cause")
        records = result.model.records
        assigned = [r for r in records if r.flags & am.ASSIGNED]
        no_slot = [r for r in records if r.flags & am.NO_SLOT]
        board.check(len(records) == 64 and len(assigned) == 2 and len(no_slot) == 62, f"{name}: model outcomes {len(records)} records, {len(assigned)} assigned, {len(no_slot)} with no slot")


CASES = [
    "TrackAbortRetuneOnBus",
    "TrackAbortLastOnBus",
    "TrackWatchdogRetuneOnBus",
    "TrackThresholdAboveRange",
    "TrackLimitsAtZero",
    "AssignToleranceBoundary",
    "AssignCandidatesDropped",
]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_end_limits(small, case):
    run_top("test_end_limits", small, testcase=case)
