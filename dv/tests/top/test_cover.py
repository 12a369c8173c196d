import itertools

import numpy as np
import pytest
from cocotb.triggers import ClockCycles
from pyuvm import test

from env import coverage
from env.env import LurioTest
from env.plan import SearchPlan
from env.scenario import check_counters, drain_until_idle, run_search
from env.sweep_check import D_TONE, SweepModel, check_job_end, compare_raw, expected_trace, normalized_values, split_report
from model import registers as regs
from model.descriptor import JOB_SEQUENCE, JOB_TRACK, Descriptor
from model.point import FLAG_ADC_OVER, FLAG_DAC_CLIP, FLAG_FLAGGED
from model.readout import MEM_PROGRAM, PulseDescriptor, acquire, end, program_words
from model.records import (
    CAUSE_AXI,
    CAUSE_DESCRIPTOR,
    STATUS_AXI,
    STATUS_BUS_FAULT,
    STATUS_DESCRIPTOR,
    TYPE_DONE,
    TYPE_ERROR,
    TYPE_SEGMENT,
    TYPE_TRACE,
)
from model.sweep import VERDICT_RELEASE, VERDICT_RELEASED_CLIPPED
from tests.top.search_common import REFERENCE_BASE, comb, hz_to_word, prepare, quiet_feedline, resonator_at, single_tone, through_reference
from tests.top.top_runner import run_top

SLVERR = 2
DECERR = 3


# CLIPPED SEGMENTS
def force_overrange(test, descriptor, steps):
    """ADC overrange in the middle of a step's dwell, at the levels given per step."""
    build = test.build
    middle = descriptor.settle_cycles(build) - D_TONE + descriptor.dwell_cycles(build) // 2
    forced = []

    def force(event):
        if isinstance(event.label, tuple) and event.label[1] in steps.get(event.label[0], ()):
            test.loop.forced_over[event.cycle + middle] = 1
            forced.append(event.label)

    test.loop.tracker.listeners.append(force)
    return forced


@test(timeout_time=20, timeout_unit="ms")
class OverrangeRetries(LurioTest):
    """Overrange at 0 and -6 dB in segment 1, and at every level in segment 2.

    Segment 1 is released at -12 dB after two retries. Segment 2 is released
    clipped at -18 dB, with adc_over on the forced step.
    """

    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(50.3)]
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 0x30, points=64)
        forced = force_overrange(self, descriptor, {20: (0, 1), 40: (0, 1, 2, 3)})
        config = await prepare(self, descriptor)
        result = await run_search(self, descriptor, config, "overrange retries")
        board.check(sorted(forced) == [(20, 0), (20, 1), (40, 0), (40, 1), (40, 2), (40, 3)], f"overrange forced at {forced}")
        words = {record.header.info: record.segment() for record in result.report if record.kind == TYPE_SEGMENT}
        expected = {
            0: (VERDICT_RELEASE, 0, 0),
            1: (VERDICT_RELEASE, 2, 2),
            2: (VERDICT_RELEASED_CLIPPED, 3, 3),
            3: (VERDICT_RELEASE, 0, 0),
        }
        for index, (verdict, retries, attenuation) in expected.items():
            word = words.get(index)
            board.check(
                word is not None and (word["verdict"], word["clip_retries"], word["attenuation"]) == (verdict, retries, attenuation),
                f"segment {index} record {word}, expected verdict {verdict}, {retries} clip retries, attenuation {attenuation}",
            )
        over = sorted(step for step, row in result.rows.items() if any(point.flags & FLAG_ADC_OVER for point in row))
        board.check(over == [40], f"released points with adc_over at steps {over}, expected step 40 only")
        flagged = sorted(step for step, row in result.rows.items() if all(point.flags & FLAG_FLAGGED for point in row))
        board.check(flagged == list(range(32, 48)), f"flagged steps {flagged}, expected segment 2")


