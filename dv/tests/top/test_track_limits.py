import numpy as np
import pytest
from cocotb.triggers import ClockCycles
from pyuvm import test

from env.env import LurioTest
from env.pulse import read_active as read_entry
from env.pulse import set_entries
from env.research import read_active
from env.scenario import default_config, write_config
from env.tracking import write_track_config
from model import registers as regs
from model import track as tm
from model.assign import Candidate, corrected_angle
from model.feedline import Resonator
from model.readout import TYPE_SHOT, ShotRecord, ToneEntry, rotate, state
from model.records import CAUSE_ABORT, CAUSE_WATCHDOG, STATUS_ABORT, STATUS_WATCHDOG, TYPE_DIP, TYPE_DONE, TYPE_ERROR
from tests.top.pulse_common import RESONATOR_SPACING_HZ, PulseTest, flat_top, readout_descriptor
from tests.top.search_common import AMPLITUDE, START_HZ, STEP_HZ, hz_to_word, quiet_feedline, resonator_at
from tests.top.top_runner import run_top
from tests.top.track_limits_common import check_limit_job, configure, limit_descriptor, outcomes, run_job, start_job
from tests.top.track_pulse_common import ShotResetPulseTracker, SweepAwarePulseTracker, WriteResponses

POINTS = 32
WIDE_Q = 20_000  # about four steps wide


