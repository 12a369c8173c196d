import dataclasses
import math

import numpy as np
import pytest
from cocotb.triggers import ClockCycles
from pyuvm import test

from env.apb import raw_access
from env.pulse import load_program, read_active, set_entries, stage_entry, timed_write
from model import registers as regs
from model.descriptor import JOB_TRACK, Descriptor
from model.nco import to_signed
from model.records import CAUSE_DESCRIPTOR, CAUSE_WATCHDOG, STATUS_DESCRIPTOR, STATUS_WATCHDOG, TYPE_DONE, TYPE_ERROR
from model.pulse_side import acquisition_result
from model.readout import (
    ACQ_TO_WINDOW,
    CAUSE_ILLEGAL,
    CAUSE_OVERLAP,
    FEEDBACK_LIMIT,
    MEM_ENVELOPE,
    MEM_WEIGHT,
    TONE_LATENCY,
    STATUS_PROGRAM,
    TYPE_SHOT,
    ShotRecord,
    acquire,
    angle_after_retune,
    branch,
    end,
    loop,
    next_,
    play,
    ring_capacity,
    rotate,
    state,
    trigger,
    wait,
    WAIT_RESULT,
    WAIT_TRIGGER,
)
from tests.top.pulse_common import (
    MATCHED_DELAY,
    ROTATE_SCALE,
    PulseTest,
    flat_top,
    hz_to_word,
    load_slot_table,
    readout_descriptor,
    sequence_descriptor,
)
from tests.top.top_runner import run_top

LENGTH = 48
WEIGHT = 6000


def known_state_agreement(test, job, states, name):
    """Fraction of model states that equal the qubit states the feedline was given."""
    agree = 0
    total = 0
    for command in job.sequencer.acquisitions_ended():
        if id(command) not in job.results:
            continue
        mask = job.results[id(command)][0]
        truth = states(command.index)
        for position, slot in enumerate(test.slots()):
            if (command.slots >> slot) & 1:
                total += 1
                agree += int(((mask >> slot) & 1) == truth[position])
    test.logger.info(f"{name}: model states equal the qubit states on {agree} of {total} slot-shots")
    return agree, total


class ReadoutBase(PulseTest):
    async def prepare(self, length=LENGTH, weights=None):
        await self.host.setup_rings()
        envelope = flat_top(length)
        weights = weights if weights is not None else [WEIGHT] * length
        await self.load_tables(envelope, weights)
        probes = self.place_resonators(self.slots())
        self.entries = self.entries_for(probes, envelope, weights)
        await set_entries(self, self.entries)
        self.states = self.random_states(len(self.slots()))
        self.pulse.qubit_states = self.states

    async def finish(self, job, name, status=0, causes=0, acquisitions=None):
        await self.wait_pulse_idle(400_000)
        await ClockCycles(self.dut.clk, 100)
        records = await self.host.collect(regs.RING_READOUT)
        if job.sequencer is None:
            done = records[-1].done() if records and records[-1].kind == TYPE_DONE else None
            raise AssertionError(f"{name}: the job never reached the ports (done record {done})")
        self.check_start(job, name)
        self.check_shot_records(job, records, name)
        if acquisitions is None:
            acquisitions = len(job.sequencer.acquisitions_ended())
        self.check_end(records, job.descriptor.tag, status, acquisitions, name, causes)
        return records


# READOUT JOB ON EVERY SLOT
@test(timeout_time=20, timeout_unit="ms")
class ReadoutAllSlots(ReadoutBase):
    async def body(self):
        await self.prepare()
        descriptor = readout_descriptor(self.build, 31, self.slots(), length=LENGTH, shots=12, period=120, integrals=True)
        job = await self.run_job(descriptor, name="readout")
        await self.finish(job, "readout")
        agree, total = known_state_agreement(self, job, self.states, "readout")
        self.scoreboard.check(total == 12 * len(self.slots()) and agree == total, f"readout: model states equal the qubit states on {agree} of {total}")
        feedback = [mask for _, mask in job.feedback_seen]
        self.scoreboard.check(len(feedback) == 12, f"readout: {len(feedback)} fb_valid pulses, expected 12")


# FEEDBACK LATENCY
@test(timeout_time=20, timeout_unit="ms")
class FeedbackLatency(ReadoutBase):
    slots_used = [0, 3]

    async def body(self):
        board = self.scoreboard
        weights = [int(value) for value in self.rng.integers(-30000, 30000, size=LENGTH)]
        await self.prepare(weights=weights)
        # this test measures the latency itself instead of checking the specification's figure
        self.pulse.feedback_errors = []
        descriptor = readout_descriptor(self.build, 32, self.slots(), length=LENGTH, shots=6, period=150, integrals=True)
        job = await self.run_job(descriptor, name="latency")
        await self.wait_pulse_idle(200_000)
        await ClockCycles(self.dut.clk, 100)
        self.pulse.feedback_errors = []
        records = [record for record in await self.host.collect(regs.RING_READOUT) if record.kind == TYPE_SHOT]
        feedback = [cycle for cycle, _ in job.feedback_seen]
        commands = job.sequencer.acquisitions_ended()
        board.check(len(records) == len(commands) == len(feedback), f"latency: {len(records)} records, {len(commands)} acquisitions, {len(feedback)} fb_valid pulses")
        figures = []
        for command, record, fb_cycle in zip(commands, records, feedback):
            values = [(record.body[k] & 0xFFFFFFFF, record.body[k] >> 32) for k in range(1, len(record.body))]
            found = []
            for shift in range(-4, 5):
                moved = dataclasses.replace(command, issue=command.issue + shift)
                _, _, model = acquisition_result(self.build, moved, self.pulse.tones, self.pulse.table, self.pulse.weights, self.pulse._stream, 32, True, {})
                if [(v_re & 0xFFFFFFFF, v_im & 0xFFFFFFFF) for v_re, v_im in model.values] == values:
                    found.append(moved.last_beat)
            if not board.check(len(found) == 1, f"latency: shot {command.index} integrals match {len(found)} window positions"):
                continue
            figures.append(fb_cycle - found[0])
        self.logger.info(f"TARGET FeedbackLatency: fb_valid {figures} cycles after the last window beat (limit {FEEDBACK_LIMIT})")
        board.check(figures and max(figures) <= FEEDBACK_LIMIT, f"latency: {figures} cycles, limit {FEEDBACK_LIMIT}")


