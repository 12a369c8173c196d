import dataclasses
import math

import numpy as np
import pytest
import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env.apb import raw_access
from env.env import LurioTest
from env.research import stage_entries
from env.scenario import drain_until_idle
from env.tracking import track_windows, write_track_config
from env.windows import JobPlan
from env.pulse import load_program, set_entries
from model import registers as regs
from model.descriptor import JOB_TRACK, Descriptor
from model.records import TYPE_DONE
from model.pulse_limits import ZeroForEmptyWindow, engine_drop_fields, full_scale_beat, integral_bound, lane_phasors, still_word, uncounted_drops
from model.readout import CAUSE_ILLEGAL, MEM_ENVELOPE, MEM_WEIGHT, STATUS_PROGRAM, ring_capacity, ROWS, TYPE_SHOT, WAIT_RESULT, ShotRecord, ToneEntry, acquire, end, play, trigger, wait
from model.nco import to_signed
from model.sequencer import Sequencer
from model.track import TYPE_TRACK
from tests.top.pulse_common import MATCHED_DELAY, hz_to_word, readout_descriptor, sequence_descriptor
from tests.top.search_common import AMPLITUDE, START_HZ, STEP_HZ, prepare, quiet_feedline, resonator_at
from tests.top.test_tracking import track_descriptor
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
        pulse = self.pulse
        quiet_after_program_error(pulse)
        pulse.last_integral = ZeroForEmptyWindow()
        reset = pulse.reset

        def reset_tracker():
            reset()
            pulse.last_integral = ZeroForEmptyWindow()

        pulse.reset = reset_tracker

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
    at the first and last beats, in the middle, and everywhere but the last beat, and one
    slot alone with no valid beat after a window whose only valid beat was its last."""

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
        gaps = set(beats[2])  # no valid beat: zero on both slots, whatever came before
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
            board.check(sums[2] == {slot_a: (0, 0), slot_b: (0, 0)} and sums[1][slot_a] != (0, 0), f"empty windows: model integrals of the empty window {sums[2]}")
            board.check(sums[6] == {slot_b: (0, 0)} and sums[5][slot_b] != (0, 0), f"empty windows: model integrals of the last window {sums[6]}")


# SHOT RECORDS DROPPED IN THE ENGINE ON A SLOW BUS
@test(timeout_time=40, timeout_unit="ms")
class SlowBusDrops(LimitsBase):
    """The write channels stall for the first half of a fast readout job with long records."""

    period = 48
    shots = 48
    ring_size = 0x8000
    stall = True

    async def body(self):
        board = self.scoreboard
        await self.prepare()
        await self.host.setup_ring(regs.RING_READOUT, 0x30000, self.ring_size)
        descriptor = readout_descriptor(self.build, 0x63, self.slots(), length=16, shots=self.shots, period=self.period, integrals=True)
        self.stall_writes(self.stall)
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
        lost = uncounted_drops(self.shots, written, drops)
        board.check(lost == 0, f"{name}: SHOT_DROPS {drops} with {len(written)} of {self.shots} shot records written, so {lost} drops were not counted")
        models = {job.results[id(c)][2].index: job.results[id(c)][2] for c in job.sequencer.acquisitions_ended()}
        for record in shots:
            model = models.get(record.header.info)
            got = ShotRecord.from_record(record)
            same = model is not None and (got.tag, got.mask, got.slots, got.values) == (model.tag, model.mask, model.slots, model.values)
            board.check(same, f"{name}: shot {record.header.info} record {got}, model {model}")
        self.check_end(records, job.descriptor.tag, 0, self.shots, name)
        board.check(len(job.feedback_seen) == self.shots, f"{name}: {len(job.feedback_seen)} fb_valid pulses, expected {self.shots}")


# RING FULL ON A FAST BUS
@test(timeout_time=40, timeout_unit="ms")
class RingFullFastBus(SlowBusDrops):
    """A ring of the minimum size that the host leaves full, and no stall."""

    shots = 16
    stall = False

    async def body(self):
        # the smallest ring the register file takes
        self.record_words = 2 + len(self.slots())
        self.ring_size = regs.ring_min_size(regs.RING_READOUT, self.build.num_slots)
        await super().body()

    def check_counts(self, written, fields, drops, name):
        kept = ring_capacity(self.ring_size, self.record_words)
        self.scoreboard.check(written == list(range(kept)), f"{name}: shots {written} written, model {list(range(kept))}")
        self.scoreboard.check(drops == self.shots - kept, f"{name}: SHOT_DROPS {drops}, model {self.shots - kept}")
        self.scoreboard.check(fields == [0] * kept, f"{name}: auxiliary fields {fields}, model all 0")


# RING FULL BEHIND A SLOW BUS
@test(timeout_time=40, timeout_unit="ms")
class RingFullSlowBus(SlowBusDrops):
    """A ring of the minimum size that the host leaves full, behind stalled writes.

    The records placed during the stall fill the ring, the engine drops records while its
    queue waits, and the record that carries that count reaches a full ring, so only
    SHOT_DROPS keeps the engine's drops.
    """

    shots = 24

    async def body(self):
        self.record_words = 2 + len(self.slots())
        self.ring_size = regs.ring_min_size(regs.RING_READOUT, self.build.num_slots)
        await super().body()

    def check_counts(self, written, fields, drops, name):
        board = self.scoreboard
        kept = ring_capacity(self.ring_size, self.record_words)
        board.check(written == list(range(kept)), f"{name}: shots {written} written, expected the {kept} placed before the ring filled")
        board.check(fields == engine_drop_fields(written), f"{name}: auxiliary fields {fields}, model {engine_drop_fields(written)}")



# RANDOM PULSE-SIDE TRAFFIC BESIDE SWEEP JOBS
class RandomTraffic(LimitsBase):
    """Random readout jobs and programs on one slot pair, a track and a search job on another
    slot, random backpressure on every AXI channel."""

    seed_offset = 0
    illegal = False
    reset_during = None  # index of the pulse job cut by a reset
    sweep_first = True  # the readout job runs beside the track job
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
        if self.sweep_first:
            order = [sweeps[0], jobs[0], jobs[1], sweeps[1], jobs[2]]
        else:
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
        for job, name, _, _ in pushed:
            last = job.sequencer.normal_end() or job.sequencer.cycle
            beside = [cycle for cycle in self.pulse.sweep_beats if job.start <= cycle <= last]
            self.logger.info(f"{name}: {len(beside)} sweep beats between its start in {job.start} and its end in {last}")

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
    sweep_first = False  # the order in which the quiet-start assertion failed


@test(timeout_time=60, timeout_unit="ms")
class RandomTrafficReset(RandomTraffic):
    seed_offset = 3
    reset_during = 1



# HOST COMMIT IN THE CYCLE OF A RETUNE COMMIT
async def timed_access(test, write, address, data=0):
    """One APB access driven by hand from the current cycle. Returns its access cycle and read data."""
    cycle = {}

    async def watch():
        await RisingEdge(test.dut.clk)
        await ReadOnly()
        cycle["access"] = test.loop.cycle

    watcher = cocotb.start_soon(watch())
    prdata, error, _ = await raw_access(test.dut, write, address, data)
    await watcher
    test.scoreboard.check(not error, f"access to {address:#x} refused")
    return cycle["access"], prdata


@dataclasses.dataclass
class CommitRun:
    push: int  # access cycle of the PUSH write, cycles after reset
    host: int = None  # access cycle of the host commit, cycles after the push
    next_read: int = None  # active frequency in the cycle after the host commit
    changed: int = None  # first read (setup cycle after the push) that saw the retune
    final: tuple = None  # active entry after the job
    track: tuple = None  # (outcome, new frequency, angle) of the TRACK record


@test(timeout_time=150, timeout_unit="ms")
class CommitMeetsRetune(LurioTest):
    """A host commit of the slot a track job retunes, aimed at the cycle of the retune's commit.

    No port shows that cycle ahead of time and the model gives decisions, not cycles, so a
    first run from reset polls the active entry to find it within two cycles. Three more runs,
    each from reset with the same stimulus, commit from the host one cycle apart around it
    and read the active entry in the next cycle, which pins the retune's commit exactly.
    """

    slot = 3
    drift_steps = 5.3

    async def body(self):
        board = self.scoreboard
        probe = await self.run_once(None)
        board.check(probe.changed is not None, "probe: the retune never became active")
        if probe.changed is None:
            return
        runs = [await self.run_once(probe.changed + offset) for offset in (-3, -2, -1)]
        pushes = {run.push for run in [probe] + runs}
        board.check(len(pushes) == 1, f"PUSH access cycles after reset differ between runs: {pushes}")
        tracks = {run.track for run in [probe] + runs}
        board.check(len(tracks) == 1 and next(iter(tracks))[0] == 1, f"TRACK records (outcome, frequency, angle) {tracks}, expected one retune in every run")
        retune = probe.final
        old = self.entry[0]
        board.check(retune[0] == probe.track[1] and retune[2] == probe.track[2] and retune[1] == self.entry[1] and retune[3] == self.entry[3], f"probe: active entry {retune} after the retune, TRACK record {probe.track}")

        # the retune's commit is the last host cycle whose next cycle still showed the old entry
        before = [run.host for run in runs if run.next_read == old]
        after = [run.host for run in runs if run.next_read == retune[0]]
        board.check(before and after and max(before) + 1 == min(after), f"reads after the host commits do not pin the retune: old entry after {before}, retune after {after}")
        if not (before and after):
            return
        commit = max(before)
        host = self.host_entry
        for run in runs:
            expected = retune if run.host < commit else host
            label = "before" if run.host < commit else "in" if run.host == commit else "after"
            self.logger.info(f"host commit {run.host} cycles after the push, {label} the retune's commit in {commit}: active entry {run.final}")
            board.check(run.final == expected, f"host commit {label} the retune's commit (cycle {run.host} of {commit}): active entry {run.final}, expected {expected}")
        board.check(commit in [run.host for run in runs], f"no host commit fell in the retune's commit cycle {commit}")

    async def run_once(self, host_at):
        build = self.build
        slot = self.slot
        await self.reset(6)
        self.apb.restart()
        quiet_feedline(self, noise=0.0)
        await self.host.setup_rings()
        step_word = hz_to_word(build, STEP_HZ)
        descriptor = track_descriptor(build, 0x58, 1 << slot)
        await prepare(self, descriptor)
        await write_track_config(self, 2 * step_word, 12 * step_word)
        centre = START_HZ
        self.feedline.resonators = [resonator_at(0, start_hz=centre)]
        self.entry = (hz_to_word(build, centre - self.drift_steps * STEP_HZ), AMPLITUDE, 0x3456, 2500)
        self.host_entry = ((self.entry[0] + 0x01234567) & 0xFFFFFFFF, 1234, 0x0ABC, -777)
        await stage_entries(self, {slot: self.entry})
        active = {other: (0, 0, 0, 0) for other in range(build.num_slots)}
        active[slot] = self.entry
        self.loop.tracker.plan = JobPlan(descriptor, build, {slot: AMPLITUDE}, track_windows(descriptor, build, active), search=False)

        # the host's entry waits in staging for its commit
        base = regs.TONE_STAGE + 0x10 * slot
        for index, value in enumerate(self.host_entry):
            await self.apb.write(base + 4 * index, value & 0xFFFFFFFF)
        for index, word in enumerate(descriptor.words()):
            await self.apb.write(regs.DESC + 4 * index, word)
        await self.apb.quiet()
        push, _ = await timed_access(self, True, regs.PUSH, 1)
        run = CommitRun(push=push - self.reset_end)
        active_freq = regs.TONE_ACTIVE + 0x10 * slot
        if host_at is None:
            while self.loop.cycle < push + 40_000:
                access, freq = await timed_access(self, False, active_freq)
                if freq != self.entry[0]:
                    run.changed = access - 1 - push
                    break
        else:
            # an access starts a fixed number of cycles after the call, measured on a read
            called = self.loop.cycle
            access, _ = await timed_access(self, False, regs.ID)
            lead = access - called
            target = push + host_at
            while self.loop.cycle < target - lead:
                await ClockCycles(self.dut.clk, 1)
            access, _ = await timed_access(self, True, regs.TONE_COMMIT, 1 << slot)
            run.host = access - push
            access, run.next_read = await timed_access(self, False, active_freq)
            self.scoreboard.check(run.host == host_at and access - 1 == target + 1, f"host commit aimed at {host_at} fell in {run.host}, read in {access - 1 - push}")
        _, report = await drain_until_idle(self, 60_000)
        values = [await self.apb.read(active_freq + 4 * index) for index in range(4)]
        run.final = (values[0], values[1] & 0xFFFF, values[2] & 0xFFFF, to_signed(values[3], 32))
        tracks = [record for record in report if record.kind == TYPE_TRACK]
        if self.scoreboard.check(len(tracks) == 1, f"{len(tracks)} TRACK records"):
            record = tracks[0]
            run.track = ((record.header.info) & 3, record.body[0] >> 32, (record.body[1] >> 48) & 0xFFFF)
        self.logger.info(f"run with host commit {host_at}: {run}")
        return run

    async def reset(self, cycles=None):
        await super().reset(cycles)
        self.reset_end = self.loop.cycle


CASES = [
    "FullScaleWindow",
    "EmptyAndGappedWindows",
    "SlowBusDrops",
    "RingFullFastBus",
    "RingFullSlowBus",
    "RandomTrafficA",
    "RandomTrafficIllegal",
    "RandomTrafficReset",
    "CommitMeetsRetune",
]
# (case, small build) -> reason
EXPECTED_FAILURES = {}


def params():
    for small in (0, 1):
        for case in CASES:
            reason = EXPECTED_FAILURES.get((case, small))
            marks = [pytest.mark.xfail(strict=False, reason=reason)] if reason else []
            yield pytest.param(small, case, marks=marks, id=f"{small}-{case}")


@pytest.mark.parametrize("small, case", list(params()))
def test_pulse_limits(small, case):
    run_top("test_pulse_limits", small, testcase=case, timeout=1800.0 if case == "FullScaleWindow" else 900.0)
