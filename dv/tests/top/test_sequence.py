from collections import deque
from dataclasses import dataclass, field

import pytest
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env.apb import raw_access
from env.env import CLOCK_NS, LurioTest
from env.loop import pack_lanes, unpack_lanes
from env.sweep_check import D_TONE
from model import registers as regs
from model.descriptor import JOB_READOUT, JOB_SEQUENCE, Descriptor
from model.records import STATUS_ABORT, STATUS_DESCRIPTOR, STATUS_OK, STATUS_WATCHDOG, TYPE_DONE, TYPE_ERROR
from tests.top.search_common import hz_to_word
from tests.top.top_runner import run_top

# SPECIFICATION FIGURES
# Instruction set and pulse-side job timing from *Interface specification*,
# sections *Pulse-side jobs*, *Sequence job* and *Quiet time*, and the readout
# engine's latencies from section *Readout engine*.
OP_PLAY = 0x1
OP_ACQUIRE = 0x2
OP_WAIT = 0x3
OP_BRANCH = 0x4
OP_TRIGGER = 0x5
OP_LOOP = 0x6
OP_NEXT = 0x7
OP_END = 0x8
STACK_DEPTH = 4
PROGRAM_DEPTH = 256
MAX_LENGTH = 1024

PLAY_TO_DAC = 12
ACQ_TO_WINDOW = 3
WINDOW_END_TO_RESULT = 13
WINDOW_END_TO_FEEDBACK = 14
PLAY_ACTIVE_TAIL = 3
TRIGGER_SYNC = 2
RINGDOWN_RESET = 256

STATUS_PROGRAM = 7
CAUSE_BIT = {
    "axi": 0,
    "bus_fault": 1,
    "watchdog": 2,
    "descriptor": 3,
    "fifo": 4,
    "candidates": 5,
    "abort": 6,
    "illegal": 7,
    "stack_overflow": 8,
    "stack_underflow": 9,
    "pc_overrun": 10,
    "overlap": 11,
}
TYPE_SHOT = 0x10
RINGDOWN = 0x13C
MEM_ENVELOPE = 0
MEM_WEIGHT = 1
MEM_PROGRAM = 2
MEM_DESIGN_LIST = 3

LOOP_DELAY = 4
TONE_AMPLITUDE = 16000
STATE_THRESHOLD = 5000  # an aligned pulse integrates to about 2^18, leakage to a few counts


# INSTRUCTION ENCODING
def play(slots, row, length):
    return (OP_PLAY << 60) | (slots & 0xFFFF) | ((row & 0x3FF) << 16) | ((length & 0x7FF) << 32)


def acquire(slots, row, length, delay, record=True):
    return (
        (OP_ACQUIRE << 60)
        | (slots & 0xFFFF)
        | ((row & 0x3FF) << 16)
        | (int(record) << 26)
        | ((length & 0x7FF) << 32)
        | ((delay & 0xFFFF) << 44)
    )


def wait(count, free=False):
    return (OP_WAIT << 60) | (count & 0xFFFFFFFF) | (int(free) << 34)


def wait_trigger(free=False):
    return (OP_WAIT << 60) | (1 << 32) | (int(free) << 34)


def wait_result():
    return (OP_WAIT << 60) | (2 << 32)


def branch(select, value, target):
    return (OP_BRANCH << 60) | (select & 0xFFFF) | ((value & 0xFFFF) << 16) | ((target & 0xFF) << 32)


def trigger(width):
    return (OP_TRIGGER << 60) | (width & 0xFF)


def loop(count):
    return (OP_LOOP << 60) | (count & 0xFFFF)


def next_():
    return OP_NEXT << 60


def end():
    return OP_END << 60


# PULSE DESCRIPTORS
@dataclass
class PulseJob:
    kind: int = JOB_SEQUENCE
    tag: int = 0
    done_irq: bool = True
    slot_mask: int = 0xFFFF
    play_row: int = 0
    play_length: int = 1
    acq_row: int = 0
    acq_length: int = 1
    period: int = 1
    watchdog: int = 0
    shots: int = 0
    program_start: int = 0
    integrals: bool = False
    free_gaps: bool = False
    acq_delay: int = 0

    def words(self):
        return [
            (self.kind & 3) | (int(self.done_irq) << 6) | ((self.tag & 0xFF) << 8),
            self.slot_mask & 0xFFFF,
            (self.play_row & 0x3FF) | ((self.play_length & 0x7FF) << 16),
            (self.acq_row & 0x3FF) | ((self.acq_length & 0x7FF) << 16),
            self.period & 0xFFFFFF,
            self.watchdog & 0xFFFFFFFF,
            (self.shots & 0xFFFF) | ((self.program_start & 0xFF) << 16),
            (int(self.integrals) << 8) | (int(self.free_gaps) << 9) | ((self.acq_delay & 0xFFFF) << 16),
        ]


# SEQUENCER MODEL
@dataclass
class Outcome:
    plays: list = field(default_factory=list)  # (issue cycle, slots, row, length)
    acquisitions: list = field(default_factory=list)  # (issue cycle, slots, length, delay, record, result cycle)
    triggers: list = field(default_factory=list)  # [first, last] cycles of trigger_out high
    free: list = field(default_factory=list)  # [first, last] cycles of free time at least R before the end
    busy: list = field(default_factory=list)  # [first, last] cycles with a command outstanding or a slot busy
    end: int = None  # END cycle
    error: str = None
    error_cycle: int = None
    hang: bool = False
    executed: list = field(default_factory=list)  # (cycle, address)

    def trigger_cycles(self):
        cycles = set()
        for first, last in self.triggers:
            cycles.update(range(first, last + 1))
        return cycles

    def quiet_cycles(self, first, last):
        """Cycles first..last in which the pulse side may be quiet."""
        quiet = set()
        for low, high in self.free:
            quiet.update(range(max(low, first), min(high, last) + 1))
        for low, high in self.busy:
            quiet.difference_update(range(low, high + 1))
        return quiet