# SEQUENCE WITH MID-CIRCUIT MEASUREMENT
@test(timeout_time=20, timeout_unit="ms")
class SequenceBranch(ReadoutBase):
    slots_used = [1, 2]

    async def body(self):
        board = self.scoreboard
        target, other = self.slots()
        envelope = flat_top(LENGTH) + [0] * (64 - LENGTH) + flat_top(16)
        await self.host.setup_rings()
        await self.load_tables(envelope, [WEIGHT] * LENGTH)
        probes = self.place_resonators(self.slots())
        self.entries = self.entries_for(probes, flat_top(LENGTH), [WEIGHT] * LENGTH)
        await set_entries(self, self.entries)
        self.states = self.random_states(2)
        self.pulse.qubit_states = self.states
        both = (1 << target) | (1 << other)
        program = [
            loop(8),
            play(both, 0, LENGTH),
            acquire(both, 0, LENGTH, MATCHED_DELAY - 1),
            wait(1, WAIT_RESULT),
            branch(1 << target, 0, 7),
            play(1 << other, 64, 16),
            trigger(3),
            wait(20),
            next_(),
            trigger(1),
            end(),
        ]
        await load_program(self, program)
        descriptor = sequence_descriptor(33, self.slots(), integrals=True)
        job = await self.run_job(descriptor, program, ringdown=16, name="sequence")
        await self.finish(job, "sequence")
        taken = [address for _, address in job.sequencer.executed].count(5)
        self.logger.info(f"sequence: conditional pulse played {taken} times of 8")
        board.check(0 < taken < 8, f"sequence: conditional branch went the same way in all 8 rounds ({taken})")
        agree, total = known_state_agreement(self, job, self.states, "sequence")
        board.check(agree == total == 16, f"sequence: model states equal the qubit states on {agree} of {total}")


# ILLEGAL INSTRUCTION
@test(timeout_time=20, timeout_unit="ms")
class IllegalInstruction(ReadoutBase):
    slots_used = [0]

    async def body(self):
        await self.prepare()
        program = [play(1, 0, LENGTH), wait(80), 0x9 << 60, play(1, 0, LENGTH), end()]
        await load_program(self, program)
        descriptor = sequence_descriptor(34, [0])
        job = await self.run_job(descriptor, program, ringdown=8, name="illegal")
        await self.finish(job, "illegal", STATUS_PROGRAM, CAUSE_ILLEGAL << 7)
        run = await self.apb.read(regs.PULSE_RUN)
        abort = await self.apb.read(regs.PULSE_ABORT)
        self.scoreboard.check((run >> 16) & 0xFF == 34 and (run >> 24) & 0xF == STATUS_PROGRAM, f"PULSE_RUN {run:#x}")
        self.scoreboard.check(abort & 0xF == STATUS_PROGRAM and (abort >> 8) & 0xFF == 34 and abort >> 16 & 1, f"PULSE_ABORT {abort:#x}")


# PLAY WITHOUT AN ACQUISITION
@test(timeout_time=20, timeout_unit="ms")
class PlayWithoutAcquisition(ReadoutBase):
    slots_used = [2]

    async def body(self):
        board = self.scoreboard
        length = 600
        await self.prepare(length=length, weights=[WEIGHT] * LENGTH)
        program = [play(1 << 2, 0, length), end()]
        await load_program(self, program)
        descriptor = sequence_descriptor(35, [2])
        job = await self.run_job(descriptor, program, ringdown=4, name="long play")
        while not self.pulse.jobs:
            await ClockCycles(self.dut.clk, 10)
        await ClockCycles(self.dut.clk, 200)
        new = dataclasses.replace(self.entries[2], amp=1500, threshold=77)
        await stage_entry(self.apb, 2, new)
        cycle, error = await timed_write(self, regs.TONE_COMMIT, 1 << 2)
        self.pulse.table.commit(2, new, cycle)
        pending = await self.apb.read(regs.TONE_PENDING)
        board.check(not error and pending == 1 << 2, f"TONE_PENDING {pending:#x} during the play, expected {1 << 2:#x}")
        await self.finish(job, "long play")
        play_command = job.sequencer.commands[0]
        activated = [first for first, entry in self.pulse.table.history[2] if entry == new]
        self.logger.info(f"long play: play issued in {play_command.issue}, commit in {cycle}, entry active from {activated}")
        active = await read_active(self.apb, 2)
        board.check(active == new, f"active entry {active} after the play, expected {new}")
        pending = await self.apb.read(regs.TONE_PENDING)
        board.check(pending == 0, f"TONE_PENDING {pending:#x} after the play")

        # the next play takes the new amplitude
        job = await self.run_job(sequence_descriptor(36, [2]), program, ringdown=4, name="second play")
        await self.finish(job, "second play")


