import dataclasses

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env.env import LurioTest
from env.pulse import PulseJob
from env.research import check_assign_search, check_tone_table, compare_assign, fmt_entry, read_active, stage_entries, watchdog_cycles, write_assign_config
from env.scenario import drain_until_idle
from env.sweep_check import check_job_end
from env.tracking import check_track_job, track_windows, write_track_config
from env.windows import JobPlan, WindowStep, key_of
from model import registers as regs
from model.assign import TYPE_ASSIGN, Assigner, Candidate
from model.nco import to_signed
from model.readout import MEM_ENVELOPE, MEM_WEIGHT, TYPE_SHOT, ShotRecord, ToneEntry, state
from model.records import CAUSE_ABORT, STATUS_ABORT, TYPE_DIP
from tests.top.pulse_common import PulseTest, flat_top, load_slot_table, readout_descriptor
from tests.top.search_common import STEP_HZ, comb, hz_to_word, prepare, quiet_feedline, resonator_at
from tests.top.test_pulse_limits import timed_access
from tests.top.test_tracking import track_descriptor
from tests.top.top_runner import run_top
from tests.top.track_pulse_common import ShotResetPulseTracker

SWEEP_AMPLITUDE = 1500  # every slot of the comb sounds at once, so the sum stays below full scale
COMB_POINTS = 64
COMB_DWELL = 32  # at 16 the tones of a full comb cancel on every lane but the first
READ_CYCLES = 2  # a hand-driven read every two cycles
SCAN = 16  # earliest abort tried, cycles before the first commit shows
LATER = 3  # second abort, cycles after the earliest one that keeps the commits
ALL, NONE, PART = "all", "none", "part"
READOUT_LENGTH = 48
READOUT_SHOTS = 8
READOUT_PERIOD = 120
READOUT_WEIGHT = 6000


class FirstBeatPulseTracker(ShotResetPulseTracker):
    """Sweep-aware pulse model for pulse jobs after the sweep side has ended.

    A job's first DAC beat is already a play of a slot with an unknown phase. The job is
    anchored on that beat, and the phase search runs only beside a placed job, so the job
    is placed before the search looks at the beat.

    With no sweep job left, nothing but the pulse side's own word moves a slot's phase, so
    the phases found at a slot's first play are kept through the gaps between its plays
    and every later play must follow from them.
    """

    def _find_phases(self, cycle, dac_i, dac_q):
        kept = dict(self.solutions)
        super()._find_phases(cycle, dac_i, dac_q)
        for slot, solution in kept.items():
            self.solutions.setdefault(slot, solution)

    def observe(self, cycle, dac_i, dac_q, advance=True):
        sounding = np.any(np.asarray(dac_i)) or np.any(np.asarray(dac_q))
        free = self.current is None or self._job_over(self.current, cycle)
        if self.tracked and self.queue and free and sounding and self.queue[0].anchor == "dac":
            job = self._try_anchor(cycle, False, 0, 0)
            job.sequencer.run_to(cycle)
            self._schedule_states(job, cycle)
            self._replay(job.start, cycle)
        return super().observe(cycle, dac_i, dac_q, advance)


@dataclasses.dataclass
class HaltRun:
    push: int  # access cycle of the search's PUSH, cycles after reset
    abort: int = None  # access cycle of the abort, cycles after the push
    first_shown: int = None  # first read of the first committed slot that showed its commit
    last_shown: int = None  # first read of the last committed slot that showed its commit
    done_irq: int = None  # first cycle with irq high after the push
    track_start: int = None  # first DAC beat of the track job's windows
    dips: tuple = None
    outcome: str = None  # ALL, NONE or PART of the halted search's commits landed
    commits: list = None
    after: dict = None
    final: dict = None  # model entries after the track job


