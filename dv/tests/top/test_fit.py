import cocotb
import pytest
from cocotb.triggers import ClockCycles
from pyuvm import test

from env import coverage
from env.env import LurioTest
from env.fit import (
    KIND_FIRST,
    KIND_REMEASURE,
    KIND_WIDE,
    KIND_WIDE_REMEASURE,
    check_seeded,
    fit_descriptor,
    last_windows,
    traced_windows,
    run_fit_job,
    write_fit_config,
)
from env.job_end import RING_IDS, WriteWatch
from env.research import check_assign_search, check_tone_table, load_design_list, read_active, stage_entries, start_assign_search, watchdog_cycles, write_assign_config
from env.scenario import drain_until_idle
from env.sweep_check import check_job_end, split_report
from env.tracking import track_windows, write_track_config
from env.windows import JobPlan, WindowStep, log_window_starts
from model import registers as regs
from model import track as tm
from model.circle_fit import FLAGGED_POINTS, NO_CROSSING
from model.feedline import Resonator
from model.records import CAUSE_ABORT, STATUS_ABORT, TYPE_ERROR, TYPE_FIT, TYPE_TRACE
from tests.top.search_common import AMPLITUDE, START_HZ, STEP_HZ, hz_to_word, prepare, quiet_feedline, single_tone
from tests.top.top_runner import run_top

MASK32 = 0xFFFFFFFF
BAND_HZ = 35e6  # resonance spacing between fitted slots
LINEWIDTH_STEPS = 8.5  # so a window of 64 points spans 7.5 linewidths on either sideband
DEPTH_RATIO = 0.6  # Ql / |Qc|
MISMATCHES = (0.2, -0.3, 0.1)

# The DMA engine's own latency in the FIT records' write time (Interface specification,
# section Results and timing)
DMA_LATENCY = 10

# RETUNE_THRESHOLD above any drift, so every slot with a reliable candidate holds
NEVER_RETUNE = (MASK32, MASK32)


def seeded_resonator(feedline, centre_hz, mismatch):
    loaded_q = feedline.rf_frequency(centre_hz) / (LINEWIDTH_STEPS * STEP_HZ)
    return Resonator(frequency=centre_hz, loaded_q=loaded_q, coupling_q=loaded_q / DEPTH_RATIO, mismatch=mismatch)


class FitTest(LurioTest):
    """Fit jobs over staged tone table entries near seeded resonators."""

    tag = 0x60
    slot_mask = 0x3
    drifts = (0.3, -0.4)  # resonance minus tone table frequency, in steps, per masked slot
    threshold_steps = 2.0
    capture_steps = 12.0
    points = 64
    empty = ()  # masked slots with no resonance near their tone

    def slots(self):
        return [slot for slot in range(self.build.num_slots) if (self.slot_mask >> slot) & 1]

    @property
    def step_word(self):
        return hz_to_word(self.build, STEP_HZ)

    def thresholds(self):
        return int(self.threshold_steps * self.step_word), int(self.capture_steps * self.step_word)

    async def set_up(self):
        """Feedline, rings, configuration and entries. Returns the configuration."""
        build = self.build
        quiet_feedline(self)
        await self.host.setup_rings()
        descriptor = fit_descriptor(build, self.tag, self.slot_mask, self.step_word, self.points)
        config = await prepare(self, descriptor)
        await write_track_config(self, *self.thresholds())
        await write_fit_config(self, self.feedline.lo_register())
        self.resonators = {}
        entries = {}
        for index, slot in enumerate(self.slots()):
            centre = START_HZ + index * BAND_HZ
            entries[slot] = (hz_to_word(build, centre), AMPLITUDE, (0x2345 * (slot + 3)) & 0xFFFF, 3000 - 91 * slot)
            if slot in self.empty:
                continue
            self.resonators[slot] = seeded_resonator(self.feedline, centre + self.drifts[index] * STEP_HZ, MISMATCHES[index])
        self.feedline.resonators = list(self.resonators.values())
        await stage_entries(self, entries)
        log_window_starts(self)
        return config

    async def fit_job(self, config, tag, step=None, fit=True, thresholds=None, name=None):
        descriptor = fit_descriptor(self.build, tag, self.slot_mask, self.step_word if step is None else step, self.points, fit)
        lo_freq = self.feedline.lo_register()
        await write_fit_config(self, lo_freq)
        return await run_fit_job(self, descriptor, config, thresholds or self.thresholds(), name or type(self).__name__, lo_freq)

    def expect_kinds(self, job, kinds):
        seen = {slot: fitted.kind for slot, fitted in last_windows(*traced_windows(job.events, job.trace)).items()}
        self.scoreboard.check(seen == kinds, f"{job.name}: last windows of kinds {seen}, the scenario wants {kinds}")
        for slot, kind in kinds.items():
            record = job.fits.get(slot)
            if self.scoreboard.check(record is not None, f"{job.name}: no checked FIT record for slot {slot}"):
                self.scoreboard.check(record[0].window == kind, f"{job.name}: FIT record of slot {slot} names window kind {record[0].window}, expected {kind}")

    def expect_outcomes(self, job, outcomes):
        seen = {slot: info & 3 for slot, info, _ in job.run.result.records}
        self.scoreboard.check(seen == outcomes, f"{job.name}: model outcomes {seen}, the scenario wants {outcomes}")

    def check_seeded_slots(self, job, slots):
        figures = {}
        for slot in slots:
            entry = job.fits.get(slot)
            if self.scoreboard.check(entry is not None, f"{job.name}: no FIT record of slot {slot} to hold against its resonator"):
                seen, _, fitted = entry
                figures[slot] = check_seeded(self.scoreboard, self.feedline, self.resonators[slot], seen, fitted, job.descriptor.step, job.name)
        self.logger.info(f"{job.name}: against the seeded resonators (f0 in linewidths, Ql and |Qc| relative): {figures}")
        return figures


