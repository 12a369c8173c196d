import pytest
from pyuvm import test

from env import coverage
from env.env import LurioTest
from env.research import check_assign_search, check_tone_table, load_design_list, read_active, stage_entries, start_assign_search, watchdog_cycles, write_assign_config
from env.scenario import drain_until_idle
from env.tracking import check_track_job, track_windows, write_track_config
from env.windows import JobPlan, WindowGlitch, WindowStep, key_of, log_window_starts
from model import registers as regs
from model import track as tm
from model.descriptor import JOB_TRACK, Descriptor
from tests.top.search_common import AMPLITUDE, START_HZ, STEP_HZ, hz_to_word, prepare, quiet_feedline, resonator_at, single_tone
from tests.top.top_runner import run_top

BAND_HZ = 20e6  # resonance spacing between tracked slots


def track_descriptor(build, tag, mask, points=64):
    descriptor = Descriptor(job_type=JOB_TRACK, tag=tag, slot_mask=mask, points=points, step=hz_to_word(build, STEP_HZ), settle=24, dwell=16, trace=True, done_irq=True)
    slots = bin(mask & build.mask_bits).count("1")
    descriptor.watchdog = watchdog_cycles(descriptor, build, 4 * slots, 2 * points)
    return descriptor


def unlock_in_window(test, slot, step, cycles=400):
    """Drop lo_lock once, from the first time slot's window shows the given step."""
    fired = []

    def listener(event):
        label = event.label
        if isinstance(label, WindowStep) and label.key.slot == slot and label.step == step and not fired:
            fired.append(event)
            test.loop.lock_low.update(range(event.cycle + 5, event.cycle + cycles))
            coverage.sample_event("lo_unlock")

    test.loop.tracker.listeners.append(listener)
    return fired


class TrackTest(LurioTest):
    tag = 0x40
    slot_mask = 0x3
    drifts = (0.3, -0.4)  # resonance minus tone table frequency, in steps, per masked slot
    threshold_steps = 2.0
    capture_steps = 12.0
    unlock = None  # (slot, window step)
    expect = None  # outcome per masked slot
    expect_info = None  # information bits that must be set, per masked slot

    def slots(self):
        return [slot for slot in range(self.build.num_slots) if (self.slot_mask >> slot) & 1]

    async def body(self):
        build = self.build
        quiet_feedline(self)
        await self.host.setup_rings()
        step_word = hz_to_word(build, STEP_HZ)
        descriptor = track_descriptor(build, self.tag, self.slot_mask)
        config = await prepare(self, descriptor)
        await write_track_config(self, int(self.threshold_steps * step_word), int(self.capture_steps * step_word))

        entries = {}
        resonators = []
        for index, slot in enumerate(self.slots()):
            centre = START_HZ + index * BAND_HZ
            resonators.append(resonator_at(0, start_hz=centre))
            entries[slot] = (hz_to_word(build, centre - self.drifts[index] * STEP_HZ), AMPLITUDE, (0x2345 * (slot + 3)) & 0xFFFF, 3000 - 91 * slot)
        self.feedline.resonators = resonators
        await stage_entries(self, entries)
        before = await read_active(self)
        if self.unlock is not None:
            unlock_in_window(self, *self.unlock)
        log_window_starts(self)

        thresholds = (int(self.threshold_steps * step_word), int(self.capture_steps * step_word))
        amplitudes = {slot: entry[1] for slot, entry in before.items()}
        self.loop.tracker.plan = JobPlan(descriptor, build, amplitudes, track_windows(descriptor, build, before), search=False)
        first_event = len(self.loop.tracker.events)
        await self.host.push(descriptor)
        limit = 4 * len(entries) * 2 * descriptor.points * 80 * 8 + 60_000
        trace, report = await drain_until_idle(self, limit)
        events = self.loop.tracker.events[first_event:]
        run = check_track_job(self, descriptor, config, type(self).__name__, before, thresholds, events, trace, report)
        after = await read_active(self)
        check_tone_table(self.scoreboard, before, after, run.result.commits, type(self).__name__)
        self.check_scenario(run)

    def check_scenario(self, run):
        """The model's decisions are the case the test is named after."""
        board = self.scoreboard
        records = run.result.records
        outcomes = [info & 3 for _, info, _ in records]
        if self.expect is not None:
            board.check(outcomes == list(self.expect), f"{type(self).__name__}: model outcomes {outcomes}, scenario wants {list(self.expect)}")
        for (_, info, _), wanted in zip(records, self.expect_info or ()):
            board.check(info & wanted == wanted, f"{type(self).__name__}: model information {info:#x} lacks {wanted:#x}")


@test(timeout_time=60, timeout_unit="ms")
class TrackHold(TrackTest):
    """Drifts below the retune threshold. The tone generator's glitch at a window change is left to TrackWindowTones."""

    expect = (tm.HOLD, tm.HOLD)
    expect_info = (tm.CHOSEN, tm.CHOSEN)


@test(timeout_time=60, timeout_unit="ms")
class TrackWindowTones(TrackTest):
    """Every beat of a later window belongs to one of its steps, with no tone at an earlier window's word."""

    tag = 0x47

    def check_scenario(self, run):
        super().check_scenario(run)
        glitches = [event for event in self.loop.tracker.events if isinstance(event.label, WindowGlitch)]
        for event in glitches:
            later = next((other.cycle for other in self.loop.tracker.events if other.cycle > event.cycle), None)
            self.scoreboard.fail(f"slot {event.label.key.slot} sounded at the previous window's word {event.label.word:#x} from cycle {event.cycle} for {later - event.cycle if later else '?'} beats before its window's first word")


@test(timeout_time=60, timeout_unit="ms")
class TrackRetune(TrackTest):
    tag = 0x41
    slot_mask = 0x5
    drifts = (5.3, -4.6)
    expect = (tm.RETUNE, tm.RETUNE)