# FULL READOUT RING
@test(timeout_time=20, timeout_unit="ms")
class ReadoutRingFull(ReadoutBase):
    slots_used = [0, 1]

    async def body(self):
        board = self.scoreboard
        await self.prepare()
        size = max(0x100, regs.ring_min_size(regs.RING_READOUT, self.build.num_slots))
        await self.host.setup_ring(regs.RING_READOUT, 0x30000, size)
        shots = 30
        descriptor = readout_descriptor(self.build, 37, self.slots(), length=LENGTH, shots=shots, period=100)
        job = await self.run_job(descriptor, name="full ring")
        while not self.pulse.jobs or not job.sequencer.finished:
            await ClockCycles(self.dut.clk, 100)
        await ClockCycles(self.dut.clk, 400)
        kept = ring_capacity(size, 2)
        drops = await self.apb.read(regs.SHOT_DROPS)
        board.check(drops == shots - kept, f"SHOT_DROPS {drops}, model {shots - kept}")
        first = await self.host.collect(regs.RING_READOUT)
        await self.wait_pulse_idle(100_000)
        await ClockCycles(self.dut.clk, 100)
        records = first + await self.host.collect(regs.RING_READOUT)
        shots_seen = [record.header.info for record in records if record.kind == TYPE_SHOT]
        board.check(shots_seen == list(range(kept)), f"shot records {shots_seen}, model shots 0 to {kept - 1}")
        expected = {job.results[id(c)][2].index: job.results[id(c)][2] for c in job.sequencer.acquisitions_ended()}
        for record in records:
            if record.kind == TYPE_SHOT:
                board.check(record.body[0] & 0xFFFF == expected[record.header.info].mask, f"full ring: shot {record.header.info} mask")
        self.check_end(records, 37, 0, shots, "full ring")
        board.check(len(job.feedback_seen) == shots, f"full ring: {len(job.feedback_seen)} fb_valid pulses, expected {shots}")


# HOST COMMIT WHILE ANOTHER SLOT PLAYS
@test(timeout_time=20, timeout_unit="ms")
class CommitWhilePlaying(ReadoutBase):
    slots_used = [3, 5]

    async def body(self):
        board = self.scoreboard
        playing, other = self.slots()
        await self.prepare(length=300, weights=[WEIGHT] * LENGTH)
        # one play at a time, so the other slot is committed while idle and joins the second play
        both = (1 << playing) | (1 << other)
        program = [play(1 << playing, 0, 300), wait(320), play(both, 0, 100), wait(110), end()]
        await load_program(self, program)
        job = await self.run_job(sequence_descriptor(38, self.slots()), program, ringdown=4, name="commit while playing")
        while not self.pulse.jobs:
            await ClockCycles(self.dut.clk, 5)
        await ClockCycles(self.dut.clk, 20)
        moved = {
            playing: dataclasses.replace(self.entries[playing], amp=1700),
            other: dataclasses.replace(self.entries[other], freq=(self.entries[other].freq + hz_to_word(self.build, 250e3)) & 0xFFFFFFFF, amp=2200),
        }
        for slot, entry in moved.items():
            await stage_entry(self.apb, slot, entry)
        cycle, error = await timed_write(self, regs.TONE_COMMIT, (1 << playing) | (1 << other))
        for slot, entry in moved.items():
            self.pulse.table.commit(slot, entry, cycle)
        await self.finish(job, "commit while playing")
        for slot, entry in moved.items():
            active = await read_active(self.apb, slot)
            board.check(active == entry, f"slot {slot} active entry {active}, expected {entry}")


# COMMITS AT EVERY PHASE OF A SHOT
@test(timeout_time=30, timeout_unit="ms")
class CommitEveryPhase(ReadoutBase):
    slots_used = [1]
    length = 16  # play and acquisition end by cycle 29, so a 48-cycle period still has a quiet gap

    async def body(self):
        board = self.scoreboard
        await self.prepare(length=self.length)
        period = 48
        shots = period + 2
        descriptor = readout_descriptor(self.build, 39, [1], length=self.length, shots=shots, period=period, integrals=True)
        job = await self.run_job(descriptor, name="commit phases")
        while not self.pulse.jobs:
            await ClockCycles(self.dut.clk, 2)
        base = self.entries[1]
        offsets = []
        # one commit per shot, each at the next phase from half a period before the issue
        for shot in range(1, period + 1):
            issue = job.start + job.ringdown + 2 + shot * period
            target = issue + shot - 1 - period // 2
            entry = dataclasses.replace(base, amp=base.amp - 3 * shot, threshold=(base.threshold + 500 * ((-1) ** shot) * shot) & 0xFFFFFFFF, angle=(base.angle + shot) & 0xFFFF)
            await stage_entry(self.apb, 1, entry)
            while self.loop.cycle < target - 3:
                await ClockCycles(self.dut.clk, 1)
            cycle, _ = await timed_write(self, regs.TONE_COMMIT, 1 << 1)
            self.pulse.table.commit(1, entry, cycle)
            offsets.append((cycle - job.start - job.ringdown - 2) % period)
        self.logger.info(f"commit phases: access cycles relative to the shot issue {sorted(offsets)}")
        board.check(len(set(offsets)) == period, f"commit phases: {len(set(offsets))} of {period} phases reached")
        await self.finish(job, "commit phases")


