import itertools

import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env import coverage
from env.env import LurioTest
from env.scenario import match_dips, run_search
from env.plan import SearchPlan
from env.sweep_check import D_TONE, SweepModel, check_job_end, compare_raw, expected_trace
from model import registers as regs
from model.point import FLAG_ADC_OVER, FLAG_RETRIED, FLAG_UNLOCK
from model.records import (
    CAUSE_ABORT,
    CAUSE_AXI,
    CAUSE_WATCHDOG,
    DIP_STITCHED,
    STATUS_ABORT,
    STATUS_AXI,
    STATUS_DESCRIPTOR,
    STATUS_WATCHDOG,
    TYPE_ERROR,
    TYPE_SEGMENT,
)
from model.sweep import VERDICT_RELEASE
from tests.top.search_common import (
    AMPLITUDE,
    REFERENCE_BASE,
    comb,
    prepare,
    quiet_feedline,
    resonator_at,
    single_tone,
    through_reference,
)
from tests.top.top_runner import run_top

SLVERR = 2
DECERR = 3


def on_step(test, step, attenuation, action):
    """Call action(event) when the DAC port first shows the given step at the given level."""
    fired = []

    def listener(event):
        if event.label == (step, attenuation) and not fired:
            fired.append(event)
            action(event)

    test.loop.tracker.listeners.append(listener)
    return fired


async def abnormal_end(test, descriptor, status, cause, name):
    """Wait for an abnormal end and check records, status registers and the interrupt."""
    board = test.scoreboard
    await test.host.wait_sweep_idle(descriptor.points * descriptor.step_cycles(test.build) * 4 + 20_000)
    await ClockCycles(test.dut.clk, 20)
    await test.host.collect(regs.RING_TRACE)
    records = await test.host.collect(regs.RING_REPORT)
    check_job_end(board, records, descriptor.tag, status, None, name, descriptor)
    errors = [record for record in records if record.kind == TYPE_ERROR]
    if errors:
        causes = errors[-1].error()["causes"]
        board.check(causes & cause, f"{name}: error record causes {causes:#x}, expected bit {cause:#x}")
    abort = await test.apb.read(regs.SWEEP_ABORT)
    board.check((abort & 0xF) == status and (abort >> 16) & 1 and ((abort >> 8) & 0xFF) == descriptor.tag, f"{name}: SWEEP_ABORT {abort:#x}")
    irq_status = await test.apb.read(regs.IRQ_STATUS)
    board.check(irq_status & regs.IRQ_SWEEP_ABNORMAL, f"{name}: IRQ_STATUS {irq_status:#x} lacks the abnormal-end bit")
    await test.apb.write(regs.IRQ_STATUS, 0x1F)
    return records, abort


async def clean_search_after(test, name, tag):
    """A short clean search must still run and match the model."""
    quiet_feedline(test)
    test.feedline.resonators = [resonator_at(40.3)]
    descriptor = single_tone(test.build, tag, points=64)
    config = await prepare(test, descriptor)
    result = await run_search(test, descriptor, config, name)
    return result


# OVERRANGE IN THE MIDDLE OF A DWELL
@test(timeout_time=30, timeout_unit="ms")
class OverrangeMidDwell(LurioTest):
    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(60.2)]
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 3, points=64)
        config = await prepare(self, descriptor)
        middle = descriptor.settle_cycles(self.build) - D_TONE + descriptor.dwell_cycles(self.build) // 2

        def force(event):
            self.loop.forced_over[event.cycle + middle] = 1

        fired = on_step(self, 21, 0, force)
        result = await run_search(self, descriptor, config, "overrange")
        board.check(bool(fired), "step 21 never reached the DAC port")
        rows = result.rows
        board.check(all(point.flags & FLAG_RETRIED for step in range(16, 32) if step in rows for point in rows[step]), "segment 1 points not flagged retried")
        board.check(not any(point.flags & FLAG_ADC_OVER for step in range(16, 32) if step in rows for point in rows[step]), "released points of segment 1 still carry adc_over")
        words = [record.segment() for record in result.report if record.kind == 0x04 and record.header.info == 1]
        board.check(words and words[0]["clip_retries"] == 1 and words[0]["verdict"] == VERDICT_RELEASE and words[0]["attenuation"] == 1, f"segment 1 state {words}")