@test(timeout_time=80, timeout_unit="ms")
class TrackLostWide(TrackTest):
    tag = 0x42
    drifts = (44.0, 100.0)
    capture_steps = 56.0
    expect = (tm.RETUNE, tm.LOST)
    expect_info = (tm.WIDE_RAN | tm.CHOSEN, tm.WIDE_RAN)


@test(timeout_time=80, timeout_unit="ms")
class TrackLostOutOfRange(TrackTest):
    tag = 0x43
    drifts = (20.0, 0.2)
    expect = (tm.LOST, tm.HOLD)
    expect_info = (tm.WIDE_RAN | tm.CHOSEN, tm.CHOSEN)


@test(timeout_time=80, timeout_unit="ms")
class TrackLoUnlock(TrackTest):
    tag = 0x44
    drifts = (5.3, 0.2)
    unlock = (0, 20)
    expect = (tm.RETUNE, tm.HOLD)
    expect_info = (tm.UNLOCK_RAN | tm.CHOSEN, tm.CHOSEN)


@test(timeout_time=120, timeout_unit="ms")
class TrackBehindSearch(LurioTest):
    """A track job queued behind a search, with a host commit of the tracked slot mid-job."""

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        await self.host.setup_rings()
        step_word = hz_to_word(build, STEP_HZ)
        positions = (50.3, 150.6)
        tracked_hz = START_HZ + 240 * STEP_HZ + BAND_HZ
        self.feedline.resonators = [resonator_at(p) for p in positions] + [resonator_at(0, start_hz=tracked_hz)]

        # SEARCH ON SLOTS 0 AND 1
        design = [hz_to_word(build, START_HZ + p * STEP_HZ) for p in positions]
        search = single_tone(build, 0x45, points=256, dwell=16, expected=2, match_design=True)
        search.slot_mask = 0x3
        search.watchdog = watchdog_cycles(search, build, 2)
        config = await prepare(self, search)
        await write_assign_config(self, 2 * step_word, 4 * step_word)
        await write_track_config(self, 2 * step_word, 12 * step_word)
        await load_design_list(self, design)
        tracked = {2: (hz_to_word(build, tracked_hz - 5.3 * STEP_HZ), AMPLITUDE, 0x1357, -1234)}
        await stage_entries(self, {0: (search.start, AMPLITUDE, 0x0100, 10), 1: (search.start, 3000, 0x0200, 20), **tracked})

        # TRACK JOB ON SLOT 2 QUEUED BEHIND IT
        track = track_descriptor(build, 0x46, 0x4)
        possible = track_windows(track, build, tracked)
        before, first_event = await start_assign_search(self, search, design, possible)
        await self.host.push(track)
        track_keys = {key_of(window) for window in possible}
        host_entry = (tracked[2][0] + 7 * step_word, 2222, 0x0F0F, 77)
        committed = []

        def host_commit_in_window(event):
            label = event.label
            if isinstance(label, WindowStep) and label.key in track_keys and label.step == 10 and not committed:
                committed.append(event.cycle)

        self.loop.tracker.listeners.append(host_commit_in_window)
        limit = (256 + 4 * 128) * search.step_cycles(build) * 8 + 100_000
        trace, report = await self.drain_with_host_commit(limit, committed, host_entry)
        board.check(bool(committed), "track job's window never reached step 10, no host commit was made during it")

        events = self.loop.tracker.events[first_event:]
        split = next((index for index, event in enumerate(events) if isinstance(event.label, WindowStep) and event.label.key in track_keys), len(events))
        result = check_assign_search(self, search, config, "search", before, events[:split], [r for r in trace if r.header.tag == search.tag], [r for r in report if r.header.tag == search.tag], design, 2 * step_word, 4 * step_word)
        start_entries = dict(before)
        for slot, entry in result.model.commits:
            start_entries[slot] = entry
        run = check_track_job(self, track, config, "track", start_entries, (2 * step_word, 12 * step_word), events[split:], [r for r in trace if r.header.tag == track.tag], [r for r in report if r.header.tag == track.tag])
        board.check([info & 3 for _, info, _ in run.result.records] == [tm.RETUNE], f"track: model outcome {[hex(info) for _, info, _ in run.result.records]}, scenario wants a retune")

        # THE RETUNE REPLACES THE HOST'S MID-JOB ENTRY
        after = await read_active(self)
        check_tone_table(board, before, after, result.model.commits + [(2, host_entry)] + run.result.commits, "search then track")

    async def drain_with_host_commit(self, limit, committed, entry):
        trace = []
        report = []
        waited = 0
        done = False
        while True:
            await self.host.wait_cycles(200)
            waited += 200
            if committed and not done:
                await stage_entries(self, {2: entry})
                done = True
                self.logger.info(f"host committed slot 2 during the track window (window step 10 at cycle {committed[0]})")
            trace += await self.host.collect(regs.RING_TRACE)
            report += await self.host.collect(regs.RING_REPORT)
            status = await self.host.status()
            if (status & 0x1F) == 0 and not status & regs.STATUS_SWEEP_ACTIVE:
                break
            if waited >= limit:
                raise TimeoutError(f"sweep side still busy after {waited} cycles (STATUS {status:#x})")
        await self.host.wait_cycles(50)
        trace += await self.host.collect(regs.RING_TRACE)
        report += await self.host.collect(regs.RING_REPORT)
        return trace, report


CASES = [
    "TrackHold",
    "TrackWindowTones",
    "TrackRetune",
    "TrackLostWide",
    "TrackLostOutOfRange",
    "TrackLoUnlock",
    "TrackBehindSearch",
]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_tracking(small, case):
    run_top("test_tracking", small, testcase=case)