async def run_known_amplitude(test, descriptor, config, amplitude, name):
    """A search checked as run_search does, with the amplitude given to the tone tracker.

    Saturated DAC beats leave the amplitude open to a fit, so the tracker is told it.
    """
    board = test.scoreboard
    build = test.build
    test.loop.tracker.plan = SearchPlan(descriptor, build, amplitude)
    first_event = len(test.loop.tracker.events)
    await test.host.push(descriptor)
    trace, report = await drain_until_idle(test, descriptor.points * descriptor.step_cycles(build) * 8 + 40_000)
    positions = len(descriptor.slots(build))
    check_job_end(board, report, descriptor.tag, 0, descriptor.points * positions, name)

    model = SweepModel(descriptor, build, test.loop, config)
    segments = model.attempts(test.loop.tracker.events[first_event:])
    problems = []
    rows, words = expected_trace(model, segments, problems)
    for problem in problems:
        board.fail(f"{name}: {problem}")
    board.check(len(rows) == descriptor.points, f"{name}: model saw {len(rows)} released steps of {descriptor.points}")

    kinds = split_report(report)
    records = {}
    for record in kinds[TYPE_SEGMENT]:
        coverage.sample_segment(record.body[0])
        records[record.header.info] = record.segment()
        board.check(record.body[0] == words.get(record.header.info), f"{name}: segment {record.header.info} word {record.body[0]:#x}, model {words.get(record.header.info)}")
    board.check(sorted(records) == list(range(len(descriptor.segments()))), f"{name}: segment records {sorted(records)}")
    compare_raw(board, rows, [record for record in trace if record.kind == TYPE_TRACE], name)
    if kinds[TYPE_ERROR]:
        check_counters(board, kinds[TYPE_ERROR][-1].error(), rows, normalized_values(rows, descriptor, config, {}), segments, name)
    return rows, records


@test(timeout_time=20, timeout_unit="ms")
class DacClipEveryLevel(LurioTest):
    """Ten comb tones at full amplitude, whose peaks clip the DAC even 18 dB down.

    Every segment clips at each attenuation on its own beats, so it is released
    clipped after three retries and its clipped steps keep dac_clip. The large
    build only, because two lanes a beat give the tone tracker too little of a
    DAC saturated this far to follow it.
    """

    amplitude = 65_535

    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        self.feedline.gain = 0.25 * np.exp(0.3j)
        await self.host.setup_rings()
        descriptor = comb(self.build, 0x31, 10)
        config = await prepare(self, descriptor, amplitude=self.amplitude)
        rows, records = await run_known_amplitude(self, descriptor, config, self.amplitude, "DAC clip at every level")
        for index, word in records.items():
            board.check(
                word["verdict"] == VERDICT_RELEASED_CLIPPED and word["clip_retries"] == 3 and word["attenuation"] == 3,
                f"segment {index} record {word}, expected released clipped after three retries at attenuation 3",
            )
        clipped = sorted(step for step, row in rows.items() if any(point.flags & FLAG_DAC_CLIP for point in row))
        board.check(bool(clipped), "no released step with dac_clip")


# SEARCH LENGTHS, DWELLS AND REPEATS
@test(timeout_time=20, timeout_unit="ms")
class SearchOver512Points(LurioTest):
    """520 points at a dwell of 8 samples."""

    async def body(self):
        quiet_feedline(self)
        await self.host.setup_rings()
        self.feedline.resonators = [resonator_at(300.4)]
        descriptor = single_tone(self.build, 0x33, points=520, dwell=8)
        config = await prepare(self, descriptor)
        await run_search(self, descriptor, config, "520 points, dwell 8")


@test(timeout_time=20, timeout_unit="ms")
class SearchRepeats(LurioTest):
    """8 repeats of a dwell of 128 samples, then 2 and 4 repeats."""

    async def body(self):
        quiet_feedline(self)
        await self.host.setup_rings()
        self.feedline.resonators = [resonator_at(8.6)]
        descriptor = single_tone(self.build, 0x34, points=16, dwell=128, repeats_log2=3)
        config = await prepare(self, descriptor)
        await run_search(self, descriptor, config, "dwell 128, 8 repeats")

        for repeats_log2 in (1, 2):
            descriptor = single_tone(self.build, 0x34 + repeats_log2, points=16, repeats_log2=repeats_log2)
            config = await prepare(self, descriptor)
            await run_search(self, descriptor, config, f"{1 << repeats_log2} repeats")