def run_program(program, start, ringdown, first_cycle, slot_mask, build, trigger_edges=(), mask_of=None, limit=200_000):
    """Instruction cycles of a program, from the first instruction cycle on.

    mask_of(slots) gives the state mask that an acquisition on these slots reports.
    """
    out = Outcome()
    allowed = slot_mask & build.mask_bits
    edges = sorted(trigger_edges)
    cycle = first_cycle
    pc = start
    stack = []
    results = []  # (result cycle, mask)
    play_until = -1
    acq_until = -1

    def fail(cause, at):
        out.error = cause
        out.error_cycle = at

    while cycle < first_cycle + limit:
        word = program.get(pc, 0)
        opcode = (word >> 60) & 0xF
        out.executed.append((cycle, pc))
        following = pc + 1
        if opcode in (OP_PLAY, OP_ACQUIRE):
            length = (word >> 32) & 0x7FF
            if length == 0 or length > MAX_LENGTH:
                fail("illegal", cycle)
                break
            slots = word & 0xFFFF & allowed
            issue = cycle + 1
            if opcode == OP_PLAY:
                if issue <= play_until:
                    fail("overlap", issue + 1)
                    break
                play_until = issue + length + PLAY_ACTIVE_TAIL
                out.plays.append((issue, slots, (word >> 16) & 0x3FF, length))
                out.busy.append((issue, play_until))
            else:
                delay = (word >> 44) & 0xFFFF
                if issue <= acq_until:
                    fail("overlap", issue + 1)
                    break
                last_beat = issue + ACQ_TO_WINDOW - 1 + delay + length
                acq_until = last_beat + WINDOW_END_TO_RESULT
                mask = mask_of(slots) if mask_of else 0
                results.append((acq_until, mask))
                out.acquisitions.append((issue, slots, length, delay, bool((word >> 26) & 1), acq_until))
                out.busy.append((issue, acq_until))
            cycle += 1
        elif opcode == OP_WAIT:
            count = (word & 0xFFFFFFFF) or 1
            mode = (word >> 32) & 3
            free = bool((word >> 34) & 1)
            if mode == 0:
                if free and cycle + 1 <= cycle + count - 1 - ringdown:
                    out.free.append((cycle + 1, cycle + count - 1 - ringdown))
                cycle += count
            elif mode == 1:
                later = [edge for edge in edges if edge >= cycle]
                if not later:
                    out.hang = True
                    break
                edge = later[0]
                if free:
                    if edge >= cycle + 1:
                        out.free.append((cycle + 1, edge))
                    cycle = edge + 1 + ringdown
                else:
                    cycle = edge + 1
            elif mode == 2:
                cycle = max(cycle, acq_until) + 1
            else:
                fail("illegal", cycle)
                break
        elif opcode == OP_BRANCH:
            mask = 0
            for at, value in results:
                if at < cycle:
                    mask = value
            select = word & 0xFFFF
            value = (word >> 16) & 0xFFFF
            if (mask & select) == value:
                following = (word >> 32) & 0xFF
            cycle += 1
        elif opcode == OP_TRIGGER:
            width = (word & 0xFF) or 1
            out.triggers = [(first, min(last, cycle)) for first, last in out.triggers if first <= cycle]
            out.triggers.append((cycle + 1, cycle + width))
            cycle += 1
        elif opcode == OP_LOOP:
            if len(stack) == STACK_DEPTH:
                fail("stack_overflow", cycle)
                break
            stack.append([pc + 1, (word & 0xFFFF) or 1])
            cycle += 1
        elif opcode == OP_NEXT:
            if not stack:
                fail("stack_underflow", cycle)
                break
            if stack[-1][1] > 1:
                stack[-1][1] -= 1
                following = stack[-1][0]
            else:
                stack.pop()
            cycle += 1
        elif opcode == OP_END:
            out.end = cycle
            break
        else:
            fail("illegal", cycle)
            break
        if following >= PROGRAM_DEPTH:
            fail("pc_overrun", cycle)
            break
        pc = following
    return out


def run_readout(job, ringdown, first_cycle, build):
    """Shot issues, free gaps and the END cycle of a readout job."""
    out = Outcome()
    slots = job.slot_mask & build.mask_bits
    for shot in range(job.shots):
        cycle = first_cycle + shot * job.period
        issue = cycle + 1
        last_beat = issue + ACQ_TO_WINDOW - 1 + job.acq_delay + job.acq_length
        result = last_beat + WINDOW_END_TO_RESULT
        out.plays.append((issue, slots, job.play_row, job.play_length))
        out.acquisitions.append((issue, slots, job.acq_length, job.acq_delay, True, result))
        out.busy.append((issue, max(issue + job.play_length + PLAY_ACTIVE_TAIL, result)))
        if job.free_gaps and job.period - 1 - ringdown >= 1:
            out.free.append((cycle + 1, cycle + job.period - 1 - ringdown))
    out.end = first_cycle + job.shots * job.period
    return out


# TESTBENCH
class LoopbackFeedline:
    """ADC beat of cycle c is the DAC beat of cycle c - L. Also logs the pulse-side ports."""

    def __init__(self, dut, lanes, delay=LOOP_DELAY):
        self.dut = dut
        self.lanes = lanes
        self.delay = delay
        self.cycle = 0
        self.dac = {}  # cycle -> (I lanes, Q lanes)
        self.trigger_out = set()
        self.feedback = {}  # cycle -> fb_mask with fb_valid high
        self.trigger_in = {}  # cycle -> level driven from this cycle on
        self.in_reset = set()
        self.tracker = type("NoTracker", (), {"mismatches": []})()

    def audible(self, cycle):
        beat = self.dac.get(cycle)
        return beat is not None and (any(beat[0]) or any(beat[1]))

    def audible_cycles(self, first, last):
        return [cycle for cycle in range(first, last + 1) if self.audible(cycle)]

    async def run(self):
        dut = self.dut
        pipe = deque([([0] * self.lanes, [0] * self.lanes)] * self.delay, maxlen=self.delay)
        dut.adc_over.value = 0
        dut.adc_valid.value = 1
        dut.lo_lock.value = 1
        dut.trigger_in.value = 0
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            adc_i, adc_q = pipe[0]
            dut.adc_i.value = pack_lanes(adc_i)
            dut.adc_q.value = pack_lanes(adc_q)
            if cycle in self.trigger_in:
                dut.trigger_in.value = self.trigger_in[cycle]
            await ReadOnly()
            try:
                dac_i = unpack_lanes(dut.dac_i.value.to_unsigned(), self.lanes).tolist()
                dac_q = unpack_lanes(dut.dac_q.value.to_unsigned(), self.lanes).tolist()
                if not int(dut.rst_n.value):
                    self.in_reset.add(cycle)
                if int(dut.trigger_out.value):
                    self.trigger_out.add(cycle)
                if int(dut.fb_valid.value):
                    self.feedback[cycle] = int(dut.fb_mask.value)
            except ValueError:
                dac_i = dac_q = [0] * self.lanes
            self.dac[cycle] = (dac_i, dac_q)
            pipe.append((dac_i, dac_q))

    def pulse_trigger(self, cycle, width=3):
        """trigger_in high from cycle to cycle + width - 1. Returns the cycle of the edge the sequencer sees."""
        self.trigger_in[cycle] = 1
        self.trigger_in[cycle + width] = 0
        return cycle + TRIGGER_SYNC