@test(timeout_time=120, timeout_unit="ms")
class FitAfterSearch(FitTest):
    """A design-list search assigns two slots, and a fit job then fits the windows of both."""

    tag = 0x61

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        await self.host.setup_rings()
        step_word = self.step_word
        positions = (40.3, 470.6)
        search = single_tone(build, 0x45, points=512, dwell=16, expected=2, match_design=True)
        search.slot_mask = self.slot_mask
        search.watchdog = watchdog_cycles(search, build, 2)
        self.resonators = {slot: seeded_resonator(self.feedline, START_HZ + position * STEP_HZ, MISMATCHES[slot]) for slot, position in enumerate(positions)}
        self.feedline.resonators = list(self.resonators.values())
        design = [hz_to_word(build, resonator.frequency) for resonator in self.resonators.values()]
        config = await prepare(self, search)
        await write_assign_config(self, 2 * step_word, 4 * step_word)
        await write_track_config(self, *self.thresholds())
        await load_design_list(self, design)
        await stage_entries(self, {0: (search.start, AMPLITUDE, 0x0100, 10), 1: (search.start, AMPLITUDE, 0x0200, 20)})
        log_window_starts(self)

        # SEARCH
        before, first_event = await start_assign_search(self, search, design)
        trace, report = await drain_until_idle(self, 2 * search.watchdog)
        events = self.loop.tracker.events[first_event:]
        result = check_assign_search(self, search, config, "search", before, events, trace, report, design, 2 * step_word, 4 * step_word)
        after = await read_active(self)
        check_tone_table(board, before, after, result.model.commits, "search")
        board.check(sorted(slot for slot, _ in result.model.commits) == [0, 1], f"search: commits {[slot for slot, _ in result.model.commits]}, the scenario wants slots 0 and 1")

        # FIT JOB ON THE ASSIGNED SLOTS
        job = await self.fit_job(config, self.tag, name="fit")
        self.expect_outcomes(job, {0: tm.HOLD, 1: tm.HOLD})
        self.expect_kinds(job, {0: KIND_FIRST, 1: KIND_FIRST})
        self.check_seeded_slots(job, (0, 1))


class SidebandTest(FitTest):
    """The same resonators fitted on the upper and then the lower sideband."""

    downward = False

    async def body(self):
        config = await self.set_up()
        figures = {}
        step = -self.step_word if self.downward else self.step_word
        for number, lower in enumerate((False, True)):
            self.feedline.lower_sideband = lower
            name = f"{'lower' if lower else 'upper'} sideband, {'downward' if self.downward else 'upward'} step"
            job = await self.fit_job(config, self.tag + 0x10 * number, step=step, thresholds=NEVER_RETUNE, name=name)
            self.expect_outcomes(job, {slot: tm.HOLD for slot in self.slots()})
            self.expect_kinds(job, {slot: KIND_FIRST for slot in self.slots()})
            figures[name] = self.check_seeded_slots(job, self.slots())
        self.logger.info(f"seeded figures per job: {figures}")


