import dataclasses
import itertools

import cocotb
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env.apb import raw_access
from env.env import LurioTest
from env.job_end import WriteWatch, answered_before, collect_ring, check_no_late_writes, check_ring_order, end_fields, ring_min_size, side_run
from env.plan import SearchPlan
from env.pulse import PulseJob, load_program, timed_write
from model import registers as regs
from model.readout import CAUSE_ILLEGAL, MEM_ENVELOPE, MEM_PROGRAM, MEM_WEIGHT, STATUS_PROGRAM, TYPE_SHOT, WAIT_TRIGGER, acquire, end, play, ring_capacity, wait
from model.records import (
    CAUSE_ABORT,
    CAUSE_AXI,
    CAUSE_DESCRIPTOR,
    CAUSE_WATCHDOG,
    RingFormatError,
    STATUS_ABORT,
    STATUS_AXI,
    STATUS_DESCRIPTOR,
    STATUS_OK,
    STATUS_WATCHDOG,
    TYPE_DONE,
    TYPE_ERROR,
    TYPE_TRACE,
)
from model.pulse_limits import engine_drop_fields, uncounted_drops
from tests.top.pulse_common import MATCHED_DELAY, readout_descriptor, sequence_descriptor
from tests.top.search_common import REFERENCE_BASE, prepare, quiet_feedline, resonator_at, single_tone
from tests.top.test_pulse import LENGTH, ReadoutBase
from tests.top.test_pulse_limits import LimitsBase
from tests.top.top_runner import run_top

SLVERR = 2
DECERR = 3
PROGRAM_CAUSE_SHIFT = 7  # program error causes sit 7 bits above the first cause bit
ILLEGAL_OPCODE = 0x9


async def collect(test, ring, name, free=True):
    """New records of a ring. A broken ring walk or sequence number is a failure, not a crash."""
    try:
        return await collect_ring(test.host, ring, free)
    except RingFormatError as problem:
        test.scoreboard.fail(f"{name}: ring {ring} walk failed: {problem}")
        state = test.host.rings[ring]
        state.read = state.tail = await test.apb.read(regs.ring_base(ring) + 8)
        await test.apb.write(regs.ring_base(ring) + 12, state.tail)
        return []


class EndPathTest(LurioTest):
    """Jobs of one side run one after another through several end paths, and every ring of
    the side is read as a host does. Each job must end with its error and done records after
    all of its own records, and no record may reach memory after its job's done record."""

    pulse_side = False

    def connect_phase(self):
        super().connect_phase()
        self.watch = WriteWatch(self.dut, self.loop)
        self.tags = []
        self.records = {regs.RING_TRACE: [], regs.RING_REPORT: [], regs.RING_READOUT: []}

    async def drain(self, limit, name, poll=200, keep=()):
        """Read the side's rings until it is idle, freeing all but the rings in keep.

        A cycle limit, never the wall clock, decides a hang.
        """
        rings = (regs.RING_READOUT,) if self.pulse_side else (regs.RING_TRACE, regs.RING_REPORT)
        active_bit = regs.STATUS_PULSE_ACTIVE if self.pulse_side else regs.STATUS_SWEEP_ACTIVE
        waited = 0
        while True:
            await ClockCycles(self.dut.clk, poll)
            waited += poll
            for ring in rings:
                self.records[ring] += await collect(self, ring, name, ring not in keep)
            status = await self.host.status()
            if (status & 0x1F) == 0 and not status & active_bit:
                break
            if waited >= limit:
                self.scoreboard.fail(f"{name}: side still active {waited} cycles after the push (STATUS {status:#x})")
                return False
        await ClockCycles(self.dut.clk, 100)
        for ring in rings:
            self.records[ring] += await collect(self, ring, name, ring not in keep)
        return True

    def job_records(self, ring, tag):
        return [record for record in self.records[ring] if record.header.tag == tag]

    async def check_status(self, tag, status, cause, name, response=0, records=True):
        """End records (unless records is False) and the side's status registers."""
        board = self.scoreboard
        ring = regs.RING_READOUT if self.pulse_side else regs.RING_REPORT
        if records:
            records = self.job_records(ring, tag)
            seen_status, causes = end_fields(records)
            board.check(seen_status == status, f"{name}: job {tag:#x} ends with done status {seen_status} ({[hex(r.kind) for r in records[-3:]]}), expected {status}")
            if cause is not None and causes is not None:
                board.check(causes & cause == cause, f"{name}: error record causes {causes:#x}, expected bit {cause:#x}")
        else:
            kinds = [record.kind for record in self.job_records(ring, tag)]
            board.check(TYPE_ERROR not in kinds and TYPE_DONE not in kinds, f"{name}: end records {[hex(k) for k in kinds]} of a job that ends without them")
        active, _, last, last_status = await side_run(self.apb, self.pulse_side)
        board.check(not active and last == tag and last_status == status, f"{name}: RUN shows active {active}, last tag {last:#x} status {last_status}, expected {tag:#x} and {status}")
        if status != STATUS_OK:
            abort = await self.apb.read(regs.PULSE_ABORT if self.pulse_side else regs.SWEEP_ABORT)
            fields = (abort & 0xF, (abort >> 4) & 3, (abort >> 8) & 0xFF, (abort >> 16) & 1)
            board.check(fields == (status, response, tag, 1), f"{name}: ABORT {abort:#x} (status, response, tag, valid) {fields}, expected {(status, response, tag, 1)}")
        await self.apb.write(regs.IRQ_STATUS, 0x1F)

    def check_all(self, name, without_end=()):
        """Ring order, sequence numbers (checked by the ring walk) and late writes over the whole run."""
        board = self.scoreboard
        if self.pulse_side:
            rings = (regs.RING_READOUT,)
            check_ring_order(board, self.records[regs.RING_READOUT], self.tags, f"{name} readout ring", without_end)
        else:
            rings = (regs.RING_TRACE, regs.RING_REPORT)
            check_ring_order(board, self.records[regs.RING_REPORT], self.tags, f"{name} report ring", without_end)
            traces = [record.header.tag for record in self.records[regs.RING_TRACE]]
            order = [tag for tag, _ in itertools.groupby(traces)]
            board.check(order == [tag for tag in self.tags if tag in order], f"{name}: trace records of jobs {[hex(t) for t in order]} out of push order")
        end_ring = rings[-1]
        done_at = check_no_late_writes(board, self.watch, end_ring, self.tags, name)
        if not self.pulse_side:
            late = [(hex(b.header().tag), hex(b.address), b.done) for b in self.watch.ring_bursts(regs.RING_TRACE)
                    if b.header() is not None and b.header().kind == TYPE_TRACE and b.header().tag in done_at and (b.done is None or b.done > done_at[b.header().tag])]
            board.check(not late, f"{name}: trace records written after their job's done record: {late}")
        stuck = self.watch.in_flight()
        board.check(not stuck, f"{name}: {len(stuck)} write bursts never answered")


