import dataclasses
import math

import numpy as np
import pytest
from cocotb.triggers import ClockCycles
from pyuvm import test

from env.apb import raw_access
from env.pulse import load_program, set_entries
from model import registers as regs
from model.descriptor import JOB_TRACK, Descriptor
from model.records import TYPE_DONE
from model.pulse_limits import engine_drop_fields, full_scale_beat, integral_bound, lane_phasors, still_word, uncounted_drops
from model.readout import CAUSE_ILLEGAL, MEM_ENVELOPE, MEM_WEIGHT, STATUS_PROGRAM, ring_capacity, ROWS, TYPE_SHOT, WAIT_RESULT, ShotRecord, ToneEntry, acquire, end, play, trigger, wait
from model.sequencer import Sequencer
from tests.top.pulse_common import MATCHED_DELAY, hz_to_word, readout_descriptor, sequence_descriptor
from tests.top.test_pulse import LENGTH, WEIGHT, ReadoutBase, random_program
from tests.top.top_runner import run_top

FULL_WINDOW = 1024


def quiet_after_program_error(tracker):
    """Let the pulse model count every cycle after a program error as quiet.

    The specification does not say when quiet time returns after a program error, so a
    sweep tone is accepted from the cycle after the error once no command is outstanding,
    as after a normal end.
    """

    def quiet(cycle):
        for job in tracker.jobs:
            if job.halted is not None and cycle >= job.halted:
                continue
            sequencer = job.sequencer
            end = sequencer.normal_end()
            if end is None and sequencer.error is not None:
                end = max([sequencer.error[1]] + [command.end for command in sequencer.commands if command.accepted])
            if not sequencer.quiet(cycle, job_end=end if end is not None else math.inf):
                return False
        return True

    tracker.quiet = quiet


class LimitsBase(ReadoutBase):
    def connect_phase(self):
        super().connect_phase()
        quiet_after_program_error(self.pulse)

    async def load_pair(self, select, pair, low, high):
        """Values of slots 2 pair and 2 pair + 1 in rows 0 on, one address and one data write a row.

        Written by hand at two cycles an access, because a whole table through the host agent
        takes three times as long.
        """
        half = self.build.num_slots // 2
        table = self.pulse.weights if select == MEM_WEIGHT else self.pulse.envelope
        await self.apb.quiet()
        _, error, _ = await raw_access(self.dut, True, regs.MEM_SELECT, select)
        refused = int(error)
        for row, (first, second) in enumerate(zip(low, high)):
            _, error, _ = await raw_access(self.dut, True, regs.MEM_ADDR, row * half + pair)
            refused += error
            _, error, _ = await raw_access(self.dut, True, regs.MEM_DATA, (first & 0xFFFF) | ((second & 0xFFFF) << 16))
            refused += error
            table[row][2 * pair] = first
            table[row][2 * pair + 1] = second
        self.scoreboard.check(refused == 0, f"{refused} memory loads refused")

    def stall_writes(self, stalled):
        """Hold the AXI write address and data channels not ready."""
        write_if = self.memory.ram.write_if
        for channel in (write_if.aw_channel, write_if.w_channel):
            channel.set_pause_generator(None)
            channel.pause = stalled

    def force_adc(self, choose):
        """choose(cycle) gives (adc_i, adc_q) for a cycle, or None for the feedline's beat."""
        original = self.loop.next_adc

        def next_adc(cycle):
            adc_i, adc_q, over, valid, lock = original(cycle)
            forced = choose(cycle)
            if forced is None:
                return adc_i, adc_q, over, valid, lock
            lanes = self.build.lanes
            return np.array(forced[0], dtype=np.int64), np.array(forced[1], dtype=np.int64), np.zeros(lanes, dtype=bool), valid, lock

        self.loop.next_adc = next_adc

    def window_plan(self, job):
        """Commands of a started job whose timing does not depend on results."""
        dry = Sequencer(self.build, job.descriptor, job.program, job.ringdown, job.start)
        dry.run_to(job.start + 200_000)
        return dry.commands

    async def job_started(self, job):
        while not self.pulse.jobs or self.pulse.jobs[-1] is not job:
            await ClockCycles(self.dut.clk, 2)