# NEAR-ZERO REFERENCE
@test(timeout_time=40, timeout_unit="ms")
class NearZeroReference(LurioTest):
    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(30.4)]
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 4, points=64, divide=True, trace_normalized=True, reference_base=REFERENCE_BASE)
        references = await through_reference(self, descriptor)
        for step in (10, 50):
            self.memory.write_word(REFERENCE_BASE + 8 * step, 0)
            references[(step, 0)] = 0j
        coverage.sample_event("near_zero_reference")
        config = await prepare(self, descriptor, divide=True)
        result = await run_search(self, descriptor, config, "near-zero reference", references)
        clamped = [record.header.info for record in result.trace if record.kind == 0x01 and record.points()[0].flags & (1 << 3)]
        board.check(clamped == [10, 50], f"clamp flag on steps {clamped}, expected [10, 50]")


# TWO RESONANCES CLOSER THAN ONE STEP
@test(timeout_time=30, timeout_unit="ms")
class CloseResonances(LurioTest):
    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(50.2), resonator_at(50.8, loaded_q=12_000)]
        coverage.sample_event("close_resonances")
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 5, points=128)
        config = await prepare(self, descriptor)
        result = await run_search(self, descriptor, config, "close resonances")
        matched, missed, extra = match_dips(descriptor, result, 0.1)
        board.check(not missed and not extra, f"close resonances: missed {missed}, extra {extra}")
        board.check(len(result.dut_dips) == 1, f"close resonances reported as {len(result.dut_dips)} dips, the model sees one")


# RESET DURING AN AXI BURST
@test(timeout_time=30, timeout_unit="ms")
class ResetDuringBurst(LurioTest):
    async def body(self):
        board = self.scoreboard
        dut = self.dut
        quiet_feedline(self)
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 6, points=128)
        await prepare(self, descriptor)
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        self.memory.set_backpressure(0.5)
        await self.host.push(descriptor)
        for _ in range(100_000):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_axi_wvalid.value) and not int(dut.m_axi_wlast.value):
                break
        else:
            board.fail("no multi-beat write burst seen")
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        coverage.sample_event("reset_mid_axi")
        for _ in range(4):
            await RisingEdge(dut.clk)
            await ReadOnly()
            valids = [int(getattr(dut, name).value) for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid")]
            board.check(not any(valids), f"AXI valid during reset {valids}")
            board.check(int(dut.pready.value) == 0, "pready during reset")
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.apb.restart()
        self.memory.set_backpressure(0.0)
        status = await self.apb.read(regs.STATUS)
        board.check(status == 0, f"STATUS {status:#x} after reset")
        for ring in (regs.RING_TRACE, regs.RING_REPORT):
            head = await self.apb.read(regs.ring_base(ring) + 8)
            board.check(head == 0, f"ring {ring} head {head:#x} after reset")
        await self.host.setup_rings()
        await clean_search_after(self, "search after reset", 7)


# LO UNLOCK IN THE MIDDLE OF A SEGMENT
@test(timeout_time=30, timeout_unit="ms")
class LoUnlockMidSegment(LurioTest):
    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(45.5)]
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 8, points=64)
        config = await prepare(self, descriptor)

        def unlock(event):
            self.loop.lock_low.update(range(event.cycle + 5, event.cycle + 400))
            coverage.sample_event("lo_unlock")

        on_step(self, 38, 0, unlock)
        result = await run_search(self, descriptor, config, "lo unlock")
        words = [record.segment() for record in result.report if record.kind == 0x04 and record.header.info == 2]
        board.check(words and words[0]["unlock_seen"] == 1 and words[0]["verdict"] == VERDICT_RELEASE and words[0]["attenuation"] == 0, f"segment 2 state {words}")
        rows = result.rows
        board.check(all(point.flags & FLAG_UNLOCK for step in range(32, 48) if step in rows for point in rows[step]), "model does not flag segment 2 unlock")
        labels = [event.label for event in self.loop.tracker.events]
        board.check(labels.count((32, 0)) == 2, f"segment 2 was started {labels.count((32, 0))} times, expected 2 (re-measure after relock)")