# SWEEP SIDE
@test(timeout_time=80, timeout_unit="ms")
class SweepEndPaths(EndPathTest):
    """Normal end, descriptor error, host abort, abort with a queue flush, watchdog and both
    AXI error responses on the report ring, in one run, with continuous sequence numbers."""

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(12.4)]
        await self.host.setup_rings()
        report = self.host.rings[regs.RING_REPORT]

        # NORMAL END
        normal = single_tone(build, 0x20, points=32)
        config = await prepare(self, normal)
        await self.sweep(normal, "normal")
        await self.check_status(0x20, STATUS_OK, None, "normal")
        cycles = self.job_records(regs.RING_REPORT, 0x20)[-1].done()["cycles"] if self.job_records(regs.RING_REPORT, 0x20) else 4000
        self.logger.info(f"normal search of 32 points took {cycles} cycles")

        # DESCRIPTOR ERROR
        refused = dataclasses.replace(normal, tag=0x21, points=0)
        await self.sweep(refused, "descriptor error", plan=False)
        await self.check_status(0x21, STATUS_DESCRIPTOR, CAUSE_DESCRIPTOR, "descriptor error")

        # HOST ABORT
        long_search = dataclasses.replace(normal, tag=0x22, points=128)
        await self.sweep(long_search, "host abort", action=self.abort_after(cycles // 2, regs.CMD_SWEEP_ABORT))
        await self.check_status(0x22, STATUS_ABORT, CAUSE_ABORT, "host abort")

        # ABORT WITH A QUEUE FLUSH: the queued job leaves no record
        flushed = dataclasses.replace(normal, tag=0x24)
        aborted = dataclasses.replace(long_search, tag=0x23)

        async def push_then_flush():
            await self.host.push(flushed)
            await ClockCycles(self.dut.clk, cycles // 2)
            await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT | regs.CMD_FLUSH)

        await self.sweep(aborted, "abort with flush", action=push_then_flush)
        await self.check_status(0x23, STATUS_ABORT, CAUSE_ABORT, "abort with flush")
        board.check(not self.job_records(regs.RING_REPORT, 0x24) and not self.job_records(regs.RING_TRACE, 0x24), "abort with flush: the flushed job left records")

        # WATCHDOG
        watched = dataclasses.replace(long_search, tag=0x25, watchdog=cycles)
        await self.sweep(watched, "watchdog")
        await self.check_status(0x25, STATUS_WATCHDOG, CAUSE_WATCHDOG, "watchdog")

        # AXI ERRORS ON THE REPORT RING: the first record written there fails once
        for tag, response in ((0x26, SLVERR), (0x27, DECERR)):
            head = await self.apb.read(regs.ring_base(regs.RING_REPORT) + 8)
            fault = self.memory.add_fault(report.base + head, report.base + head + 8, response, reads=False, once=True)
            name = f"report ring {'SLVERR' if response == SLVERR else 'DECERR'}"
            await self.sweep(dataclasses.replace(normal, tag=tag), name)
            board.check(fault.hits == 1, f"{name}: the faulty word was written {fault.hits} times before the job ended")
            await self.check_status(tag, STATUS_AXI, CAUSE_AXI, name, response)
            address = await self.apb.read(regs.SWEEP_FAIL_ADDR)
            board.check(address == report.base + head, f"{name}: SWEEP_FAIL_ADDR {address:#x}, expected {report.base + head:#x}")
            self.memory.faults.remove(fault)

        # A NORMAL JOB AFTER ALL OF THEM
        await self.sweep(dataclasses.replace(normal, tag=0x28), "normal after")
        await self.check_status(0x28, STATUS_OK, None, "normal after")
        self.check_all("sweep end paths")

    async def sweep(self, descriptor, name, action=None, plan=True, limit=60_000):
        if plan:
            self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        self.tags.append(descriptor.tag)
        await self.host.push(descriptor)
        if action is not None:
            await action()
        return await self.drain(limit, name)

    def abort_after(self, cycles, command):
        async def action():
            await ClockCycles(self.dut.clk, cycles)
            await self.apb.write(regs.CMD, command)

        return action


class BusHold:
    """Holds back the memory's write responses, so records stay on the bus."""

    def __init__(self, memory):
        self.channel = memory.ram.write_if.b_channel

    def hold(self):
        self.channel.set_pause_generator(itertools.repeat(True))

    def release(self):
        self.channel.set_pause_generator(None)
        self.channel.pause = False


@test(timeout_time=80, timeout_unit="ms")
class SweepWatchdogOnBus(EndPathTest):
    """The write responses are held back late in a search, with the bus timeout off.

    In the first held job the responses come back between the watchdog's halt and twice
    its length, so the records on the bus at the halt are dropped and never land, and the
    end records follow. In the second the responses stay held past twice the watchdog, so
    the job ends there without end records, and nothing of it lands when the bus answers
    again. A normal job follows each, its records right after the last landed one.
    """

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(12.4)]
        await self.host.setup_rings()
        await self.apb.write(regs.BUS_TIMEOUT, 0)
        normal = single_tone(build, 0x30, points=32)
        await prepare(self, normal)
        await self.search(normal, "first")
        cycles = self.job_records(regs.RING_REPORT, 0x30)[-1].done()["cycles"]
        watchdog = cycles + 200
        bus = BusHold(self.memory)

        for tag, past, name in ((0x31, False, "watchdog with records on the bus"), (0x33, True, "watchdog end with records on the bus")):
            held = dataclasses.replace(normal, tag=tag, watchdog=watchdog)
            self.loop.tracker.plan = SearchPlan(held, build, None)
            self.tags.append(tag)
            pushed = self.loop.cycle
            await self.host.push(held)
            await ClockCycles(self.dut.clk, cycles - 300)
            bus.hold()
            until = pushed + (2 * watchdog + 40 if past else watchdog + 300)
            while self.loop.cycle < until:
                await ClockCycles(self.dut.clk, 16)
            on_bus = self.watch.in_flight()
            active, _, last, status = await side_run(self.apb, False)
            self.logger.info(f"{name}: in cycle {self.loop.cycle - pushed} after the push, active {active}, last tag {last:#x}, status {status}, {len(on_bus)} bursts without a response")
            board.check(on_bus, f"{name}: no record on the bus, so the case was not reached")
            if past:
                board.check(not active and last == tag and status == STATUS_WATCHDOG, f"{name}: RUN shows active {active}, last tag {last:#x}, status {status} at twice the watchdog of {watchdog}")
            # no response passes the held channel, so those answered before the release came before the halt
            bus.release()
            release_cycle = self.loop.cycle
            await self.drain(40_000, name)
            await self.check_status(tag, STATUS_WATCHDOG, CAUSE_WATCHDOG, name, records=not past)
            for ring in (regs.RING_TRACE, regs.RING_REPORT):
                landed = [r.kind for r in self.job_records(ring, tag) if r.kind not in (TYPE_ERROR, TYPE_DONE)]
                answered = answered_before(self.watch, ring, tag, release_cycle, kinds=None)
                answered = [kind for kind in answered if kind not in (TYPE_ERROR, TYPE_DONE)]
                board.check(len(landed) == len(answered), f"{name}: ring {ring} holds {len(landed)} records of the job, {len(answered)} were answered while the bus still answered")

            after = dataclasses.replace(normal, tag=tag + 1)
            await self.search(after, f"normal after {name}")
            await self.check_status(tag + 1, STATUS_OK, None, f"normal after {name}")
        self.check_all("watchdog on the bus", without_end=(0x33,))

    async def search(self, descriptor, name):
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        self.tags.append(descriptor.tag)
        await self.host.push(descriptor)
        await self.drain(40_000, name)


# RINGS BELOW THEIR MINIMUM SIZE
RING_NOT_SET_UP = 6
CAUSE_RING_NOT_SET_UP = 1 << 12  # error record word 3 bit 46


@test(timeout_time=40, timeout_unit="ms")
class RingMinimumSize(EndPathTest):
    """MIN_SIZE of each ring, sizes below it refused, jobs refused while a ring of their side
    has size 0, with and without a ring for their end records, and a search through rings of
    exactly the minimum size."""

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(12.4)]
        minimum = {ring: ring_min_size(build, ring) for ring in (regs.RING_TRACE, regs.RING_REPORT, regs.RING_READOUT)}
        for ring, size in minimum.items():
            seen, error = await self.apb.access(False, regs.ring_base(ring) + 0x10)
            board.check(not error and seen == size, f"ring {ring} MIN_SIZE {seen} (pslverr {error}), expected {size}")
            seen = await self.apb.read(regs.ring_base(ring) + 4)
            board.check(seen == 0, f"ring {ring} SIZE {seen:#x} after reset")

        # JOBS WITH EVERY RING AT SIZE 0: no record anywhere
        readout = readout_descriptor(build, 0x70, [0], length=LENGTH, shots=2, period=200)
        search = single_tone(build, 0x71, points=32)
        config = await prepare(self, search)
        for descriptor, pulse in ((readout, True), (search, False)):
            name = f"{'readout' if pulse else 'search'} with no ring"
            await self.host.push(descriptor)
            await self.wait_idle(pulse, 20_000, name)
            self.pulse_side = pulse
            await self.check_status(descriptor.tag, RING_NOT_SET_UP, None, name, records=False)
        board.check(not self.watch.bursts, f"{len(self.watch.bursts)} writes with every ring at size 0")

        # REPORT RING ONLY: the search ends at once with its end records
        self.pulse_side = False
        await self.host.setup_ring(regs.RING_REPORT, 0x18000, 0x2000)
        events = len(self.loop.tracker.events)
        search.tag = 0x72
        self.tags.append(0x72)
        self.loop.tracker.plan = SearchPlan(search, build, None)
        await self.host.push(search)
        await self.wait_idle(False, 20_000, "search without a trace ring")
        self.records[regs.RING_REPORT] += await collect(self, regs.RING_REPORT, "search without a trace ring")
        records = self.job_records(regs.RING_REPORT, 0x72)
        board.check([r.kind for r in records] == [TYPE_ERROR, TYPE_DONE], f"search without a trace ring: records {[hex(r.kind) for r in records]}, expected the end records only")
        await self.check_status(0x72, RING_NOT_SET_UP, CAUSE_RING_NOT_SET_UP, "search without a trace ring")
        board.check(len(self.loop.tracker.events) == events, "search without a trace ring: tones on the DAC port")

        # SIZES BELOW THE MINIMUM
        for ring, size in minimum.items():
            size_register = regs.ring_base(ring) + 4
            before = await self.apb.read(size_register)
            _, error = await self.apb.access(True, size_register, size - 8)
            after = await self.apb.read(size_register)
            board.check(error and after == before, f"ring {ring}: SIZE write of {size - 8} gave pslverr {error}, SIZE {before:#x} then {after:#x}")
            _, error = await self.apb.access(True, size_register, 8)
            after = await self.apb.read(size_register)
            board.check(error and after == before, f"ring {ring}: SIZE write of 8 gave pslverr {error}, SIZE {after:#x}")
        size_register = regs.ring_base(regs.RING_REPORT) + 4
        _, error = await self.apb.access(True, size_register, 0x10, strobe=0x1)
        after = await self.apb.read(size_register)
        board.check(not error and after == 0x2010, f"report SIZE byte 0 write of 0x10 over 0x2000: pslverr {error}, SIZE {after:#x}, expected 0x2010")
        _, error = await self.apb.access(True, size_register, 0, strobe=0x2)
        after = await self.apb.read(size_register)
        board.check(error and after == 0x2010, f"report SIZE byte 1 write of 0 (new size 0x10): pslverr {error}, SIZE {after:#x}, expected 0x2010 kept")

        # A SEARCH THROUGH RINGS OF EXACTLY THE MINIMUM SIZE
        await self.host.setup_ring(regs.RING_TRACE, 0x10000, minimum[regs.RING_TRACE])
        await self.host.setup_ring(regs.RING_REPORT, 0x18000, minimum[regs.RING_REPORT])
        self.records = {ring: [] for ring in self.records}
        search = single_tone(build, 0x73, points=64)
        self.tags = [0x73]
        self.loop.tracker.plan = SearchPlan(search, build, None)
        await self.host.push(search)
        await self.drain(60_000, "rings at the minimum size", poll=60)
        await self.check_status(0x73, STATUS_OK, None, "rings at the minimum size")
        traces = [record.header.info for record in self.records[regs.RING_TRACE] if record.kind == TYPE_TRACE]
        board.check(traces == list(range(64)), f"rings at the minimum size: trace steps {traces}")
        self.check_all("rings at the minimum size")

    async def wait_idle(self, pulse, limit, name):
        bit = regs.STATUS_PULSE_ACTIVE if pulse else regs.STATUS_SWEEP_ACTIVE
        for _ in range(limit // 50):
            await ClockCycles(self.dut.clk, 50)
            status = await self.host.status()
            if (status & 0x1F) == 0 and not status & bit:
                return
        self.scoreboard.fail(f"{name}: side still active after {limit} cycles")


# JOBS THAT WAIT ON A RING, WATCHDOG OFF
@test(timeout_time=60, timeout_unit="ms")
class RingWaitAborted(EndPathTest):
    """Searches that wait for a report ring that the host leaves full, with the watchdog off.

    A job stalled on its own segment record is halted by one abort and ended by a second once
    its error record waits. A job whose error record waits is ended by an abort with a queue
    flush, and the flushed job leaves nothing. Then the host frees the ring, and a normal
    job's records follow the last landed ones with the next sequence numbers.
    """

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        self.feedline.resonators = []
        await self.host.setup_rings()
        search = single_tone(build, 0x60, points=32)
        await prepare(self, search)
        report = regs.RING_REPORT

        # STALLED ON ITS OWN RECORD
        # The ring is at its minimum of fourteen words and the first job leaves ten of them
        # taken, so the next job lands one segment record and waits on its second.
        await self.host.setup_ring(report, 0x18000, ring_min_size(build, report))
        await self.search(search, "first", keep=(report,))
        stalled = dataclasses.replace(search, tag=0x61)
        await self.search(stalled, "stalled", wait=False)
        await self.wait_steady("stalled")
        await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
        await ClockCycles(self.dut.clk, 600)
        active, _, _, _ = await side_run(self.apb, False)
        board.check(active, "stalled: the job ended after one abort, although its end records cannot fit")
        await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
        await ClockCycles(self.dut.clk, 20)
        active, _, last, status = await side_run(self.apb, False)
        board.check(not active and last == 0x61 and status == STATUS_ABORT, f"stalled: after the second abort RUN shows active {active}, last tag {last:#x}, status {status}")
        await self.drain(2000, "stalled")
        await self.check_status(0x61, STATUS_ABORT, None, "stalled", records=False)

        # ERROR RECORD WAITING: the job's own records fit, its error record does not
        await self.host.setup_ring(report, 0x18000, 128)
        self.host.rings[report].records = []
        second = dataclasses.replace(search, tag=0x62)
        await self.search(second, "second", keep=(report,))
        waiting = dataclasses.replace(search, tag=0x63)
        flushed = dataclasses.replace(search, tag=0x64)
        await self.search(waiting, "error record waiting", wait=False)
        await self.host.push(flushed)
        await self.wait_steady("error record waiting")
        await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT | regs.CMD_FLUSH)
        await ClockCycles(self.dut.clk, 20)
        active, _, last, status = await side_run(self.apb, False)
        board.check(not active and last == 0x63 and status == STATUS_ABORT, f"error record waiting: after the abort RUN shows active {active}, last tag {last:#x}, status {status}")
        await self.drain(4000, "error record waiting")
        await self.check_status(0x63, STATUS_ABORT, None, "error record waiting", records=False)
        kinds = [record.kind for record in self.job_records(report, 0x63)]
        board.check(kinds.count(0x04) == 2, f"error record waiting: records {[hex(k) for k in kinds]}, expected its two segment records")
        board.check(not self.job_records(report, 0x64) and not self.job_records(regs.RING_TRACE, 0x64), "the flushed job left records")

        # THE RING FREED, A NORMAL JOB
        await self.search(dataclasses.replace(search, tag=0x65), "normal after")
        await self.check_status(0x65, STATUS_OK, None, "normal after")
        self.check_all("ring wait", without_end=(0x61, 0x63))

    async def search(self, descriptor, name, keep=(), wait=True):
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        self.tags.append(descriptor.tag)
        await self.host.push(descriptor)
        if wait:
            await self.drain(40_000, name, keep=keep)

    async def wait_steady(self, name, cycles=3000):
        """Let the job run until it has waited on the ring for a while, still active."""
        await ClockCycles(self.dut.clk, cycles)
        self.records[regs.RING_TRACE] += await collect(self, regs.RING_TRACE, name)
        self.records[regs.RING_REPORT] += await collect(self, regs.RING_REPORT, name, free=False)
        active, _, _, _ = await side_run(self.apb, False)
        self.scoreboard.check(active, f"{name}: the job is not waiting on the ring")