# AXI AND REGISTER CORNERS
@test(timeout_time=40, timeout_unit="ms")
class ReferenceReadDecerr(LurioTest):
    """A reference read answered with DECERR ends the divided search with an AXI error."""

    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 0x36, points=64, divide=True, reference_base=REFERENCE_BASE)
        await through_reference(self, descriptor)
        fault = self.memory.add_fault(REFERENCE_BASE + 0x100, REFERENCE_BASE + 0x200, DECERR, writes=False)
        await prepare(self, descriptor, divide=True)
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        await self.host.push(descriptor)
        await self.host.wait_sweep_idle(descriptor.points * descriptor.step_cycles(self.build) * 4 + 20_000)
        await ClockCycles(self.dut.clk, 20)
        await self.host.collect(regs.RING_TRACE)
        records = await self.host.collect(regs.RING_REPORT)
        check_job_end(board, records, descriptor.tag, STATUS_AXI, None, "reference read DECERR")
        errors = [record.error() for record in records if record.kind == TYPE_ERROR]
        board.check(errors and errors[-1]["causes"] & CAUSE_AXI and errors[-1]["response"] == DECERR, f"error record {errors[-1:]}")
        board.check(fault.hits > 0, "the faulty reference range was never read")
        reads = [address for write, address, response in self.memory.errors if not write and response == DECERR]
        abort = await self.apb.read(regs.SWEEP_ABORT)
        board.check(
            abort & 0xF == STATUS_AXI and (abort >> 4) & 3 == DECERR and (abort >> 8) & 0xFF == descriptor.tag and (abort >> 16) & 1,
            f"SWEEP_ABORT {abort:#x}",
        )
        address = await self.apb.read(regs.SWEEP_FAIL_ADDR)
        board.check(reads and address == reads[0], f"SWEEP_FAIL_ADDR {address:#x}, first failed read {reads[:1]}")


@test(timeout_time=1, timeout_unit="ms")
class UnalignedMemoryWindow(LurioTest):
    """Accesses to the memory load window with address bits 1:0 set are unmapped."""

    async def body(self):
        board = self.scoreboard
        await self.apb.write(regs.MEM_SELECT, 1)
        await self.apb.write(regs.MEM_ADDR, 0x155)
        for offset in (1, 2, 3):
            for register in (regs.MEM_SELECT, regs.MEM_ADDR, regs.MEM_DATA):
                value = await self.apb.read(register + offset, error=True)
                board.check(value == 0, f"read of {register + offset:#x} returned {value:#x}")
                await self.apb.write(register + offset, 0xFFFFFFFF, error=True)
        select = await self.apb.read(regs.MEM_SELECT)
        address = await self.apb.read(regs.MEM_ADDR)
        board.check(select == 1 and address == 0x155, f"MEM_SELECT {select:#x}, MEM_ADDR {address:#x} after refused writes")


# ABNORMAL ENDS OF TRACK AND PULSE JOBS
def track_job(build, tag, points=32):
    return Descriptor(job_type=JOB_TRACK, tag=tag, slot_mask=0x1, points=points, start=0, step=hz_to_word(build, 25e3), settle=24, dwell=16, trace=True)


def sequence_job(tag):
    return PulseDescriptor(job_type=JOB_SEQUENCE, tag=tag, slot_mask=0x1)


def readout_job(tag):
    return PulseDescriptor(tag=tag, slot_mask=0x1, play_length=16, acq_length=16, period=200, shots=2)


