import dataclasses

import cocotb
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env.env import LurioTest
from env.job_end import WriteWatch, check_no_late_writes, check_ring_order, side_run
from env.plan import SearchPlan
from env.pulse import timed_write
from env.scenario import drain_until_idle, run_search
from model import registers as regs
from model.records import CAUSE_ABORT, STATUS_ABORT, STATUS_BUS_FAULT, TYPE_DONE, TYPE_ERROR, TYPE_TRACE
from tests.top.search_common import REFERENCE_BASE, prepare, quiet_feedline, resonator_at, single_tone, through_reference
from tests.top.test_sequence import (
    LOOP_DELAY,
    RINGDOWN,
    STATUS_PROGRAM,
    PulseJob,
    PulseTest,
    acquire,
    plain_setup,
    play,
    run_program,
    trigger,
    wait,
    wait_result,
    wait_trigger,
)
from tests.top.top_runner import run_top

# SPECIFICATION FIGURES
# Program depth from *Interface specification*, section *Sequence job*, and the
# prefetch FIFO and burst length from *DMA engine and record path*, section
# *Reference reads*.
LAST_ADDRESS = 255
PREFETCH = 32
BURST_BEATS = 16


# PROGRAMS THAT RUN OFF THE END
# Each program starts with a trigger, which anchors the model, and ends in a
# wait at 255 that leaves RUN before it moves on. Address 0 holds a wide
# trigger that must never show, because the program must not wrap.
SENTINEL = trigger(9)


class LastAddressTest(PulseTest):
    """A wait at address 255 runs the program counter off the end when it ends: the job
    stops with status 7 and the overrun cause alone, and nothing of address 0 runs."""

    program = {}
    trigger_wait = False

    async def body(self):
        board = self.scoreboard
        name = type(self).__name__
        words = self.program
        await plain_setup(self)
        await self.apb.write(RINGDOWN, 0)
        await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_PULSE_ABNORMAL)
        await self.load_program([SENTINEL, play(0x1, 0, 8)], start=0)
        for address, word in words.items():
            await self.load_program([word], start=address)
        program = {0: SENTINEL, 1: play(0x1, 0, 8), **words}
        tag = 0x51
        job = PulseJob(tag=tag, slot_mask=0x1, program_start=min(words))
        start = self.now
        await self.push(job)
        edges = ()
        if self.trigger_wait:
            await ClockCycles(self.dut.clk, 60)
            edges = (self.line.pulse_trigger(self.now + 2),)
        records = await self.finish(job)
        first = self.anchor(start, name)
        if first is None:
            return
        outcome = run_program(program, min(words), 0, first, 0x1, self.build, trigger_edges=edges)
        board.check(outcome.error == "pc_overrun" and [address for _, address in outcome.executed][-1] == LAST_ADDRESS, f"{name}: model stops with {outcome.error} after {outcome.executed[-1:]}")
        self.check_triggers(outcome, start, self.now, name)
        self.check_plays(outcome, start, self.now, name)
        self.check_end(records, job, STATUS_PROGRAM, causes=["pc_overrun"], name=name, points=len(outcome.acquisitions))
        if len(records) >= 2:
            board.check(not (records[-2].body[2] >> 46) & 1, f"{name}: error record marks a ring not set up")
        status = await self.apb.read(regs.IRQ_STATUS)
        board.check(status & regs.IRQ_PULSE_ABNORMAL, f"{name}: IRQ_STATUS {status:#x}")
        run = await self.apb.read(regs.PULSE_RUN)
        board.check(((run >> 16) & 0xFF) == tag and ((run >> 24) & 0xF) == STATUS_PROGRAM and not run & 0x100, f"{name}: PULSE_RUN {run:#x}")
        abort = await self.apb.read(regs.PULSE_ABORT)
        fields = (abort & 0xF, (abort >> 4) & 3, (abort >> 8) & 0xFF, (abort >> 16) & 1)
        board.check(fields == (STATUS_PROGRAM, 0, tag, 1), f"{name}: PULSE_ABORT {abort:#x} (status, response, tag, valid) {fields}")


@test(timeout_time=20, timeout_unit="ms")
class WaitCyclesAtLastAddress(LastAddressTest):
    """A wait of 7 cycles at 255, after a play that has ended."""

    program = {251: trigger(1), 252: play(0x1, 0, 16), 253: wait(40), 254: trigger(2), 255: wait(7)}


@test(timeout_time=20, timeout_unit="ms")
class WaitResultAtLastAddress(LastAddressTest):
    """An acquisition at 254 and a wait for its result at 255."""

    program = {252: trigger(1), 253: play(0x1, 0, 32), 254: acquire(0x1, 0, 32, 8 + LOOP_DELAY, record=False), 255: wait_result()}


@test(timeout_time=20, timeout_unit="ms")
class WaitTriggerAtLastAddress(LastAddressTest):
    """A wait at 255 for a trigger_in edge that comes."""

    program = {252: trigger(1), 253: trigger(2), 254: wait(4), 255: wait_trigger()}
    trigger_wait = True