@test(timeout_time=60, timeout_unit="ms")
class BusHangAborted(EndPathTest):
    """A search whose write responses never come, with the bus timeout and the watchdog off.

    Two host aborts end it whatever it waits for. When the bus answers again, none of its
    records lands, and the next job's records take their place and sequence numbers.
    """

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(12.4)]
        await self.host.setup_rings()
        await self.apb.write(regs.BUS_TIMEOUT, 0)
        search = single_tone(build, 0x68, points=64)
        await prepare(self, search)
        self.loop.tracker.plan = SearchPlan(search, build, None)
        self.tags.append(0x68)
        bus = BusHold(self.memory)
        await self.host.push(search)
        await ClockCycles(self.dut.clk, 800)
        bus.hold()
        await ClockCycles(self.dut.clk, 4000)
        board.check(self.watch.in_flight(), "no record on the bus, so the case was not reached")
        ended = None
        for abort in range(2):
            await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
            await ClockCycles(self.dut.clk, 600)
            active, _, last, status = await side_run(self.apb, False)
            self.logger.info(f"after abort {abort + 1}: active {active}, last tag {last:#x}, status {status}")
            if not active:
                ended = abort + 1
                break
        board.check(ended is not None and last == 0x68 and status == STATUS_ABORT, f"the job still runs after two aborts with the bus not answering (RUN active {active}, last {last:#x}, status {status})")
        bus.release()
        release_cycle = self.loop.cycle
        await self.drain(4000, "after the release")
        for ring in (regs.RING_TRACE, regs.RING_REPORT):
            landed = [r.kind for r in self.job_records(ring, 0x68) if r.kind not in (TYPE_ERROR, TYPE_DONE)]
            answered = [k for k in answered_before(self.watch, ring, 0x68, release_cycle) if k not in (TYPE_ERROR, TYPE_DONE)]
            board.check(len(landed) == len(answered), f"ring {ring} holds {len(landed)} records of the aborted job, {len(answered)} were answered while the bus still answered")
        self.loop.tracker.plan = SearchPlan(dataclasses.replace(search, tag=0x69), build, None)
        self.tags.append(0x69)
        await self.host.push(dataclasses.replace(search, tag=0x69))
        await self.drain(40_000, "normal after")
        await self.check_status(0x69, STATUS_OK, None, "normal after")
        without = () if self.job_records(regs.RING_REPORT, 0x68)[-1:] and self.job_records(regs.RING_REPORT, 0x68)[-1].kind == TYPE_DONE else (0x68,)
        self.check_all("bus hang", without_end=without)