class PulseTest(LurioTest):
    """Loopback feedline, port logs and pulse-side helpers."""

    async def run_phase(self):
        self.raise_objection()
        dut = self.dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0
        dut.rst_n.value = 0
        self.line = LoopbackFeedline(dut, self.build.lanes)
        self.loop = self.line
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.line.run())
        await RisingEdge(dut.clk)
        await self.reset()
        try:
            await self.body()
        finally:
            self.drop_objection()

    @property
    def now(self):
        return self.line.cycle

    async def load_program(self, words, start=0):
        await self.apb.write(regs.MEM_SELECT, MEM_PROGRAM)
        await self.apb.write(regs.MEM_ADDR, 2 * start)
        for word in words:
            await self.apb.write(regs.MEM_DATA, word & 0xFFFFFFFF)
            await self.apb.write(regs.MEM_DATA, word >> 32)
        return {start + index: word for index, word in enumerate(words)}

    async def load_rows(self, memory, rows):
        """rows: {row: {slot: value}}, other slots zero."""
        half = self.build.num_slots // 2
        await self.apb.write(regs.MEM_SELECT, memory)
        for row, values in rows.items():
            await self.apb.write(regs.MEM_ADDR, row * half)
            for pair in range(half):
                low = values.get(2 * pair, 0) & 0xFFFF
                high = values.get(2 * pair + 1, 0) & 0xFFFF
                await self.apb.write(regs.MEM_DATA, low | (high << 16))

    async def set_tone(self, slot, freq, amp, angle=0, threshold=0):
        base = regs.TONE_STAGE + 0x10 * slot
        await self.apb.write(base, freq)
        await self.apb.write(base + 4, amp)
        await self.apb.write(base + 8, angle)
        await self.apb.write(base + 12, threshold)
        await self.apb.write(regs.TONE_COMMIT, 1 << slot)

    async def push(self, job, error=False):
        for index, word in enumerate(job.words()):
            await self.apb.write(regs.DESC + 4 * index, word)
        await self.apb.write(regs.PUSH, 1, error=error)

    async def wait_pulse_idle(self, timeout_cycles, poll=32):
        waited = 0
        while True:
            status = await self.host.status()
            if (status & 0x1F) == 0 and not status & regs.STATUS_PULSE_ACTIVE:
                return
            if waited >= timeout_cycles:
                raise TimeoutError(f"pulse side still busy after {waited} cycles (STATUS {status:#x})")
            await ClockCycles(self.dut.clk, poll)
            waited += poll

    async def finish(self, job, timeout_cycles=100_000):
        """Wait for the job's end and return its readout ring records."""
        await self.wait_pulse_idle(timeout_cycles)
        await ClockCycles(self.dut.clk, 8)
        return await self.host.collect(regs.RING_READOUT)

    def check_end(self, records, job, status, causes=(), name="job", points=None):
        board = self.scoreboard
        kinds = [record.kind for record in records]
        if not board.check(len(records) >= 2 and kinds[-2:] == [TYPE_ERROR, TYPE_DONE], f"{name}: records {kinds[-6:]}, expected error and done last"):
            return None
        error, done = records[-2], records[-1]
        board.check(error.header.tag == job.tag and done.header.tag == job.tag, f"{name}: end record tags {error.header.tag}, {done.header.tag}")
        body = done.body[0]
        board.check((body & 0xF) == status, f"{name}: done status {body & 0xF}, expected {status}")
        if points is not None:
            board.check(((body >> 16) & 0xFFFF) == points, f"{name}: done record counts {(body >> 16) & 0xFFFF} acquisitions, expected {points}")
        seen = (error.body[2] >> 34) & 0xFFF
        expected = 0
        for cause in causes:
            expected |= 1 << CAUSE_BIT[cause]
        board.check(seen == expected, f"{name}: error causes {seen:#x}, expected {expected:#x}")
        board.check(error.body[0] == 0 and error.body[1] == 0, f"{name}: pulse error record counters {error.body[0]:#x} {error.body[1]:#x}")
        return done

    def anchor(self, after, name):
        """First cycle of trigger_out after the given cycle, minus one: the first instruction cycle of a program that starts with TRIGGER."""
        rises = sorted(cycle for cycle in self.line.trigger_out if cycle > after)
        if not self.scoreboard.check(rises, f"{name}: no trigger_out pulse"):
            return None
        return rises[0] - 1

    def check_triggers(self, outcome, first, last, name):
        got = {cycle for cycle in self.line.trigger_out if first <= cycle <= last}
        want = {cycle for cycle in outcome.trigger_cycles() if first <= cycle <= last}
        self.logger.info(f"{name}: trigger_out high in {len(got)} cycles, model {len(want)}")
        self.scoreboard.check(got == want, f"{name}: trigger_out high in {sorted(got)[:12]}..., expected {sorted(want)[:12]}... (differs at {sorted(got ^ want)[:6]})")

    def check_plays(self, outcome, first, last, name, lengths_on_dac=True):
        """Every DAC beat in first..last is sounding exactly in the model's play rows."""
        expected = set()
        for issue, slots, row, length in outcome.plays:
            if slots:
                expected.update(range(issue + PLAY_TO_DAC, issue + PLAY_TO_DAC + length))
        got = set(self.line.audible_cycles(first, last))
        want = {cycle for cycle in expected if first <= cycle <= last}
        self.logger.info(f"{name}: DAC sounds in {len(got)} beats, model {len(want)}")
        self.scoreboard.check(got == want, f"{name}: DAC sounds in {len(got)} beats, expected {len(want)} (first differences {sorted(got ^ want)[:6]})")