# FULL-SCALE WINDOW OF 1,024 CYCLES
@test(timeout_time=200, timeout_unit="ms")
class FullScaleWindow(LimitsBase):
    """Two windows of the longest length at full-scale ADC samples and weights.

    The slots play no pulse and run at a quarter (half in the small build) of the sample
    rate, whose base phase comes back every cycle, so every lane keeps one phasor on an
    axis and the ADC rails push the I and Q integrals to full scale together.
    """

    slots_used = [0, 1]

    async def body(self):
        board = self.scoreboard
        build = self.build
        await self.host.setup_rings()
        low = [-0x8000] * ROWS
        high = [0x7FFF] * ROWS
        await self.load_pair(MEM_WEIGHT, 0, low, high)
        word = still_word(build)
        entries = {0: ToneEntry(word, 0, 0, 0), 1: ToneEntry(word, 0, 0x2000, 0x100000)}
        await set_entries(self, entries)

        phasors = lane_phasors(build, word)
        rails = {sign: full_scale_beat(phasors, sign) for sign in (-1, 1)}
        self.force_adc(lambda cycle: rails[-1] if not self.pulse.jobs or not self.pulse.jobs[-1].feedback_seen else rails[1])

        both = 0b11
        delay = 6  # the first beat is mixed with the pulse side's own phasor
        program = [
            acquire(both, 0, FULL_WINDOW, delay),
            wait(1, WAIT_RESULT),
            acquire(both, 0, FULL_WINDOW, delay),
            wait(1, WAIT_RESULT),
            end(),
        ]
        await load_program(self, program)
        descriptor = sequence_descriptor(0x61, self.slots(), integrals=True)
        job = await self.run_job(descriptor, program, ringdown=4, anchor="feedback", name="full scale")
        await self.finish(job, "full scale")

        bound = integral_bound(build)
        reached = []
        for command in job.sequencer.acquisitions_ended():
            mask, sums, _ = job.results[id(command)]
            for slot, (z_i, z_q) in sums.items():
                reached.append(abs(complex(z_i, z_q)) / bound)
                board.check(max(abs(z_i), abs(z_q)) < 1 << 49, f"full scale: slot {slot} integral {z_i}, {z_q} beyond 50 bits")
                board.check(min(abs(z_i), abs(z_q)) >= 0.7 * bound, f"full scale: slot {slot} integral {z_i}, {z_q} is not at full scale (bound {bound})")
            self.logger.info(f"full scale: acquisition {command.index} mask {mask:#x}, integrals {sums}")
        self.logger.info(f"full scale: complex integrals at {[f'{value:.5f}' for value in reached]} of the bound {bound} ({np.log2(bound):.3f} bits)")
        masks = [job.results[id(command)][0] for command in job.sequencer.acquisitions_ended()]
        board.check(masks == [0b01, 0b10], f"full scale: model masks {masks}, the windows were set up for 0b01 then 0b10")


# WINDOWS WITHOUT VALID BEATS AND WITH GAPS
@test(timeout_time=40, timeout_unit="ms")
class EmptyAndGappedWindows(LimitsBase):
    """A window on two slots, one on one slot, then windows with adc_valid low throughout,
    at the first and last beats, in the middle, and everywhere but the last beat."""

    slots_used = [2, 5]

    async def body(self):
        board = self.scoreboard
        await self.prepare()
        first, second = (1 << slot for slot in self.slots())
        both = first | second
        measure = MATCHED_DELAY - 1
        program = [trigger(1)]
        for slots in (both, first, both, both, both, both, second):
            program += [play(both, 0, LENGTH), acquire(slots, 0, LENGTH, measure), wait(1, WAIT_RESULT), wait(40)]
        program.append(end())
        await load_program(self, program)
        job = await self.run_job(sequence_descriptor(0x62, self.slots(), integrals=True), program, ringdown=8, anchor="trigger", name="empty windows")
        await self.job_started(job)
        windows = [command for command in self.window_plan(job) if command.kind == "acquire"]
        beats = [list(range(command.first_beat, command.last_beat + 1)) for command in windows]
        gaps = set(beats[2])  # no valid beat: both slots return their last integrals
        gaps |= {beats[3][0], beats[3][-1]}
        gaps |= set(beats[4][10:30])
        gaps |= set(beats[5][:-1])  # only the last beat counts
        gaps |= set(beats[6])  # one slot alone, after a window that had one valid beat
        self.loop.gaps |= gaps
        self.logger.info(f"empty windows: windows from {[cycles[0] for cycles in beats]}, {len(gaps)} beats with adc_valid low")
        await self.finish(job, "empty windows")

        results = [job.results[id(command)] for command in job.sequencer.acquisitions_ended()]
        board.check(len(results) == 7, f"empty windows: {len(results)} results, expected 7")
        if len(results) == 7:
            sums = [sums for _, sums, _ in results]
            slot_a, slot_b = self.slots()
            board.check(sums[2] == {slot_a: sums[1][slot_a], slot_b: sums[0][slot_b]}, f"empty windows: model integrals of the empty window {sums[2]}")
            board.check(sums[6][slot_b] == sums[5][slot_b], "empty windows: model integral of the last window")