# ABORT OF A JOB HALTED BY A CAUSE
@test(timeout_time=40, timeout_unit="ms")
class AbortAfterCause(EndPathTest):
    """Jobs halted by a cause of their own wait for rings whose write responses are held
    back, with the bus timeout off: a search halted by its watchdog, a refused search that
    starts behind the held writes, a divided search whose first reference read fails, and
    a sequence job that stops on an illegal instruction with its shot record on the bus.
    A host abort must end each within a few cycles, without end records and with the
    cause's status kept in RUN, ABORT and the abnormal-end interrupt. When the bus answers
    again none of their records lands after the hold, and a normal job of the side follows.
    Last, a bus fault must end a sequence job that waits after its program error with
    status 7 and no record."""

    watchdog = 2000
    bus_timeout = 1500
    # The end after an abort to a halted job is a few register stages from the write. Any
    # end through a drain takes more than its 16 cycles.
    end_cycles = 8

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(12.4)]
        await self.host.setup_rings()
        await self.apb.write(regs.BUS_TIMEOUT, 0)
        await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_SWEEP_ABNORMAL | regs.IRQ_PULSE_ABNORMAL)
        self.irq_rises = []
        cocotb.start_soon(self.watch_irq())
        bus = BusHold(self.memory)
        search = single_tone(build, 0x6A, points=64, watchdog=self.watchdog)
        await prepare(self, search)

        # WATCHDOG, RESPONSES HELD FROM THE MIDDLE OF THE SWEEP
        self.loop.tracker.plan = SearchPlan(search, build, None)
        self.tags.append(0x6A)
        pushed = self.loop.cycle
        await self.host.push(search)
        await ClockCycles(self.dut.clk, 800)
        bus.hold()
        while self.loop.cycle < pushed + self.watchdog + 300:
            await ClockCycles(self.dut.clk, 16)
        board.check(self.watch.in_flight(), "watchdog: no record on the bus, so the case was not reached")
        await self.abort_halted(0x6A, STATUS_WATCHDOG, "watchdog")

        # DESCRIPTOR ERROR BEHIND THE HELD WRITES
        refused = dataclasses.replace(search, tag=0x6B, points=0, watchdog=0)
        self.tags.append(0x6B)
        await self.host.push(refused)
        await ClockCycles(self.dut.clk, 300)
        await self.abort_halted(0x6B, STATUS_DESCRIPTOR, "descriptor error")

        # FIRST REFERENCE READ FAILS
        divided = dataclasses.replace(search, tag=0x6C, watchdog=0, divide=True, reference_base=REFERENCE_BASE)
        fault = self.memory.add_fault(REFERENCE_BASE, REFERENCE_BASE + 0x1000, SLVERR, writes=False)
        await prepare(self, divided, divide=True)
        self.loop.tracker.plan = SearchPlan(divided, build, None)
        self.tags.append(0x6C)
        await self.host.push(divided)
        await ClockCycles(self.dut.clk, 300)
        board.check(fault.hits > 0, "reference read error: the reference was never read")
        await self.abort_halted(0x6C, STATUS_AXI, "reference read error", SLVERR)
        address = await self.apb.read(regs.SWEEP_FAIL_ADDR)
        board.check(address == REFERENCE_BASE, f"reference read error: SWEEP_FAIL_ADDR {address:#x}, expected {REFERENCE_BASE:#x}")
        self.memory.faults.remove(fault)

        # BUS RELEASED
        bus.release()
        release_cycle = self.loop.cycle
        await self.drain(4000, "after the release")
        for ring in (regs.RING_TRACE, regs.RING_REPORT):
            landed = [r.kind for r in self.job_records(ring, 0x6A) if r.kind not in (TYPE_ERROR, TYPE_DONE)]
            answered = [k for k in answered_before(self.watch, ring, 0x6A, release_cycle) if k not in (TYPE_ERROR, TYPE_DONE)]
            board.check(len(landed) == len(answered), f"ring {ring} holds {len(landed)} records of the watchdog's job, {len(answered)} were answered while the bus still answered")
            for tag in (0x6B, 0x6C):
                kinds = [hex(r.kind) for r in self.job_records(ring, tag)]
                board.check(not kinds, f"ring {ring} holds records {kinds} of job {tag:#x}, which halted with the bus held")

        normal = dataclasses.replace(search, tag=0x6D, points=32, watchdog=0)
        await prepare(self, normal)
        self.loop.tracker.plan = SearchPlan(normal, build, None)
        self.tags.append(0x6D)
        await self.host.push(normal)
        await self.drain(40_000, "normal after")
        await self.check_status(0x6D, STATUS_OK, None, "normal after")
        self.check_all("abort after a cause", without_end=(0x6A, 0x6B, 0x6C))

        # PROGRAM ERROR WITH A SHOT RECORD ON THE BUS
        self.pulse_side = True
        self.tags = []
        slot = [0]
        program = [acquire(1, 0, 64), wait(300), ILLEGAL_OPCODE << 60, end()]
        await load_program(self, program)
        bus.hold()
        self.tags.append(0x6E)
        await self.host.push(sequence_descriptor(0x6E, slot, integrals=True))
        await ClockCycles(self.dut.clk, 1000)
        board.check(self.watch.in_flight(regs.RING_READOUT), "program error: no shot record on the bus, so the case was not reached")
        await self.abort_halted(0x6E, STATUS_PROGRAM, "program error")
        bus.release()
        await self.drain(4000, "after the second release")
        kinds = [hex(r.kind) for r in self.job_records(regs.RING_READOUT, 0x6E)]
        board.check(not kinds, f"readout ring holds records {kinds} of job 0x6e, which halted with its shot record on the bus")

        await load_program(self, [acquire(1, 0, 64), end()])
        self.tags.append(0x6F)
        await self.host.push(sequence_descriptor(0x6F, slot, integrals=True))
        await self.drain(4000, "normal sequence after")
        await self.check_status(0x6F, STATUS_OK, None, "normal sequence after")
        kinds = [r.kind for r in self.job_records(regs.RING_READOUT, 0x6F)]
        board.check(kinds == [TYPE_SHOT, TYPE_ERROR, TYPE_DONE], f"normal sequence after: records {[hex(k) for k in kinds]}, expected a shot record and the end records")
        self.check_all("abort after a program error", without_end=(0x6E,))

        # BUS FAULT WHILE A PROGRAM ERROR WAITS FOR THE RING
        # The timer of the held shot record runs out long after the halt and its drain.
        await self.apb.write(regs.BUS_TIMEOUT, self.bus_timeout)
        await load_program(self, program)
        bus.hold()
        self.tags.append(0x70)
        await self.host.push(sequence_descriptor(0x70, slot, integrals=True))
        await ClockCycles(self.dut.clk, 1000)
        active, running, _, _ = await side_run(self.apb, True)
        board.check(active and running == 0x70 and self.watch.in_flight(regs.RING_READOUT), f"bus fault: RUN shows active {active}, running tag {running:#x}, so job 0x70 does not wait on its shot record")
        status = await self.host.status()
        board.check(not status & regs.STATUS_BUS_FAULT, f"bus fault: STATUS {status:#x} before the timer ran out")
        await ClockCycles(self.dut.clk, self.bus_timeout)
        status = await self.host.status()
        board.check(status & regs.STATUS_BUS_FAULT, f"bus fault: STATUS {status:#x} lacks the bus fault {self.bus_timeout} cycles later")
        await self.check_status(0x70, STATUS_PROGRAM, None, "bus fault after a program error", records=False)
        self.records[regs.RING_READOUT] += await collect(self, regs.RING_READOUT, "bus fault after a program error")
        kinds = [hex(r.kind) for r in self.job_records(regs.RING_READOUT, 0x70)]
        board.check(not kinds, f"bus fault after a program error: readout ring holds records {kinds} of job 0x70")
        bus.release()
        await self.reset()
        self.apb.restart()

    async def abort_halted(self, tag, status, name, response=0):
        """Abort a job that still waits after its halt, and check that it ends at once."""
        board = self.scoreboard
        active, running, _, _ = await side_run(self.apb, self.pulse_side)
        board.check(active and running == tag, f"{name}: RUN shows active {active}, running tag {running:#x} before the abort, expected job {tag:#x} waiting")
        rises = len(self.irq_rises)
        cycle, _ = await timed_write(self, regs.CMD, regs.CMD_PULSE_ABORT if self.pulse_side else regs.CMD_SWEEP_ABORT)
        await ClockCycles(self.dut.clk, self.end_cycles)
        ended = self.irq_rises[rises:]
        self.logger.info(f"{name}: abort written in cycle {cycle}, irq rises {[rise - cycle for rise in ended]} cycles later")
        board.check(ended and ended[0] - cycle <= self.end_cycles, f"{name}: no abnormal-end interrupt within {self.end_cycles} cycles of the abort to the halted job {tag:#x}")
        await self.check_status(tag, status, None, name, response, records=False)

    async def watch_irq(self):
        level = 0
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            now = int(self.dut.irq.value)
            if now and not level:
                self.irq_rises.append(self.loop.cycle)
            level = now