def tone_aligned(build):
    """A frequency word whose phase turns a whole number of times over the loop delay."""
    return (1 << 32) // (LOOP_DELAY * build.lanes)


async def plain_setup(test, rows=64):
    """Rings, a flat envelope and weight on slots 0 and 1, the loop-aligned tone on slot 0.

    Slot 1 sits a whole number of turns per 32-cycle window above slot 0, so slot 0's
    pulse integrates to almost nothing on slot 1 and only a pulse of its own lifts it
    over its threshold.
    """
    await test.host.setup_rings()
    await test.load_rows(MEM_ENVELOPE, {row: {0: 0xFFFF, 1: 0xFFFF} for row in range(rows)})
    await test.load_rows(MEM_WEIGHT, {row: {0: 1000, 1: 1000} for row in range(rows)})
    word = tone_aligned(test.build)
    grid = (1 << 32) // (32 * test.build.lanes)
    await test.set_tone(0, word, TONE_AMPLITUDE, threshold=STATE_THRESHOLD)
    await test.set_tone(1, word + 2 * grid, TONE_AMPLITUDE, threshold=STATE_THRESHOLD)


# READOUT JOB TIMING
@test(timeout_time=20, timeout_unit="ms")
class ReadoutShots(PulseTest):
    """Shots on the DAC port one period apart, one result per shot, and the job's records."""

    async def body(self):
        board = self.scoreboard
        await plain_setup(self)
        await self.apb.write(RINGDOWN, 40)
        job = PulseJob(kind=JOB_READOUT, tag=0x31, slot_mask=0x1, play_length=48, acq_length=48, acq_delay=9 + LOOP_DELAY, period=300, shots=4)
        start = self.now
        await self.push(job)
        records = await self.finish(job)
        plays = self.line.audible_cycles(start, self.now)
        if not board.check(plays, "readout: no play on the DAC port"):
            return
        first_instruction = plays[0] - PLAY_TO_DAC - 1
        outcome = run_readout(job, 40, first_instruction, self.build)
        self.check_plays(outcome, start, self.now, "readout")
        feedback = sorted(self.line.feedback)
        want = [result + 1 for *_, result in outcome.acquisitions]
        board.check(feedback == want, f"readout: fb_valid in {feedback}, expected {want}")
        board.check(all(self.line.feedback[cycle] & 1 for cycle in feedback), f"readout: slot 0 state {[self.line.feedback[c] for c in feedback]}, expected 1 for a played aligned tone")
        shots = [record for record in records if record.kind == TYPE_SHOT]
        board.check(len(shots) == job.shots and [record.header.info for record in shots] == list(range(job.shots)), f"readout: shot records {[record.header.info for record in shots]}")
        self.check_end(records, job, STATUS_OK, name="readout", points=job.shots)


# MID-CIRCUIT MEASUREMENT WITH FEEDBACK
def feedback_program(build):
    delay = 8 + LOOP_DELAY  # acquisition issued one cycle after the play
    return [
        trigger(1),  # 0
        play(0x1, 0, 32),  # 1
        acquire(0x3, 0, 32, delay),  # 2
        wait_result(),  # 3
        branch(0x3, 0x1, 8),  # 4: slot 0 measured 1 and slot 1 measured 0
        trigger(2),  # 5
        play(0x2, 0, 16),  # 6
        end(),  # 7
        trigger(6),  # 8
        play(0x1, 0, 16),  # 9
        end(),  # 10
    ]


@test(timeout_time=20, timeout_unit="ms")
class MidCircuitFeedback(PulseTest):
    """A measurement, a branch on its mask and a conditional pulse, with the slot played and then silent."""

    async def body(self):
        board = self.scoreboard
        await plain_setup(self)
        await self.apb.write(RINGDOWN, 0)
        program = await self.load_program(feedback_program(self.build))
        for case, mask in (("played", 0x3), ("silent", 0x2)):
            # slot 0 only sounds when the job's mask allows it, so its state follows the mask
            job = PulseJob(kind=JOB_SEQUENCE, tag=0x40 + mask, slot_mask=mask)
            start = self.now
            await self.push(job)
            records = await self.finish(job)
            first = self.anchor(start, case)
            if first is None:
                continue

            def mask_of(slots, played=bool(mask & 1)):
                return 0x1 if played and slots & 1 else 0

            outcome = run_program(program, 0, 0, first, mask, self.build, mask_of=mask_of)
            board.check(outcome.end is not None and outcome.error is None, f"{case}: model ends with {outcome.error}")
            self.check_triggers(outcome, start, self.now, case)
            self.check_plays(outcome, start, self.now, case)
            results = [result + 1 for *_, result in outcome.acquisitions]
            got = sorted(cycle for cycle in self.line.feedback if cycle > start)
            board.check(got == results, f"{case}: fb_valid in {got}, expected {results}")
            for cycle in got:
                board.check(self.line.feedback[cycle] == mask_of(0x3), f"{case}: fb_mask {self.line.feedback[cycle]:#x}, expected {mask_of(0x3):#x}")
            self.check_end(records, job, STATUS_OK, name=case, points=1)
            taken = [address for _, address in outcome.executed]
            board.check((8 in taken) == (case == "played"), f"{case}: model path {taken}")