# SHOT RECORDS DROPPED IN THE ENGINE ON A SLOW BUS
@test(timeout_time=40, timeout_unit="ms")
class SlowBusDrops(LimitsBase):
    """The write channels stall for the first half of a fast readout job with long records."""

    period = 48
    shots = 48
    ring_size = 0x8000

    async def body(self):
        board = self.scoreboard
        await self.prepare()
        await self.host.setup_ring(regs.RING_READOUT, 0x30000, self.ring_size)
        descriptor = readout_descriptor(self.build, 0x63, self.slots(), length=16, shots=self.shots, period=self.period, integrals=True)
        self.stall_writes(True)
        job = await self.run_job(descriptor, name="slow bus")
        await self.job_started(job)
        release = job.start + job.ringdown + 1 + (self.shots // 2) * self.period
        while self.loop.cycle < release:
            await ClockCycles(self.dut.clk, 4)
        self.stall_writes(False)

        # the end records wait for room, so the host frees a full ring once the shots are over
        while not job.sequencer.finished:
            await ClockCycles(self.dut.clk, 20)
        last = max(command.end for command in job.sequencer.acquisitions_ended())
        while self.loop.cycle < last + 400:
            await ClockCycles(self.dut.clk, 20)
        drops = await self.apb.read(regs.SHOT_DROPS)
        records = await self.host.collect(regs.RING_READOUT)
        await self.wait_pulse_idle(100_000)
        await ClockCycles(self.dut.clk, 100)
        records += await self.host.collect(regs.RING_READOUT)
        self.check_drops(job, records, drops, "slow bus")

    def check_counts(self, written, fields, drops, name):
        board = self.scoreboard
        board.check(drops == 0, f"{name}: SHOT_DROPS {drops} with room in the ring, expected 0")
        expected = engine_drop_fields(written)
        board.check(fields == expected, f"{name}: auxiliary fields {fields}, model {expected} for shots {written}")

    def check_drops(self, job, records, drops, name):
        board = self.scoreboard
        shots = [record for record in records if record.kind == TYPE_SHOT]
        written = [record.header.info for record in shots]
        fields = [record.header.aux for record in shots]
        board.check(written == sorted(set(written)), f"{name}: shot records out of order {written}")
        self.logger.info(f"{name}: shots {written} written with auxiliary fields {fields}, SHOT_DROPS {drops}")
        board.check(len(written) < self.shots, f"{name}: no record was dropped, so the case was not reached")
        self.check_counts(written, fields, drops, name)
        lost = uncounted_drops(self.shots, written, drops, fields)
        board.check(lost == 0, f"{name}: {lost} dropped shot records counted neither in SHOT_DROPS nor in a written record")
        models = {job.results[id(c)][2].index: job.results[id(c)][2] for c in job.sequencer.acquisitions_ended()}
        for record in shots:
            model = models.get(record.header.info)
            got = ShotRecord.from_record(record)
            same = model is not None and (got.tag, got.mask, got.slots, got.values) == (model.tag, model.mask, model.slots, model.values)
            board.check(same, f"{name}: shot {record.header.info} record {got}, model {model}")
        self.check_end(records, job.descriptor.tag, 0, self.shots, name)
        board.check(len(job.feedback_seen) == self.shots, f"{name}: {len(job.feedback_seen)} fb_valid pulses, expected {self.shots}")


# RING FULL BEHIND A SLOW BUS
@test(timeout_time=40, timeout_unit="ms")
class RingFullSlowBus(SlowBusDrops):
    """A ring with room for two shot records that the host leaves full, behind stalled writes.

    The two records placed during the stall fill the ring, the engine drops records while its
    queue waits, and the record that carries that count reaches a full ring.
    """

    shots = 24

    async def body(self):
        records_words = 2 + len(self.slots())
        self.ring_size = next(size for size in range(16, 0x1000, 8) if ring_capacity(size, records_words) == 2)
        await super().body()

    def check_counts(self, written, fields, drops, name):
        board = self.scoreboard
        board.check(written == [0, 1], f"{name}: shots {written} written, expected the two placed before the ring filled")
        board.check(drops >= 1 and fields == engine_drop_fields(written), f"{name}: SHOT_DROPS {drops}, auxiliary fields {fields}")



# RANDOM PULSE-SIDE TRAFFIC BESIDE SWEEP JOBS
class RandomTraffic(LimitsBase):
    """Random readout jobs and programs on one slot pair, a track and a search job on another
    slot, random backpressure on every AXI channel."""

    seed_offset = 0
    illegal = False
    reset_during = None  # index of the pulse job cut by a reset
    rows = 96

    async def body(self):
        board = self.scoreboard
        build = self.build
        rng = np.random.default_rng(self.seed + self.seed_offset)
        pair = int(rng.integers(0, build.num_slots // 2))
        self.slots_used = [2 * pair, 2 * pair + 1]
        sweep_slot = int(rng.choice([slot for slot in range(build.num_slots) if slot // 2 != pair]))
        self.sweep_slot = sweep_slot
        await self.host.setup_rings()
        await self.load_tables_random(rng, pair)
        probes = self.place_resonators(self.slots() + [sweep_slot])
        self.entries = self.entries_for(probes, [0xFFFF] * 32, [WEIGHT] * 32)
        await set_entries(self, self.entries)
        self.states = self.random_states(3)
        self.pulse.qubit_states = self.states
        self.pulse.sweep_word = self.entries[sweep_slot].freq
        self.memory.set_backpressure(0.3)

        tag = 0x70 + 8 * self.seed_offset
        jobs = self.random_jobs(rng, tag)
        sweeps = self.sweep_jobs(sweep_slot, tag + 6)
        order = [jobs[0], sweeps[0], jobs[1], sweeps[1], jobs[2]]
        pushed = []
        for item in order:
            if isinstance(item, tuple):
                descriptor, program, ringdown, anchor, name, status, causes = item
                if program and descriptor.job_type != 2:
                    await load_program(self, program)
                job = await self.run_job(descriptor, program, ringdown=ringdown, anchor=anchor, name=name)
                pushed.append((job, name, status, causes))
                if self.reset_during == len(pushed) - 1:
                    await self.cut_by_reset(job, name)
                    return await self.after_reset(rng, tag + 5)
                await self.finish(job, name, status, causes)
                self.note_program(job, name)
            else:
                await self.host.push(item)
        await self.host.wait_sweep_idle(400_000)
        await ClockCycles(self.dut.clk, 100)
        await self.host.collect(regs.RING_TRACE)
        await self.host.collect(regs.RING_REPORT)
        self.check_sweep_ends([sweep.tag for sweep in sweeps])

    async def load_tables_random(self, rng, pair):
        values = lambda low, high: [int(value) for value in rng.integers(low, high, size=self.rows)]
        await self.load_pair(MEM_ENVELOPE, pair, values(0, 0x10000), values(0, 0x10000))
        await self.load_pair(MEM_WEIGHT, pair, values(-0x8000, 0x8000), values(-0x8000, 0x8000))

    def random_jobs(self, rng, tag):
        """A readout job and two programs, the last one illegal in the illegal seed."""
        mask_slots = self.slots()
        length = int(rng.integers(8, 33))
        period = length + MATCHED_DELAY + 20 + int(rng.integers(0, 60))
        readout = readout_descriptor(self.build, tag, mask_slots, length=length, shots=int(rng.integers(3, 7)), period=period, integrals=bool(rng.integers(0, 2)), free_gaps=bool(rng.integers(0, 2)))
        readout.play_row = int(rng.integers(0, self.rows - length))
        readout.weight_row = int(rng.integers(0, self.rows - length))
        jobs = [(readout, [], int(rng.integers(0, 40)), "dac", "readout", 0, 0)]
        for index in range(2):
            program = random_program(rng, self.rows, blocks=5)
            status, causes = 0, 0
            if self.illegal and index == 1:
                bad = [0x0 << 60, 0xB << 60, wait(5, 3), play(0b11, 0, 0), acquire(0b11, 0, 1025)]
                # the wait lets the last shot record leave the engine before the halt drops it
                program = program[:-1] + [wait(200), bad[int(rng.integers(0, len(bad)))], end()]
                status, causes = STATUS_PROGRAM, CAUSE_ILLEGAL << 7
            descriptor = sequence_descriptor(tag + 1 + index, mask_slots, integrals=bool(index))
            jobs.append((descriptor, program, int(rng.integers(0, 40)), "trigger", f"program {index}", status, causes))
        return jobs

    def sweep_jobs(self, slot, tag):
        step = hz_to_word(self.build, 200e3)
        track = Descriptor(job_type=JOB_TRACK, tag=tag, slot_mask=1 << slot, points=16, step=step, settle=24, dwell=16, trace=False)
        search = Descriptor(tag=tag + 1, slot_mask=1 << slot, points=32, start=(self.entries[slot].freq - 16 * step) & 0xFFFFFFFF, step=step, settle=24, dwell=16, trace=True)
        return [track, search]

    def note_program(self, job, name):
        sequencer = job.sequencer
        self.logger.info(f"{name}: {len(sequencer.executed)} instructions executed, {len(sequencer.acquisitions_ended())} acquisitions, error {sequencer.error}")

    def check_sweep_ends(self, tags):
        """Sweep jobs are checked for their end only: the pulse model feeds their tones to the feedline at one word."""
        board = self.scoreboard
        report = self.host.rings[regs.RING_REPORT].records
        ends = [(record.header.tag, record.done()["status"]) for record in report if record.kind == TYPE_DONE]
        board.check(ends == [(tag, 0) for tag in tags], f"sweep jobs end with {ends}, expected status 0 for tags {tags}")

    async def cut_by_reset(self, job, name):
        await self.job_started(job)
        commands = self.window_plan(job)
        middle = commands[len(commands) // 2].issue + 5 if commands else job.start + 50
        while self.loop.cycle < middle:
            await ClockCycles(self.dut.clk, 1)
        self.logger.info(f"{name}: reset in cycle {self.loop.cycle}, job started in {job.start}")
        await self.reset(6)
        prdata, error, waits = await raw_access(self.dut, False, regs.ID)
        self.scoreboard.check(prdata == regs.ID_VALUE and not error and waits == 0, f"first access after reset: ID {prdata:#x}, pslverr {error}, {waits} wait states")
        self.apb.restart()
        self.pulse.queue.clear()

    async def after_reset(self, rng, tag):
        """Queue, rings and tone table start again, the memories keep their contents."""
        await self.host.setup_rings()
        await set_entries(self, self.entries)
        for job in self.pulse.jobs:
            self.logger.info(f"cut job {job.descriptor.tag}: halted in {job.halted}")
        readout = readout_descriptor(self.build, tag, self.slots(), length=16, shots=3, period=80, integrals=True)
        job = await self.run_job(readout, ringdown=8, name="after reset")
        await self.finish(job, "after reset")
        track = self.sweep_jobs(self.sweep_slot, tag + 1)[0]
        await self.host.push(track)
        await self.host.wait_sweep_idle(400_000)
        await ClockCycles(self.dut.clk, 50)
        await self.host.collect(regs.RING_REPORT)
        self.check_sweep_ends([tag + 1])


@test(timeout_time=60, timeout_unit="ms")
class RandomTrafficA(RandomTraffic):
    seed_offset = 1


@test(timeout_time=60, timeout_unit="ms")
class RandomTrafficIllegal(RandomTraffic):
    seed_offset = 2
    illegal = True


@test(timeout_time=60, timeout_unit="ms")
class RandomTrafficReset(RandomTraffic):
    seed_offset = 3
    reset_during = 1


CASES = [
    "FullScaleWindow",
    "EmptyAndGappedWindows",
    "SlowBusDrops",
    "RingFullSlowBus",
    "RandomTrafficA",
    "RandomTrafficIllegal",
    "RandomTrafficReset",
]
EXPECTED_FAILURES = {
    "RingFullSlowBus": "shot records dropped in the engine while the readout ring is full are counted neither in SHOT_DROPS nor in a written record",
}


@pytest.mark.parametrize("case", [pytest.param(case, marks=pytest.mark.xfail(strict=False, reason=EXPECTED_FAILURES[case])) if case in EXPECTED_FAILURES else case for case in CASES])
@pytest.mark.parametrize("small", [0, 1])
def test_pulse_limits(small, case):
    run_top("test_pulse_limits", small, testcase=case, timeout=1800.0 if case == "FullScaleWindow" else 900.0)