# PULSE SIDE
class PulseEndTest(EndPathTest, LimitsBase):
    pulse_side = True
    slots_used = [1, 4]

    async def job_started(self, job, limit=20_000):
        """Wait for the pulse model to anchor the job on its first port event, within a cycle limit."""
        first = self.loop.cycle
        while not self.pulse.jobs or self.pulse.jobs[-1] is not job:
            await ClockCycles(self.dut.clk, 2)
            if self.loop.cycle > first + limit:
                raise AssertionError(f"{job.name}: no first port event within {limit} cycles, model queue {[queued.name for queued in self.pulse.queue]}")

    async def pulse_job(self, descriptor, program=None, ringdown=8, anchor="dac", name="job"):
        if program:
            await load_program(self, program)
        self.tags.append(descriptor.tag)
        job = await self.run_job(descriptor, program, ringdown=ringdown, anchor=anchor, name=name)
        return job

    async def finish_job(self, job, name, status, cause, response=0, acquisitions=None, landed=None, records=True, limit=100_000):
        """Drain the readout ring, then check shot and end records and the status registers.

        landed gives the number of shot records expected in the ring when a halt dropped the
        rest, else every record of the model is expected.
        """
        board = self.scoreboard
        await self.drain(limit, name)
        ring = self.job_records(regs.RING_READOUT, job.descriptor.tag)
        if job.sequencer is not None:
            if landed is None:
                self.check_shot_records(job, ring, name)
            else:
                seen = [record for record in ring if record.kind == TYPE_SHOT]
                model = [job.results[id(c)][2] for c in job.sequencer.acquisitions_ended() if c.record and id(c) in job.results][:landed]
                board.check([r.header.info for r in seen] == [m.index for m in model], f"{name}: shot records {[r.header.info for r in seen]}, expected {[m.index for m in model]} that landed before the halt")
                for record, expected in zip(seen, model):
                    board.check(record.body[0] & 0xFFFF == expected.mask, f"{name}: shot {expected.index} state mask {record.body[0] & 0xFFFF:#x}, model {expected.mask:#x}")
            if acquisitions is None:
                acquisitions = len(job.sequencer.acquisitions_ended())
            if records:
                self.check_end(ring, job.descriptor.tag, status, acquisitions, name)
        await self.check_status(job.descriptor.tag, status, cause, name, response, records)

    async def halt_between_shots(self, job, shot, period, command=None, fault=None):
        """Halt the job in the gap after the given shot's record, by a host abort or an AXI error.

        The gap is long, so the halt cycle the model takes (the abort's or the error
        response's) gives the same ports as the design's own.
        """
        known = len([burst for burst in self.watch.bursts if burst.response not in (None, 0)])
        await self.job_started(job)
        issue = job.start + job.ringdown + 2 + shot * period
        if command is not None:
            while self.loop.cycle < issue + period // 2:
                await ClockCycles(self.dut.clk, 1)
            cycle, _ = await timed_write(self, regs.CMD, command)
            job.halted = cycle + 2
            return
        while True:
            await ClockCycles(self.dut.clk, 1)
            failed = [burst for burst in self.watch.bursts if burst.response not in (None, 0)][known:]
            if failed:
                job.halted = failed[0].done + 1
                return
            if self.loop.cycle > issue + 4 * period:
                self.scoreboard.fail("no error response on the readout ring")
                return