@test(timeout_time=150, timeout_unit="ms")
class FitSidebands(SidebandTest):
    tag = 0x62


@test(timeout_time=150, timeout_unit="ms")
class FitDownwardStep(SidebandTest):
    tag = 0x67
    downward = True


@test(timeout_time=120, timeout_unit="ms")
class FitUnlockRemeasure(FitTest):
    """An LO unlock in slot 0's window, so its FIT record describes the re-measure."""

    tag = 0x63
    drifts = (0.3, 0.2)

    async def body(self):
        config = await self.set_up()
        fired = []

        def listener(event):
            label = event.label
            if isinstance(label, WindowStep) and label.key.slot == 0 and label.step == 20 and not fired:
                fired.append(event.cycle)
                self.loop.lock_low.update(range(event.cycle + 5, event.cycle + 400))
                coverage.sample_event("lo_unlock")

        self.loop.tracker.listeners.append(listener)
        job = await self.fit_job(config, self.tag)
        self.scoreboard.check(len(fired) == 1, f"unlock fired {len(fired)} times")
        self.expect_kinds(job, {0: KIND_REMEASURE, 1: KIND_FIRST})
        self.check_seeded_slots(job, (0, 1))


@test(timeout_time=150, timeout_unit="ms")
class FitWideResearch(FitTest):
    """Slot 0's resonance lies outside its first window, so its FIT record describes the wide re-search."""

    tag = 0x64
    drifts = (44.0, 0.3)
    capture_steps = 56.0

    async def body(self):
        config = await self.set_up()
        job = await self.fit_job(config, self.tag)
        self.expect_kinds(job, {0: KIND_WIDE, 1: KIND_FIRST})
        record = job.fits.get(0)
        if record is not None:
            self.scoreboard.check(record[0].points == 2 * self.points, f"slot 0: FIT record counts {record[0].points} points, the wide window has {2 * self.points}")
        self.check_seeded_slots(job, (1,))


@test(timeout_time=200, timeout_unit="ms")
class FitWideRemeasure(FitTest):
    """An LO unlock in slot 0's wide re-search, so its FIT record describes the wide window's re-measure."""

    tag = 0x68
    slot_mask = 0x1
    drifts = (44.0,)
    capture_steps = 56.0

    async def body(self):
        config = await self.set_up()
        fired = []

        def listener(event):
            label = event.label
            if isinstance(label, WindowStep) and label.key.points == 2 * self.points and label.step == 20 and not fired:
                fired.append(event.cycle)
                self.loop.lock_low.update(range(event.cycle + 5, event.cycle + 400))
                coverage.sample_event("lo_unlock")

        self.loop.tracker.listeners.append(listener)
        job = await self.fit_job(config, self.tag)
        self.scoreboard.check(len(fired) == 1, f"unlock fired {len(fired)} times")
        self.expect_kinds(job, {0: KIND_WIDE_REMEASURE})


@test(timeout_time=250, timeout_unit="ms")
class FitFlaggedAndFlat(FitTest):
    """Slot 0 unlocks in its wide re-search and in that window's re-measure, and slot 1 has no resonance."""

    tag = 0x69
    drifts = (44.0, 0.0)
    capture_steps = 56.0
    empty = (1,)

    async def body(self):
        config = await self.set_up()
        windows = []
        fired = []

        def listener(event):
            label = event.label
            if not isinstance(label, WindowStep) or label.key.slot != 0 or label.key.points != 2 * self.points:
                return
            if label.step == 0:
                windows.append(event.cycle)
            # once in each wide window, not again in a segment measured after relock
            if label.step == 20 and len(fired) < len(windows):
                fired.append(event.cycle)
                self.loop.lock_low.update(range(event.cycle + 5, event.cycle + 400))
                coverage.sample_event("lo_unlock")

        self.loop.tracker.listeners.append(listener)
        job = await self.fit_job(config, self.tag)
        board = self.scoreboard
        board.check(len(fired) == 2, f"unlock fired {len(fired)} times")
        self.expect_outcomes(job, {0: tm.LOST, 1: tm.LOST})
        self.expect_kinds(job, {0: KIND_WIDE_REMEASURE, 1: KIND_WIDE})
        for slot, status in ((0, FLAGGED_POINTS), (1, NO_CROSSING)):
            entry = job.fits.get(slot)
            if board.check(entry is not None, f"slot {slot}: no checked FIT record"):
                board.check(entry[0].status & status, f"slot {slot}: FIT status {entry[0].status:#04x}, the scenario wants {status:#04x} set")