# DISCRIMINATION AFTER A HOST RETUNE WITH THE ANGLE RULE
@test(timeout_time=30, timeout_unit="ms")
class RetuneAngleRule(ReadoutBase):
    slots_used = [4]

    async def body(self):
        board = self.scoreboard
        self.feedline.cable_delay = 500e-9
        await self.prepare()
        delay = int(round((self.loop.loop_delay * self.build.lanes + self.feedline.cable_delay * self.build.sample_rate) * 256))
        await self.apb.write(regs.DELAY, delay)
        descriptor = readout_descriptor(self.build, 40, [4], length=LENGTH, shots=10, period=120, integrals=True)
        job = await self.run_job(descriptor, name="before retune")
        await self.finish(job, "before retune")
        agree, total = known_state_agreement(self, job, self.states, "before retune")
        board.check(agree == total == 10, f"before retune: {agree} of {total} states right")

        drift = 500e3
        delta = hz_to_word(self.build, drift)
        self.feedline.resonators = [dataclasses.replace(r, frequency=r.frequency + drift) for r in self.feedline.resonators]
        old = self.entries[4]
        new = dataclasses.replace(old, freq=(old.freq + delta) & 0xFFFFFFFF, angle=angle_after_retune(old.angle, delta, delay))
        self.logger.info(f"retune: angle {old.angle:#06x} to {new.angle:#06x} for a change of {delta} with DELAY {delay}")
        await set_entries(self, {4: new})
        job = await self.run_job(dataclasses.replace(descriptor, tag=41), name="after retune")
        await self.finish(job, "after retune")
        agree, total = known_state_agreement(self, job, self.states, "after retune")
        board.check(agree == total == 10, f"after retune: {agree} of {total} states right")


# HOST COMMIT OF A NEW THRESHOLD AND ANGLE DURING AN ACQUISITION
@test(timeout_time=20, timeout_unit="ms")
class HostCommitMidAcquisition(ReadoutBase):
    slots_used = [5]
    shots = 5
    period = 160
    aim = 2  # shot whose window takes the commit

    async def body(self):
        board = self.scoreboard
        name = "mid-acquisition commit"
        slot = self.slots()[0]
        await self.prepare()
        self.pulse.qubit_states = lambda index: (0,)

        # The new entry turns the angle by 1/64 turn and sets the threshold half the state
        # separation below state 0 at either angle. So state 0 reads 0 with the old entry
        # and 1 with the new one, and also with either threshold alone.
        old = self.entries[slot]
        state0, state1 = self.state_integrals({slot: old.freq}, flat_top(LENGTH), [WEIGHT] * LENGTH)[slot]
        angle = (old.angle + 0x400) & 0xFFFF

        def projected(value, turns):
            return (value * np.exp(-2j * math.pi * turns / 65536)).real * ROTATE_SCALE

        separation = projected(state1, old.angle) - projected(state0, old.angle)
        threshold = math.floor(min(projected(state0, old.angle), projected(state0, angle)) - separation / 2)
        new = dataclasses.replace(old, angle=angle, threshold=threshold & 0xFFFFFFFF)
        self.logger.info(f"{name}: angle {old.angle:#06x} to {new.angle:#06x}, threshold {to_signed(old.threshold, 32)} to {threshold}, state separation {separation:.0f}")

        # COMMIT IN THE MIDDLE OF A WINDOW
        descriptor = readout_descriptor(self.build, 56, [slot], length=LENGTH, shots=self.shots, period=self.period, integrals=True)
        job = await self.run_job(descriptor, name=name)
        await stage_entry(self.apb, slot, new)
        while not self.pulse.jobs:
            await ClockCycles(self.dut.clk, 2)
        issue = job.start + job.ringdown + 2 + self.aim * self.period
        target = issue + ACQ_TO_WINDOW + MATCHED_DELAY + LENGTH // 2
        while self.loop.cycle < target - 3:
            await ClockCycles(self.dut.clk, 1)
        cycle, error = await timed_write(self, regs.TONE_COMMIT, 1 << slot)
        self.pulse.table.commit(slot, new, cycle)
        pending = await self.apb.read(regs.TONE_PENDING)
        pending_read = self.loop.cycle
        records = await self.finish(job, name)

        acquisitions = job.sequencer.acquisitions_ended()
        windows = [(command.first_beat, command.last_beat) for command in acquisitions]
        self.logger.info(f"{name}: commit access in {cycle}, TONE_PENDING read by {pending_read}, windows {windows}")
        inside = [command for command in acquisitions if command.first_beat <= cycle <= command.last_beat]
        if not board.check(len(inside) == 1, f"{name}: commit in cycle {cycle} lies in no window of slot {slot} {windows}, so the item missed its aim"):
            return
        flight = inside[0]
        board.check(not error, f"{name}: TONE_COMMIT refused")
        board.check(pending_read < flight.end and (pending >> slot) & 1, f"{name}: TONE_PENDING {pending:#x} by cycle {pending_read}, acquisition in flight ends in {flight.end}, expected slot {slot} pending")

        # STATES OF EVERY SHOT
        shots = {record.header.info: ShotRecord.from_record(record) for record in records if record.kind == TYPE_SHOT}
        later = [command for command in acquisitions if command.issue > flight.issue]
        board.check(flight.index >= 1 and len(later) >= 2, f"{name}: commit in shot {flight.index} of {len(acquisitions)}, expected one shot before it and two after")
        for command in acquisitions:
            expected, other = (old, new) if command.issue <= flight.issue else (new, old)
            used = self.pulse.table.entry(slot, command.issue)
            board.check(used == expected, f"{name}: model discriminates shot {command.index} with {used}, expected {expected}")
            z_i, z_q = job.results[id(command)][1][slot]
            right = state(rotate(z_i, z_q, expected.angle)[0], expected.threshold)
            crossed = state(rotate(z_i, z_q, expected.angle)[0], other.threshold)
            swapped = state(rotate(z_i, z_q, other.angle)[0], other.threshold)
            board.check(right == int(expected is new) and crossed != right and swapped != right, f"{name}: shot {command.index} model state {right}, {crossed} with the other threshold, {swapped} with the other entry")
            seen = (shots[command.index].mask >> slot) & 1 if command.index in shots else None
            board.check(seen == right, f"{name}: shot {command.index} state {seen}, expected {right} from {'the old' if expected is old else 'the new'} entry")
        active = await read_active(self.apb, slot)
        board.check(active == new, f"{name}: active entry {active} after the job, expected {new}")