# TRIGGER INPUT AND LOOPS
@test(timeout_time=20, timeout_unit="ms")
class TriggerWaitsAndLoops(PulseTest):
    """Waits on trigger_in with and without a free mark, and nested loops, seen on trigger_out."""

    async def body(self):
        ringdown = 24
        await self.host.setup_rings()
        await self.apb.write(RINGDOWN, ringdown)
        words = [
            trigger(1),  # 0
            wait_trigger(),  # 1
            trigger(3),  # 2
            wait_trigger(free=True),  # 3
            trigger(2),  # 4
            loop(3),  # 5
            trigger(1),  # 6
            wait(5),  # 7
            loop(2),  # 8
            trigger(2),  # 9
            wait(0),  # 10: a count of 0 is taken as 1
            next_(),  # 11
            next_(),  # 12
            trigger(0),  # 13: a width of 0 is taken as 1
            trigger(4),  # 14: restarts the pulse
            wait(3),  # 15
            end(),  # 16
        ]
        program = await self.load_program(words, start=20)
        job = PulseJob(kind=JOB_SEQUENCE, tag=0x51, slot_mask=0x1, program_start=20)
        start = self.now
        await self.push(job)
        # an edge before the first trigger wait is lost, the next ones are taken
        pushed = self.now
        early = self.line.pulse_trigger(pushed + 1)
        edges = [self.line.pulse_trigger(pushed + ringdown + 300), self.line.pulse_trigger(pushed + ringdown + 700)]
        records = await self.finish(job)
        first = self.anchor(start, "trigger waits")
        if first is None:
            return
        self.scoreboard.check(early < first, f"early trigger edge at {early} is not before the first instruction {first}")
        outcome = run_program(program, 20, ringdown, first, 1, self.build, trigger_edges=edges)
        self.scoreboard.check(outcome.end is not None, f"model does not reach END ({outcome.error}, hang {outcome.hang})")
        self.check_triggers(outcome, start, self.now, "trigger waits")
        self.check_end(records, job, STATUS_OK, name="trigger waits", points=0)


# PROGRAM ERRORS
ERROR_CASES = {
    "illegal_opcode": ([trigger(1), wait(4), 0x9 << 60, trigger(5), end()], "illegal"),
    "zero_word": ([trigger(1), 0], "illegal"),
    "wait_mode": ([trigger(1), (OP_WAIT << 60) | (3 << 32) | 4, trigger(5), end()], "illegal"),
    "play_length": ([trigger(1), play(0x1, 0, 0), trigger(5), end()], "illegal"),
    "acquire_length": ([trigger(1), acquire(0x1, 0, MAX_LENGTH + 1, 0), trigger(5), end()], "illegal"),
    "stack_overflow": ([trigger(1)] + [loop(2)] * (STACK_DEPTH + 1) + [trigger(5), end()], "stack_overflow"),
    "stack_underflow": ([trigger(1), loop(2), next_(), next_(), next_(), trigger(5), end()], "stack_underflow"),
    "overlap": ([trigger(1), play(0x1, 0, 100), wait(20), play(0x1, 0, 10), wait(200), trigger(5), end()], "overlap"),
}


@test(timeout_time=30, timeout_unit="ms")
class ProgramErrors(PulseTest):
    """Every program error ends the job with status 7 and its cause, and nothing runs after it."""

    async def body(self):
        board = self.scoreboard
        await plain_setup(self)
        await self.apb.write(RINGDOWN, 0)
        await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_PULSE_ABNORMAL)
        tag = 0x60
        cases = dict(ERROR_CASES)
        # the program counter runs off the end after a trigger at 255
        cases["pc_overrun"] = ({250: trigger(1), 251: wait(3), 252: trigger(2), 253: loop(2), 254: wait(2), 255: trigger(3)}, "pc_overrun")
        for name, (words, cause) in cases.items():
            if isinstance(words, dict):
                for address, word in words.items():
                    await self.load_program([word], start=address)
                program, start_address = words, min(words)
            else:
                program = await self.load_program(words)
                start_address = 0
            tag += 1
            job = PulseJob(kind=JOB_SEQUENCE, tag=tag, slot_mask=0x3, program_start=start_address)
            start = self.now
            await self.push(job)
            records = await self.finish(job)
            first = self.anchor(start, name)
            if first is None:
                continue
            outcome = run_program(program, start_address, 0, first, 0x3, self.build)
            board.check(outcome.error == cause, f"{name}: model stops with {outcome.error}, expected {cause}")
            # the trigger after the fault must never show, everything before it must
            self.check_triggers(outcome, start, self.now, name)
            if cause != "overlap":
                self.check_plays(outcome, start, self.now, name)
            self.check_end(records, job, STATUS_PROGRAM, causes=[cause], name=name)
            status = await self.apb.read(regs.IRQ_STATUS)
            board.check(status & regs.IRQ_PULSE_ABNORMAL, f"{name}: IRQ_STATUS {status:#x}")
            await self.apb.write(regs.IRQ_STATUS, 0x1F)
            run = await self.apb.read(regs.PULSE_RUN)
            board.check(((run >> 16) & 0xFF) == tag and ((run >> 24) & 0xF) == STATUS_PROGRAM, f"{name}: PULSE_RUN {run:#x}")


@test(timeout_time=30, timeout_unit="ms")
class HangsAndRefusals(PulseTest):
    """A wait that never ends meets the watchdog, a host abort stops a wait, and bad descriptors are refused."""

    async def body(self):
        board = self.scoreboard
        await plain_setup(self)
        await self.apb.write(RINGDOWN, 0)
        program = await self.load_program([trigger(1), wait_trigger(), trigger(5), end()])

        # WATCHDOG
        job = PulseJob(kind=JOB_SEQUENCE, tag=0x71, slot_mask=0x1, watchdog=3000)
        start = self.now
        await self.push(job)
        records = await self.finish(job)
        self.check_end(records, job, STATUS_WATCHDOG, causes=["watchdog"], name="watchdog")
        board.check(len([c for c in self.line.trigger_out if c > start]) == 1, "watchdog: trigger after the hung wait")

        # HOST ABORT
        job = PulseJob(kind=JOB_SEQUENCE, tag=0x72, slot_mask=0x1)
        await self.push(job)
        await ClockCycles(self.dut.clk, 500)
        await self.apb.write(regs.CMD, regs.CMD_PULSE_ABORT)
        records = await self.finish(job)
        self.check_end(records, job, STATUS_ABORT, causes=["abort"], name="host abort")

        # SHOT PERIOD SHORTER THAN THE PLAY
        job = PulseJob(kind=JOB_READOUT, tag=0x78, slot_mask=1, play_length=48, acq_length=8, acq_delay=9 + LOOP_DELAY, period=20, shots=3)
        await self.push(job)
        records = await self.finish(job)
        self.check_end(records, job, STATUS_PROGRAM, causes=["overlap"], name="short period")

        # REFUSED DESCRIPTORS
        bad = {
            "no shots": PulseJob(kind=JOB_READOUT, tag=0x73, slot_mask=1, play_length=8, acq_length=8, period=100, shots=0),
            "no period": PulseJob(kind=JOB_READOUT, tag=0x74, slot_mask=1, play_length=8, acq_length=8, period=0, shots=2),
            "long play": PulseJob(kind=JOB_READOUT, tag=0x75, slot_mask=1, play_length=MAX_LENGTH + 1, acq_length=8, period=100, shots=2),
            "no acquisition": PulseJob(kind=JOB_READOUT, tag=0x76, slot_mask=1, play_length=8, acq_length=0, period=100, shots=2),
            "no slot": PulseJob(kind=JOB_SEQUENCE, tag=0x77, slot_mask=0xFFFF & ~self.build.mask_bits),
        }
        for name, job in bad.items():
            start = self.now
            await self.push(job)
            records = await self.finish(job)
            self.check_end(records, job, STATUS_DESCRIPTOR, causes=["descriptor"], name=name, points=0)
            board.check(not self.line.audible_cycles(start, self.now), f"{name}: DAC sounds for a refused job")
            board.check(not [c for c in self.line.trigger_out if c > start], f"{name}: trigger for a refused job")