# MISSING ADC BEATS
class GapTest(LurioTest):
    twice = False

    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(50.5)]
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 18, points=64)
        config = await prepare(self, descriptor)
        middle = descriptor.settle_cycles(self.build) - D_TONE + 1

        def drop(event):
            self.loop.gaps.update(range(event.cycle + middle, event.cycle + middle + 2))
            coverage.sample_event("adc_gap")

        on_step(self, 5, 0, drop)
        if self.twice:
            labels = []

            def second(event):
                labels.append(event.label)
                if event.label == (5, 0) and labels.count((5, 0)) == 2:
                    drop(event)

            self.loop.tracker.listeners.append(second)
        result = await run_search(self, descriptor, config, "adc gap")
        words = [record.segment() for record in result.report if record.kind == 0x04 and record.header.info == 0]
        verdict = 5 if self.twice else VERDICT_RELEASE
        board.check(words and words[0]["gap_retries"] == 1 and words[0]["gap_seen"] == 1 and words[0]["verdict"] == verdict, f"segment 0 state {words}")


@test(timeout_time=30, timeout_unit="ms")
class AdcGapRemeasured(GapTest):
    twice = False


@test(timeout_time=30, timeout_unit="ms")
class AdcGapReleasedFlagged(GapTest):
    twice = True


# BUS TIME-OUT
@test(timeout_time=30, timeout_unit="ms")
class BusTimeout(LurioTest):
    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        await self.host.setup_rings()
        await self.apb.write(regs.BUS_TIMEOUT, 64)
        await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_BUS_FAULT)
        self.memory.ram.write_if.b_channel.set_pause_generator(itertools.repeat(True))
        descriptor = single_tone(self.build, 19, points=64)
        await prepare(self, descriptor)
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        await self.host.push(descriptor)
        try:
            await self.host.wait_sweep_idle(20_000)
        except TimeoutError as problem:
            board.fail(f"job with a bus fault did not end: {problem}")
        status = await self.host.status()
        board.check(status & regs.STATUS_BUS_FAULT, f"STATUS {status:#x} lacks the bus fault")
        irq_status = await self.apb.read(regs.IRQ_STATUS)
        board.check(irq_status & regs.IRQ_BUS_FAULT, f"IRQ_STATUS {irq_status:#x} lacks the bus fault")
        board.check(int(self.dut.irq.value) == 1, "irq low with the bus fault enabled")
        run = await self.apb.read(regs.SWEEP_RUN)
        board.check(((run >> 24) & 0xF) == 5 and ((run >> 16) & 0xFF) == 19, f"SWEEP_RUN {run:#x} after the bus fault")
        coverage.sample_event("bus_fault")

        # later jobs end the same way until reset
        descriptor.tag = 20
        await self.host.push(descriptor)
        try:
            await self.host.wait_sweep_idle(20_000)
        except TimeoutError as problem:
            board.fail(f"job after the bus fault did not end: {problem}")
        run = await self.apb.read(regs.SWEEP_RUN)
        board.check(((run >> 24) & 0xF) == 5 and ((run >> 16) & 0xFF) == 20, f"SWEEP_RUN {run:#x} for a job after the bus fault")
        self.memory.ram.write_if.b_channel.set_pause_generator(None)
        self.memory.ram.write_if.b_channel.pause = False
        await self.reset()
        self.apb.restart()
        status = await self.host.status()
        board.check(not status & regs.STATUS_BUS_FAULT, f"STATUS {status:#x} keeps the bus fault after reset")
        await self.host.setup_rings()
        await clean_search_after(self, "search after bus fault", 21)


# AXI ERROR RESPONSES
class AxiErrorTest(LurioTest):
    response = SLVERR
    direction = "write"

    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        await self.host.setup_rings()
        trace = self.host.rings[regs.RING_TRACE]
        if self.direction == "write":
            descriptor = single_tone(self.build, 9, points=64)
            fault = self.memory.add_fault(trace.base + 0x100, trace.base + 0x200, self.response, reads=False)
        else:
            descriptor = single_tone(self.build, 9, points=64, divide=True, reference_base=REFERENCE_BASE)
            await through_reference(self, descriptor)
            fault = self.memory.add_fault(REFERENCE_BASE + 0x100, REFERENCE_BASE + 0x200, self.response, writes=False)
        await prepare(self, descriptor, divide=self.direction != "write")
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        await self.host.push(descriptor)
        records, abort = await abnormal_end(self, descriptor, STATUS_AXI, CAUSE_AXI, f"{self.direction} {self.response}")
        board.check(fault.hits > 0, "the faulty range was never accessed")
        failed = [error for error in self.memory.errors]
        board.check(((abort >> 4) & 3) == self.response, f"SWEEP_ABORT response field {(abort >> 4) & 3}, expected {self.response}")
        address = await self.apb.read(regs.SWEEP_FAIL_ADDR)
        board.check(failed and address == failed[0][1], f"SWEEP_FAIL_ADDR {address:#x}, first failed transaction {failed[:1]}")
        for write, _, response in failed:
            coverage.sample_axi(write, response)
        self.memory.faults.clear()
        await clean_search_after(self, "search after AXI error", 10)