# RESET IN MID-SHOT
@test(timeout_time=30, timeout_unit="ms")
class ResetMidShot(ReadoutBase):
    slots_used = [0, 2]

    async def body(self):
        board = self.scoreboard
        await self.prepare()
        descriptor = readout_descriptor(self.build, 42, self.slots(), length=LENGTH, shots=20, period=120)
        job = await self.run_job(descriptor, name="cut job")
        while not self.pulse.jobs:
            await ClockCycles(self.dut.clk, 2)
        middle = job.start + job.ringdown + 2 + 3 * 120 + 30
        while self.loop.cycle < middle:
            await ClockCycles(self.dut.clk, 1)
        await self.reset(6)
        prdata, error, waits = await raw_access(self.dut, False, regs.ID)
        board.check(prdata == regs.ID_VALUE and not error and waits == 0, f"first access after reset: ID {prdata:#x}, pslverr {error}, {waits} wait states")
        self.apb.restart()
        board.check(int(self.dut.fb_mask.value) == 0 and int(self.dut.fb_valid.value) == 0, "feedback output not cleared by reset")

        # the memories keep their contents, the tone table and rings start again
        await self.host.setup_rings()
        await set_entries(self, self.entries)
        job = await self.run_job(dataclasses.replace(descriptor, tag=43, shots=4, integrals=True), name="after reset")
        await self.finish(job, "after reset")


# TRACKING BESIDE A SEQUENCE
@test(timeout_time=40, timeout_unit="ms")
class TrackBesideSequence(ReadoutBase):
    slots_used = [1, 6]

    async def body(self):
        board = self.scoreboard
        pulse_slot, track_slot = self.slots()
        await self.prepare()
        ringdown = 64
        program = [
            trigger(1),
            loop(4),
            play(1 << pulse_slot, 0, LENGTH),
            acquire(1 << pulse_slot, 0, LENGTH, MATCHED_DELAY - 1),
            wait(1, WAIT_RESULT),
            wait(1000, free=True),
            next_(),
            end(),
        ]
        await load_program(self, program)
        self.pulse.sweep_word = self.entries[track_slot].freq
        sequence = await self.run_job(sequence_descriptor(44, [pulse_slot], integrals=True), program, ringdown=ringdown, anchor="trigger", name="sequence")
        track = Descriptor(
            job_type=JOB_TRACK,
            tag=45,
            slot_mask=1 << track_slot,
            points=16,
            start=0,
            step=hz_to_word(self.build, 200e3),
            settle=24,
            dwell=16,
            trace=False,
        )
        await self.host.push(track)
        await self.wait_pulse_idle(200_000)
        await self.host.wait_sweep_idle(400_000)
        await ClockCycles(self.dut.clk, 100)
        records = await self.host.collect(regs.RING_READOUT)
        self.check_shot_records(sequence, records, "sequence")
        self.check_end(records, 44, 0, 4, "sequence")
        report = await self.host.collect(regs.RING_REPORT)
        kinds = [record.kind for record in report]
        board.check(kinds[-2:] == [TYPE_ERROR, TYPE_DONE] and report[-1].done()["status"] == 0, f"track job ends with {kinds[-4:]}")
        intervals = sequence.sequencer.intervals
        inside = [cycle for cycle in self.pulse.sweep_beats if any(i.first <= cycle - TONE_LATENCY <= i.quiet_last for i in intervals)]
        self.logger.info(f"track beside sequence: {len(self.pulse.sweep_beats)} sweep beats, {len(inside)} of them in the sequence's free intervals")
        board.check(inside, "no sweep tone sounded in the sequence's free intervals")


# TRIGGER WAITS
@test(timeout_time=20, timeout_unit="ms")
class TriggerWaits(ReadoutBase):
    slots_used = [5]

    async def body(self):
        await self.prepare()
        slot = 1 << 5
        ringdown = 40
        program = [
            trigger(2),
            wait(200),
            wait(1, WAIT_TRIGGER),
            play(slot, 0, LENGTH),
            wait(1, WAIT_TRIGGER, free=True),
            play(slot, 0, LENGTH),
            acquire(slot, 0, LENGTH, MATCHED_DELAY - 1),
            wait(1, WAIT_RESULT),
            trigger(5),
            end(),
        ]
        await load_program(self, program)
        job = await self.run_job(sequence_descriptor(46, [5], integrals=True), program, ringdown=ringdown, anchor="trigger", name="trigger waits")
        while not self.pulse.jobs:
            await ClockCycles(self.dut.clk, 1)
        first = job.start + ringdown + 1
        # an edge inside the timed wait is forgotten, and one in the trigger wait's first cycle counts
        self.pulse.drive_trigger(range(first + 48, first + 51))
        self.pulse.drive_trigger([first + 199])
        self.pulse.drive_trigger(range(first + 301, first + 305))
        await self.finish(job, "trigger waits")
        plays = [command.issue for command in job.sequencer.commands if command.kind == "play"]
        self.logger.info(f"trigger waits: first instruction in {first}, plays issued in {plays}")
        self.scoreboard.check(plays == [first + 203, first + 303 + 1 + ringdown + 1], f"trigger waits: model plays in {plays}")