class AbnormalEndTest(LurioTest):
    """Silent jobs, because every tone table amplitude is zero after reset."""

    async def load_program(self):
        await self.apb.write(regs.MEM_SELECT, MEM_PROGRAM)
        await self.apb.write(regs.MEM_ADDR, 0)
        for word in program_words([acquire(0x1, 0, 16), end()]):
            await self.apb.write(regs.MEM_DATA, word)

    async def push(self, job):
        for index, word in enumerate(job.words()):
            await self.apb.write(regs.DESC + 4 * index, word)
        await self.apb.write(regs.PUSH, 1)

    async def wait_idle(self, limit=60_000):
        waited = 0
        while True:
            status = await self.host.status()
            if status & 0x1F == 0 and not status & (regs.STATUS_SWEEP_ACTIVE | regs.STATUS_PULSE_ACTIVE):
                return status
            if waited >= limit:
                self.scoreboard.fail(f"jobs still running after {waited} cycles (STATUS {status:#x})")
                return status
            await ClockCycles(self.dut.clk, 64)
            waited += 64

    async def axi_error(self, job, side, ring, name):
        """The job's first record write gets SLVERR. Its end records take the same place."""
        board = self.scoreboard
        head = await self.apb.read(regs.ring_base(ring) + 8)
        first = self.host.rings[ring].base + head
        fault = self.memory.add_fault(first, first + 8, SLVERR, reads=False, once=True)
        await self.push(job)
        await self.wait_idle()
        await ClockCycles(self.dut.clk, 50)
        records = []
        for index in (regs.RING_TRACE, regs.RING_REPORT, regs.RING_READOUT):
            collected = await self.host.collect(index)
            if index == (regs.RING_REPORT if side == "sweep" else regs.RING_READOUT):
                records = collected
        self.memory.faults.remove(fault)
        board.check(fault.hits == 1, f"{name}: the faulty ring range was hit {fault.hits} times")
        ends = [record for record in records if record.kind in (TYPE_ERROR, TYPE_DONE)]
        board.check([record.kind for record in ends] == [TYPE_ERROR, TYPE_DONE], f"{name}: end records {[record.kind for record in ends]}")
        if len(ends) == 2:
            error, done = ends[0].error(), ends[1].done()
            board.check(done["status"] == STATUS_AXI and ends[1].header.tag == job.tag, f"{name}: done record {done}, tag {ends[1].header.tag}")
            board.check(error["causes"] & CAUSE_AXI, f"{name}: error record causes {error['causes']:#x}")
        await self.check_status(side, job.tag, STATUS_AXI, SLVERR, name)
        failed = [address for write, address, response in self.memory.errors if write and response == SLVERR]
        address = await self.apb.read(regs.SWEEP_FAIL_ADDR if side == "sweep" else regs.PULSE_FAIL_ADDR)
        board.check(failed and address == failed[-1] == first, f"{name}: FAIL_ADDR {address:#x}, failed writes {failed}, first record at {first:#x}")

    async def bus_fault(self, job, side, name):
        """No write response ever comes, so the job ends on the bus timeout without records."""
        board = self.scoreboard
        await self.apb.write(regs.BUS_TIMEOUT, 64)
        responses = self.memory.ram.write_if.b_channel
        responses.set_pause_generator(itertools.repeat(True))
        await self.push(job)
        status = await self.wait_idle()
        board.check(status & regs.STATUS_BUS_FAULT, f"{name}: STATUS {status:#x} lacks the bus fault")
        await self.check_status(side, job.tag, STATUS_BUS_FAULT, 0, name)
        responses.set_pause_generator(None)
        responses.pause = False
        await self.reset()
        self.apb.restart()
        await self.host.setup_rings()

    async def check_status(self, side, tag, status, response, name):
        board = self.scoreboard
        run_register, abort_register = (regs.SWEEP_RUN, regs.SWEEP_ABORT) if side == "sweep" else (regs.PULSE_RUN, regs.PULSE_ABORT)
        run = await self.apb.read(run_register)
        board.check((run >> 16) & 0xFF == tag and (run >> 24) & 0xF == status and not run & (1 << 8), f"{name}: RUN {run:#x}, expected tag {tag:#x} ended with status {status}")
        abort = await self.apb.read(abort_register)
        board.check(
            abort & 0xF == status and (abort >> 4) & 3 == response and (abort >> 8) & 0xFF == tag and (abort >> 16) & 1,
            f"{name}: ABORT {abort:#x}, expected status {status}, response {response}, tag {tag:#x}",
        )


@test(timeout_time=20, timeout_unit="ms")
class TrackAbnormalEnds(AbnormalEndTest):
    """A refused track descriptor, a trace write with SLVERR and a bus fault."""

    async def body(self):
        board = self.scoreboard
        build = self.build
        await self.host.setup_rings()

        job = track_job(build, 0x41, points=513)
        await self.push(job)
        await self.wait_idle()
        records = await self.host.collect(regs.RING_REPORT)
        check_job_end(board, records, job.tag, STATUS_DESCRIPTOR, 0, "track of 513 points")
        errors = [record.error() for record in records if record.kind == TYPE_ERROR]
        board.check(errors and errors[-1]["causes"] & CAUSE_DESCRIPTOR, f"track of 513 points: error record {errors[-1:]}")
        await self.host.collect(regs.RING_TRACE)
        trace = self.host.rings[regs.RING_TRACE].records
        board.check(not trace, f"refused track job wrote {len(trace)} trace records")

        await self.axi_error(track_job(build, 0x42), "sweep", regs.RING_TRACE, "track trace write SLVERR")
        await self.bus_fault(track_job(build, 0x43), "sweep", "track bus fault")