# READ LATENCY
class ReadLatency:
    """Holds the data of every read burst until a set number of cycles after its address.

    The memory answers the bursts in order, so the first beat of the n-th burst waits for
    the n-th address handshake at the port plus the latency. Every handshake of the read
    channels is logged by cycle.
    """

    def __init__(self, test):
        self.test = test
        self.cycles = 0
        self.addresses = []  # (cycle, address, beats)
        self.beats = []  # cycles of read data handshakes
        self.answered = 0  # bursts whose data has been handed to the memory's channel
        self.first = True  # the next beat starts a burst
        channel = test.memory.ram.read_if.r_channel
        original = channel.send

        async def send(beat):
            if self.first and self.answered < len(self.addresses):
                target = self.addresses[self.answered][0] + self.cycles - 1
                while test.loop.cycle < target:
                    await RisingEdge(test.dut.clk)
            self.first = bool(int(beat.rlast))
            if self.first:
                self.answered += 1
            await original(beat)

        channel.send = send
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.test.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.addresses.clear()
                self.answered = 0
                self.first = True
                continue
            cycle = self.test.loop.cycle
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.addresses.append((cycle, int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value) + 1))
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                self.beats.append(cycle)


class InFlightTest(LurioTest):
    """A divided search whose reference reads fill the prefetch space before any of their
    data returns, halted in that state. The reference of 64 entries comes from a through
    measurement, and a normal divided search after each halted one must still divide every
    point by its own entry."""

    latencies = (20, 300)

    def connect_phase(self):
        super().connect_phase()
        self.watch = WriteWatch(self.dut, self.loop)
        self.latency = ReadLatency(self)

    async def setup(self):
        quiet_feedline(self)
        self.feedline.resonators = []
        await self.host.setup_rings()
        self.divided = single_tone(self.build, 0x10, points=64, divide=True, trace_normalized=True, reference_base=REFERENCE_BASE)
        self.references = await through_reference(self, self.divided)
        self.feedline.resonators = [resonator_at(30.4)]

    async def start_in_flight(self, descriptor, name):
        """Push a divided search and return once two full bursts are out with no data back."""
        board = self.scoreboard
        await prepare(self, descriptor, divide=True)
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        first = len(self.latency.addresses)
        beats = len(self.latency.beats)
        await self.host.push(descriptor)
        limit = self.loop.cycle + 4000
        while len(self.latency.addresses) < first + PREFETCH // BURST_BEATS and self.loop.cycle < limit:
            await RisingEdge(self.dut.clk)
        bursts = self.latency.addresses[first:]
        board.check(sum(count for _, _, count in bursts) >= PREFETCH, f"{name}: reads in flight {bursts}, expected {PREFETCH} beats")
        board.check(len(self.latency.beats) == beats, f"{name}: read data returned before the prefetch space was taken")
        return bursts

    def check_halt_before_data(self, bursts, halted, name):
        """The halt's cause came before the first beat of the job's reads."""
        board = self.scoreboard
        returned = [cycle for cycle in self.latency.beats if bursts and cycle > bursts[0][0]]
        first_beat = returned[0] if returned else None
        self.logger.info(f"{name}: addresses in cycles {[cycle for cycle, _, _ in bursts]}, halt cause in {halted}, first beat in {first_beat}")
        board.check(first_beat is None or first_beat > halted, f"{name}: first read beat in {first_beat}, not after the halt cause in {halted}, so the case was not reached")
        if first_beat is not None and bursts:
            board.check(first_beat - bursts[0][0] >= self.latency.cycles, f"{name}: first beat {first_beat - bursts[0][0]} cycles after its address, latency {self.latency.cycles}")

    async def normal_after(self, descriptor, name):
        """A divided search that must run to its normal end with every point divided right."""
        config = await prepare(self, descriptor, divide=True)
        result = await run_search(self, descriptor, config, name, self.references)
        self.scoreboard.check(result.norm_error is not None, f"{name}: no normalized trace compared")
        return result