@test(timeout_time=80, timeout_unit="ms")
class PulseEndPaths(PulseEndTest):
    """Normal end, descriptor error, host abort, program error, watchdog and both AXI error
    responses on the readout ring, in one run, with continuous sequence numbers."""

    period = 200

    async def body(self):
        board = self.scoreboard
        await self.prepare()
        readout = self.host.rings[regs.RING_READOUT]

        def shots(tag, count=4):
            return readout_descriptor(self.build, tag, self.slots(), length=LENGTH, shots=count, period=self.period, integrals=True)

        job = await self.pulse_job(shots(0x40), name="normal")
        await self.finish_job(job, "normal", STATUS_OK, None)

        # DESCRIPTOR ERROR: nothing reaches the ports
        refused = dataclasses.replace(shots(0x41), period=0)
        self.tags.append(0x41)
        await self.host.push(refused)
        await self.drain(20_000, "descriptor error")
        await self.check_status(0x41, STATUS_DESCRIPTOR, CAUSE_DESCRIPTOR, "descriptor error")

        # HOST ABORT BETWEEN SHOTS
        job = await self.pulse_job(shots(0x42), name="host abort")
        await self.halt_between_shots(job, 1, self.period, command=regs.CMD_PULSE_ABORT)
        await self.finish_job(job, "host abort", STATUS_ABORT, CAUSE_ABORT, acquisitions=2)

        # PROGRAM ERROR
        first = self.slots()[0]
        program = [play(1 << first, 0, LENGTH), acquire(1 << first, 0, LENGTH, MATCHED_DELAY), wait(200), 0x9 << 60, play(1 << first, 0, LENGTH), end()]
        job = await self.pulse_job(sequence_descriptor(0x43, self.slots()), program, name="program error")
        await self.finish_job(job, "program error", STATUS_PROGRAM, CAUSE_ILLEGAL << PROGRAM_CAUSE_SHIFT)

        # WATCHDOG IN A TRIGGER WAIT
        program = [play(1 << first, 0, LENGTH), acquire(1 << first, 0, LENGTH, MATCHED_DELAY), wait(1, WAIT_TRIGGER), end()]
        job = await self.pulse_job(sequence_descriptor(0x44, self.slots(), watchdog=3000), program, name="watchdog")
        await self.finish_job(job, "watchdog", STATUS_WATCHDOG, CAUSE_WATCHDOG)
        # the model's sequencer still waits for the trigger, so the watchdog's halt ends its job
        job.halted = job.start + 3000

        # AXI ERRORS ON THE READOUT RING: the second shot record fails once
        record_words = 2 + len(self.slots())
        for tag, response in ((0x45, SLVERR), (0x46, DECERR)):
            name = f"readout ring {'SLVERR' if response == SLVERR else 'DECERR'}"
            head = await self.apb.read(regs.ring_base(regs.RING_READOUT) + 8)
            address = readout.base + (head + 8 * record_words) % readout.size
            fault = self.memory.add_fault(address, address + 8, response, reads=False, once=True)
            job = await self.pulse_job(shots(tag), name=name)
            await self.halt_between_shots(job, 1, self.period, fault=fault)
            await self.finish_job(job, name, STATUS_AXI, CAUSE_AXI, response, acquisitions=2, landed=1)
            board.check(fault.hits == 1, f"{name}: the faulty word was written {fault.hits} times")
            failed = await self.apb.read(regs.PULSE_FAIL_ADDR)
            board.check(failed == address, f"{name}: PULSE_FAIL_ADDR {failed:#x}, expected {address:#x}")
            self.memory.faults.remove(fault)

        job = await self.pulse_job(shots(0x47), name="normal after")
        await self.finish_job(job, "normal after", STATUS_OK, None)
        self.check_all("pulse end paths")


@test(timeout_time=80, timeout_unit="ms")
class PulseWatchdogOnBus(PulseEndTest):
    """The write responses are held back from the last shots of a readout job, with the bus
    timeout off: first until between the watchdog and twice its length, then past twice its
    length. Records on the bus at the halt never land. A normal job follows each."""

    period = 96
    shots = 6

    async def body(self):
        board = self.scoreboard
        await self.prepare()
        await self.apb.write(regs.BUS_TIMEOUT, 0)
        watchdog = self.shots * self.period + 600
        bus = BusHold(self.memory)
        for tag, past, name in ((0x50, False, "watchdog with records on the bus"), (0x52, True, "watchdog end with records on the bus")):
            descriptor = readout_descriptor(self.build, tag, self.slots(), length=LENGTH, shots=self.shots, period=self.period, integrals=True, watchdog=watchdog)
            job = await self.pulse_job(descriptor, name=name)
            await self.job_started(job)
            while self.loop.cycle < job.start + (self.shots - 2) * self.period:
                await ClockCycles(self.dut.clk, 4)
            bus.hold()
            until = job.start + (2 * watchdog + 40 if past else watchdog + 300)
            while self.loop.cycle < until:
                await ClockCycles(self.dut.clk, 16)
            on_bus = self.watch.in_flight()
            active, _, last, status = await side_run(self.apb, True)
            self.logger.info(f"{name}: in cycle {self.loop.cycle - job.start} of the job, active {active}, last tag {last:#x}, status {status}, {len(on_bus)} bursts without a response")
            board.check(on_bus, f"{name}: no record on the bus, so the case was not reached")
            if past:
                board.check(not active and last == tag and status == STATUS_WATCHDOG, f"{name}: RUN shows active {active}, last tag {last:#x}, status {status} at twice the watchdog of {watchdog}")
            bus.release()
            # no response passes the held channel, so those answered before the release came before the halt
            landed = len(answered_before(self.watch, regs.RING_READOUT, tag, self.loop.cycle, kinds=(TYPE_SHOT,)))
            # every shot ended before the watchdog, so the model has no halt inside the shots
            await self.finish_job(job, name, STATUS_WATCHDOG, CAUSE_WATCHDOG, landed=landed, records=not past)

            after = readout_descriptor(self.build, tag + 1, self.slots(), length=LENGTH, shots=2, period=self.period, integrals=True)
            job = await self.pulse_job(after, name=f"normal after {name}")
            await self.finish_job(job, f"normal after {name}", STATUS_OK, None)
        self.check_all("pulse watchdog on the bus", without_end=(0x52,))