@test(timeout_time=30, timeout_unit="ms")
class AxiWriteSlverr(AxiErrorTest):
    response = SLVERR


@test(timeout_time=30, timeout_unit="ms")
class AxiWriteDecerr(AxiErrorTest):
    response = DECERR


@test(timeout_time=40, timeout_unit="ms")
class AxiReferenceReadSlverr(AxiErrorTest):
    response = SLVERR
    direction = "read"


# FULL TRACE RING
class FullRingTest(LurioTest):
    comb_slots = 0

    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(20.5), resonator_at(70.3)]
        small_trace = 0x400
        await self.host.setup_rings(trace_size=small_trace)
        if self.comb_slots:
            descriptor = comb(self.build, 11, min(self.comb_slots, self.build.num_slots))
        else:
            descriptor = single_tone(self.build, 11, points=128)
        config = await prepare(self, descriptor, amplitude=AMPLITUDE // len(descriptor.slots(self.build)))
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        first_event = len(self.loop.tracker.events)
        await self.host.push(descriptor)
        stalled = await self._hold_full(descriptor)
        board.check(stalled, "the sweep never stalled on the full trace ring")
        if stalled:
            coverage.sample_event("trace_ring_full")
        traces = []
        while True:
            traces += await self.host.collect(regs.RING_TRACE)
            status = await self.host.status()
            if not status & regs.STATUS_SWEEP_ACTIVE:
                break
            await ClockCycles(self.dut.clk, 200)
        traces += await self.host.collect(regs.RING_TRACE)
        self.host.rings[regs.RING_TRACE].records = traces
        model = SweepModel(descriptor, self.build, self.loop, config)
        problems = []
        rows, _ = expected_trace(model, model.attempts(self.loop.tracker.events[first_event:]), problems)
        for problem in problems:
            board.fail(f"full ring: {problem}")
        board.check(len(rows) == descriptor.points, f"model saw {len(rows)} steps")
        compare_raw(board, rows, [record for record in traces if record.kind == 0x01], "full ring")
        report = await self.host.collect(regs.RING_REPORT)
        check_job_end(board, report, descriptor.tag, 0, descriptor.points * len(descriptor.slots(self.build)), "full ring", descriptor)

    async def _hold_full(self, descriptor):
        """Leave the tail alone until the head stops moving for a long time with the job active."""
        last = None
        still = 0
        for _ in range(400):
            await ClockCycles(self.dut.clk, 100)
            head = await self.apb.read(regs.ring_base(regs.RING_TRACE) + 8)
            status = await self.host.status()
            if not status & regs.STATUS_SWEEP_ACTIVE:
                return False
            still = still + 1 if head == last else 0
            last = head
            if still >= 20:
                return True
        return False


@test(timeout_time=60, timeout_unit="ms")
class TraceRingFullSingleTone(FullRingTest):
    comb_slots = 0


@test(timeout_time=60, timeout_unit="ms")
class TraceRingFullComb(FullRingTest):
    comb_slots = 4


# DIP ON A COMB SUB-BAND BOUNDARY
@test(timeout_time=40, timeout_unit="ms")
class CombBoundaryDip(LurioTest):
    """Needs the stitch pass: the dip must be reported once, by the lower sub-band, as stitched."""

    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        await self.host.setup_rings()
        descriptor = comb(self.build, 22, 3, points=64, dwell=16)
        start_hz = descriptor.start / 2**32 * self.build.sample_rate
        step_hz = descriptor.step / 2**32 * self.build.sample_rate
        boundary = descriptor.points  # first step of sub-band 1, counted from the comb start
        self.feedline.resonators = [resonator_at(boundary + 0.4, loaded_q=5_000, start_hz=start_hz, step_hz=step_hz)]
        config = await prepare(self, descriptor, amplitude=5000)
        result = await run_search(self, descriptor, config, "comb boundary dip")
        near = [dip for dip in result.dut_dips if abs(dip["left_step"] + 64 * (dip["slot"] - descriptor.slots(self.build)[0]) - boundary) < 8]
        board.check(len(near) == 1, f"boundary dip reported {len(near)} times, expected once")
        if near:
            board.check(near[0]["flags"] & DIP_STITCHED and near[0]["slot"] == descriptor.slots(self.build)[0], f"boundary dip {near[0]} not stitched by the lower sub-band")


# PULSE-SIDE JOBS
@test(timeout_time=5, timeout_unit="ms")
class PulseJobRefused(LurioTest):
    """A readout job with no shots and no play length ends at once with a descriptor error."""

    async def body(self):
        board = self.scoreboard
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 23, points=16, job_type=2)
        await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_PULSE_ABNORMAL)
        await self.host.push(descriptor)
        await self.host.wait_sweep_idle(20_000)
        await ClockCycles(self.dut.clk, 200)
        records = await self.host.collect(regs.RING_READOUT)
        check_job_end(board, records, 23, STATUS_DESCRIPTOR, None, "readout job", descriptor)
        run = await self.apb.read(regs.PULSE_RUN)
        board.check(((run >> 16) & 0xFF) == 23 and ((run >> 24) & 0xF) == STATUS_DESCRIPTOR, f"PULSE_RUN {run:#x}")
        irq_status = await self.apb.read(regs.IRQ_STATUS)
        board.check(irq_status & regs.IRQ_PULSE_ABNORMAL, f"IRQ_STATUS {irq_status:#x}")
        board.check(int(self.dut.irq.value) == 1, "irq low with the pulse abnormal end enabled")
        board.check(int(self.dut.fb_valid.value) == 0 and int(self.dut.trigger_out.value) == 0, "feedback or trigger output active")