@test(timeout_time=200, timeout_unit="ms")
class HaltInCommits(LurioTest):
    """A comb search over every slot of the build, with one resonance per sub-band and no
    design list, assigns and commits every slot, and a track job waits behind it.

    A first run finds the cycle in which the lowest slot's commit shows in its active entry,
    read every two cycles. The cycles from the assigner's commit to the active entry are
    not given, so the start of the commit sequence is found by bisection over aborts from
    SCAN cycles before that cycle up to it, in runs from reset. A halt before the sequence
    leaves every entry, a halt in or after it leaves every commit, and any other outcome
    fails. The earliest abort that keeps the commits therefore falls in the sequence's
    first cycles, and one more run aborts LATER cycles after it. The search must end with
    status 1 after its last commit, and the track job must start on the entries left.

    Readout jobs on two committed slots follow the last run, one slot each: the lowest,
    which the track job ran as well, and one that only the comb ran. The sweep side ran
    their oscillators at words that no port shows, so the pulse model finds each slot's
    phase again from its first play and checks every later beat and every shot record.
    """

    search_tag = 0x60
    track_tag = 0x61
    readout_tag = 0x62

    def connect_phase(self):
        super().connect_phase()
        self.sweep_tracker = self.loop.tracker
        self.pulse = None

    async def reset(self, cycles=None):
        await super().reset(cycles)
        self.reset_end = self.loop.cycle

    async def body(self):
        board = self.scoreboard
        name = type(self).__name__

        # FIRST COMMIT SHOWN
        self.commits = []
        self.last_slot = self.first_slot
        probe = await self.run_once("probe", poll_first=True)
        if not board.check(probe.first_shown is not None and probe.commits, f"{name}: the probe never saw a commit of slot {self.first_slot}"):
            return
        shown = probe.first_shown

        # START OF THE COMMIT SEQUENCE BY BISECTION
        runs = {}

        async def abort(offset):
            if offset not in runs:
                runs[offset] = await self.run_once(f"abort at shown {offset:+d}", abort_at=shown + offset)
            return runs[offset]

        low, high = -SCAN, 0
        while high - low > 1:
            middle = (low + high) // 2
            if (await abort(middle)).outcome == NONE:
                low = middle
            else:
                high = middle
        first = await abort(high)
        board.check(low in runs, f"{name}: every abort from {-SCAN + 1} cycles before the first commit shows kept the commits, so the sequence's start was not found")
        board.check(first.outcome == ALL, f"{name}: the earliest abort after one that left every entry, {high:+d}, left {first.outcome} of the commits")
        later = await abort(high + LATER)
        board.check(later.outcome == ALL, f"{name}: abort {LATER} cycles after the sequence's start left {later.outcome} of the commits")

        pushes = {run.push for run in [probe] + list(runs.values())}
        board.check(len(pushes) == 1, f"{name}: PUSH access cycles after reset differ between runs: {pushes}")
        dips = {run.dips for run in [probe] + list(runs.values())}
        board.check(len(dips) == 1, f"{name}: DIP records differ between runs, so the runs are not the same stimulus")
        for offset, run in sorted(runs.items()):
            self.logger.info(f"MEASURED {name}: abort {run.abort} ({offset:+d} from the first commit shown in {shown}), {run.outcome} of the commits landed, last commit shown {run.last_shown}, done irq {run.done_irq}, track windows from {run.track_start}, cycles after the push")
        span = later.last_shown - later.abort if later.last_shown is not None else None
        self.logger.info(f"MEASURED {name}: the commit sequence starts between aborts {low:+d} and {high:+d}, and {span} cycles pass from the abort at {high + LATER:+d} to the last commit shown")

        # READOUT ON COMMITTED SLOTS
        await self.readout(later.final)

    # ONE RUN FROM RESET
    async def run_once(self, label, poll_first=False, abort_at=None):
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
            run.outcome = self.check_landed(before, run.after, run.commits, label, self.track_slots())
            if run.outcome == ALL:
                self.check_order(run, label)
        board.check(run.commits == self.commits, f"{label}: model commits {run.commits} differ from the probe's {self.commits}")

        # TRACK JOB BEHIND IT
        if poll_first:
            await self.track_alone(search, config, thresholds, run.after)
        else:
            start = dict(before)
            if run.outcome != NONE:
                start.update(dict(run.commits))
            track_trace = [record for record in trace if record.header.tag == track.tag]
            track_report = [record for record in report if record.header.tag == track.tag]
            board.check(split < len(events), f"{label}: the track job's windows never showed on the DAC port")
            outcome = check_track_job(self, track, config, f"{label} track", start, thresholds, events[split:], track_trace, track_report)
            final = dict(start)
            final.update(dict(outcome.result.commits))
            check_tone_table(board, final, run.after, [], f"{label} after the track job")
            run.final = final
        self.logger.info(f"{label}: {run}")
        return run

    # READOUT JOBS
    def readout_slots(self):
        return [self.first_slot, self.first_slot + 1]

    async def readout(self, final):
        """Readout jobs on committed slots once both sweep-side jobs have ended."""
        board = self.scoreboard
        build = self.build
        slots = self.readout_slots()
        committed = {slot for slot, _ in self.commits}
        board.check(set(slots) <= committed and self.first_slot + 1 not in self.track_slots(), f"readout slots {slots}, committed {sorted(committed)}, tracked {self.track_slots()}")

        # PULSE MODEL IN PLACE OF THE TONE TRACKER
        pulse = FirstBeatPulseTracker(self.dut, build, self.loop)
        for slot, entry in final.items():
            pulse.table.set_active(slot, ToneEntry(*entry))
        self.pulse = pulse
        await self.apb.quiet()
        self.loop.tracker = pulse

        envelope = flat_top(READOUT_LENGTH)
        weights = [READOUT_WEIGHT] * READOUT_LENGTH
        await load_slot_table(self, MEM_ENVELOPE, [[value] * build.num_slots for value in envelope], slots)
        await load_slot_table(self, MEM_WEIGHT, [[value] * build.num_slots for value in weights], slots)
        _, error = await self.apb.access(True, regs.RINGDOWN, 0)
        board.check(not error, "readout: RINGDOWN write refused")
        for number, slot in enumerate(slots):
            await self.readout_job(slot, self.readout_tag + number, ToneEntry(*final[slot]))

    async def readout_job(self, slot, tag, entry):
        board = self.scoreboard
        pulse = self.pulse
        name = f"readout of slot {slot}"
        pulse.tracked = {slot: [entry]}
        descriptor = readout_descriptor(self.build, tag, [slot], length=READOUT_LENGTH, shots=READOUT_SHOTS, period=READOUT_PERIOD, integrals=True)
        job = pulse.expect(PulseJob(descriptor, [], 0, "dac", name))
        await self.host.push(descriptor)
        job.pushed = self.loop.cycle
        await self.wait_pulse_idle(40_000)
        records = await self.host.collect(regs.RING_READOUT)
        if not board.check(job.sequencer is not None, f"{name}: the job never reached the DAC port"):
            return
        PulseTest.check_start(self, job, name)
        PulseTest.check_end(self, records, tag, 0, READOUT_SHOTS, name)

        # PLAYS FOUND AGAIN ON THE DAC PORT
        plays = [command for command in job.sequencer.commands if command.kind == "play" and command.accepted]
        acquisitions = job.sequencer.acquisitions_ended()
        board.check(len(plays) == len(acquisitions) == len(job.feedback_seen) == READOUT_SHOTS, f"{name}: {len(plays)} plays, {len(acquisitions)} acquisitions and {len(job.feedback_seen)} fb_valid pulses, expected {READOUT_SHOTS}")
        chosen = {issue: played for played_slot, issue, played in pulse.chosen if played_slot == slot}
        board.check(sorted(chosen) == [command.issue for command in plays], f"{name}: plays found again {sorted(chosen)}, issued {[command.issue for command in plays]}")

        # SHOT RECORDS OVER THE OPEN PHASES
        shots = {}
        for record in records:
            if record.kind == TYPE_SHOT:
                shots[ShotRecord.from_record(record).index] = (ShotRecord.from_record(record), record.header.length)
        board.check(sorted(shots) == list(range(READOUT_SHOTS)), f"{name}: shot records {sorted(shots)}, expected {READOUT_SHOTS}")
        open_shots = 0
        for command in acquisitions:
            expected = job.results[id(command)][2]
            if expected.index not in shots:
                continue
            got, length = shots[expected.index]
            play_issue = max((play.issue for play in plays if play.issue <= command.issue), default=None)
            values = pulse.possible_values(slot, play_issue, chosen.get(play_issue), command, entry.angle)
            open_shots += int(len(values) > 1)
            # the live model follows the first phase still kept, so only its state is exact
            states = {state(v_re, entry.threshold) for v_re, _ in values}
            board.check(states == {(expected.mask >> slot) & 1}, f"{name}: shot {expected.index}: the phases kept for its play give states {sorted(states)}, the live model {(expected.mask >> slot) & 1}")
            same = (got.tag, got.index, got.mask, got.slots, got.dropped, length) == (expected.tag, expected.index, expected.mask, expected.slots, 0, 3)
            board.check(same and len(got.values) == 1 and got.values[0] in values, f"{name}: shot {expected.index} record {got}, model {expected} with {len(values)} integrals over the phases kept for its play")
        self.logger.info(f"MEASURED {name}: entry {entry}, plays issued in {[command.issue for command in plays]}, {open_shots} shots with more than one integral over the kept phases, {len(pulse.mismatches)} DAC beats off the model so far")

    async def wait_pulse_idle(self, limit, poll=100):
        waited = 0
        while True:
            status = await self.host.status()
            if (status & 0x1F) == 0 and not status & regs.STATUS_PULSE_ACTIVE:
                return
            if waited >= limit:
                raise TimeoutError(f"pulse side still busy after {waited} cycles (STATUS {status:#x})")
            await ClockCycles(self.dut.clk, poll)
            waited += poll

    def check_tracker(self):
        # the sweep side's tone tracker is checked even once the pulse model has taken its place
        self.loop.tracker = self.sweep_tracker
        super().check_tracker()
        if self.pulse is not None:
            PulseTest.check_tracker(self)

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
        """Every commit of a sequence that has begun lands, whatever the halt, and a halt
        before it leaves every entry. Returns ALL, NONE or PART."""
        full = dict(before)
        full.update(dict(commits))
        slots = [slot for slot in sorted(full) if slot not in skip]
        missing = [slot for slot in slots if after[slot] != full[slot]]
        if not missing:
            return ALL
        if all(after[slot] == before[slot] for slot in slots):
            return NONE
        self.scoreboard.fail(f"{label}: slots {missing} of the halted search differ from the model's commits while others changed: {[(slot, fmt_entry(after[slot]), fmt_entry(full[slot])) for slot in missing]}")
        return PART

    def check_order(self, run, label):
        """The search's done and the track job's first window come after its last commit."""
        board = self.scoreboard
        if not board.check(run.last_shown is not None, f"{label}: slot {self.last_slot} never showed its commit after the abort"):
            return
        # done sets IRQ_STATUS, whose registered OR is irq, so irq after the read that
        # shows the last commit is enough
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
