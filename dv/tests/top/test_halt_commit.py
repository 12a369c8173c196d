import dataclasses

import cocotb
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env.env import LurioTest
from env.research import check_assign_search, check_tone_table, compare_assign, fmt_entry, read_active, stage_entries, watchdog_cycles, write_assign_config
from env.scenario import drain_until_idle
from env.sweep_check import check_job_end
from env.tracking import check_track_job, track_windows, write_track_config
from env.windows import JobPlan, WindowStep, key_of
from model import registers as regs
from model.assign import TYPE_ASSIGN, Assigner, Candidate
from model.nco import to_signed
from model.records import CAUSE_ABORT, STATUS_ABORT, TYPE_DIP
from tests.top.search_common import STEP_HZ, comb, hz_to_word, prepare, quiet_feedline, resonator_at
from tests.top.test_pulse_limits import timed_access
from tests.top.test_tracking import track_descriptor
from tests.top.top_runner import run_top

SWEEP_AMPLITUDE = 1500  # every slot of the comb sounds at once, so the sum stays below full scale
COMB_POINTS = 64
COMB_DWELL = 32  # at 16 the tones of a full comb cancel on every lane but the first
READ_CYCLES = 2  # a hand-driven read every two cycles
COMMIT_TO_READ = 2  # a commit shows in the active entry two cycles later with the slot idle


@dataclasses.dataclass
class HaltRun:
    push: int  # access cycle of the search's PUSH, cycles after reset
    abort: int = None  # access cycle of the abort, cycles after the push
    first_shown: int = None  # first read of the first committed slot that showed its commit
    last_shown: int = None  # first read of the last committed slot that showed its commit
    done_irq: int = None  # first cycle with irq high after the push
    track_start: int = None  # first DAC beat of the track job's windows
    dips: tuple = None
    landed: bool = None  # every commit of the halted search landed
    commits: list = None
    after: dict = None