# HOST ABORT AND WATCHDOG
@test(timeout_time=30, timeout_unit="ms")
class HostAbort(LurioTest):
    async def body(self):
        quiet_feedline(self)
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 12, points=256)
        await prepare(self, descriptor)
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        await self.host.push(descriptor)
        await ClockCycles(self.dut.clk, 2000)
        await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
        coverage.sample_event("host_abort")
        await abnormal_end(self, descriptor, STATUS_ABORT, CAUSE_ABORT, "host abort")
        await clean_search_after(self, "search after abort", 13)


@test(timeout_time=30, timeout_unit="ms")
class Watchdog(LurioTest):
    async def body(self):
        quiet_feedline(self)
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 14, points=256, watchdog=3000)
        await prepare(self, descriptor)
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        await self.host.push(descriptor)
        coverage.sample_event("watchdog")
        await abnormal_end(self, descriptor, STATUS_WATCHDOG, CAUSE_WATCHDOG, "watchdog")
        await clean_search_after(self, "search after watchdog", 15)


# HALT WITH A SEGMENT RECORD WAITING
@test(timeout_time=40, timeout_unit="ms")
class HaltWithSegmentRecordWaiting(LurioTest):
    """A report ring that the host leaves full backs segment records up to the sequencer, then the host aborts."""

    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        await self.host.setup_rings(report_size=0x80)
        descriptor = single_tone(self.build, 24, points=512)
        await prepare(self, descriptor)
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        await self.host.push(descriptor)

        # Wait until a segment record has been offered and refused for a long time
        record = self.dut.seg_records
        waiting = 0
        for _ in range(100_000):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            waiting = waiting + 1 if int(record.valid.value) and not int(record.ready.value) else 0
            if waiting >= 200:
                break
        board.check(waiting >= 200, "no segment record was held back by the full report ring")
        await RisingEdge(self.dut.clk)
        await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
        coverage.sample_event("host_abort")

        # The host empties the report ring until the job has ended
        records = []
        for _ in range(400):
            records += await self.host.collect(regs.RING_REPORT)
            await self.host.collect(regs.RING_TRACE)
            status = await self.host.status()
            if (status & 0x1F) == 0 and not status & regs.STATUS_SWEEP_ACTIVE:
                break
            await ClockCycles(self.dut.clk, 100)
        await ClockCycles(self.dut.clk, 200)
        records += await self.host.collect(regs.RING_REPORT)
        check_job_end(board, records, descriptor.tag, STATUS_ABORT, None, "halt with a waiting segment record", descriptor)
        kinds = [record.kind for record in records]
        board.check(TYPE_ERROR in kinds and TYPE_SEGMENT not in kinds[kinds.index(TYPE_ERROR):], f"segment record after the abort ({kinds[-6:]})")
        await self.apb.write(regs.IRQ_STATUS, 0x1F)
        await clean_search_after(self, "search after a halt with a waiting segment record", 25)