def start_dip_entry(build, resonance_hz, points, slot):
    """An entry whose first window holds the resonance half a step after its first point.

    The detector then reports it only through the start window, at step h - 1 with no
    fraction, so the drift is an exact number of steps whatever the noise.
    """
    step = hz_to_word(build, STEP_HZ)
    word = (hz_to_word(build, resonance_hz) + int(round((points // 2 - 0.5) * step))) & 0xFFFFFFFF
    return (word, AMPLITUDE, (0x3C1 * (slot + 5)) & 0xFFFF, 2000 - 37 * slot)


def centred_entry(build, resonance_hz, drift_steps, slot):
    word = hz_to_word(build, resonance_hz - drift_steps * STEP_HZ)
    return (word, AMPLITUDE, (0x2345 * (slot + 3)) & 0xFFFF, 3000 - 91 * slot)


class LimitTest(LurioTest):
    slot = 3

    async def body(self):
        quiet_feedline(self)
        await self.host.setup_rings()
        await self.scenario()

    def expect(self, run, wanted, name):
        seen = outcomes(run)
        self.scoreboard.check(seen == wanted, f"{name}: model outcomes {[(s, hex(i)) for s, i in seen]}, scenario wants {[(s, hex(i)) for s, i in wanted]}")

    def start_drift(self, config):
        """|d| of a start candidate: the window centre minus step h - 1."""
        return (POINTS // 2 - (config["half_taps"] - 1)) * hz_to_word(self.build, STEP_HZ)


# DRIFT AT THE RETUNE THRESHOLD
@test(timeout_time=40, timeout_unit="ms")
class TrackThresholdBoundary(LimitTest):
    async def scenario(self):
        build = self.build
        step = hz_to_word(build, STEP_HZ)
        descriptor = limit_descriptor(build, 0x60, 1 << self.slot, POINTS)
        config = await configure(self, descriptor)
        resonance = START_HZ + 4e6
        self.feedline.resonators = [resonator_at(0, start_hz=resonance, loaded_q=WIDE_Q)]
        entry = start_dip_entry(build, resonance, POINTS, self.slot)
        drift = self.start_drift(config)
        cases = [
            ("drift one below the threshold", drift + 1, tm.HOLD),
            ("drift equal to the threshold", drift, tm.RETUNE),
            ("drift one above the threshold", drift - 1, tm.RETUNE),
        ]
        for index, (name, threshold, wanted) in enumerate(cases):
            descriptor.tag = 0x60 + index
            run = await run_job(self, descriptor, config, {self.slot: entry}, (threshold, 40 * step), name)
            self.expect(run, [(self.slot, wanted | tm.CHOSEN)], name)
            chosen = run.model.slots[self.slot].chosen_drift
            self.scoreboard.check(chosen == -drift, f"{name}: model drift {chosen}, start candidate gives {-drift}")


# DRIFT AT THE CAPTURE RANGE
@test(timeout_time=40, timeout_unit="ms")
class TrackCaptureBoundary(LimitTest):
    async def scenario(self):
        build = self.build
        step = hz_to_word(build, STEP_HZ)
        descriptor = limit_descriptor(build, 0x64, 1 << self.slot, POINTS)
        config = await configure(self, descriptor)
        resonance = START_HZ + 4e6
        self.feedline.resonators = [resonator_at(0, start_hz=resonance, loaded_q=WIDE_Q)]
        entry = start_dip_entry(build, resonance, POINTS, self.slot)
        drift = self.start_drift(config)

        descriptor.tag = 0x64
        name = "drift equal to the capture range"
        run = await run_job(self, descriptor, config, {self.slot: entry}, (2 * step, drift), name)
        self.expect(run, [(self.slot, tm.RETUNE | tm.CHOSEN)], name)

        # the wide window finds the resonance half a step further out, so the loss is final
        descriptor.tag = 0x65
        name = "drift one beyond the capture range"
        run = await run_job(self, descriptor, config, {self.slot: entry}, (2 * step, drift - 1), name)
        self.expect(run, [(self.slot, tm.LOST | tm.WIDE_RAN | tm.CHOSEN)], name)
        widths = [[window.points for window in windows] for windows, _ in run.passes]
        self.scoreboard.check(widths == [[POINTS], [2 * POINTS]], f"{name}: window widths per pass {widths}, expected one wide re-search")
        wide = abs(run.model.slots[self.slot].chosen_drift)
        self.scoreboard.check(wide > drift - 1, f"{name}: the wide window's drift {wide} lies within the capture range {drift - 1}")


# CANDIDATE-DROP RULE
class CandidateDrop(LimitTest):
    """A hold and a retune in a track job with 64 candidates, or 65.

    The retune slot's nearest dip lies 3.6 steps below its centre and its highest dip is the
    last candidate of the job. A track job keeps every candidate, so both outcomes stand at 65.
    """

    points = 148
    hold_slot = 1
    retune_slot = 4
    total = 64

    def comb(self, centre_hz, positions):
        return [resonator_at(0, start_hz=centre_hz + (position - self.points // 2) * STEP_HZ, loaded_q=60_000) for position in positions]

    async def scenario(self):
        build = self.build
        step = hz_to_word(build, STEP_HZ)
        mask = (1 << self.hold_slot) | (1 << self.retune_slot)
        descriptor = limit_descriptor(build, 0x68 + self.total - 64, mask, self.points)
        config = await configure(self, descriptor, half_taps=2)
        hold_centre, retune_centre = START_HZ + 8e6, START_HZ + 28e6
        entries = {
            self.hold_slot: centred_entry(build, hold_centre, 0, self.hold_slot),
            self.retune_slot: centred_entry(build, retune_centre, 0, self.retune_slot),
        }
        centre = self.points // 2
        hold_dips = [centre + 0.3 + 4 * k for k in range(-16, 17)]
        lowest = 64 - self.total - 17
        retune_dips = [centre + 4.4 + 4 * k for k in range(lowest, 16) if k not in (-1, 1)]
        self.feedline.resonators = self.comb(hold_centre, hold_dips) + self.comb(retune_centre, retune_dips)
        name = f"{self.total} candidates"
        run = await run_job(self, descriptor, config, entries, (2 * step, 40 * step), name)
        self.scoreboard.check(run.found == self.total, f"{name}: the float model finds {run.found} candidates, scenario wants {self.total}")
        self.expect(run, [(self.hold_slot, tm.HOLD | tm.CHOSEN), (self.retune_slot, tm.RETUNE | tm.CHOSEN)], name)
        self.scoreboard.check(len(run.passes) == 1, f"{name}: {len(run.passes)} passes, expected the first pass alone")


@test(timeout_time=40, timeout_unit="ms")
class TrackCandidatesAtLimit(CandidateDrop):
    total = 64


@test(timeout_time=40, timeout_unit="ms")
class TrackCandidatesPastLimit(CandidateDrop):
    total = 65


# HALT WHILE TRACK RECORDS ARE WRITTEN
class HaltInRecords(LimitTest):
    """The report ring holds the job's records up to the third TRACK record, then the side halts.

    The host never moves the tail during the job, so the fourth TRACK record waits for space
    until the halt.
    """

    tag = 0x70
    slots = (0, 1, 2, 3)
    retunes = (0, 3)
    kept = 2  # TRACK records that fit, so a hold waits
    watchdog = 0
    status = STATUS_ABORT
    cause = CAUSE_ABORT

    def scene(self, config):
        build = self.build
        entries = {}
        resonators = []
        for index, slot in enumerate(self.slots):
            resonance = START_HZ + index * 8e6
            resonators.append(resonator_at(0, start_hz=resonance, loaded_q=WIDE_Q))
            entries[slot] = start_dip_entry(build, resonance, POINTS, slot) if slot in self.retunes else centred_entry(build, resonance, 0.3, slot)
        self.feedline.resonators = resonators
        return entries

    async def scenario(self):
        board = self.scoreboard
        build = self.build
        step = hz_to_word(build, STEP_HZ)
        mask = sum(1 << slot for slot in self.slots)
        descriptor = limit_descriptor(build, self.tag, mask, POINTS, watchdog=self.watchdog)
        config = await configure(self, descriptor)
        entries = self.scene(config)
        thresholds = (2 * step, 20 * step)

        # one DIP record and two segment records per window before the TRACK records
        before_tracks = len(self.slots) * (2 * 2 + 4)
        stall = before_tracks + 3 * self.kept
        ring = await self.host.setup_ring(regs.RING_REPORT, 0x18000, 8 * (stall + 2))
        before, first_event = await start_job(self, descriptor, entries, thresholds)
        pushed = self.loop.cycle
        head_register = regs.ring_base(regs.RING_REPORT) + 8
        steady = 0
        head = None
        for _ in range(200):
            await self.host.wait_cycles(200)
            seen = await self.apb.read(head_register)
            steady = steady + 1 if seen == head else 0
            head = seen
            if head == 8 * stall and steady >= 3:
                break
        board.check(head == 8 * stall, f"report ring head stopped at word {head // 8}, expected {stall}")
        running = await self.apb.read(regs.SWEEP_RUN)
        board.check(running & 0x1FF == 0x100 | self.tag, f"SWEEP_RUN {running:#x} while a TRACK record waits, expected job {self.tag:#x} active")
        await self.halt(pushed)

        trace = await self.host.collect(regs.RING_TRACE)
        report = await self.host.collect(regs.RING_REPORT)
        await self.host.wait_sweep_idle(20_000)
        await self.host.wait_cycles(100)
        trace += await self.host.collect(regs.RING_TRACE)
        report += await self.host.collect(regs.RING_REPORT)
        events = self.loop.tracker.events[first_event:]
        run = check_limit_job(self, descriptor, config, type(self).__name__, before, thresholds, events, trace, report, status=self.status, cut=True)
        board.check(len(run.tracks) >= self.kept, f"{len(run.tracks)} TRACK records before the halt, {self.kept} fit the ring")
        error = report[-2].error() if len(report) >= 2 else {"causes": 0}
        board.check(error["causes"] & self.cause, f"error causes {error['causes']:#x} lack {self.cause:#x}")

        # commits of written records stand, and no slot after them changes
        after = await read_active(self)
        written = {record.header.aux for record in run.tracks}
        commits = dict(run.result.commits)
        for slot in self.slots:
            expected = commits.get(slot, before[slot]) if slot in written else before[slot]
            board.check(after[slot] == expected, f"slot {slot} {'with' if slot in written else 'without'} a TRACK record: active entry {after[slot]}, expected {expected}")
        pending = await self.apb.read(regs.TONE_PENDING)
        board.check(pending == 0, f"TONE_PENDING {pending:#x} after the halt")
        self.logger.info(f"halt: TRACK records of slots {sorted(written)} written, ring of {ring.size // 8} words")

        # the next job runs normally
        await self.host.setup_ring(regs.RING_REPORT, 0x18000, 0x2000)
        descriptor.tag = self.tag + 1
        descriptor.watchdog = 0
        run = await run_job(self, descriptor, config, entries, thresholds, "job after the halt")
        wanted = [(slot, (tm.RETUNE if slot in self.retunes else tm.HOLD) | tm.CHOSEN) for slot in self.slots]
        self.expect(run, wanted, "job after the halt")

    async def halt(self, pushed):
        await self.host.wait_cycles(300)
        await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
        await self.host.wait_cycles(100)


@test(timeout_time=60, timeout_unit="ms")
class TrackAbortInRecords(HaltInRecords):
    pass


@test(timeout_time=60, timeout_unit="ms")
class TrackWatchdogInRecords(HaltInRecords):
    tag = 0x74
    watchdog = 9_000
    status = STATUS_WATCHDOG
    cause = CAUSE_WATCHDOG

    async def halt(self, pushed):
        while self.loop.cycle < pushed + self.watchdog + 1000:
            await self.host.wait_cycles(200)


# RETUNE BESIDE A READOUT JOB
class RetuneBesidePulses(PulseTest):
    """A track job retunes one slot with its own commit while a readout job plays other slots.

    The readout job marks its shot gaps free, so the track window is measured there. Every
    DAC beat is checked against the pulse model, so a pulse of another slot that the retune
    dropped or changed shows as a mismatch.
    """

    track_slot = 5
    every_slot = False
    shots = 8
    period = 600
    ringdown = 32
    length = 48
    weight = 6000
    track_amplitude = 8000

    def connect_phase(self):
        super().connect_phase()
        self.loop.cycle_hooks.remove(self.pulse._hook)
        self.pulse = SweepAwarePulseTracker(self.dut, self.build, self.loop)
        self.loop.tracker = self.pulse

    def pulse_slots(self):
        if self.every_slot:
            return list(range(self.build.num_slots))
        return [slot for slot in (0, 2, 6) if slot != self.track_slot]

    async def body(self):
        board = self.scoreboard
        build = self.build
        step = hz_to_word(build, STEP_HZ)
        name = type(self).__name__
        await self.host.setup_rings()
        envelope = flat_top(self.length)
        weights = [self.weight] * self.length
        await self.load_tables(envelope, weights)

        # PULSE SLOTS AND THE TRACKED SLOT
        qubit_slots = [slot for slot in self.pulse_slots() if slot != self.track_slot]
        entries = self.entries_for(self.place_resonators(qubit_slots), envelope, weights)
        first_hz = -RESONATOR_SPACING_HZ * (build.num_slots // 2) + 5e6
        resonance = first_hz + RESONATOR_SPACING_HZ * self.track_slot
        freq, _, angle, _ = start_dip_entry(build, resonance, POINTS, self.track_slot)
        # the tracked slot's state is 0 whatever its integral, because its resonator has no qubit
        old = ToneEntry(freq, self.track_amplitude, angle, 0x7FFFFFFF)
        entries[self.track_slot] = old
        await set_entries(self, entries)
        self.feedline.resonators.append(Resonator(resonance, loaded_q=WIDE_Q, coupling_q=WIDE_Q / 0.6, mismatch=0.1))
        self.states = self.random_states(len(qubit_slots))
        self.pulse.qubit_states = self.states

        track = limit_descriptor(build, 0x78, 1 << self.track_slot, POINTS, trace=False, watchdog=400_000)
        config = default_config(self, track, self.track_amplitude, divide=False)
        await write_config(self, config)
        thresholds = (2 * step, 20 * step)
        await write_track_config(self, *thresholds)
        drift = (POINTS // 2 - (config["half_taps"] - 1)) * step
        new = ToneEntry((freq - drift) & 0xFFFFFFFF, self.track_amplitude, corrected_angle(angle, -drift, config["delay"]), 0x7FFFFFFF)
        self.pulse.grids = [(freq, step, -POINTS, POINTS - 1)]
        if self.track_slot in self.pulse_slots():
            self.pulse.tracked = {self.track_slot: [old, new]}

        # BOTH JOBS
        readout = readout_descriptor(build, 0x79, self.pulse_slots(), length=self.length, shots=self.shots, period=self.period, integrals=not self.every_slot, free_gaps=True)
        job = await self.run_job(readout, ringdown=self.ringdown, name="readout")
        await self.host.push(track)
        before = {self.track_slot: (old.freq, old.amp, old.angle, old.threshold)}
        report, polls = await self.follow(job)

        # PULSE SIDE
        records = await self.host.collect(regs.RING_READOUT)
        if job.sequencer is None:
            raise AssertionError(f"{name}: the readout job never reached the ports")
        self.check_start(job, "readout")
        self.check_shot_records(job, records, "readout")
        self.check_end(records, readout.tag, 0, self.shots, "readout")
        plays = [c for c in job.sequencer.commands if c.kind == "play" and c.accepted]
        board.check(len(plays) == self.shots and len(job.feedback_seen) == self.shots, f"{name}: {len(plays)} plays and {len(job.feedback_seen)} fb_valid pulses, expected {self.shots}")
        slot_pulses = len(plays) * len(self.pulse_slots())
        other_pulses = len(plays) * len([s for s in self.pulse_slots() if s != self.track_slot])

        # TRACK JOB
        model = tm.Tracker(track, build, thresholds[0], thresholds[1], config["delay"], before)
        windows = model.first_pass()
        dips = [record for record in report if record.kind == TYPE_DIP]
        candidates = {}
        for order, record in enumerate(dips):
            candidates.setdefault(record.header.aux, []).append(Candidate.from_dip_body(record.body, order))
        more = model.decide(windows, candidates, set())
        board.check(not more, f"{name}: the model asks for windows {[(w.slot, w.points) for w in more]}")
        result = model.finish()
        seen = [(r.header.aux, r.header.info, r.body) for r in report if r.kind == tm.TYPE_TRACK]
        board.check(seen == result.records, f"{name}: TRACK records {[(s, hex(i)) for s, i, _ in seen]}, model {[(s, hex(i)) for s, i, _ in result.records]}")
        board.check(outcomes_of(result) == [(self.track_slot, tm.RETUNE | tm.CHOSEN)], f"{name}: model outcome {[(s, hex(i)) for s, i in outcomes_of(result)]}, scenario wants a retune")
        board.check(result.commits == [(self.track_slot, (new.freq, new.amp, new.angle, new.threshold))], f"{name}: model commits {result.commits}, scenario entry {new}")
        kinds = [record.kind for record in report]
        done = report[-1].done() if report else {"status": None}
        board.check(kinds[-2:] == [TYPE_ERROR, TYPE_DONE] and done["status"] == 0, f"{name}: track job ends with {kinds[-4:]}, status {done['status']}")
        active = await read_entry(self.apb, self.track_slot)
        board.check(active == new, f"{name}: active entry of slot {self.track_slot} {active}, model {new}")
        board.check(not self.pulse.unsnapped, f"{name}: {len(self.pulse.unsnapped)} sweep beats off the window grid, first at cycle {self.pulse.unsnapped[:1]}")
        inside = [c for c in self.pulse.sweep_beats if job.start <= c <= plays[-1].issue]
        board.check(inside, f"{name}: no sweep beat while the readout job ran")

        # WHEN THE RETUNE TOOK EFFECT
        landed = polls["landed"]
        board.check(landed is not None and landed < plays[-1].issue, f"{name}: TRACK record in memory at cycle {landed}, last play issued in {plays[-1].issue}, so the retune did not meet the readout job")
        self.check_activation(polls, plays, new, old)
        self.logger.info(f"MEASURED {name}: {other_pulses} pulses on other slots and {slot_pulses} in all, "
                         f"{len(self.pulse.mismatches)} DAC beats off the model, {len(self.pulse.sweep_beats)} sweep beats, "
                         f"TRACK record in memory at cycle {landed}, plays issued in {[c.issue for c in plays]}")

    def check_activation(self, polls, plays, new, old):
        board = self.scoreboard
        slot = self.track_slot
        pending = [cycle for cycle, mask in polls["pending"] if (mask >> slot) & 1]
        board.check(not pending, f"idle slot {slot} showed a pending entry in cycles {pending[:4]}")
        board.check(polls["entry_at_landing"] == new, f"slot {slot} entry {polls['entry_at_landing']} when its TRACK record was in memory, model {new}")

    async def follow(self, job, poll=40, limit=400_000):
        """Poll the pending mask and the report ring until both sides are idle."""
        polls = {"pending": [], "landed": None, "entry_at_landing": None}
        report = []
        head_register = regs.ring_base(regs.RING_REPORT) + 8
        head = 0
        waited = 0
        while True:
            await ClockCycles(self.dut.clk, poll)
            waited += poll
            polls["pending"].append((self.loop.cycle, await self.apb.read(regs.TONE_PENDING)))
            seen = await self.apb.read(head_register)
            if seen != head:
                head = seen
                fresh = await self.host.collect(regs.RING_REPORT)
                report += fresh
                if polls["landed"] is None and any(record.kind == tm.TYPE_TRACK for record in fresh):
                    polls["landed"] = self.loop.cycle
                    polls["entry_at_landing"] = await read_entry(self.apb, self.track_slot)
            status = await self.host.status()
            if (status & 0x1F) == 0 and not status & (regs.STATUS_SWEEP_ACTIVE | regs.STATUS_PULSE_ACTIVE):
                break
            if waited >= limit:
                raise TimeoutError(f"still busy after {waited} cycles (STATUS {status:#x})")
        await ClockCycles(self.dut.clk, 100)
        report += await self.host.collect(regs.RING_REPORT)
        return report, polls


@test(timeout_time=40, timeout_unit="ms")
class TrackRetuneBesideReadout(RetuneBesidePulses):
    pass


@test(timeout_time=40, timeout_unit="ms")
class TrackBesidePulsesEverySlot(RetuneBesidePulses):
    """The readout job plays every slot, the tracked one included."""

    every_slot = True
    shots = 10
    period = 700

    def check_activation(self, polls, plays, new, old):
        board = self.scoreboard
        slot = self.track_slot
        chosen = [(issue, entry) for played, issue, entry in self.pulse.chosen if played == slot]
        board.check([issue for issue, _ in chosen] == [c.issue for c in plays], f"slot {slot}: plays found again {[i for i, _ in chosen]}, issued {[c.issue for c in plays]}")
        last_sweep = max((c for c in self.pulse.sweep_beats if c < polls["landed"]), default=None) if polls["landed"] else None
        for issue, entry in chosen:
            if last_sweep is not None and issue < last_sweep:
                board.check(entry == old, f"slot {slot}: play issued in {issue}, before its last window beat in {last_sweep}, plays {entry}")
            if polls["landed"] is not None and issue > polls["landed"]:
                board.check(entry == new, f"slot {slot}: play issued in {issue}, after its TRACK record was in memory in {polls['landed']}, plays {entry}")
        entries = [entry for _, entry in chosen]
        switches = sum(1 for first, second in zip(entries, entries[1:]) if first != second)
        board.check(entries[:1] == [old] and entries[-1:] == [new] and switches == 1, f"slot {slot}: entries of its plays in order {['new' if e == new else 'old' for e in entries]}")
        self.logger.info(f"slot {slot} plays in {[(i, 'new' if e == new else 'old') for i, e in chosen]}, last window beat {last_sweep}, TRACK record in memory {polls['landed']}")


# SHOT STATES ACROSS A RETUNE'S OWN COMMIT
@test(timeout_time=40, timeout_unit="ms")
class TrackRetuneShotStates(RetuneBesidePulses):
    """A readout job discriminates the slot that a track job retunes, across the retune's commit.

    The slot's resonator has a dispersive shift, and its entry is chosen so that the retuned
    frequency with the angle of the rule splits the two qubit states. The 400 ns cable delay
    and the drift of 14 steps turn the angle by nearly half a turn, so the old angle would
    give the wrong state in every shot after the commit. The model checks this on its own
    integrals.

    The commit falls in the cycle after the TRACK record's last write response, which the
    AXI port shows. Shots issued up to that response keep the old entry, shots issued
    commit_settle cycles after it or later have the new one, and a shot in between may have
    either, because the cycles from a sweep-side commit to the active entry are not given.
    """

    track_slot = 5
    slots_used = [5]
    shots = 8
    period = 600
    cable_delay = 400e-9
    chi_hz = 200e3
    commit_settle = 8

    def connect_phase(self):
        super().connect_phase()
        self.loop.cycle_hooks.remove(self.pulse._hook)
        self.pulse = ShotResetPulseTracker(self.dut, self.build, self.loop)
        self.loop.tracker = self.pulse
        self.writes = WriteResponses(self.dut, self.loop)

    async def body(self):
        board = self.scoreboard
        build = self.build
        slot = self.track_slot
        step = hz_to_word(build, STEP_HZ)
        name = type(self).__name__
        await self.host.setup_rings()
        envelope = flat_top(self.length)
        weights = [self.weight] * self.length
        await self.load_tables(envelope, weights)

        # TRACKED RESONATOR AND ENTRIES
        self.feedline.cable_delay = self.cable_delay
        resonance = -RESONATOR_SPACING_HZ * (build.num_slots // 2) + 5e6 + RESONATOR_SPACING_HZ * slot
        self.feedline.resonators = [Resonator(resonance, loaded_q=WIDE_Q, coupling_q=WIDE_Q / 0.6, mismatch=0.1, dispersive_shift=self.chi_hz)]
        track = limit_descriptor(build, 0x7A, 1 << slot, POINTS, trace=False, watchdog=400_000)
        config = default_config(self, track, self.track_amplitude, divide=False)
        await write_config(self, config)
        thresholds = (2 * step, 20 * step)
        await write_track_config(self, *thresholds)
        freq = start_dip_entry(build, resonance, POINTS, slot)[0]
        drift = (POINTS // 2 - (config["half_taps"] - 1)) * step
        new_freq = (freq - drift) & 0xFFFFFFFF
        split = self.entries_for({slot: new_freq}, envelope, weights, amplitude=self.track_amplitude)[slot]
        correction = (-drift * config["delay"] + (1 << 23)) >> 24
        old = ToneEntry(freq, self.track_amplitude, (split.angle + correction) & 0xFFFF, split.threshold)
        new = ToneEntry(new_freq, self.track_amplitude, corrected_angle(old.angle, -drift, config["delay"]), old.threshold)
        board.check(new.angle == split.angle, f"{name}: angle rule gives {new.angle:#06x}, the states split at {split.angle:#06x}")
        self.logger.info(f"{name}: old entry {old}, new entry {new}, angle turned by {-correction / 65536:.3f} turns")
        await set_entries(self, {slot: old})
        self.states = self.random_states(1)
        self.pulse.qubit_states = self.states
        self.pulse.grids = [(freq, step, -POINTS, POINTS - 1)]
        self.pulse.tracked = {slot: [old, new]}

        # BOTH JOBS
        readout = readout_descriptor(build, 0x7B, [slot], length=self.length, shots=self.shots, period=self.period, integrals=True, free_gaps=True)
        job = await self.run_job(readout, ringdown=self.ringdown, name="readout")
        await self.host.push(track)
        report, polls = await self.follow(job)

        # PULSE SIDE AGAINST THE MODEL
        records = await self.host.collect(regs.RING_READOUT)
        if job.sequencer is None:
            raise AssertionError(f"{name}: the readout job never reached the ports")
        self.check_start(job, "readout")
        self.check_end(records, readout.tag, 0, self.shots, "readout")
        plays = [c for c in job.sequencer.commands if c.kind == "play" and c.accepted]
        acquisitions = job.sequencer.acquisitions_ended()
        board.check(len(plays) == len(acquisitions) == len(job.feedback_seen) == self.shots, f"{name}: {len(plays)} plays, {len(acquisitions)} acquisitions and {len(job.feedback_seen)} fb_valid pulses, expected {self.shots}")
        chosen = {issue: entry for played, issue, entry in self.pulse.chosen if played == slot}
        board.check(sorted(chosen) == [c.issue for c in plays], f"slot {slot}: plays found again {sorted(chosen)}, issued {[c.issue for c in plays]}")

        # SHOT RECORDS OVER THE PHASES THAT THE DAC PORT LEAVES OPEN
        shots = {}
        for record in records:
            if record.kind == TYPE_SHOT:
                shots[ShotRecord.from_record(record).index] = (ShotRecord.from_record(record), record.header.length)
        board.check(sorted(shots) == list(range(self.shots)), f"{name}: shot records {sorted(shots)}, expected {self.shots}")
        open_shots = 0
        for command in acquisitions:
            expected = job.results[id(command)][2]
            if expected.index not in shots:
                continue
            got, length = shots[expected.index]
            play_issue = max((c.issue for c in plays if c.issue <= command.issue), default=None)
            entry = self.pulse.table.entry(slot, command.issue)
            values = self.pulse.possible_values(slot, play_issue, chosen.get(play_issue), command, entry.angle)
            open_shots += int(len(values) > 1)
            # the live model follows the first phase still kept at each beat, so only its state is exact
            states = {state(v_re, entry.threshold) for v_re, _ in values}
            board.check(states == {(expected.mask >> slot) & 1}, f"shot {expected.index}: the phases kept for its play give states {sorted(states)}, the live model {(expected.mask >> slot) & 1}")
            same = (got.tag, got.index, got.mask, got.slots, got.dropped, length) == (expected.tag, expected.index, expected.mask, expected.slots, 0, 3)
            board.check(same and len(got.values) == 1 and got.values[0] in values, f"readout: shot {expected.index} record {got}, model {expected} with {len(values)} integrals over the phases kept for its play")

        # TRACK JOB AGAINST THE MODEL
        model = tm.Tracker(track, build, thresholds[0], thresholds[1], config["delay"], {slot: (old.freq, old.amp, old.angle, old.threshold)})
        windows = model.first_pass()
        candidates = {}
        for order, record in enumerate(r for r in report if r.kind == TYPE_DIP):
            candidates.setdefault(record.header.aux, []).append(Candidate.from_dip_body(record.body, order))
        more = model.decide(windows, candidates, set())
        board.check(not more, f"{name}: the model asks for windows {[(w.slot, w.points) for w in more]}")
        result = model.finish()
        tracks = [r for r in report if r.kind == tm.TYPE_TRACK]
        seen = [(r.header.aux, r.header.info, r.body) for r in tracks]
        board.check(seen == result.records, f"{name}: TRACK records {[(s, hex(i)) for s, i, _ in seen]}, model {[(s, hex(i)) for s, i, _ in result.records]}")
        board.check(result.commits == [(slot, (new.freq, new.amp, new.angle, new.threshold))], f"{name}: model commits {result.commits}, scenario entry {new}")
        kinds = [record.kind for record in report]
        done = report[-1].done() if report else {"status": None}
        board.check(kinds[-2:] == [TYPE_ERROR, TYPE_DONE] and done["status"] == 0, f"{name}: track job ends with {kinds[-4:]}, status {done['status']}")
        board.check(not self.pulse.unsnapped, f"{name}: {len(self.pulse.unsnapped)} sweep beats off the window grid, first at cycle {self.pulse.unsnapped[:1]}")
        self.check_commit(job, plays, acquisitions, chosen, shots, tracks, polls, old, new, open_shots)

    def check_commit(self, job, plays, acquisitions, chosen, shots, tracks, polls, old, new, open_shots):
        board = self.scoreboard
        slot = self.track_slot
        name = type(self).__name__

        # COMMIT CYCLE FROM THE AXI PORT
        response = self.writes.last_response(tracks[0].address, tracks[0].address + 8 * tracks[0].header.length) if len(tracks) == 1 else None
        board.check(response is not None, f"{name}: no write response found for the TRACK record")
        if response is None or len(plays) != self.shots:
            return
        before = [c for c in acquisitions if c.issue <= response]
        after = [c for c in acquisitions if c.issue >= response + self.commit_settle]
        board.check(len(before) >= 3 and len(after) >= 3, f"{name}: {len(before)} shots before the TRACK record's last write response in {response} and {len(after)} after, the scenario wants 3 of each")

        # ENTRY OF EVERY SHOT
        for command in acquisitions:
            used = self.pulse.table.entry(slot, command.issue)
            if command.issue <= response:
                board.check(chosen.get(command.issue) == old and used == old, f"shot {command.index} issued in {command.issue}, before the commit after {response}: played {chosen.get(command.issue)}, discriminated with {used}, expected {old}")
            elif command.issue >= response + self.commit_settle:
                board.check(chosen.get(command.issue) == new and used == new, f"shot {command.index} issued in {command.issue}, after the commit after {response}: played {chosen.get(command.issue)}, discriminated with {used}, expected {new}")
            else:
                self.logger.info(f"shot {command.index} issued in {command.issue}, {command.issue - response} cycles after the response, takes {'new' if used == new else 'old'}")

        # STATES AFTER THE COMMIT
        flipped = 0
        for command in after:
            z_i, z_q = job.results[id(command)][1][slot]
            stale = state(rotate(z_i, z_q, old.angle)[0], new.threshold)
            right = state(rotate(z_i, z_q, new.angle)[0], new.threshold)
            flipped += int(stale != right)
            truth = self.states(command.index)[0]
            got = (shots[command.index][0].mask >> slot) & 1 if command.index in shots else None
            board.check(got == truth, f"shot {command.index} after the commit: state {got} in its shot record, qubit state {truth}")
        board.check(bool(after) and 2 * flipped >= len(after), f"{name}: the old angle flips {flipped} of {len(after)} model states after the commit, the scenario wants at least half")
        self.logger.info(f"MEASURED {name}: TRACK record's last write response in {response}, TRACK record seen in memory by {polls['landed']}, "
                         f"shots issued in {[c.issue for c in acquisitions]}, {len(before)} before and {len(after)} after the commit, "
                         f"old angle flips {flipped} of {len(after)} model states after it, {open_shots} shots with more than one integral over the kept phases")


# A RETUNE'S OWN COMMIT INSIDE AN ACQUISITION
@test(timeout_time=40, timeout_unit="ms")
class TrackRetuneMidAcquisition(TrackRetuneShotStates):
    """The retune's own commit lands inside an acquisition window of the slot it retunes.

    *Interface specification*, section *Readout engine*, takes a play's frequency and
    amplitude from the entry active in its issue cycle and the discriminator's angle and
    threshold from the entry active in the acquisition's issue cycle, and the entry cannot
    change while the slot is busy (*Ownership and busy*). A tone commit while the slot is busy
    with a pulse becomes active when the slot stops being busy (*Requests that meet*), and a
    retune's entry at the slot's next pulse boundary (*Tracking decisions*). So the shot in
    flight at the commit plays, mixes and discriminates with the old entry and its angle, its
    slot shows the entry pending in ``TONE_PENDING`` until the acquisition ends (*Register
    map*), and every later shot has the retuned entry.

    The shot period and window length are chosen per build so that the commit and the
    commit_settle cycles after the TRACK record's last write response all lie within one
    window. The sweep runs in the shot gaps, so the period moves the commit too. The item
    fails when the commit lands elsewhere.
    """

    # build -> (shot period, window length, shots)
    timing = {False: (980, 96, 6), True: (980, 96, 6)}

    async def body(self):
        self.period, self.length, self.shots = self.timing[self.build.small]
        await super().body()

    async def follow(self, job, poll=40, limit=400_000):
        # poll every few cycles, so that TONE_PENDING is read several times inside the window
        return await super().follow(job, poll=4, limit=limit)

    def check_commit(self, job, plays, acquisitions, chosen, shots, tracks, polls, old, new, open_shots):
        board = self.scoreboard
        slot = self.track_slot
        name = type(self).__name__
        response = self.writes.last_response(tracks[0].address, tracks[0].address + 8 * tracks[0].header.length) if len(tracks) == 1 else None
        windows = [(c.first_beat, c.last_beat) for c in acquisitions]
        runs = []
        for cycle in self.pulse.sweep_beats:
            if runs and cycle <= runs[-1][1] + 1:
                runs[-1][1] = cycle
            else:
                runs.append([cycle, cycle])
        self.logger.info(f"{name}: readout pushed in {job.pushed}, TRACK record's last write response in {response}, sweep beats in {runs}, windows {windows}, plays issued in {[c.issue for c in plays]}")
        if not board.check(response is not None, f"{name}: no write response found for the TRACK record"):
            return
        if not board.check(len(plays) == self.shots, f"{name}: {len(plays)} plays, expected {self.shots}"):
            return

        # THE SHOT IN FLIGHT
        first, last = response + 1, response + self.commit_settle
        inside = [c for c in acquisitions if c.first_beat <= first and last <= c.last_beat]
        if not board.check(len(inside) == 1, f"{name}: commit cycles {first} to {last} lie in no window of slot {slot} {windows}, so the scenario missed its aim"):
            return
        flight = inside[0]
        play = next((c for c in plays if c.issue == flight.issue), None)
        board.check(play is not None, f"{name}: no play issued with the acquisition in {flight.issue}")
        used = self.pulse.table.entry(slot, flight.issue)
        board.check(chosen.get(flight.issue) == old and used == old, f"shot {flight.index} in flight at the commit: played {chosen.get(flight.issue)}, discriminated with {used}, expected the old entry {old}")
        later = [c for c in acquisitions if c.issue > flight.end]
        earlier = [c for c in acquisitions if c.issue < flight.issue]
        board.check(len(earlier) >= 2 and len(later) >= 2, f"{name}: {len(earlier)} shots before the one in flight and {len(later)} after it, the scenario wants 2 of each")

        # THE IN-FLIGHT INTEGRAL WITH EITHER ANGLE
        z_i, z_q = job.results[id(flight)][1][slot]
        kept = state(rotate(z_i, z_q, old.angle)[0], old.threshold)
        turned = state(rotate(z_i, z_q, new.angle)[0], new.threshold)
        got = (shots[flight.index][0].mask >> slot) & 1 if flight.index in shots else None
        board.check(got == kept, f"shot {flight.index} in flight at the commit: state {got}, the old angle gives {kept} on the model's integral")

        # PENDING UNTIL THE SLOT IS FREE
        margin = 8  # an APB read samples a few cycles after its poll's cycle
        waiting = [(cycle, mask) for cycle, mask in polls["pending"] if last + margin <= cycle <= flight.end - margin]
        board.check(bool(waiting), f"slot {slot}: no TONE_PENDING poll fell inside the acquisition in flight")
        board.check(all((mask >> slot) & 1 for _, mask in waiting), f"slot {slot}: TONE_PENDING {[(c, hex(m)) for c, m in waiting]} during the acquisition in flight, expected the retune pending")
        settled = [(cycle, mask) for cycle, mask in polls["pending"] if flight.end + margin <= cycle]
        board.check(bool(settled), f"slot {slot}: no TONE_PENDING poll after the acquisition in flight")
        board.check(not any((mask >> slot) & 1 for _, mask in settled), f"slot {slot}: TONE_PENDING still set after the acquisition in flight ended in {flight.end}")

        # SHOTS BEFORE AND AFTER
        for command in earlier + later:
            used = self.pulse.table.entry(slot, command.issue)
            wanted = old if command.issue < flight.issue else new
            board.check(chosen.get(command.issue) == wanted and used == wanted, f"shot {command.index} issued in {command.issue}: played {chosen.get(command.issue)}, discriminated with {used}, expected {'old' if wanted == old else 'new'} entry {wanted}")
        for command in later:
            truth = self.states(command.index)[0]
            state_seen = (shots[command.index][0].mask >> slot) & 1 if command.index in shots else None
            board.check(state_seen == truth, f"shot {command.index} after the commit: state {state_seen} in its shot record, qubit state {truth}")
        self.logger.info(f"MEASURED {name}: commit after the write response in {response}, inside window {flight.first_beat} to {flight.last_beat} of shot {flight.index} "
                         f"(issued in {flight.issue}, ends in {flight.end}), state {got}, the new angle would give {turned}, {len(waiting)} pending polls inside it, "
                         f"{len(earlier)} shots before and {len(later)} after, {open_shots} shots with more than one integral over the kept phases")


def outcomes_of(result):
    return [(slot, info) for slot, info, _ in result.records]


CASES = [
    "TrackThresholdBoundary",
    "TrackCaptureBoundary",
    "TrackCandidatesAtLimit",
    "TrackCandidatesPastLimit",
    "TrackAbortInRecords",
    "TrackWatchdogInRecords",
    "TrackRetuneBesideReadout",
    "TrackBesidePulsesEverySlot",
    "TrackRetuneShotStates",
    "TrackRetuneMidAcquisition",
]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_track_limits(small, case):
    run_top("test_track_limits", small, testcase=case)


class _Loop:
    cycle_hooks = []


def test_phase_found_from_one_beat():
    """The pulse model finds a slot's base phase from one beat and rejects a wrong word later."""
    from model.build import LARGE
    from model.nco import unit_phasor

    rng = np.random.default_rng(7)
    tracker = SweepAwarePulseTracker(None, LARGE, _Loop())
    lanes = np.arange(LARGE.lanes, dtype=np.int64)
    base, word, scale = 0x8D3A1F27, 0x0ABCDEF1, 250 << 3
    known_i = rng.integers(-(1 << 28), 1 << 28, size=LARGE.lanes)
    known_q = rng.integers(-(1 << 28), 1 << 28, size=LARGE.lanes)

    def beat(offset, used_word):
        cosine, sine = unit_phasor((base + offset * LARGE.lanes * used_word + lanes * used_word) & 0xFFFFFFFF)
        return (known_i + scale * cosine + (1 << 17)) >> 18, (known_q + scale * sine + (1 << 17)) >> 18

    def follow(used_word):
        found = tracker._coarse(used_word, scale, known_i, known_q, *beat(0, word))
        for offset in range(12):
            found = found[tracker._fits((found + offset * LARGE.lanes * used_word) & 0xFFFFFFFF, used_word, scale, known_i, known_q, *beat(offset, word))]
        return found

    assert base in follow(word)
    assert len(follow(word + 0x100000)) == 0