# READOUT WITH FREE SHOT GAPS BESIDE TRACKING
@test(timeout_time=40, timeout_unit="ms")
class TrackBesideReadout(ReadoutBase):
    slots_used = [2, 7]

    async def body(self):
        board = self.scoreboard
        pulse_slot, track_slot = self.slots()
        await self.prepare()
        self.pulse.sweep_word = self.entries[track_slot].freq
        descriptor = readout_descriptor(self.build, 47, [pulse_slot], length=LENGTH, shots=8, period=400, integrals=True, free_gaps=True)
        job = await self.run_job(descriptor, ringdown=64, name="readout with free gaps")
        track = Descriptor(job_type=JOB_TRACK, tag=48, slot_mask=1 << track_slot, points=16, step=hz_to_word(self.build, 200e3), settle=24, dwell=16, trace=False)
        await self.host.push(track)
        await self.finish(job, "readout with free gaps")
        await self.host.wait_sweep_idle(400_000)
        await ClockCycles(self.dut.clk, 100)
        report = await self.host.collect(regs.RING_REPORT)
        kinds = [record.kind for record in report]
        board.check(kinds[-2:] == [TYPE_ERROR, TYPE_DONE] and report[-1].done()["status"] == 0, f"track job ends with {kinds[-4:]}")
        intervals = job.sequencer.intervals
        inside = [cycle for cycle in self.pulse.sweep_beats if any(i.first <= cycle - TONE_LATENCY <= i.quiet_last for i in intervals)]
        self.logger.info(f"track beside readout: {len(self.pulse.sweep_beats)} sweep beats, {len(inside)} of them in the shot gaps")
        board.check(inside, "no sweep tone sounded in the readout job's free shot gaps")


# LONG PLAY WITH AN EARLIER ACQUISITION BESIDE TRACKING
@test(timeout_time=40, timeout_unit="ms")
class LongPlayBesideTracking(ReadoutBase):
    slots_used = [3, 4]

    async def body(self):
        board = self.scoreboard
        pulse_slot, track_slot = self.slots()
        length = 600
        await self.prepare(length=length, weights=[WEIGHT] * LENGTH)
        ringdown = 64
        # the acquisition's result comes 440 cycles after the play's issue
        delay = 440 - 1 - 2 - LENGTH - 13
        program = [
            trigger(1),
            wait(300, free=True),
            play(1 << pulse_slot, 0, length),
            acquire(1 << pulse_slot, 0, LENGTH, delay),
            wait(3000, free=True),
            play(1 << pulse_slot, 0, LENGTH),
            end(),
        ]
        await load_program(self, program)
        self.pulse.sweep_word = self.entries[track_slot].freq
        job = await self.run_job(sequence_descriptor(50, [pulse_slot], integrals=True), program, ringdown=ringdown, anchor="trigger", name="long play")
        track = Descriptor(job_type=JOB_TRACK, tag=51, slot_mask=1 << track_slot, points=32, step=hz_to_word(self.build, 200e3), settle=24, dwell=64, trace=False)
        await self.host.push(track)
        while not self.pulse.jobs or not [c for c in job.sequencer.commands if c.kind == "play"]:
            await ClockCycles(self.dut.clk, 5)
        long_play = [c for c in job.sequencer.commands if c.kind == "play"][0]
        while self.loop.cycle < long_play.issue + 200:
            await ClockCycles(self.dut.clk, 5)
        new = dataclasses.replace(self.entries[pulse_slot], amp=1500)
        await stage_entry(self.apb, pulse_slot, new)
        cycle, _ = await timed_write(self, regs.TONE_COMMIT, 1 << pulse_slot)
        self.pulse.table.commit(pulse_slot, new, cycle)
        pending = await self.apb.read(regs.TONE_PENDING)
        board.check(pending == 1 << pulse_slot, f"long play: TONE_PENDING {pending:#x} during the play")
        await self.finish(job, "long play")
        await self.host.wait_sweep_idle(400_000)
        acquisition = [c for c in job.sequencer.commands if c.kind == "acquire"][0]
        board.check(acquisition.result == long_play.issue + 440, f"long play: model result {acquisition.result - long_play.issue} cycles after the play")
        quiet_from = long_play.end + 1
        after = [beat for beat in self.pulse.sweep_beats if beat > long_play.issue]
        board.check(after and after[0] >= quiet_from + TONE_LATENCY, f"long play: sweep beats after the play from {after[:1]}, quiet from {quiet_from}")
        if after:
            self.logger.info(f"long play: play ends in {long_play.end}, first sweep beat after it in {after[0]} ({after[0] - quiet_from} cycles after quiet returns)")
        activated = [first for first, entry in self.pulse.table.history[pulse_slot] if entry == new]
        board.check(activated == [long_play.end + 2], f"long play: model activates the commit in {activated}, play ends in {long_play.end}")