@test(timeout_time=200, timeout_unit="ms")
class HaltInCommits(LurioTest):
    """A comb search over every slot of the build, with one resonance per sub-band and no
    design list, assigns and commits every slot, and a track job waits behind it.

    A first run finds the first commit from the active entry of the lowest slot, read every
    two cycles, and a second run pins it with one read in the cycle left open. Four runs
    then abort the search with the CMD register in that cycle and one to three cycles after
    it. Every commit of the begun sequence must land, the search must end with status 1
    after its last commit, and the track job must start on the committed entries. A readout
    job on committed slots follows the last run.
    """

    offsets = (0, 1, 2, 3)
    search_tag = 0x60
    track_tag = 0x61

    async def reset(self, cycles=None):
        await super().reset(cycles)
        self.reset_end = self.loop.cycle

    async def body(self):
        board = self.scoreboard
        name = type(self).__name__

        # FIRST COMMIT, FOUND THEN PINNED
        self.commits = []
        self.last_slot = self.first_slot
        probe = await self.run_once("probe", poll_first=True)
        if not board.check(probe.first_shown is not None and probe.commits, f"{name}: the probe never saw a commit of slot {self.first_slot}"):
            return
        open_read = probe.first_shown - 1
        pin = await self.run_once("pin", read_at=open_read)
        commit = (open_read if pin.first_shown == open_read else probe.first_shown) - COMMIT_TO_READ
        self.logger.info(f"{name}: first commit in cycle {commit} after the push (probe saw it at {probe.first_shown}, the read at {open_read} saw {'it' if pin.first_shown == open_read else 'the old entry'})")

        # ABORTS AT AND AFTER THE FIRST COMMIT
        runs = []
        for offset in self.offsets:
            runs.append(await self.run_once(f"abort at first commit {offset:+d}", abort_at=commit + offset))
        pushes = {run.push for run in [probe, pin] + runs}
        board.check(len(pushes) == 1, f"{name}: PUSH access cycles after reset differ between runs: {pushes}")
        dips = {run.dips for run in [probe, pin] + runs}
        board.check(len(dips) == 1, f"{name}: DIP records differ between runs, so the runs are not the same stimulus")
        for run in runs:
            self.logger.info(f"MEASURED {name}: abort {run.abort} (first commit {commit}), every commit landed {run.landed}, last commit shown {run.last_shown}, done irq {run.done_irq}, track windows from {run.track_start}, cycles after the push")

    # ONE RUN FROM RESET
    async def run_once(self, label, poll_first=False, read_at=None, abort_at=None):
        board = self.scoreboard
        build = self.build
        await self.reset(6)
        self.apb.restart()
        quiet_feedline(self, noise=0.0)
        await self.host.setup_rings()
        search = comb(build, self.search_tag, build.num_slots, points=COMB_POINTS, dwell=COMB_DWELL, expected=build.num_slots, match_design=False)
        search.watchdog = watchdog_cycles(search, build, 0)
        self.feedline.resonators = self.comb_resonators(search)
        config = await prepare(self, search, amplitude=SWEEP_AMPLITUDE)
        track_step = hz_to_word(build, STEP_HZ)
        spacing = 4 * search.step
        thresholds = (2 * track_step, 12 * track_step)
        await write_assign_config(self, 0, spacing)
        await write_track_config(self, *thresholds)
        await stage_entries(self, self.initial_entries(search))
        await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_SWEEP_DONE)

        # the probe has no model yet, so its track job follows only once the search has ended
        queued = not poll_first
        track = None
        possible = []
        before = await read_active(self)
        if queued:
            track = track_descriptor(build, self.track_tag, self.track_mask(), points=32)
            expected = dict(before)
            expected.update(dict(self.commits))
            possible = track_windows(track, build, expected) + track_windows(track, build, before)
        first_event = len(self.loop.tracker.events)
        await self.push_search(search)
        run = HaltRun(push=self.pushed - self.reset_end)
        # the tracker is slow with window labels beside a full comb, so they join at the search's done
        later = JobPlan(track, build, {slot: entry[1] for slot, entry in before.items()}, possible, search=False) if queued else None
        irq = cocotb.start_soon(self.watch_irq(run, later))
        if queued:
            await self.host.push(track)
        await self.apb.quiet()

        # COMMIT CYCLES
        first_freq = regs.TONE_ACTIVE + 0x10 * self.first_slot
        if poll_first:
            run.first_shown = await self.poll_change(first_freq, before[self.first_slot][0], 60_000)
        elif read_at is not None:
            await self.wait_access(read_at)
            access, freq = await timed_access(self, False, first_freq)
            board.check(access - self.pushed == read_at, f"{label}: read aimed at {read_at} fell in {access - self.pushed}")
            run.first_shown = read_at if freq != before[self.first_slot][0] else None
        if abort_at is not None:
            await self.wait_access(abort_at)
            access, _ = await timed_access(self, True, regs.CMD, regs.CMD_SWEEP_ABORT)
            run.abort = access - self.pushed
            board.check(run.abort == abort_at, f"{label}: abort aimed at {abort_at} fell in {run.abort}")
            last_freq = regs.TONE_ACTIVE + 0x10 * self.last_slot
            run.last_shown = await self.poll_change(last_freq, before[self.last_slot][0], 400)

        limit = 400_000
        trace, report = await drain_until_idle(self, limit)
        irq.cancel()
        events = self.loop.tracker.events[first_event:]
        track_keys = {key_of(window) for window in possible}
        split = next((index for index, event in enumerate(events) if isinstance(event.label, WindowStep) and event.label.key in track_keys), len(events))
        if split < len(events):
            run.track_start = events[split].cycle - self.pushed
        search_trace = [record for record in trace if record.header.tag == search.tag]
        search_report = [record for record in report if record.header.tag == search.tag]
        run.dips = tuple((record.header.aux, record.header.info, tuple(record.body)) for record in search_report if record.kind == TYPE_DIP)

        # SEARCH
        if abort_at is None:
            result = check_assign_search(self, search, config, f"{label} search", before, events[:split], search_trace, search_report, (), 0, spacing)
            run.commits = result.model.commits
            if poll_first:
                self.commits = run.commits
                self.last_slot = max(slot for slot, _ in run.commits) if run.commits else self.first_slot
            run.after = await read_active(self)
        else:
            run.commits = self.check_halted(search, config, f"{label} search", before, search_report, spacing)
            run.after = await read_active(self)
            # the track job has run by now, so its own slots are left to the final check
            run.landed = self.check_landed(before, run.after, run.commits, label, self.track_slots())
            if run.landed:
                self.check_order(run, label)
        board.check(run.commits == self.commits, f"{label}: model commits {run.commits} differ from the probe's {self.commits}")

        # TRACK JOB BEHIND IT
        if poll_first:
            await self.track_alone(search, config, thresholds, run.after)
        else:
            start = dict(before)
            start.update(dict(run.commits))
            track_trace = [record for record in trace if record.header.tag == track.tag]
            track_report = [record for record in report if record.header.tag == track.tag]
            board.check(split < len(events), f"{label}: the track job's windows never showed on the DAC port")
            outcome = check_track_job(self, track, config, f"{label} track", start, thresholds, events[split:], track_trace, track_report)
            final = dict(start)
            final.update(dict(outcome.result.commits))
            check_tone_table(board, final, run.after, [], f"{label} after the track job")
        self.logger.info(f"{label}: {run}")
        return run

    # STIMULUS
    def comb_resonators(self, search):
        """One resonance per sub-band, at a different fraction of a step in each, all inside the second segment."""
        build = self.build
        step_hz = search.step / 2**32 * build.sample_rate
        resonators = []
        for slot in range(build.num_slots):
            position = 19.3 + 0.8 * (slot % 8) + 0.05 * slot
            whole = int(position)
            word = search.word(slot, whole)
            start_hz = to_signed(word, 32) / 2**32 * build.sample_rate
            resonators.append(resonator_at(position - whole, loaded_q=10_000, start_hz=start_hz, step_hz=step_hz))
        return resonators

    def initial_entries(self, search):
        entries = {}
        for slot in range(self.build.num_slots):
            entries[slot] = ((search.start + 0x10000 * (slot + 1)) & 0xFFFFFFFF, SWEEP_AMPLITUDE, (0x1234 * (slot + 1)) & 0xFFFF, -5000 + 77 * slot)
        return entries

    @property
    def first_slot(self):
        return 0

    def track_slots(self):
        return [0, self.build.num_slots - 2, self.build.num_slots - 1]

    def track_mask(self):
        return sum(1 << slot for slot in self.track_slots())

    async def push_search(self, search):
        """Set the tone tracker's plan and push the search with a hand-driven PUSH, for its cycle."""
        amplitudes = {slot: entry[1] for slot, entry in (await read_active(self)).items()}
        self.loop.tracker.plan = JobPlan(search, self.build, amplitudes, [], search=True)
        for index, word in enumerate(search.words()):
            await self.apb.write(regs.DESC + 4 * index, word)
        await self.apb.quiet()
        self.pushed, _ = await timed_access(self, True, regs.PUSH, 1)

    async def wait_access(self, target):
        """Wait so that the next hand-driven access has its access phase in push + target."""
        await self.apb.quiet()
        called = self.loop.cycle
        access, _ = await timed_access(self, False, regs.ID)
        lead = access - called
        wait = self.pushed + target - lead - self.loop.cycle
        if wait > 0:
            await ClockCycles(self.dut.clk, wait)

    async def poll_change(self, address, old, limit):
        """Read a register back to back until it differs from old. Returns the access cycle after the push."""
        await self.apb.quiet()
        start = self.loop.cycle
        while self.loop.cycle < start + limit:
            access, value = await timed_access(self, False, address)
            if value != old:
                return access - self.pushed
        return None

    async def watch_irq(self, run, plan):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.irq.value):
                run.done_irq = self.loop.cycle - self.pushed
                if plan is not None:
                    self.loop.tracker.plan = plan
                return

    # CHECKS
    def check_halted(self, search, config, name, before, report, spacing):
        """The halted search's records and the model's commits, from its DIP records."""
        board = self.scoreboard
        build = self.build
        dips = [record for record in report if record.kind == TYPE_DIP]
        first = [Candidate.from_dip_body(record.body, order) for order, record in enumerate(dips)]
        expected = Assigner(search, build, 0, spacing, config["delay"], (), before).run(first, [])

        # ASSIGN records handed to the ring but not in memory at the halt are dropped
        assigns = [record for record in report if record.kind == TYPE_ASSIGN]
        board.check(len(assigns) <= len(expected.records), f"{name}: {len(assigns)} ASSIGN records, model {len(expected.records)}")
        compare_assign(board, assigns, expected.records[: len(assigns)], search.tag, name)
        done = check_job_end(board, report, search.tag, STATUS_ABORT, None, name, search)
        if done is not None:
            error = report[-2].error()
            board.check(error["causes"] & CAUSE_ABORT, f"{name}: error causes {error['causes']:#x} lack the host abort")
            board.check(done["candidates"] == len(dips), f"{name}: done record counts {done['candidates']} candidates, {len(dips)} DIP records")
        self.logger.info(f"{name}: {len(assigns)} of {len(expected.records)} ASSIGN records landed, commits {[(slot, fmt_entry(entry)) for slot, entry in expected.commits]}")
        return expected.commits

    def check_landed(self, before, after, commits, label, skip):
        """Every commit of a sequence that has begun lands, whatever the halt."""
        full = dict(before)
        full.update(dict(commits))
        missing = [slot for slot in sorted(full) if slot not in skip and after[slot] != full[slot]]
        return self.scoreboard.check(not missing, f"{label}: slots {missing} of the halted search differ from the model's commits: {[(slot, fmt_entry(after[slot]), fmt_entry(full[slot])) for slot in missing]}")

    def check_order(self, run, label):
        """The search's done and the track job's first window come after its last commit."""
        board = self.scoreboard
        if not board.check(run.last_shown is not None, f"{label}: slot {self.last_slot} never showed its commit after the abort"):
            return
        # done sets IRQ_STATUS, whose registered OR is irq, and a commit shows two cycles
        # later, so irq after the read is enough
        board.check(run.done_irq is not None and run.done_irq > run.last_shown, f"{label}: search done (irq in cycle {run.done_irq}) not after the last commit (shown in {run.last_shown})")
        board.check(run.track_start is not None and run.track_start > run.last_shown, f"{label}: track job's first window beat in cycle {run.track_start}, the last commit shown in {run.last_shown}")

    async def track_alone(self, search, config, thresholds, entries):
        """The probe's track job, pushed once the search has ended, on the committed entries."""
        build = self.build
        track = track_descriptor(build, self.track_tag, self.track_mask(), points=32)
        amplitudes = {slot: entry[1] for slot, entry in entries.items()}
        self.loop.tracker.plan = JobPlan(track, build, amplitudes, track_windows(track, build, entries), search=False)
        first_event = len(self.loop.tracker.events)
        await self.host.push(track)
        trace, report = await drain_until_idle(self, 400_000)
        outcome = check_track_job(self, track, config, "probe track", entries, thresholds, self.loop.tracker.events[first_event:], trace, report)
        final = dict(entries)
        final.update(dict(outcome.result.commits))
        check_tone_table(self.scoreboard, final, await read_active(self), [], "probe after the track job")


CASES = ["HaltInCommits"]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_halt_commit(small, case):
    run_top("test_halt_commit", small, testcase=case)