@test(timeout_time=150, timeout_unit="ms")
class FitMaskBeyondSlots(FitTest):
    """Slot 15 is masked, which the small build does not have, so it gives a FIT record in the large build only."""

    tag = 0x6A
    slot_mask = 0x8001

    async def body(self):
        config = await self.set_up()
        job = await self.fit_job(config, self.tag)
        fits = [record.header.aux for record in job.report if record.kind == TYPE_FIT]
        wanted = [0, 15] if self.build.num_slots > 15 else [0]
        self.scoreboard.check(fits == wanted, f"FIT records for slots {fits}, expected {wanted}")
        self.check_seeded_slots(job, wanted)


@test(timeout_time=150, timeout_unit="ms")
class FitHaltMidFit(FitTest):
    """A host abort after the last point of a fit job and before its FIT record, then a normal fit job."""

    tag = 0x65
    slot_mask = 0x1
    drifts = (0.3,)

    @staticmethod
    def record_bursts(watch, ring, kind, tag):
        found = []
        for burst in watch.ring_bursts(ring):
            header = burst.header()
            if header is not None and header.kind == kind and header.tag == tag:
                found.append(burst)
        return found

    async def body(self):
        board = self.scoreboard
        config = await self.set_up()
        watch = WriteWatch(self.dut, self.loop)

        # REFERENCE JOB FOR THE FIT'S TIMING
        last_step = []

        def listener(event):
            label = event.label
            if isinstance(label, WindowStep) and label.step == label.key.points - 1:
                last_step.append(event.cycle)

        self.loop.tracker.listeners.append(listener)
        reference = await self.fit_job(config, self.tag, name="reference")
        fit_bursts = self.record_bursts(watch, regs.RING_REPORT, TYPE_FIT, self.tag)
        point_bursts = [burst for burst in self.record_bursts(watch, regs.RING_TRACE, TYPE_TRACE, self.tag) if burst.header().info == self.points - 1]
        if not board.check(bool(fit_bursts) and bool(point_bursts) and bool(last_step), f"reference: {len(fit_bursts)} FIT record writes, {len(point_bursts)} writes of the last point and {len(last_step)} last window steps seen"):
            return
        # The trace write of the last point leaves the normalizer with the point that the
        # fit takes last, so the halt falls halfway between it and the FIT record.
        to_point = point_bursts[-1].issued - last_step[-1]
        to_fit = fit_bursts[0].issued - point_bursts[-1].issued
        lead = to_point + to_fit // 2
        self.logger.info(f"reference: last point written {to_point} cycles after the DAC port showed the last step, FIT record {to_fit} cycles after that")

        # ABORTED JOB
        descriptor = fit_descriptor(self.build, self.tag + 1, self.slot_mask, self.step_word, self.points)
        before = await read_active(self)
        last_step.clear()
        halted = []
        armed = []

        async def abort(cycles):
            await ClockCycles(self.dut.clk, cycles)
            halted.append(self.loop.cycle)
            await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
            coverage.sample_event("host_abort")

        def abort_listener(event):
            label = event.label
            if isinstance(label, WindowStep) and label.step == label.key.points - 1 and not armed:
                armed.append(event.cycle)
                cocotb.start_soon(abort(lead))

        self.loop.tracker.listeners.append(abort_listener)
        amplitudes = {slot: entry[1] for slot, entry in before.items()}
        self.loop.tracker.plan = JobPlan(descriptor, self.build, amplitudes, track_windows(descriptor, self.build, before), search=False)
        await self.host.push(descriptor)
        trace, report = await drain_until_idle(self, 2 * descriptor.watchdog)
        self.loop.tracker.listeners.remove(abort_listener)
        kinds = split_report(report)
        board.check(bool(halted), "the aborted job never reached its last step")
        check_job_end(board, report, descriptor.tag, STATUS_ABORT, None, "aborted", descriptor)
        errors = kinds.get(TYPE_ERROR, [])
        board.check(bool(errors) and errors[-1].error()["causes"] & CAUSE_ABORT, "aborted: error record lacks the abort cause")
        board.check(not kinds.get(TYPE_FIT), f"aborted: {len(kinds.get(TYPE_FIT, []))} FIT records after a halt in mid-fit")
        late = self.record_bursts(watch, regs.RING_REPORT, TYPE_FIT, descriptor.tag)
        points = [burst.issued for burst in self.record_bursts(watch, regs.RING_TRACE, TYPE_TRACE, descriptor.tag) if burst.header().info == self.points - 1]
        self.logger.info(f"aborted: halt at cycle {halted[:1]}, last step at {last_step[-1:]}, last point written at {points}, FIT record writes issued at {[burst.issued for burst in late]}")
        board.check(bool(points) and bool(halted) and points[-1] < halted[0], f"aborted: the halt at {halted[:1]} came before the last point's trace write {points}, so not in mid-fit")
        check_tone_table(board, before, await read_active(self), [], "aborted")

        # NEXT JOB
        job = await self.fit_job(config, self.tag + 2, name="after the abort")
        self.expect_kinds(job, {0: KIND_FIRST})
        self.check_seeded_slots(job, (0,))