@test(timeout_time=60, timeout_unit="ms")
class ReadoutRingWaitAborted(PulseEndTest):
    """A readout job fills a readout ring that the host leaves full, so its end records wait
    after its normal end, with the watchdog off. A host abort ends it without end records.
    Then the host frees the ring and a normal job follows."""

    async def body(self):
        board = self.scoreboard
        await self.prepare()
        record_words = 2 + len(self.slots())
        size = ring_min_size(self.build, regs.RING_READOUT)
        await self.host.setup_ring(regs.RING_READOUT, 0x30000, size)
        kept = ring_capacity(size, record_words)
        shots = kept + 3
        descriptor = readout_descriptor(self.build, 0x54, self.slots(), length=LENGTH, shots=shots, period=96, integrals=True)
        job = await self.pulse_job(descriptor, name="full ring")
        await self.job_started(job)
        while not job.sequencer.finished:
            await ClockCycles(self.dut.clk, 50)
        await ClockCycles(self.dut.clk, 2000)
        self.records[regs.RING_READOUT] += await collect(self, regs.RING_READOUT, "full ring", free=False)
        active, _, _, _ = await side_run(self.apb, True)
        board.check(active, "full ring: the job ended although its end records cannot fit")
        drops = await self.apb.read(regs.SHOT_DROPS)
        board.check(drops == shots - kept, f"full ring: SHOT_DROPS {drops}, expected {shots - kept}")
        await self.apb.write(regs.CMD, regs.CMD_PULSE_ABORT)
        await ClockCycles(self.dut.clk, 20)
        active, _, last, status = await side_run(self.apb, True)
        board.check(not active and last == 0x54 and status == STATUS_ABORT, f"full ring: after the abort RUN shows active {active}, last tag {last:#x}, status {status}")
        await self.finish_job(job, "full ring", STATUS_ABORT, None, landed=kept, records=False)

        after = readout_descriptor(self.build, 0x55, self.slots(), length=LENGTH, shots=2, period=400, integrals=True)
        job = await self.pulse_job(after, name="normal after")
        await self.finish_job(job, "normal after", STATUS_OK, None)
        self.check_all("readout ring wait", without_end=(0x54,))


# SHOT RECORDS DROPPED IN THE ENGINE
class EngineDrops(LimitsBase):
    """A readout job whose writes stall, so the engine's queue of two records fills and
    every later shot record is dropped there. SHOT_DROPS must count each dropped record."""

    slots_used = [0, 3]
    period = 48
    length = 16
    shots = 40
    release_shot = None  # shot after which the writes go on, None for after the job's last shot

    async def body(self):
        board = self.scoreboard
        name = type(self).__name__
        await self.prepare()
        await self.host.setup_ring(regs.RING_READOUT, 0x30000, 0x8000)
        await self.apb.write(regs.BUS_TIMEOUT, 0)
        descriptor = readout_descriptor(self.build, 0x58, self.slots(), length=self.length, shots=self.shots, period=self.period, integrals=True)
        self.stall_writes(True)
        job = await self.run_job(descriptor, name=name)
        await self.job_started(job)
        if self.release_shot is not None:
            release = job.start + job.ringdown + 1 + self.release_shot * self.period
        else:
            while not job.sequencer.finished:
                await ClockCycles(self.dut.clk, 20)
            release = max(command.end for command in job.sequencer.acquisitions_ended()) + 200
        while self.loop.cycle < release:
            await ClockCycles(self.dut.clk, 8)
        self.stall_writes(False)
        while not job.sequencer.finished:
            await ClockCycles(self.dut.clk, 20)
        await ClockCycles(self.dut.clk, 400)
        records = await collect(self, regs.RING_READOUT, name)
        await self.wait_pulse_idle(100_000)
        await ClockCycles(self.dut.clk, 100)
        records += await collect(self, regs.RING_READOUT, name)
        drops = await self.apb.read(regs.SHOT_DROPS)

        shots = [record for record in records if record.kind == TYPE_SHOT]
        written = [record.header.info for record in shots]
        fields = [record.header.aux for record in shots]
        self.logger.info(f"{name}: shots {written} written with auxiliary fields {fields}, SHOT_DROPS {drops}")
        board.check(written[:2] == [0, 1] and len(written) < self.shots, f"{name}: shots {written[:4]} written first, expected the two the engine held")
        board.check(fields == engine_drop_fields(written), f"{name}: auxiliary fields {fields}, model {engine_drop_fields(written)}")
        lost = uncounted_drops(self.shots, written, drops)
        board.check(lost == 0, f"{name}: SHOT_DROPS {drops} with {len(written)} of {self.shots} shot records written, so {lost} dropped records were not counted")
        models = {job.results[id(c)][2].index: job.results[id(c)][2] for c in job.sequencer.acquisitions_ended()}
        for record in shots:
            model = models.get(record.header.info)
            board.check(model is not None and record.body[0] & 0xFFFF == model.mask, f"{name}: shot {record.header.info} state mask")
        self.check_end(records, descriptor.tag, 0, self.shots, name)
        board.check(len(job.feedback_seen) == self.shots, f"{name}: {len(job.feedback_seen)} fb_valid pulses, expected {self.shots}")


@test(timeout_time=60, timeout_unit="ms")
class ShotDropsAtJobEnd(EngineDrops):
    """The writes stall until after the last of 40 shots, so no later record carries the engine's count."""

    release_shot = None


class SilentTracker:
    """Takes the sample loop's tracker place where no DAC beat is predicted."""

    def __init__(self):
        self.mismatches = []
        self.events = []
        self.listeners = []

    def observe(self, cycle, dac_i, dac_q, advance=True):
        return False

    def contributions(self):
        return []

    def advance(self):
        pass

    def reset(self):
        pass