# HOST ABORT DURING AN ACQUISITION
@test(timeout_time=20, timeout_unit="ms")
class AbortMidAcquisition(ReadoutBase):
    slots_used = [0, 6]

    async def body(self):
        board = self.scoreboard
        await self.prepare(weights=[WEIGHT] * 300)
        descriptor = readout_descriptor(self.build, 52, self.slots(), length=LENGTH, shots=5, period=400, integrals=True)
        descriptor.acq_length = 300
        job = await self.run_job(descriptor, name="abort")
        while not self.pulse.jobs:
            await ClockCycles(self.dut.clk, 2)
        issue = job.start + job.ringdown + 2 + 2 * 400
        while self.loop.cycle < issue + 150:
            await ClockCycles(self.dut.clk, 1)
        cycle, _ = await timed_write(self, regs.CMD, regs.CMD_PULSE_ABORT)
        # the abort pulses in the next cycle and the monitor halts in the cycle after it sees it
        job.halted = cycle + 2
        await self.finish(job, "abort", 1, 1 << 6, acquisitions=2)
        board.check(len(job.feedback_seen) == 2, f"abort: {len(job.feedback_seen)} fb_valid pulses, expected 2")


# REFUSED DESCRIPTORS
@test(timeout_time=20, timeout_unit="ms")
class PulseDescriptorRefused(ReadoutBase):
    slots_used = [0]

    async def body(self):
        board = self.scoreboard
        await self.prepare()
        good = readout_descriptor(self.build, 53, [0], length=LENGTH, shots=2, period=120)
        cases = [
            ("play length 0", dataclasses.replace(good, play_length=0)),
            ("acquisition length 1025", dataclasses.replace(good, acq_length=1025)),
            ("no shots", dataclasses.replace(good, shots=0)),
            ("period 0", dataclasses.replace(good, period=0)),
            ("mask above the build", dataclasses.replace(good, slot_mask=1 << self.build.num_slots) if self.build.small else dataclasses.replace(good, slot_mask=0)),
            ("sequence without a slot", sequence_descriptor(53, [])),
        ]
        for name, descriptor in cases:
            board.check(descriptor.error(self.build) is not None, f"{name}: the model accepts the descriptor")
            await self.apb.write(regs.RINGDOWN, 16)
            await self.host.push(descriptor)
            await self.wait_pulse_idle(20_000)
            await ClockCycles(self.dut.clk, 50)
            records = await self.host.collect(regs.RING_READOUT)
            self.check_end(records, 53, STATUS_DESCRIPTOR, 0, name, CAUSE_DESCRIPTOR)
            board.check(len(records) == 2, f"{name}: {len(records)} records, expected the error and done records only")
        # a good job still runs afterwards
        job = await self.run_job(good, name="after refusals")
        await self.finish(job, "after refusals")


# WATCHDOG IN A TRIGGER WAIT
@test(timeout_time=20, timeout_unit="ms")
class WatchdogInTriggerWait(ReadoutBase):
    slots_used = [3]

    async def body(self):
        await self.prepare()
        program = [trigger(4), wait(1, WAIT_TRIGGER, free=True), play(1 << 3, 0, LENGTH), end()]
        await load_program(self, program)
        descriptor = sequence_descriptor(54, [3], watchdog=3000)
        job = await self.run_job(descriptor, program, ringdown=32, anchor="trigger", name="watchdog")
        await self.finish(job, "watchdog", STATUS_WATCHDOG, CAUSE_WATCHDOG)
        self.scoreboard.check(job.sequencer.waiting is not None and not job.sequencer.commands, "watchdog: the model left the trigger wait")


# MEMORY LOADS DURING A PULSE JOB
@test(timeout_time=20, timeout_unit="ms")
class MemoryLoadDuringJob(ReadoutBase):
    slots_used = [2]

    async def body(self):
        board = self.scoreboard
        await self.prepare()
        program = [play(1 << 2, 0, LENGTH), wait(2000), play(1 << 2, 0, LENGTH), end()]
        await load_program(self, program)
        job = await self.run_job(sequence_descriptor(55, [2]), program, ringdown=8, name="loads refused")
        while not self.pulse.jobs:
            await ClockCycles(self.dut.clk, 2)
        # every pulse-side memory refuses the load, and a refused write leaves the address alone
        for select in (0, 1, 2):
            await self.apb.write(regs.MEM_SELECT, select)
            await self.apb.write(regs.MEM_ADDR, 0x10)
            _, error = await self.apb.access(True, regs.MEM_DATA, 0x7FFF7FFF)
            address = await self.apb.read(regs.MEM_ADDR)
            board.check(error and address == 0x10, f"MEM_SELECT {select}: load during a pulse job gave pslverr {error}, MEM_ADDR {address:#x}")
        await self.finish(job, "loads refused")
        # the second play of the program shows the envelope and the program unchanged


# RANDOM PROGRAMS
def random_program(rng, rows, depth_limit=2, blocks=14):
    """A legal program from self-contained blocks: each leaves no play or acquisition active.

    Branch targets count from the program's first instruction.
    """
    program = [trigger(1)]

    def slots():
        return int(rng.integers(1, 1 << 16))

    def block(depth):
        kind = rng.choice(["measure", "acquire", "play", "trigger", "wait", "branch", "loop"] if depth < depth_limit else ["measure", "acquire", "play", "trigger", "wait"])
        if kind == "measure":
            length = int(rng.integers(4, 49))
            program.extend([
                play(slots(), int(rng.integers(0, rows - length)), length),
                acquire(slots(), int(rng.integers(0, rows - length)), length, MATCHED_DELAY - 1, bool(rng.random() < 0.8)),
                wait(1, WAIT_RESULT),
            ])
        elif kind == "acquire":
            length = int(rng.integers(1, 33))
            program.extend([acquire(slots(), int(rng.integers(0, rows - length)), length, int(rng.integers(0, 24)), bool(rng.random() < 0.8)), wait(1, WAIT_RESULT)])
        elif kind == "play":
            length = int(rng.integers(1, 65))
            program.extend([play(slots(), int(rng.integers(0, rows - length)), length), wait(length + 4)])
        elif kind == "trigger":
            program.append(trigger(int(rng.integers(0, 7))))
        elif kind == "wait":
            program.append(wait(int(rng.integers(0, 40)), free=bool(rng.random() < 0.5)))
        elif kind == "branch":
            at = len(program)
            program.append(0)
            block(depth + 1)
            program[at] = branch(slots(), int(rng.integers(0, 4)) << int(rng.integers(0, 8)), len(program))
        else:
            program.append(loop(int(rng.integers(0, 4))))
            for _ in range(int(rng.integers(1, 3))):
                block(depth + 1)
            program.append(next_())

    for _ in range(blocks):
        block(0)
    program.append(end())
    return program