@test(timeout_time=150, timeout_unit="ms")
class FitExtraTime(FitTest):
    """The same track job without and with the fit bit, on the same feedline."""

    tag = 0x66

    async def body(self):
        board = self.scoreboard
        config = await self.set_up()
        watch = WriteWatch(self.dut, self.loop)
        plain = await self.fit_job(config, self.tag, fit=False, name="without fit")
        first_burst = len(watch.bursts)
        fitted = await self.fit_job(config, self.tag + 1, fit=True, name="with fit")
        windows = [traced_windows(job.events, job.trace)[0] for job in (plain, fitted)]
        board.check([run.key for run in windows[0]] == [run.key for run in windows[1]], f"the jobs measured windows of {[run.key.points for run in windows[0]]} and {[run.key.points for run in windows[1]]} points")
        decisions = [[(record.header.aux, record.header.info) for record in job.report if record.kind == tm.TYPE_TRACK] for job in (plain, fitted)]
        board.check(decisions[0] == decisions[1], f"TRACK records (slot, information) {decisions[0]} without fit and {decisions[1]} with it")
        ends = []
        for job in (plain, fitted):
            last = job.report[-1] if job.report else None
            ends.append(last.done()["cycles"] if last is not None and last.kind == 0x06 else None)
        if not board.check(None not in ends, f"done records {ends}"):
            return

        # BOUND OF THE SPECIFICATION
        report_bursts = [burst for burst in watch.bursts[first_burst:] if burst.ident == RING_IDS[regs.RING_REPORT] and burst.done is not None and burst.last_beat is not None]
        if not board.check(bool(report_bursts), "no answered report ring write of the fit job"):
            return
        response = max(burst.done - burst.last_beat for burst in report_bursts)
        if not board.check(bool(windows[1]), "the fit job measured no window"):
            return
        last_points = windows[1][-1].key.points
        count = len(fitted.run.result.records)
        bound = 4 * last_points + 512 + 7 * count + DMA_LATENCY + response
        extra = ends[1] - ends[0]
        self.logger.info(f"fit job took {ends[1]} cycles, the track job {ends[0]}: {extra} more, bound {bound} (N {last_points}, K {count}, T_B {response})")
        board.check(extra <= bound, f"the fit job ended {extra} cycles after the track job without fit, bound {bound}")


CASES = [
    "FitAfterSearch",
    "FitSidebands",
    "FitDownwardStep",
    "FitUnlockRemeasure",
    "FitWideResearch",
    "FitWideRemeasure",
    "FitFlaggedAndFlat",
    "FitMaskBeyondSlots",
    "FitHaltMidFit",
    "FitExtraTime",
]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_fit(small, case):
    run_top("test_fit", small, testcase=case)