# CLIPPED SEGMENT RETRIED THREE TIMES
@test(timeout_time=40, timeout_unit="ms")
class ClippedSegmentJoinsNeighbours(LurioTest):
    async def body(self):
        board = self.scoreboard
        quiet_feedline(self, noise=0.5)
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 16, points=64, divide=True, trace_normalized=True, reference_base=REFERENCE_BASE)
        references = await through_reference(self, descriptor)
        self.feedline.resonators = [resonator_at(8.5)]

        def gain_for(event):
            if isinstance(event.label, tuple):
                step, attenuation = event.label
                self.loop.extra_gain = 40.0 if 16 <= step < 32 and attenuation < 3 else 1.0

        self.loop.tracker.listeners.append(gain_for)
        config = await prepare(self, descriptor, divide=True)
        result = await run_search(self, descriptor, config, "clipped segment", references)
        words = [record.segment() for record in result.report if record.kind == 0x04 and record.header.info == 1]
        board.check(words and words[0]["clip_retries"] == 3 and words[0]["attenuation"] == 3 and words[0]["verdict"] == VERDICT_RELEASE, f"segment 1 state {words}")
        worst = result.norm_error
        self.logger.info(f"clipped segment: normalization error {worst}")


# WATCHDOG WITH THE WRITE CHANNEL STALLED
@test(timeout_time=40, timeout_unit="ms")
class WatchdogWithStalledBus(LurioTest):
    """The AXI write address channel is held off past the watchdog, with the bus timeout off.

    The trace ring keeps a burst in flight, so the job can never write its end
    records. The watchdog must still end it within twice its length, with
    status 2 in SWEEP_RUN, and a search after the stall must run normally.
    """

    async def body(self):
        board = self.scoreboard
        quiet_feedline(self)
        await self.host.setup_rings()
        await self.apb.write(regs.BUS_TIMEOUT, 0)
        watchdog = 3000
        descriptor = single_tone(self.build, 22, points=128, watchdog=watchdog)
        await prepare(self, descriptor)
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        address = self.memory.ram.write_if.aw_channel
        address.pause = True
        pushed = self.loop.cycle
        await self.host.push(descriptor)
        ended = None
        while self.loop.cycle < pushed + 2 * watchdog + 400:
            run = await self.apb.read(regs.SWEEP_RUN)
            if (run >> 16) & 0xFF == descriptor.tag and not run & (1 << 8):
                ended = self.loop.cycle
                break
            await ClockCycles(self.dut.clk, 16)
        board.check(ended is not None, f"search still running {2 * watchdog + 400} cycles after its push, with a watchdog of {watchdog}")
        run = await self.apb.read(regs.SWEEP_RUN)
        board.check((run >> 24) & 0xF == STATUS_WATCHDOG, f"SWEEP_RUN {run:#x}, expected end status {STATUS_WATCHDOG}")
        abort = await self.apb.read(regs.SWEEP_ABORT)
        board.check((abort & 0xF) == STATUS_WATCHDOG and ((abort >> 8) & 0xFF) == descriptor.tag, f"SWEEP_ABORT {abort:#x}")
        address.pause = False
        await ClockCycles(self.dut.clk, 400)
        await self.host.collect(regs.RING_TRACE)
        report = await self.host.collect(regs.RING_REPORT)
        kinds = [record.kind for record in report if record.header.tag == descriptor.tag]
        board.check(TYPE_ERROR not in kinds, f"end records of the stalled search reached the report ring: {kinds}")
        await clean_search_after(self, "search after the stall", 23)


@pytest.mark.parametrize("case", ["OverrangeMidDwell", "NearZeroReference", "CloseResonances", "ResetDuringBurst", "LoUnlockMidSegment", "AdcGapRemeasured", "AdcGapReleasedFlagged", "BusTimeout", "AxiWriteSlverr", "AxiWriteDecerr", "AxiReferenceReadSlverr", "TraceRingFullSingleTone", "TraceRingFullComb", "CombBoundaryDip", "PulseJobRefused", "HostAbort", "Watchdog", "HaltWithSegmentRecordWaiting", "ClippedSegmentJoinsNeighbours", "WatchdogWithStalledBus"])
@pytest.mark.parametrize("small", [0, 1])
def test_corners(small, case):
    run_top("test_corners", small, testcase=case)