@test(timeout_time=80, timeout_unit="ms")
class ReferenceAbortInFlight(InFlightTest):
    """A host abort before the first beat of 32 reference beats in flight, at a read
    latency of 20 and of 300 cycles. The job ends with status 1 and its end records."""

    async def body(self):
        board = self.scoreboard
        await self.setup()
        await self.apb.write(regs.BUS_TIMEOUT, 0)
        tags = []
        tag = 0x20
        for latency in self.latencies:
            name = f"abort at latency {latency}"
            self.latency.cycles = latency
            halted = dataclasses.replace(self.divided, tag=tag)
            tags.append(tag)
            bursts = await self.start_in_flight(halted, name)
            cycle, _ = await timed_write(self, regs.CMD, regs.CMD_SWEEP_ABORT)
            trace, report = await drain_until_idle(self, 20_000)
            self.check_halt_before_data(bursts, cycle, name)
            kinds = [record.kind for record in report if record.header.tag == tag]
            board.check(kinds == [TYPE_ERROR, TYPE_DONE], f"{name}: report records {[hex(kind) for kind in kinds]}, expected the end records alone")
            board.check(not [record for record in trace if record.header.tag == tag and record.kind == TYPE_TRACE], f"{name}: trace records of a job halted before its first reference entry")
            errors = [record for record in report if record.header.tag == tag and record.kind == TYPE_ERROR]
            dones = [record for record in report if record.header.tag == tag and record.kind == TYPE_DONE]
            if errors and dones:
                board.check(errors[-1].error()["causes"] == CAUSE_ABORT, f"{name}: error record causes {errors[-1].error()['causes']:#x}, expected the host abort alone")
                board.check(dones[-1].done()["status"] == STATUS_ABORT, f"{name}: done status {dones[-1].done()['status']}")
            await self.check_registers(tag, STATUS_ABORT, name)
            tags.append(tag + 1)
            await self.normal_after(dataclasses.replace(self.divided, tag=tag + 1), f"{name}, next search")
            tag += 2
        records = [record for record in self.host.rings[regs.RING_REPORT].records if record.header.tag in tags]
        check_ring_order(board, records, tags, "abort in flight")
        check_no_late_writes(board, self.watch, regs.RING_REPORT, tags, "abort in flight")

    async def check_registers(self, tag, status, name):
        board = self.scoreboard
        active, _, last, last_status = await side_run(self.apb, False)
        board.check(not active and last == tag and last_status == status, f"{name}: SWEEP_RUN active {active}, last tag {last:#x}, status {last_status}")
        abort = await self.apb.read(regs.SWEEP_ABORT)
        fields = (abort & 0xF, (abort >> 4) & 3, (abort >> 8) & 0xFF, (abort >> 16) & 1)
        board.check(fields == (status, 0, tag, 1), f"{name}: SWEEP_ABORT {abort:#x} (status, response, tag, valid) {fields}")


@test(timeout_time=80, timeout_unit="ms")
class ReferenceTimeoutInFlight(ReferenceAbortInFlight):
    """The bus timeout runs out before the first beat of 32 reference beats in flight, at a
    read latency of 20 and of 300 cycles. The job ends with status 5 and no record, the
    beats that come back later are dropped, and after a reset a divided search runs."""

    async def body(self):
        board = self.scoreboard
        tag = 0x40
        for latency, timeout in ((20, 10), (300, 100)):
            name = f"bus timeout at latency {latency}"
            self.latency.cycles = 0
            await self.setup()
            await self.apb.write(regs.BUS_TIMEOUT, timeout)
            await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_BUS_FAULT | regs.IRQ_SWEEP_ABNORMAL)
            self.latency.cycles = latency
            halted = dataclasses.replace(self.divided, tag=tag)
            bursts = await self.start_in_flight(halted, name)
            fault = None
            limit = self.loop.cycle + 2 * latency
            while fault is None and self.loop.cycle < limit:
                await RisingEdge(self.dut.clk)
                await ReadOnly()
                if int(self.dut.irq.value):
                    fault = self.loop.cycle
            board.check(fault is not None and fault - bursts[0][0] <= timeout + 8, f"{name}: interrupt in {fault}, first address in {bursts[0][0]}, timeout {timeout}")
            await ClockCycles(self.dut.clk, latency + 4 * BURST_BEATS)
            self.check_halt_before_data(bursts, fault if fault is not None else self.loop.cycle, name)
            status = await self.host.status()
            board.check(status & regs.STATUS_BUS_FAULT, f"{name}: STATUS {status:#x} without the bus fault")
            irq = await self.apb.read(regs.IRQ_STATUS)
            board.check(irq & regs.IRQ_BUS_FAULT and irq & regs.IRQ_SWEEP_ABNORMAL, f"{name}: IRQ_STATUS {irq:#x}")
            trace = await self.host.collect(regs.RING_TRACE)
            report = await self.host.collect(regs.RING_REPORT)
            board.check(not [record for record in trace + report if record.header.tag == tag], f"{name}: records {[hex(record.kind) for record in trace + report if record.header.tag == tag]} after a bus fault")
            await self.check_registers(tag, STATUS_BUS_FAULT, name)
            returned = [cycle for cycle in self.latency.beats if cycle > bursts[0][0]]
            board.check(len(returned) >= PREFETCH, f"{name}: {len(returned)} read beats came back after the fault, expected the {PREFETCH} in flight")

            await self.reset()
            self.apb.restart()
            self.latency.cycles = latency
            await self.host.setup_rings()
            await self.normal_after(dataclasses.replace(self.divided, tag=tag + 1), f"{name}, search after reset")
            tag += 2


CASES = ["WaitCyclesAtLastAddress", "WaitResultAtLastAddress", "WaitTriggerAtLastAddress", "ReferenceAbortInFlight", "ReferenceTimeoutInFlight"]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_checker_cases(small, case):
    run_top("test_checker_cases", small, testcase=case)