@test(timeout_time=20, timeout_unit="ms")
class PulseAbnormalEnds(AbnormalEndTest):
    """A shot record write with SLVERR and a bus fault, for a readout and a sequence job."""

    async def body(self):
        await self.host.setup_rings()
        await self.load_program()
        await self.axi_error(readout_job(0x51), "pulse", regs.RING_READOUT, "readout shot write SLVERR")
        await self.axi_error(sequence_job(0x52), "pulse", regs.RING_READOUT, "sequence shot write SLVERR")
        await self.bus_fault(readout_job(0x53), "pulse", "readout bus fault")
        await self.load_program()
        await self.bus_fault(sequence_job(0x54), "pulse", "sequence bus fault")


# JOB MONITOR
@test(timeout_time=20, timeout_unit="ms")
class FlushedTagReused(LurioTest):
    """A queued job is flushed behind a running one, and a job of the same tag with another
    descriptor is pushed after the flush. Then a job staged with a partial-strobe write.
    The job monitor must give each end the descriptor that ran."""

    async def body(self):
        board = self.scoreboard
        await self.host.setup_rings()

        # FLUSH BEHIND A RUNNING JOB
        running = Descriptor(tag=0x61, points=32, dwell=1024, settle=64, trace=False)
        flushed = Descriptor(tag=0x62, points=16, dwell=16, trace=False)
        reused = Descriptor(tag=0x62, points=48, dwell=64, repeats_log2=1, trace=False)
        await self.host.push(running)
        await ClockCycles(self.dut.clk, 200)
        await self.host.push(flushed)
        await ClockCycles(self.dut.clk, 200)
        await self.apb.write(regs.CMD, regs.CMD_FLUSH)
        status = await self.host.status()
        board.check(status & 0x1F == 0 and status & regs.STATUS_SWEEP_ACTIVE, f"after the flush: STATUS {status:#x}, expected an empty queue and the sweep side active")
        await self.host.push(reused)

        # PARTIAL STROBES: only byte 2 of DESC1 (points 7:0) is written
        staged = Descriptor(tag=0x63, points=32, dwell=16, trace=False)
        partial = Descriptor(tag=0x63, points=40, dwell=16, trace=False)
        for index, word in enumerate(staged.words()):
            await self.apb.write(regs.DESC + 4 * index, word)
        await self.apb.write(regs.DESC + 4, partial.words()[1] & 0x00FF0000 | 0xA500C3C3, strobe=0b0100)
        await self.apb.write(regs.PUSH, 1)

        await self.host.wait_sweep_idle(200_000)
        records = await self.host.collect(regs.RING_REPORT)
        for job in (running, reused, partial):
            check_job_end(board, [record for record in records if record.header.tag == job.tag], job.tag, 0, job.points, f"job {job.tag:#x}")
        done_tags = [record.header.tag for record in records if record.kind == TYPE_DONE]
        board.check(done_tags == [0x61, 0x62, 0x63], f"done records of jobs {[hex(tag) for tag in done_tags]}, expected 0x61, 0x62 and 0x63")

        # MONITOR SAMPLES
        fields = ("tag", "points", "dwell", "repeats_log2")
        seen = [tuple(getattr(job, name) for name in fields) for job in self.sampled]
        expected = [tuple(getattr(job, name) for name in fields) for job in (running, reused, partial)]
        board.check(seen == expected, f"monitor sampled (tag, points, dwell, repeats_log2) {seen}, expected {expected}")

    async def run_phase(self):
        # Record what the monitor samples, through the module function that it calls.
        self.sampled = []
        original = coverage.sample_sweep_job

        def record(job):
            self.sampled.append(job)
            original(job)

        coverage.sample_sweep_job = record
        try:
            await super().run_phase()
        finally:
            coverage.sample_sweep_job = original


@pytest.mark.parametrize(
    "case",
    [
        "OverrangeRetries",
        "SearchOver512Points",
        "SearchRepeats",
        "ReferenceReadDecerr",
        "UnalignedMemoryWindow",
        "TrackAbnormalEnds",
        "PulseAbnormalEnds",
        "FlushedTagReused",
    ],
)
@pytest.mark.parametrize("small", [0, 1])
def test_cover(small, case):
    run_top("test_cover", small, testcase=case)


def test_cover_large():
    run_top("test_cover", 0, testcase="DacClipEveryLevel")