@test(timeout_time=60, timeout_unit="ms")
class ShotDropsPastSaturation(LimitsBase):
    """282 short shots stall, so the record after them counts 255 in its auxiliary field while
    SHOT_DROPS counts every one of the drops. The bus timeout is off for the long stall.

    The pulse model slows down with the number of commands, so this job of 286 shots runs
    without it, and its records are checked for their indices, counts and end only. About 20
    records wait in the record path during the stall, so the engine drops some 260.
    """

    slots_used = [0, 3]
    period = 36
    length = 4
    shots = 286
    release_shot = 282

    def connect_phase(self):
        super().connect_phase()
        self.loop.cycle_hooks.remove(self.pulse._hook)
        self.loop.tracker = SilentTracker()

    async def body(self):
        board = self.scoreboard
        name = "drops past saturation"
        await self.prepare()
        await self.host.setup_ring(regs.RING_READOUT, 0x30000, 0x8000)
        await self.apb.write(regs.RINGDOWN, 8)
        await self.apb.write(regs.BUS_TIMEOUT, 0)
        descriptor = readout_descriptor(self.build, 0x59, self.slots(), length=self.length, shots=self.shots, period=self.period)
        self.stall_writes(True)
        await self.host.push(descriptor)
        pushed = self.loop.cycle
        while self.loop.cycle < pushed + 8 + self.release_shot * self.period:
            await ClockCycles(self.dut.clk, 16)
        self.stall_writes(False)
        records = []
        for _ in range(400):
            await ClockCycles(self.dut.clk, 200)
            records += await collect(self, regs.RING_READOUT, name)
            status = await self.host.status()
            if (status & 0x1F) == 0 and not status & regs.STATUS_PULSE_ACTIVE:
                break
        else:
            board.fail(f"{name}: pulse side still active 80,000 cycles after the release")
        await ClockCycles(self.dut.clk, 100)
        records += await collect(self, regs.RING_READOUT, name)
        drops = await self.apb.read(regs.SHOT_DROPS)

        shots = [record for record in records if record.kind == TYPE_SHOT]
        written = [record.header.info for record in shots]
        fields = [record.header.aux for record in shots]
        gaps = [later - earlier - 1 for earlier, later in zip(written, written[1:])]
        self.logger.info(f"{name}: shots {written[:6]}... ({len(written)} written), auxiliary fields {fields[:6]}..., SHOT_DROPS {drops}")
        board.check(255 in fields, f"{name}: auxiliary fields {sorted(set(fields))}, so the field never saturated (longest run of dropped records {max(gaps, default=0)})")
        board.check(written == sorted(set(written)) and fields == engine_drop_fields(written), f"{name}: auxiliary fields {fields[:8]}..., model {engine_drop_fields(written)[:8]}...")
        lost = uncounted_drops(self.shots, written, drops)
        board.check(lost == 0, f"{name}: SHOT_DROPS {drops} with {len(written)} of {self.shots} shot records written, so {lost} dropped records were not counted")
        kinds = [record.kind for record in records]
        board.check(kinds[-2:] == [TYPE_ERROR, TYPE_DONE] and records[-1].done()["status"] == 0 and records[-1].done()["points"] == self.shots, f"{name}: job ends with {[hex(k) for k in kinds[-3:]]}, done {records[-1].done() if records else None}")


# MEMORY LOADS DURING PLAYS
@test(timeout_time=40, timeout_unit="ms")
class MemoryLoadDuringPlays(ReadoutBase):
    """Host loads of the envelope, weight and program memories while plays and acquisitions
    read them, around the job's dispatch and then in every cycle phase until the job ends.
    Each load during the job gets pslverr and changes nothing, so every DAC beat and shot
    record stays as the pulse model, which never sees a refused load."""

    slots_used = [2, 5]
    length = 200

    async def body(self):
        board = self.scoreboard
        name = "loads during plays"
        half = self.build.num_slots // 2
        await self.prepare(length=self.length, weights=[3000] * self.length)
        slots = sum(1 << slot for slot in self.slots())
        program = [
            play(slots, 0, self.length),
            acquire(slots, 0, self.length, MATCHED_DELAY),
            wait(self.length + 40),
            play(slots, 0, self.length),
            acquire(slots, 0, self.length, MATCHED_DELAY),
            wait(self.length + 40),
            end(),
        ]
        await load_program(self, program)
        descriptor = sequence_descriptor(0x5A, self.slots(), integrals=True)
        await self.apb.write(regs.RINGDOWN, 8)
        job = self.pulse.expect(PulseJob(descriptor, program, 8, "dac", name))

        # PUSH, THEN LOADS OF ROW 0 IN THE FIRST CYCLES AFTER IT
        await self.apb.quiet()
        for index, word in enumerate(descriptor.words()):
            await raw_access(self.dut, True, regs.DESC + 4 * index, word)
        await raw_access(self.dut, True, regs.MEM_SELECT, MEM_ENVELOPE)
        await raw_access(self.dut, True, regs.MEM_ADDR, 0)
        _, error, _ = await raw_access(self.dut, True, regs.PUSH, 1)
        job.pushed = self.loop.cycle
        board.check(not error, f"{name}: push refused")
        outcomes = []
        landed = 0
        for _ in range(4):
            cycle = self.loop.cycle
            _, error, _ = await raw_access(self.dut, True, regs.MEM_DATA, 0x00010001)
            outcomes.append((cycle, error))
            if not error:
                # a load before the dispatch lands before the job starts
                for slot in (2 * (landed % half), 2 * (landed % half) + 1):
                    self.pulse.envelope[landed // half][slot] = 1
                landed += 1
        self.logger.info(f"{name}: loads right after the push returned in {job.pushed} (cycle, pslverr) {outcomes}")
        board.check(outcomes[-1][1], f"{name}: a load {outcomes[-1][0] - job.pushed} cycles after the push was accepted")

        # LOADS UNTIL THE JOB ENDS, EVERY MEMORY, BOTH CYCLE PHASES
        while job.sequencer is None:
            await ClockCycles(self.dut.clk, 1)
        targets = {MEM_ENVELOPE: 100 * half + 1, MEM_WEIGHT: 100 * half + 2, MEM_PROGRAM: 6}
        tries = []
        group = 0
        while not job.sequencer.finished:
            select = (MEM_ENVELOPE, MEM_WEIGHT, MEM_PROGRAM)[group % 3]
            await raw_access(self.dut, True, regs.MEM_SELECT, select)
            await raw_access(self.dut, True, regs.MEM_ADDR, targets[select])
            if group % 2:
                await ClockCycles(self.dut.clk, 1)
            for _ in range(12):
                cycle = self.loop.cycle
                _, error, _ = await raw_access(self.dut, True, regs.MEM_DATA, 0x7FFF7FFF)
                tries.append((cycle, select, error))
            address = (await raw_access(self.dut, False, regs.MEM_ADDR))[0]
            board.check(address == targets[select], f"{name}: MEM_ADDR {address:#x} after loads of memory {select}, expected {targets[select]:#x}")
            group += 1
        accepted = [(cycle, select) for cycle, select, error in tries if not error]
        board.check(not accepted, f"{name}: {len(accepted)} of {len(tries)} loads during the job accepted, first (cycle, memory) {accepted[:4]}")
        phases = {cycle % 2 for cycle, _, _ in tries}
        self.logger.info(f"{name}: {len(tries)} loads from cycle {tries[0][0]} to {tries[-1][0]}, cycle parities {sorted(phases)}")
        await self.finish(job, name)
        board.check(len(job.sequencer.acquisitions_ended()) == 2, f"{name}: {len(job.sequencer.acquisitions_ended())} acquisitions ended, expected 2")


SWEEP_CASES = ["SweepEndPaths", "SweepWatchdogOnBus", "RingMinimumSize", "RingWaitAborted", "BusHangAborted", "AbortAfterCause"]
PULSE_CASES = ["PulseEndPaths", "PulseWatchdogOnBus", "ReadoutRingWaitAborted", "ShotDropsAtJobEnd", "ShotDropsPastSaturation", "MemoryLoadDuringPlays"]
CASES = SWEEP_CASES + PULSE_CASES

@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_job_end(small, case):
    run_top("test_job_end", small, testcase=case)