class RandomPrograms(ReadoutBase):
    rows = 128
    programs = 5
    seed_offset = 0

    async def body(self):
        rng = np.random.default_rng(self.seed + self.seed_offset)
        self.slots_used = sorted(int(slot) for slot in rng.choice(self.build.num_slots, size=4, replace=False))
        await self.host.setup_rings()
        slots = self.build.num_slots
        envelope = [[int(value) for value in rng.integers(0, 0x10000, size=slots)] for _ in range(self.rows)]
        weights = [[int(value) for value in rng.integers(-0x8000, 0x8000, size=slots)] for _ in range(self.rows)]
        await load_slot_table(self, MEM_ENVELOPE, envelope, self.slots())
        await load_slot_table(self, MEM_WEIGHT, weights, self.slots())
        probes = self.place_resonators(self.slots())
        self.entries = self.entries_for(probes, [0xFFFF] * 32, [WEIGHT] * 32)
        await set_entries(self, self.entries)
        self.states = self.random_states(len(self.slots()))
        self.pulse.qubit_states = self.states
        delays = []
        for index in range(self.programs):
            program = random_program(rng, self.rows)
            start = int(rng.integers(0, 256 - len(program) + 1))
            program = [word + (start << 32) if word >> 60 == 4 else word for word in program]
            await load_program(self, program, start)
            padded = [0] * start + program + [0] * (256 - start - len(program))
            descriptor = sequence_descriptor(60 + index, self.slots(), start=start, integrals=bool(index % 2))
            job = await self.run_job(descriptor, padded, ringdown=int(rng.integers(0, 24)), anchor="trigger", name=f"program {index}")
            await self.finish(job, f"program {index}")
            self.scoreboard.check(job.sequencer.error is None and job.sequencer.end_cycle is not None, f"program {index}: the model did not reach END ({job.sequencer.error})")
            delays.append((job.ringdown, job.start - job.pushed))
            executed = len(job.sequencer.executed)
            self.logger.info(f"program {index}: {len(program)} instructions from {start}, {executed} executed, {len(job.sequencer.acquisitions_ended())} acquisitions")
        # the ring-down differs from program to program, so a lead that is not exactly R shows as a changing delay
        self.scoreboard.check(len({delay for _, delay in delays}) == 1, f"push-to-start delays (ring-down, delay) {delays} are not all equal")


@test(timeout_time=60, timeout_unit="ms")
class RandomProgramsA(RandomPrograms):
    seed_offset = 1


@test(timeout_time=60, timeout_unit="ms")
class RandomProgramsB(RandomPrograms):
    seed_offset = 2


# OVERLAP
@test(timeout_time=20, timeout_unit="ms")
class AcquisitionOverlap(ReadoutBase):
    slots_used = [0, 1]

    async def body(self):
        await self.prepare()
        program = [
            acquire(0b01, 0, 8, delay=0),
            wait(4),
            acquire(0b10, 0, 8, delay=0),
            play(0b11, 0, LENGTH),
            end(),
        ]
        await load_program(self, program)
        # no port event belongs to this job: the first acquisition is cut before its result and the
        # sequencer stops before the play, so the model expects a silent DAC port and no fb_valid
        await self.apb.write(regs.RINGDOWN, 4)
        await self.host.push(sequence_descriptor(49, self.slots()))
        await self.wait_pulse_idle(50_000)
        await ClockCycles(self.dut.clk, 100)
        records = await self.host.collect(regs.RING_READOUT)
        self.check_end(records, 49, STATUS_PROGRAM, 0, "overlap", CAUSE_OVERLAP << 7)
        kinds = [record.kind for record in records]
        self.scoreboard.check(TYPE_SHOT not in kinds, f"overlap: records {kinds}, expected no shot record")


CASES = [
    "ReadoutAllSlots",
    "FeedbackLatency",
    "SequenceBranch",
    "IllegalInstruction",
    "PlayWithoutAcquisition",
    "ReadoutRingFull",
    "CommitWhilePlaying",
    "CommitEveryPhase",
    "RetuneAngleRule",
    "HostCommitMidAcquisition",
    "ResetMidShot",
    "TrackBesideSequence",
    "TriggerWaits",
    "TrackBesideReadout",
    "AcquisitionOverlap",
    "LongPlayBesideTracking",
    "AbortMidAcquisition",
    "PulseDescriptorRefused",
    "WatchdogInTriggerWait",
    "MemoryLoadDuringJob",
    "RandomProgramsA",
    "RandomProgramsB",
]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_pulse(small, case):
    run_top("test_pulse", small, testcase=case)