# QUIET TIME BESIDE A SWEEP
def beside_sweep_search(build, tag):
    return Descriptor(
        tag=tag,
        slot_mask=1 << 2,
        points=1024,
        start=hz_to_word(build, 30e6),
        step=hz_to_word(build, 10e3),
        settle=24,
        dwell=64,
        trace=False,
        done_irq=False,
    )


@test(timeout_time=60, timeout_unit="ms")
class QuietBesideSearch(PulseTest):
    """Sweep tones reach the DAC port only in free time, never within the ring-down of its end."""

    async def body(self):
        board = self.scoreboard
        ringdown = 100
        await plain_setup(self)
        await self.apb.write(regs.TONE_STAGE + 0x10 * 2 + 4, 12000)
        await self.apb.write(regs.TONE_COMMIT, 1 << 2)
        await self.apb.write(RINGDOWN, ringdown)
        search = beside_sweep_search(self.build, 0x0A)
        await self.host.push(search)
        await ClockCycles(self.dut.clk, 400)
        board.check(self.line.audible_cycles(self.now - 100, self.now), "sweep tone does not sound before the pulse job")

        # SEQUENCE WITH FREE AND BUSY WAITS
        words = [
            trigger(1),
            wait(600, free=True),
            wait(300),
            wait(ringdown + 1, free=True),  # never quiet
            play(0x1, 0, 40),
            wait(800, free=True),  # quiet only after the play
            wait_trigger(free=True),
            wait(50),
            end(),
        ]
        program = await self.load_program(words)
        job = PulseJob(kind=JOB_SEQUENCE, tag=0x0B, slot_mask=0x1)
        start = self.now
        await self.push(job)
        edge = self.line.pulse_trigger(self.now + 2500)
        await ClockCycles(self.dut.clk, 3000)
        first = self.anchor(start, "sequence")
        if first is not None:
            outcome = run_program(program, 0, ringdown, first, 0x1, self.build, trigger_edges=[edge])
            self.check_quiet(outcome, first - ringdown - 1, outcome.end, "sequence")
        records = await self.finish(job)
        self.check_end(records, job, STATUS_OK, name="sequence", points=0)

        # READOUT WITH FREE SHOT GAPS
        job = PulseJob(kind=JOB_READOUT, tag=0x0C, slot_mask=0x1, play_length=32, acq_length=32, acq_delay=9 + LOOP_DELAY, period=700, shots=3, free_gaps=True)
        start = self.now
        await self.push(job)
        records = await self.finish(job)
        play_start = self.first_after_silence(start, ringdown + PLAY_TO_DAC - D_TONE + 1)
        if board.check(play_start is not None, "readout: no play after the lead"):
            first = play_start - PLAY_TO_DAC - 1
            outcome = run_readout(job, ringdown, first, self.build)
            self.check_quiet(outcome, first - ringdown - 1, outcome.end, "readout")
        self.check_end(records, job, STATUS_OK, name="readout", points=job.shots)
        await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
        await self.host.wait_sweep_idle(50_000)

    def first_after_silence(self, after, silence):
        """First sounding beat after at least the given number of silent beats."""
        quiet_run = 0
        for cycle in range(after, self.now + 1):
            if self.line.audible(cycle):
                if quiet_run >= silence:
                    return cycle
                quiet_run = 0
            else:
                quiet_run += 1
        return None

    def check_quiet(self, outcome, job_start, last, name):
        board = self.scoreboard
        quiet = outcome.quiet_cycles(job_start, last)
        played = set()
        for issue, slots, row, length in outcome.plays:
            played.update(range(issue + PLAY_TO_DAC, issue + PLAY_TO_DAC + length))
        sounding = set(self.line.audible_cycles(job_start + D_TONE, last + D_TONE)) - played
        outside = sorted(cycle for cycle in sounding if cycle - D_TONE not in quiet)
        self.logger.info(f"{name}: {len(sounding)} sweep beats from {job_start + D_TONE} to {last + D_TONE}, {len(quiet)} quiet cycles, free intervals {outcome.free}")
        board.check(not outside, f"{name}: sweep tone on the DAC port outside quiet time in {len(outside)} beats, first {outside[:6]}")
        for low, high in outcome.free:
            window = [cycle for cycle in quiet if low <= cycle <= high]
            if len(window) > 64:
                heard = [cycle for cycle in window if cycle + D_TONE in sounding]
                self.logger.info(f"{name}: sweep tone in {len(heard)} of {len(window)} quiet cycles from {low}")
                board.check(len(heard) > len(window) // 2, f"{name}: sweep tone sounds in {len(heard)} of {len(window)} quiet cycles from {low}")


# PULSE JOB STARTING IN A STEP'S FIRST CYCLE
@test(timeout_time=30, timeout_unit="ms")
class PulseStartAtStep(PulseTest):
    """A sequence job whose first cycle is cycle 0 of a sweep step, and one cycle either side.

    Quiet time drops in a pulse job's first cycle with no notice, so the step aimed at must not
    start there. Only the sweep sequencer's checker sees a first beat (a_quiet_start), because
    the tone is muted on the DAC port either way. Each trial runs a fresh search, finds cycle 0
    of its first step from the first sweep beat on the DAC port, and pushes the pulse job so that
    it starts in cycle 0 of step ``step_index``, shifted by the offset. The push-to-start delay is
    not specified, so a probe job measures it first.
    """

    ringdown = 40
    step_index = 4  # inside the first segment, where the steps follow each other back to back
    offsets = (-1, 0, 1)

    async def body(self):
        board = self.scoreboard
        await plain_setup(self)
        await self.apb.write(regs.TONE_STAGE + 0x10 * 2 + 4, 12000)
        await self.apb.write(regs.TONE_COMMIT, 1 << 2)
        await self.apb.write(RINGDOWN, self.ringdown)
        self.program = await self.load_program([trigger(1), wait(100), end()])
        self.lead = await self.access_lead()

        # PUSH-TO-START DELAY
        job = PulseJob(kind=JOB_SEQUENCE, tag=0x20, slot_mask=0x1)
        for index, word in enumerate(job.words()):
            await self.apb.write(regs.DESC + 4 * index, word)
        await self.apb.quiet()
        pushed = await self.write_at(self.now + self.lead + 2, regs.PUSH, 1)
        records = await self.finish(job)
        self.check_end(records, job, STATUS_OK, name="probe", points=0)
        first = self.anchor(pushed, "probe")
        if first is None:
            return
        delay = first - self.ringdown - 1 - pushed
        self.logger.info(f"pulse job starts {delay} cycles after its PUSH access")

        for number, offset in enumerate(self.offsets):
            await self.trial(0x22 + 2 * number, offset, delay)

    async def trial(self, tag, offset, delay):
        board = self.scoreboard
        build = self.build
        name = f"offset {offset}"
        search = beside_sweep_search(build, tag)
        search.points = 16
        period = search.step_cycles(build) + 2
        pushed = self.now
        await self.host.push(search)
        job = PulseJob(kind=JOB_SEQUENCE, tag=tag + 1, slot_mask=0x1)
        for index, word in enumerate(job.words()):
            await self.apb.write(regs.DESC + 4 * index, word)
        await self.apb.quiet()
        while not self.line.audible_cycles(pushed, self.now):
            if self.now > pushed + 2000:
                board.check(False, f"{name}: no sweep tone after the search was pushed")
                return
            await ClockCycles(self.dut.clk, 1)
        step_zero = self.line.audible_cycles(pushed, self.now)[0] - D_TONE
        aim = step_zero + self.step_index * period + offset
        if not board.check(self.now + self.lead < aim - delay, f"{name}: cycle {aim - delay} for the PUSH access has passed"):
            return
        await self.write_at(aim - delay, regs.PUSH, 1)
        records = await self.finish(job)
        self.check_end(records, job, STATUS_OK, name=name, points=0)

        first = self.anchor(aim - 1, name)
        if first is None:
            return
        start = first - self.ringdown - 1
        self.logger.info(f"{name}: pulse job started in {start}, cycle 0 of step {self.step_index} in {step_zero + self.step_index * period}")
        board.check(start == aim, f"{name}: pulse job started in {start}, aimed at {aim} (cycle 0 of step {self.step_index} is {step_zero + self.step_index * period})")
        outcome = run_program(self.program, 0, self.ringdown, first, 0x1, build)
        board.check(self.line.audible(start - 1 + D_TONE), f"{name}: no sweep tone in the cycle before the pulse job")
        loud = self.line.audible_cycles(start + D_TONE, outcome.end + D_TONE)
        board.check(not loud, f"{name}: sweep tone on the DAC port in {len(loud)} beats of the pulse job, first {loud[:6]}")

        await self.host.wait_sweep_idle(100_000)
        await ClockCycles(self.dut.clk, 50)
        report = await self.host.collect(regs.RING_REPORT)
        ends = [(record.header.tag, record.done()["status"], record.done()["points"]) for record in report if record.kind == TYPE_DONE]
        board.check(ends == [(tag, STATUS_OK, search.points)], f"{name}: search ends with {ends}, expected status 0 and {search.points} points")

    async def access_lead(self):
        """Cycles from the call of an access to its access phase."""
        await self.apb.quiet()
        called = self.now
        access, _ = await self.timed_access(False, regs.ID)
        return access - called

    async def write_at(self, cycle, address, data):
        """A write whose access phase falls in the given cycle. Returns that cycle."""
        while self.now < cycle - self.lead:
            await ClockCycles(self.dut.clk, 1)
        access, _ = await self.timed_access(True, address, data)
        self.scoreboard.check(access == cycle, f"write to {address:#x} aimed at cycle {cycle} fell in {access}")
        return access

    async def timed_access(self, write, address, data=0):
        cycle = {}

        async def watch():
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            cycle["access"] = self.now

        watcher = cocotb.start_soon(watch())
        prdata, error, _ = await raw_access(self.dut, write, address, data)
        await watcher
        self.scoreboard.check(not error, f"access to {address:#x} refused")
        return cycle["access"], prdata


# RESET IN MID-PROGRAM
@test(timeout_time=20, timeout_unit="ms")
class ResetMidProgram(PulseTest):
    """A reset in a running program stops it, the first access after reset completes, and the kept program runs again."""

    async def body(self):
        board = self.scoreboard
        dut = self.dut
        await self.host.setup_rings()
        await self.apb.write(RINGDOWN, 0)
        words = [trigger(1), wait(200), trigger(8), wait(2000), trigger(2), end()]
        program = await self.load_program(words)
        job = PulseJob(kind=JOB_SEQUENCE, tag=0x21, slot_mask=0x1)
        await self.push(job)
        await ClockCycles(dut.clk, 260)
        await self.apb.quiet()
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        reset_end = self.now
        dut.rst_n.value = 1
        prdata, error, waits = await raw_access(dut, False, RINGDOWN)
        board.check(prdata == RINGDOWN_RESET and not error and waits == 0, f"first read after reset: {prdata:#x}, pslverr {error}, {waits} waits")
        self.apb.restart()
        status = await self.host.status()
        board.check(not status & regs.STATUS_PULSE_ACTIVE, f"pulse side active after reset (STATUS {status:#x})")
        late = [cycle for cycle in self.line.trigger_out if cycle > reset_end]
        board.check(not late, f"trigger_out after reset at {late[:4]}")

        # the program memory keeps its contents over reset
        await self.host.setup_rings()
        await self.apb.write(RINGDOWN, 0)
        job = PulseJob(kind=JOB_SEQUENCE, tag=0x22, slot_mask=0x1)
        start = self.now
        await self.push(job)
        records = await self.finish(job)
        first = self.anchor(start, "after reset")
        if first is not None:
            outcome = run_program(program, 0, 0, first, 0x1, self.build)
            self.check_triggers(outcome, start, self.now, "after reset")
        self.check_end(records, job, STATUS_OK, name="after reset", points=0)


# MEMORY LOAD RULE
@test(timeout_time=20, timeout_unit="ms")
class MemoryLoadRule(PulseTest):
    """MEM_DATA writes are refused while the memory's side is active, and MEM_ADDR then stays."""

    async def body(self):
        board = self.scoreboard
        await self.host.setup_rings()
        await self.apb.write(RINGDOWN, 0)
        await self.load_program([wait(3000), end()])
        job = PulseJob(kind=JOB_SEQUENCE, tag=0x11, slot_mask=0x1)
        await self.push(job)
        await ClockCycles(self.dut.clk, 50)
        # a refused word aimed at the high half of instruction 0 would turn it illegal
        for select, refused in ((MEM_ENVELOPE, True), (MEM_WEIGHT, True), (MEM_PROGRAM, True), (MEM_DESIGN_LIST, False)):
            await self.apb.write(regs.MEM_SELECT, select)
            await self.apb.write(regs.MEM_ADDR, 0x1)
            _, error = await self.apb.access(True, regs.MEM_DATA, 0x1234)
            address = await self.apb.read(regs.MEM_ADDR)
            board.check(error == refused, f"MEM_SELECT {select} during a pulse job: pslverr {error}, expected {refused}")
            board.check(address == (0x1 if refused else 0x2), f"MEM_SELECT {select}: MEM_ADDR {address:#x} after the write")
        records = await self.finish(job)
        self.check_end(records, job, STATUS_OK, name="loaded job", points=0)

        search = Descriptor(tag=0x12, slot_mask=1 << 3, points=256, dwell=64, settle=24, trace=False, start=hz_to_word(self.build, 20e6), step=hz_to_word(self.build, 10e3))
        await self.host.push(search)
        await ClockCycles(self.dut.clk, 50)
        for select, refused in ((MEM_ENVELOPE, False), (MEM_PROGRAM, False), (MEM_DESIGN_LIST, True)):
            await self.apb.write(regs.MEM_SELECT, select)
            await self.apb.write(regs.MEM_ADDR, 0x20)
            _, error = await self.apb.access(True, regs.MEM_DATA, 0x0)
            address = await self.apb.read(regs.MEM_ADDR)
            board.check(error == refused, f"MEM_SELECT {select} during a sweep job: pslverr {error}, expected {refused}")
            board.check(address == (0x20 if refused else 0x21), f"MEM_SELECT {select}: MEM_ADDR {address:#x} after the write")
        await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
        await self.host.wait_sweep_idle(100_000)

        # the same program again: the refused word never landed
        job = PulseJob(kind=JOB_SEQUENCE, tag=0x13, slot_mask=0x1)
        await self.push(job)
        records = await self.finish(job)
        self.check_end(records, job, STATUS_OK, name="program after refused loads", points=0)


@test(timeout_time=20, timeout_unit="ms")
class LoadAtDispatch(PulseTest):
    """Program loads are refused in every cycle of the hand-over from one queued pulse job to the next."""

    async def body(self):
        board = self.scoreboard
        dut = self.dut
        await self.host.setup_rings()
        await self.apb.write(RINGDOWN, 0)
        await self.load_program([trigger(1), wait(300), end()])
        await self.load_program([trigger(3), end()], start=10)
        # the low half of a wider trigger waits for a high half that must never land
        await self.apb.write(regs.MEM_ADDR, 20)
        await self.apb.write(regs.MEM_DATA, trigger(9) & 0xFFFFFFFF)
        for shift in (0, 1):
            first_job = PulseJob(tag=0x30 + shift, slot_mask=0x1)
            second_job = PulseJob(tag=0x32 + shift, slot_mask=0x1, program_start=10)
            await self.apb.write(regs.MEM_ADDR, 21)
            start = self.now
            await self.push(first_job)
            await self.push(second_job)
            await self.apb.quiet()
            await ClockCycles(dut.clk, 1 + shift)
            # back-to-back accesses land on every other cycle, so the two shifts cover both
            # parities, until the second job's trigger shows that it runs
            accepted = []
            while len([cycle for cycle in self.line.trigger_out if cycle > start]) < 2 and self.now < start + 2000:
                _, error, _ = await raw_access(dut, True, regs.MEM_DATA, trigger(9) >> 32)
                if not error:
                    accepted.append(self.now)
            self.apb.restart()
            board.check(not accepted, f"shift {shift}: program loads accepted in cycles {accepted[:6]} while pulse jobs were queued")
            address = await self.apb.read(regs.MEM_ADDR)
            board.check(address == 21, f"shift {shift}: MEM_ADDR {address} after refused loads")
            records = await self.finish(second_job)
            ends = [record for record in records if record.kind == TYPE_DONE]
            board.check([record.header.tag for record in ends] == [first_job.tag, second_job.tag], f"shift {shift}: done records {[record.header.tag for record in ends]}")
            if len(records) >= 2:
                self.check_end(records, second_job, STATUS_OK, name=f"second job, shift {shift}", points=0)
            pulses = sorted(cycle for cycle in self.line.trigger_out if cycle > start)
            board.check(len(pulses) == 1 + 3, f"shift {shift}: trigger_out high in {len(pulses)} cycles, expected 4 (the second program unchanged)")


CASES = ["ReadoutShots", "MidCircuitFeedback", "TriggerWaitsAndLoops", "ProgramErrors", "HangsAndRefusals", "QuietBesideSearch", "PulseStartAtStep", "ResetMidProgram", "MemoryLoadRule", "LoadAtDispatch"]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_sequence(small, case):
    run_top("test_sequence", small, testcase=case)
