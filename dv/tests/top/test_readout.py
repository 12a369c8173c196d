import itertools

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env.apb import raw_access
from env.env import LurioTest
from model import registers as regs
from model.nco import PHASE_MASK, phasor_int, tone_sum, to_signed
from model.records import TYPE_DONE, TYPE_ERROR
from tests.top.top_runner import run_top

# PULSE SIDE CONSTANTS (Interface specification, section Readout engine)
ROWS = 1024
PLAY_LATENCY = 12  # play issue to row 0 on the DAC port
WINDOW_LATENCY = 3  # acquisition issue to the first window beat, plus the delay
RESULT_LATENCY = 13  # last window beat to result_valid
FEEDBACK_LATENCY = 14  # last window beat to fb_valid
FEEDBACK_LIMIT = 24  # the specification's limit
OWNER_LATENCY = 9  # busy cycle to the owned DAC beat
TYPE_SHOT = 0x10
MEM_ENVELOPE = 0
MEM_WEIGHT = 1
MEM_PROGRAM = 2
JOB_READOUT = 2
JOB_SEQUENCE = 3
OP_PLAY = 0x1
OP_END = 0x8

LOOP_DELAY = 5
RINGDOWN = 8


def play_amplitude(amplitude, envelope):
    return (amplitude * envelope + (1 << 15)) >> 16


def rotate(integral_i, integral_q, angle):
    cosine, sine = phasor_int((angle << 16) & PHASE_MASK)
    return (integral_i * cosine + integral_q * sine) >> 33, (integral_q * cosine - integral_i * sine) >> 33


def readout_words(tag, mask, play_row, play_length, acq_row, acq_length, period, shots, delay, integrals=True, free=False):
    """Descriptor of a readout job as the interface specification lays it out."""
    return [
        JOB_READOUT | (1 << 6) | ((tag & 0xFF) << 8),
        mask & 0xFFFF,
        (play_row & 0x3FF) | ((play_length & 0x7FF) << 16),
        (acq_row & 0x3FF) | ((acq_length & 0x7FF) << 16),
        period & 0xFFFFFF,
        0,
        shots & 0xFFFF,
        (int(integrals) << 8) | (int(free) << 9) | ((delay & 0xFFFF) << 16),
    ]


def sequence_words(tag, mask, start):
    return [JOB_SEQUENCE | (1 << 6) | ((tag & 0xFF) << 8), mask & 0xFFFF, 0, 0, 0, 0, (start & 0xFF) << 16, 0]


def play_instruction(slots, row, length):
    return (OP_PLAY << 60) | (slots & 0xFFFF) | ((row & 0x3FF) << 16) | ((length & 0x7FF) << 32)


class Slot:
    def __init__(self, index, word, amplitude, angle, threshold):
        self.index = index
        self.word = word & PHASE_MASK
        self.amplitude = amplitude
        self.angle = angle & 0xFFFF
        self.threshold = threshold
        self.first_owned = None  # first DAC beat owned by the pulse side since reset
        self.step_offset = 0  # 1 when the first owned beat already advanced by the new word


class ReadoutTest(LurioTest):
    """Loopback feedline (ADC = DAC delayed), a model of the readout engine and DAC checks.

    The sweep-side tone tracker follows planned sweep tones only, so these tests
    check every DAC beat against their own model instead and skip its check.
    """

    def connect_phase(self):
        super().connect_phase()
        self.lanes = self.build.lanes
        self.slots = self.build.num_slots
        self.drop = 10 if self.lanes == 4 else 9
        self.dac = {}
        self.fb = {}  # cycle -> fb_mask with fb_valid high
        self.gaps = set()
        self.rng = np.random.default_rng(self.seed + 1000 * self.build.num_slots)
        self.envelope = {}
        self.weight = {}
        loop = self.loop
        zeros = np.zeros(self.lanes, dtype=np.int64)

        def next_adc(cycle):
            adc_i, adc_q = self.dac.get(cycle - LOOP_DELAY, (zeros, zeros))
            return adc_i, adc_q, np.zeros(self.lanes, dtype=bool), cycle not in self.gaps, True

        def take_dac(cycle, dac_i, dac_q, in_reset, beat):
            if in_reset or dac_i is None:
                self.dac[cycle] = (zeros, zeros)
            else:
                self.dac[cycle] = (np.array(dac_i, dtype=np.int64), np.array(dac_q, dtype=np.int64))
            try:
                if int(self.dut.fb_valid.value):
                    self.fb[cycle] = int(self.dut.fb_mask.value)
            except ValueError:
                pass

        loop.next_adc = next_adc
        loop.take_dac = take_dac

    def check_tracker(self):
        pass

    @property
    def cycle(self):
        return self.loop.cycle

    # HOST SET-UP
    async def load_memory(self, select, rows, table):
        """Write whole rows (row -> values per slot) and keep them in the model table."""
        await self.apb.write(regs.MEM_SELECT, select)
        pairs = self.slots // 2
        for row in sorted(rows):
            values = rows[row]
            table[row] = list(values)
            await self.apb.write(regs.MEM_ADDR, row * pairs)
            for pair in range(pairs):
                low = values[2 * pair] & 0xFFFF
                high = values[2 * pair + 1] & 0xFFFF
                await self.apb.write(regs.MEM_DATA, low | (high << 16))

    async def load_program(self, start, instructions):
        await self.apb.write(regs.MEM_SELECT, MEM_PROGRAM)
        await self.apb.write(regs.MEM_ADDR, 2 * start)
        for instruction in instructions:
            await self.apb.write(regs.MEM_DATA, instruction & 0xFFFFFFFF)
            await self.apb.write(regs.MEM_DATA, instruction >> 32)

    async def set_tones(self, slots):
        mask = 0
        for slot in slots:
            base = regs.TONE_STAGE + 0x10 * slot.index
            await self.apb.write(base, slot.word)
            await self.apb.write(base + 4, slot.amplitude)
            await self.apb.write(base + 8, slot.angle)
            await self.apb.write(base + 12, slot.threshold & 0xFFFFFFFF)
            mask |= 1 << slot.index
        await self.apb.write(regs.TONE_COMMIT, mask)
        await self.host.wait_cycles(4)

    async def push_words(self, words, error=False):
        for index, word in enumerate(words):
            await self.apb.write(regs.DESC + 4 * index, word)
        await self.apb.write(regs.PUSH, 1, error=error)

    async def wait_pulse_idle(self, timeout_cycles=200_000, poll=32):
        waited = 0
        while True:
            status = await self.apb.read(regs.STATUS)
            if (status & 0x1F) == 0 and not status & regs.STATUS_PULSE_ACTIVE:
                return
            if waited >= timeout_cycles:
                raise TimeoutError(f"pulse side still busy after {waited} cycles (STATUS {status:#x})")
            await ClockCycles(self.dut.clk, poll)
            waited += poll

    def random_rows(self, first, count, low, high):
        return {(first + n) % ROWS: [int(v) for v in self.rng.integers(low, high, self.slots, endpoint=True)] for n in range(count)}

    # MODEL
    def base(self, slot, beat):
        if slot.first_owned is None or beat < slot.first_owned:
            return 0
        return ((beat - slot.first_owned + slot.step_offset) * self.lanes * slot.word) & PHASE_MASK

    def expected_beat(self, beat, sounding):
        """DAC lanes of one beat. sounding holds (slot, amplitude) pairs."""
        if not sounding:
            zeros = np.zeros(self.lanes, dtype=np.int64)
            return zeros, zeros
        lanes = np.arange(self.lanes, dtype=np.int64)
        phases = np.array([[(self.base(slot, beat) + lane * slot.word) & PHASE_MASK for lane in lanes] for slot, _ in sounding], dtype=np.int64)
        amplitudes = np.array([amplitude for _, amplitude in sounding], dtype=np.int64)
        out_i, out_q, _ = tone_sum(phases[None], amplitudes[None], np.zeros((1, len(sounding)), dtype=np.int64))
        return out_i[0], out_q[0]

    def play_sounding(self, slots, play, row, beat):
        """Sounding slots of the play issued in cycle play for a DAC beat."""
        first_row, length = row
        index = beat - play - PLAY_LATENCY
        if not 0 <= index < length:
            return []
        envelope = self.envelope[(first_row + index) % ROWS]
        return [(slot, play_amplitude(slot.amplitude, envelope[slot.index])) for slot in slots]

    def fit_first_owned(self, slots, play, row):
        """Pick the step offset of slots first owned by this play so that row 0 matches.

        The pulse side owns the slot from DAC beat play + 9. Whether that beat already
        advanced by the new word is left open by the tone generation rules, so both
        are tried and exactly one must explain the play's first row.
        """
        fresh = [slot for slot in slots if slot.first_owned is None]
        for slot in fresh:
            slot.first_owned = play + OWNER_LATENCY
        beat = play + PLAY_LATENCY
        observed = self.dac[beat]
        matches = []
        for offsets in itertools.product((0, 1), repeat=len(fresh)):
            for slot, offset in zip(fresh, offsets):
                slot.step_offset = offset
            out_i, out_q = self.expected_beat(beat, self.play_sounding(slots, play, row, beat))
            if np.array_equal(out_i, observed[0]) and np.array_equal(out_q, observed[1]):
                matches.append(offsets)
        if matches:
            for slot, offset in zip(fresh, matches[0]):
                slot.step_offset = offset
        return bool(matches)

    def check_play(self, label, slots, play, row, after=4):
        """Every DAC beat of the play and a few after it against the model."""
        board = self.scoreboard
        if not self.fit_first_owned(slots, play, row):
            board.fail(f"{label}: first row of the play issued in cycle {play} matches no phase hypothesis")
            return
        bad = []
        for beat in range(play + PLAY_LATENCY - 3, play + PLAY_LATENCY + row[1] + after):
            out_i, out_q = self.expected_beat(beat, self.play_sounding(slots, play, row, beat))
            got_i, got_q = self.dac[beat]
            if not (np.array_equal(out_i, got_i) and np.array_equal(out_q, got_q)):
                bad.append((beat - play, got_i.tolist(), out_i.tolist()))
        board.check(not bad, f"{label}: {len(bad)} DAC beats off the model, first (beat after issue, got I, expected I) {bad[:1]}")

    def integrate(self, slot, first_beat, length, weight_row):
        total_i = total_q = 0
        zeros = np.zeros(self.lanes, dtype=np.int64)
        for index in range(length):
            beat = first_beat + index
            if beat in self.gaps:
                continue
            adc_i, adc_q = self.dac.get(beat - LOOP_DELAY, (zeros, zeros))
            base = self.base(slot, beat)
            sum_i = sum_q = 0
            for lane in range(self.lanes):
                cosine, sine = phasor_int((base + lane * slot.word) & PHASE_MASK)
                sum_i += int(adc_i[lane]) * cosine + int(adc_q[lane]) * sine
                sum_q += int(adc_q[lane]) * cosine - int(adc_i[lane]) * sine
            weight = to_signed(self.weight[(weight_row + index) % ROWS][slot.index], 16)
            total_i += ((sum_i + (1 << (self.drop - 1))) >> self.drop) * weight
            total_q += ((sum_q + (1 << (self.drop - 1))) >> self.drop) * weight
        return total_i, total_q

    def expected_shot(self, slots, acquire, delay, length, weight_row):
        """State mask and rotated integrals of an acquisition issued in cycle acquire."""
        first = acquire + WINDOW_LATENCY + delay
        states = 0
        rotated = {}
        for slot in slots:
            real, imag = rotate(*self.integrate(slot, first, length, weight_row), slot.angle)
            rotated[slot.index] = (real, imag)
            if real > slot.threshold:
                states |= 1 << slot.index
        return states, rotated, first + length - 1

    def play_issue(self, after, limit=20_000):
        """Issue cycle of the first play after a cycle, from its first sounding DAC beat."""
        for beat in range(after, after + limit):
            if beat not in self.dac:
                break
            got_i, got_q = self.dac[beat]
            if got_i.any() or got_q.any():
                return beat - PLAY_LATENCY
        return None

    def check_shot_record(self, label, record, tag, shot, states, slots, rotated, integrals=True):
        board = self.scoreboard
        header = record.header
        listed = sorted(slot.index for slot in slots) if integrals else []
        mask = sum(1 << slot.index for slot in slots)
        board.check(header.kind == TYPE_SHOT and header.length == 2 + len(listed) and header.tag == tag and header.info == shot,
                    f"{label}: shot record header {header} (expected shot {shot}, {2 + len(listed)} words)")
        if len(record.body) != 1 + len(listed):
            return
        board.check(record.body[0] == (states | (mask << 16)), f"{label}: state word {record.body[0]:#x}, expected states {states:#x} slots {mask:#x}")
        for position, index in enumerate(listed):
            word = record.body[1 + position]
            got = (to_signed(word & 0xFFFFFFFF, 32), to_signed(word >> 32, 32))
            board.check(got == rotated[index], f"{label}: slot {index} rotated integral {got}, expected {rotated[index]}")

    # SHARED SCENARIO
    def make_slots(self):
        count = 4 if self.slots == 16 else 3
        chosen = sorted(self.rng.choice(self.slots, count, replace=False).tolist())
        thresholds = [-(1 << 31), (1 << 31) - 1] + [0] * (count - 2)
        slots = []
        for position, index in enumerate(chosen):
            word = int(self.rng.integers(1 << 24, 1 << 29)) * (1 if position % 2 else -1)
            slots.append(Slot(index, word, int(self.rng.integers(5000, 7000)), int(self.rng.integers(0, 1 << 16)), thresholds[position]))
        return slots

    async def start(self, ring_size=0x1000):
        await self.host.setup_rings(readout_size=ring_size)
        await self.apb.write(regs.RINGDOWN, RINGDOWN)
        await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_PULSE_DONE | regs.IRQ_PULSE_ABNORMAL)

    async def run_readout(self, label, slots, tag, play_row, play_length, acq_row, acq_length, period, shots, integrals=True):
        """One readout job, checked beat by beat. Returns the list of (states, rotated, last beat, acquire)."""
        board = self.scoreboard
        mask = sum(1 << slot.index for slot in slots)
        delay = OWNER_LATENCY + LOOP_DELAY
        pushed = self.cycle
        await self.push_words(readout_words(tag, mask, play_row, play_length, acq_row, acq_length, period, shots, delay, integrals))
        await self.wait_pulse_idle()
        await self.host.wait_cycles(8)
        play = self.play_issue(pushed)
        if play is None:
            board.fail(f"{label}: no play reached the DAC port")
            return []
        shots_seen = []
        for shot in range(shots):
            issue = play + shot * period
            self.check_play(f"{label} shot {shot}", slots, issue, (play_row, play_length))
            states, rotated, last = self.expected_shot(slots, issue, delay, acq_length, acq_row)
            shots_seen.append((states, rotated, last, issue))
        return shots_seen

    def check_feedback(self, label, shots_seen, window=None):
        board = self.scoreboard
        first = shots_seen[0][3] if shots_seen else 0
        last = shots_seen[-1][2] + FEEDBACK_LIMIT + 2 if shots_seen else 0
        pulses = sorted(cycle for cycle in self.fb if first <= cycle <= last)
        expected = [shot[2] + FEEDBACK_LATENCY for shot in shots_seen]
        board.check(pulses == expected, f"{label}: fb_valid in cycles {pulses}, expected {expected} (last window beat plus {FEEDBACK_LATENCY})")
        for states, _, last_beat, _ in shots_seen:
            cycle = last_beat + FEEDBACK_LATENCY
            if cycle in self.fb:
                latency = cycle - last_beat
                board.check(latency <= FEEDBACK_LIMIT, f"{label}: feedback latency {latency} above the limit of {FEEDBACK_LIMIT}")
                board.check(self.fb[cycle] == states, f"{label}: fb_mask {self.fb[cycle]:#06x}, expected {states:#06x}")


# DISCRIMINATION ON A LOOPBACK FEEDLINE
@test(timeout_time=20, timeout_unit="ms")
class LoopbackDiscrimination(ReadoutTest):
    async def body(self):
        board = self.scoreboard
        slots = self.make_slots()
        await self.start()
        await self.set_tones(slots)
        play_row, acq_row, length = 1000, 300, 40
        # Rows wrap at the end of the envelope memory
        await self.load_memory(MEM_ENVELOPE, self.random_rows(play_row, length, 20000, 65535), self.envelope)
        await self.load_memory(MEM_WEIGHT, self.random_rows(acq_row, length, -32768, 32767), self.weight)
        shots = await self.run_readout("readout", slots, 0x5A, play_row, length, acq_row, length, 160, 4)
        self.check_feedback("readout", shots)
        records = await self.host.collect(regs.RING_READOUT)
        shot_records = [record for record in records if record.header.kind == TYPE_SHOT]
        board.check(len(shot_records) == len(shots), f"{len(shot_records)} shot records for {len(shots)} shots")
        for index, (record, (states, rotated, _, _)) in enumerate(zip(shot_records, shots)):
            self.check_shot_record(f"shot {index}", record, 0x5A, index, states, slots, rotated)
        kinds = [record.header.kind for record in records]
        board.check(kinds[-2:] == [TYPE_ERROR, TYPE_DONE], f"readout ring record types {kinds}")
        if records and records[-1].header.kind == TYPE_DONE:
            board.check(records[-1].body[0] & 0xF == 0, f"done status {records[-1].body[0] & 0xF}")
        states = {shot[0] for shot in shots}
        self.logger.info(f"state masks {[hex(shot[0]) for shot in shots]}, slots {[slot.index for slot in slots]}")
        board.check(all(state & (1 << slots[0].index) and not state & (1 << slots[1].index) for state in states),
                    "threshold extremes do not give states 1 and 0")


# PLAY WITHOUT ACQUISITION, BUSY AND TONE ENTRY ACTIVATION
@test(timeout_time=20, timeout_unit="ms")
class PlayWithoutAcquisition(ReadoutTest):
    async def body(self):
        board = self.scoreboard
        slots = self.make_slots()[:2]
        await self.start()
        await self.set_tones(slots)
        row, length = 10, 64
        await self.load_memory(MEM_ENVELOPE, self.random_rows(row, length, 30000, 65535), self.envelope)
        mask = sum(1 << slot.index for slot in slots)
        await self.load_program(0, [play_instruction(mask, row, length), OP_END << 60])

        # A commit during the play waits for the slot's pulse boundary
        pushed = self.cycle
        await self.push_words(sequence_words(0x21, mask, 0))
        target = slots[0]
        for _ in range(2000):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            got_i, got_q = self.dac.get(self.cycle - 1, (np.zeros(1), np.zeros(1)))
            if got_i.any() or got_q.any():
                break
        await RisingEdge(self.dut.clk)
        base = regs.TONE_STAGE + 0x10 * target.index
        await self.apb.write(base + 4, target.amplitude // 2)
        await self.apb.write(regs.TONE_COMMIT, 1 << target.index)
        pending = await self.apb.read(regs.TONE_PENDING)
        board.check(pending & (1 << target.index), f"TONE_PENDING {pending:#x} during the play, slot {target.index} not pending")
        await self.wait_pulse_idle()
        pending = await self.apb.read(regs.TONE_PENDING)
        board.check(not pending & (1 << target.index), f"TONE_PENDING {pending:#x} after the play")
        active = await self.apb.read(regs.TONE_ACTIVE + 0x10 * target.index + 4)
        board.check(active == target.amplitude // 2, f"active amplitude {active} after the play")

        play = self.play_issue(pushed)
        if play is None:
            board.fail("no play reached the DAC port")
            return
        # The whole play keeps the entry taken at its issue
        self.check_play("play without acquisition", slots, play, (row, length), after=40)
        board.check(not [cycle for cycle in self.fb if cycle > play], "fb_valid after a play without acquisition")

        # A second play sounds with the new amplitude
        target.amplitude //= 2
        pushed = self.cycle
        await self.push_words(sequence_words(0x22, mask, 0))
        await self.wait_pulse_idle()
        await self.host.wait_cycles(8)
        play = self.play_issue(pushed)
        if play is None:
            board.fail("second play did not reach the DAC port")
            return
        self.check_play("play after the commit", slots, play, (row, length), after=40)


# FULL READOUT RING
@test(timeout_time=30, timeout_unit="ms")
class FullReadoutRing(ReadoutTest):
    async def body(self):
        board = self.scoreboard
        slots = self.make_slots()[:2]
        # The smallest ring the register file takes, which holds fewer shot records than the job writes
        await self.start(ring_size=regs.ring_min_size(regs.RING_READOUT, self.build.num_slots))
        await self.set_tones(slots)
        play_row, acq_row, length, shots = 0, 0, 24, 12
        await self.load_memory(MEM_ENVELOPE, self.random_rows(play_row, length, 20000, 65535), self.envelope)
        await self.load_memory(MEM_WEIGHT, self.random_rows(acq_row, length, -32768, 32767), self.weight)
        mask = sum(1 << slot.index for slot in slots)
        delay = OWNER_LATENCY + LOOP_DELAY
        pushed = self.cycle
        await self.push_words(readout_words(0x33, mask, play_row, length, acq_row, length, 64, shots, delay))
        # The job's end records stall until the host frees the ring
        collected = []
        for _ in range(40):
            await self.host.wait_cycles(400)
            status = await self.apb.read(regs.STATUS)
            if self.fb and max(self.fb) > pushed and len([c for c in self.fb if c > pushed]) >= shots:
                break
        drops = await self.apb.read(regs.SHOT_DROPS)
        collected += await self.host.collect(regs.RING_READOUT)
        for _ in range(20):
            status = await self.apb.read(regs.STATUS)
            if not status & regs.STATUS_PULSE_ACTIVE:
                break
            await self.host.wait_cycles(200)
            collected += await self.host.collect(regs.RING_READOUT)
        collected += await self.host.collect(regs.RING_READOUT)
        final_drops = await self.apb.read(regs.SHOT_DROPS)
        play = self.play_issue(pushed)
        if play is None:
            board.fail("no play reached the DAC port")
            return
        seen = []
        for shot in range(shots):
            issue = play + shot * 64
            self.check_play(f"shot {shot}", slots, issue, (play_row, length))
            states, rotated, last = self.expected_shot(slots, issue, delay, length, acq_row)
            seen.append((states, rotated, last, issue))
        # Acquisitions keep their timing whatever the ring does
        self.check_feedback("full ring", seen)
        shot_records = [record for record in collected if record.header.kind == TYPE_SHOT]
        engine_drops = sum(record.header.aux for record in shot_records)
        board.check(drops > 0, "no shot record dropped on the full readout ring")
        # SHOT_DROPS counts the engine's drops as well as the ring's
        board.check(len(shot_records) + final_drops == shots,
                    f"{len(shot_records)} records and {final_drops} counted in SHOT_DROPS for {shots} shots")
        board.check(final_drops >= engine_drops, f"SHOT_DROPS {final_drops} below the {engine_drops} drops counted in the engine")
        for record in shot_records:
            index = record.header.info
            if index < shots:
                states, rotated, _, _ = seen[index]
                self.check_shot_record(f"kept shot {index}", record, 0x33, index, states, slots, rotated)
        kinds = [record.header.kind for record in collected]
        board.check(kinds[-2:] == [TYPE_ERROR, TYPE_DONE], f"readout ring record types {kinds}")


# RESET IN THE MIDDLE OF A SHOT
@test(timeout_time=30, timeout_unit="ms")
class ResetMidShot(ReadoutTest):
    async def body(self):
        board = self.scoreboard
        dut = self.dut
        slots = self.make_slots()[:2]
        await self.start()
        await self.set_tones(slots)
        play_row, acq_row, length = 40, 80, 48
        await self.load_memory(MEM_ENVELOPE, self.random_rows(play_row, length, 20000, 65535), self.envelope)
        await self.load_memory(MEM_WEIGHT, self.random_rows(acq_row, length, -32768, 32767), self.weight)
        mask = sum(1 << slot.index for slot in slots)
        delay = OWNER_LATENCY + LOOP_DELAY
        pushed = self.cycle
        await self.push_words(readout_words(0x44, mask, play_row, length, acq_row, length, 200, 3, delay))
        for _ in range(5000):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if self.play_issue(pushed) is not None:
                break
        play = self.play_issue(pushed)
        if play is None:
            board.fail("no play reached the DAC port")
            return
        # Reset once the window of the first shot is half integrated
        await RisingEdge(dut.clk)
        while self.cycle < play + WINDOW_LATENCY + delay + length // 2:
            await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        reset_at = self.cycle
        await ClockCycles(dut.clk, 6)
        dut.rst_n.value = 1
        self.apb.restart()
        # An access in the first cycle after reset
        value, error, waits = await raw_access(dut, False, regs.ID)
        board.check(value == regs.ID_VALUE and not error and waits == 0, f"ID {value:#x} (error {error}, {waits} waits) in the first access after reset")
        await self.host.wait_cycles(64)
        late = [cycle for cycle in self.fb if cycle >= reset_at]
        board.check(not late, f"fb_valid in cycles {late} after a reset in mid-shot")
        quiet = [cycle for cycle in range(reset_at + 12, self.cycle) if self.dac[cycle][0].any() or self.dac[cycle][1].any()]
        board.check(not quiet, f"DAC not silent after the reset, first beat {quiet[:1]}")
        status = await self.apb.read(regs.STATUS)
        board.check(not status & regs.STATUS_PULSE_ACTIVE, f"STATUS {status:#x} after reset")

        # The memories keep their contents over reset, the tone table does not
        for slot in slots:
            slot.first_owned = None
        await self.start()
        await self.set_tones(slots)
        shots = await self.run_readout("after reset", slots, 0x45, play_row, length, acq_row, length, 200, 2)
        self.check_feedback("after reset", shots)
        records = await self.host.collect(regs.RING_READOUT)
        shot_records = [record for record in records if record.header.kind == TYPE_SHOT]
        board.check(len(shot_records) == len(shots), f"{len(shot_records)} shot records after reset for {len(shots)} shots")
        for index, (record, (states, rotated, _, _)) in enumerate(zip(shot_records, shots)):
            self.check_shot_record(f"shot {index} after reset", record, 0x45, index, states, slots, rotated)


# MISSING ADC BEATS IN A WINDOW
@test(timeout_time=20, timeout_unit="ms")
class WindowWithGaps(ReadoutTest):
    async def body(self):
        board = self.scoreboard
        slots = self.make_slots()[:3]
        await self.start()
        await self.set_tones(slots)
        play_row, acq_row, length = 500, 700, 32
        await self.load_memory(MEM_ENVELOPE, self.random_rows(play_row, length, 20000, 65535), self.envelope)
        await self.load_memory(MEM_WEIGHT, self.random_rows(acq_row, length, -32768, 32767), self.weight)
        mask = sum(1 << slot.index for slot in slots)
        delay = OWNER_LATENCY + LOOP_DELAY

        # Two beats inside the first window and the first two of the second are
        # missing, so the second window must not add to the first one's integral
        pushed = self.cycle

        async def gap_writer():
            while True:
                await RisingEdge(self.dut.clk)
                play = self.play_issue(pushed, limit=4000)
                if play is not None:
                    first = play + WINDOW_LATENCY + delay
                    self.gaps.update({first + 7, first + 20, first + 100, first + 100 + 1})
                    return

        cocotb.start_soon(gap_writer())
        await self.push_words(readout_words(0x55, mask, play_row, length, acq_row, length, 100, 2, delay))
        await self.wait_pulse_idle()
        await self.host.wait_cycles(8)
        play = self.play_issue(pushed)
        if play is None:
            board.fail("no play reached the DAC port")
            return
        seen = []
        for shot in range(2):
            issue = play + shot * 100
            self.check_play(f"shot {shot}", slots, issue, (play_row, length))
            states, rotated, last = self.expected_shot(slots, issue, delay, length, acq_row)
            seen.append((states, rotated, last, issue))
        self.check_feedback("gaps", seen)
        records = await self.host.collect(regs.RING_READOUT)
        shot_records = [record for record in records if record.header.kind == TYPE_SHOT]
        board.check(len(shot_records) == 2, f"{len(shot_records)} shot records for 2 shots")
        for index, (record, (states, rotated, _, _)) in enumerate(zip(shot_records, seen)):
            self.check_shot_record(f"shot {index} with gaps", record, 0x55, index, states, slots, rotated)


# A PLAY THAT OUTLASTS ITS ACQUISITION
@test(timeout_time=40, timeout_unit="ms")
class PlayOutlastsAcquisition(ReadoutTest):
    """The slot stays busy until the play ends, so a commit waits for the play."""

    async def body(self):
        board = self.scoreboard
        dut = self.dut
        slots = self.make_slots()[:1]
        slot = slots[0]
        await self.start()
        await self.set_tones(slots)
        row, play_length, acq_length = 0, 600, 40
        await self.load_memory(MEM_ENVELOPE, self.random_rows(row, play_length, 20000, 65535), self.envelope)
        await self.load_memory(MEM_WEIGHT, self.random_rows(row, acq_length, -32768, 32767), self.weight)
        delay = OWNER_LATENCY + LOOP_DELAY
        acquire_instruction = (0x2 << 60) | (1 << slot.index) | (row << 16) | (1 << 26) | (acq_length << 32) | (delay << 44)
        await self.load_program(0, [play_instruction(1 << slot.index, row, play_length), acquire_instruction, OP_END << 60])
        pushed = self.cycle
        await self.push_words(sequence_words(0x66, 1 << slot.index, 0))
        for _ in range(4000):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if self.play_issue(pushed) is not None:
                break
        await RisingEdge(dut.clk)
        play = self.play_issue(pushed)
        if play is None:
            board.fail("no play reached the DAC port")
            return
        # The acquisition is issued one cycle after the play
        acquire = play + 1
        await self.apb.write(regs.TONE_STAGE + 0x10 * slot.index + 4, slot.amplitude // 2)
        await self.apb.write(regs.TONE_COMMIT, 1 << slot.index)
        await self.apb.quiet()
        last_busy = play + play_length + 3
        samples = []
        while self.cycle < last_busy + 12:
            cycle = self.cycle
            value, error, _ = await raw_access(dut, False, regs.TONE_PENDING)
            samples.append((cycle, bool(value & (1 << slot.index))))
        result = acquire + WINDOW_LATENCY + delay + acq_length - 1 + RESULT_LATENCY
        early = [cycle for cycle, pending in samples if not pending and cycle < last_busy]
        late = [cycle for cycle, pending in samples if pending and cycle > last_busy + 4]
        board.check(not early, f"commit active before the play ended (cycle {early[:1]}, acquisition ended {result}, play busy to {last_busy})")
        board.check(not late, f"commit still pending after the play ended (cycle {late[:1]}, play busy to {last_busy})")
        board.check(any(pending and result < cycle < last_busy for cycle, pending in samples), "no sample between the acquisition's end and the play's end")
        await self.wait_pulse_idle()
        self.check_play("long play", slots, play, (row, play_length))
        states, rotated, last = self.expected_shot(slots, acquire, delay, acq_length, row)
        self.check_feedback("long play", [(states, rotated, last, acquire)])
        records = await self.host.collect(regs.RING_READOUT)
        shot_records = [record for record in records if record.header.kind == TYPE_SHOT]
        board.check(len(shot_records) == 1, f"{len(shot_records)} shot records for one acquisition")
        if shot_records:
            self.check_shot_record("long play", shot_records[0], 0x66, 0, states, slots, rotated, integrals=False)


# A SHOT PERIOD SHORTER THAN THE PLAY
@test(timeout_time=20, timeout_unit="ms")
class OverlapRefused(ReadoutTest):
    async def body(self):
        board = self.scoreboard
        slots = self.make_slots()[:2]
        await self.start()
        await self.set_tones(slots)
        length = 40
        await self.load_memory(MEM_ENVELOPE, self.random_rows(0, length, 20000, 65535), self.envelope)
        await self.load_memory(MEM_WEIGHT, self.random_rows(0, length, -32768, 32767), self.weight)
        mask = sum(1 << slot.index for slot in slots)
        await self.push_words(readout_words(0x77, mask, 0, length, 0, length, 30, 4, OWNER_LATENCY + LOOP_DELAY))
        await self.wait_pulse_idle()
        records = await self.host.collect(regs.RING_READOUT)
        kinds = [record.header.kind for record in records]
        board.check(kinds.count(TYPE_SHOT) <= 1 and kinds[-2:] == [TYPE_ERROR, TYPE_DONE], f"readout ring record types {kinds}")
        if kinds[-2:] == [TYPE_ERROR, TYPE_DONE]:
            cause = records[-2].body[2] >> 41
            board.check(cause & (1 << 4), f"error record causes {cause:#x} without the overlap bit")
            board.check(records[-1].body[0] & 0xF == 7, f"done status {records[-1].body[0] & 0xF}, expected a program error")
        board.check(len(self.fb) <= 1, f"fb_valid in cycles {sorted(self.fb)} after a refused play")


# THE SHORTEST ACQUISITION ON EVERY SLOT
@test(timeout_time=20, timeout_unit="ms")
class ShortestAcquisition(ReadoutTest):
    """A window of one beat right after the issue, with the integrals of every slot recorded."""

    async def body(self):
        board = self.scoreboard
        sounding = self.make_slots()
        if sounding[-1].index != self.slots - 1:
            sounding[-1].index = self.slots - 1
        taken = {slot.index for slot in sounding}
        silent = [Slot(index, 0, 0, int(self.rng.integers(0, 1 << 16)), 0) for index in range(self.slots) if index not in taken]
        everything = sorted(sounding + silent, key=lambda slot: slot.index)
        await self.start()
        await self.set_tones(everything)
        row, length, wait = 0, 64, 20
        await self.load_memory(MEM_ENVELOPE, self.random_rows(row, length, 20000, 65535), self.envelope)
        await self.load_memory(MEM_WEIGHT, self.random_rows(row, 1, -32768, 32767), self.weight)
        play_mask = sum(1 << slot.index for slot in sounding)
        all_mask = (1 << self.slots) - 1
        acquire_instruction = (0x2 << 60) | all_mask | (row << 16) | (1 << 26) | (1 << 32)
        wait_instruction = (0x3 << 60) | wait
        await self.load_program(0, [play_instruction(play_mask, row, length), wait_instruction, acquire_instruction, OP_END << 60])
        pushed = self.cycle
        words = sequence_words(0x88, all_mask, 0)
        words[7] = 1 << 8
        await self.push_words(words)
        await self.wait_pulse_idle()
        await self.host.wait_cycles(8)
        play = self.play_issue(pushed)
        if play is None:
            board.fail("no play reached the DAC port")
            return
        self.check_play("play before the short window", sounding, play, (row, length))
        # The acquisition follows the play by the wait and one instruction
        acquire = play + 1 + wait
        states, rotated, last = self.expected_shot(everything, acquire, 0, 1, row)
        self.check_feedback("shortest window", [(states, rotated, last, acquire)])
        records = await self.host.collect(regs.RING_READOUT)
        shot_records = [record for record in records if record.header.kind == TYPE_SHOT]
        board.check(len(shot_records) == 1, f"{len(shot_records)} shot records for one acquisition")
        if shot_records:
            self.check_shot_record("shortest window", shot_records[0], 0x88, 0, states, everything, rotated)


# A SLOW BUS THAT FILLS THE ENGINE'S RECORD QUEUE
@test(timeout_time=40, timeout_unit="ms")
class SlowBusRecordDrops(ReadoutTest):
    """Shot records pile up behind a slow bus and the engine drops and counts some."""

    async def body(self):
        board = self.scoreboard
        slots = self.make_slots()
        await self.start()
        await self.set_tones(slots)
        length, period, shots, slow_shots = 8, 40, 40, 24
        await self.load_memory(MEM_ENVELOPE, self.random_rows(0, length, 20000, 65535), self.envelope)
        await self.load_memory(MEM_WEIGHT, self.random_rows(0, length, -32768, 32767), self.weight)
        mask = sum(1 << slot.index for slot in slots)
        delay = OWNER_LATENCY + LOOP_DELAY
        self.memory.set_backpressure(0.97)
        pushed = self.cycle
        await self.push_words(readout_words(0x99, mask, 0, length, 0, length, period, shots, delay))
        play = None
        for _ in range(4000):
            await RisingEdge(self.dut.clk)
            play = self.play_issue(pushed, limit=4000)
            if play is not None:
                break
        if play is None:
            board.fail("no play reached the DAC port")
            return
        # The bus recovers well before the last shots, so their records carry the count
        while self.cycle < play + slow_shots * period:
            await RisingEdge(self.dut.clk)
        self.memory.set_backpressure(0.0)
        await self.wait_pulse_idle()
        await self.host.wait_cycles(8)
        seen = []
        for shot in range(shots):
            issue = play + shot * period
            self.check_play(f"shot {shot}", slots, issue, (0, length))
            states, rotated, last = self.expected_shot(slots, issue, delay, length, 0)
            seen.append((states, rotated, last, issue))
        self.check_feedback("slow bus", seen)
        drops = await self.apb.read(regs.SHOT_DROPS)
        records = await self.host.collect(regs.RING_READOUT)
        shot_records = [record for record in records if record.header.kind == TYPE_SHOT]
        engine_drops = sum(record.header.aux for record in shot_records)
        board.check(engine_drops > 0, "no shot record dropped in the engine behind the slow bus")
        board.check(drops == engine_drops, f"SHOT_DROPS {drops}, but the engine dropped {engine_drops} and the ring never fills")
        board.check(len(shot_records) + engine_drops == shots, f"{len(shot_records)} records and {engine_drops} counted drops for {shots} shots")
        indices = [record.header.info for record in shot_records]
        board.check(indices == sorted(indices) and len(set(indices)) == len(indices), f"shot indices {indices}")
        previous = -1
        for record in shot_records:
            index = record.header.info
            board.check(record.header.aux == index - previous - 1, f"shot {index}: {record.header.aux} drops counted after shot {previous}")
            previous = index
            if index < shots:
                states, rotated, _, _ = seen[index]
                self.check_shot_record(f"shot {index}", record, 0x99, index, states, slots, rotated)
        self.logger.info(f"{len(shot_records)} shot records written, {engine_drops} dropped in the engine")


# A WINDOW WITHOUT A VALID BEAT
@test(timeout_time=20, timeout_unit="ms")
class WindowWithoutValidBeat(ReadoutTest):
    """Every beat of the second window is missing, so its integral is zero, not the first window's."""

    async def body(self):
        board = self.scoreboard
        slots = self.make_slots()[:3]
        await self.start()
        await self.set_tones(slots)
        play_row, acq_row, length, period = 40, 90, 24, 100
        await self.load_memory(MEM_ENVELOPE, self.random_rows(play_row, length, 20000, 65535), self.envelope)
        await self.load_memory(MEM_WEIGHT, self.random_rows(acq_row, length, -32768, 32767), self.weight)
        mask = sum(1 << slot.index for slot in slots)
        delay = OWNER_LATENCY + LOOP_DELAY
        pushed = self.cycle

        async def gap_writer():
            while True:
                await RisingEdge(self.dut.clk)
                play = self.play_issue(pushed, limit=4000)
                if play is not None:
                    first = play + period + WINDOW_LATENCY + delay
                    self.gaps.update(range(first, first + length))
                    return

        cocotb.start_soon(gap_writer())
        await self.push_words(readout_words(0x66, mask, play_row, length, acq_row, length, period, 2, delay))
        await self.wait_pulse_idle()
        await self.host.wait_cycles(8)
        play = self.play_issue(pushed)
        if play is None:
            board.fail("no play reached the DAC port")
            return
        seen = []
        for shot in range(2):
            issue = play + shot * period
            self.check_play(f"shot {shot}", slots, issue, (play_row, length))
            states, rotated, last = self.expected_shot(slots, issue, delay, length, acq_row)
            seen.append((states, rotated, last, issue))
        board.check(all(value == (0, 0) for value in seen[1][1].values()), f"model integrals of the empty window {seen[1][1]}")
        board.check(any(value != (0, 0) for value in seen[0][1].values()), "the first window integrates nothing")
        self.check_feedback("empty window", seen)
        records = await self.host.collect(regs.RING_READOUT)
        shot_records = [record for record in records if record.header.kind == TYPE_SHOT]
        board.check(len(shot_records) == 2, f"{len(shot_records)} shot records for 2 shots")
        for index, (record, (states, rotated, _, _)) in enumerate(zip(shot_records, seen)):
            self.check_shot_record(f"shot {index}", record, 0x66, index, states, slots, rotated)


# THE WATCHDOG ENDS A JOB WHOSE RING DOES NOT DRAIN
class WatchdogTest(ReadoutTest):
    async def readout_job(self, slots, tag, shots, watchdog, length=16, period=64):
        mask = sum(1 << slot.index for slot in slots)
        words = readout_words(tag, mask, 0, length, 0, length, period, shots, OWNER_LATENCY + LOOP_DELAY)
        words[5] = watchdog
        await self.push_words(words)

    async def wait_ended(self, tag, limit):
        """Cycle in which PULSE_RUN first shows the tag as the last ended job, or None."""
        while self.cycle < limit:
            run = await self.apb.read(regs.PULSE_RUN)
            if (run >> 16) & 0xFF == tag and not run & (1 << 8):
                return self.cycle
            await self.host.wait_cycles(16)
        return None

    async def normal_job_after(self, slots, tag, shots):
        """A job after the stuck one writes its records and ends normally."""
        board = self.scoreboard
        await self.readout_job(slots, tag, shots, 0)
        await self.wait_pulse_idle()
        await self.host.wait_cycles(64)
        records = await self.host.collect(regs.RING_READOUT)
        mine = [record for record in records if record.header.tag == tag]
        kinds = [record.header.kind for record in mine]
        board.check(kinds == [TYPE_SHOT] * shots + [TYPE_ERROR, TYPE_DONE], f"next job's record types {kinds}")
        if kinds and kinds[-1] == TYPE_DONE:
            board.check(mine[-1].body[0] & 0xF == 0, f"next job's done status {mine[-1].body[0] & 0xF}")
        return records

    async def prepare(self, ring_size=0x1000):
        slots = self.make_slots()[:2]
        await self.start(ring_size=ring_size)
        await self.apb.write(regs.BUS_TIMEOUT, 0)
        await self.set_tones(slots)
        await self.load_memory(MEM_ENVELOPE, self.random_rows(0, 16, 20000, 65535), self.envelope)
        await self.load_memory(MEM_WEIGHT, self.random_rows(0, 16, -32768, 32767), self.weight)
        return slots


@test(timeout_time=40, timeout_unit="ms")
class WatchdogEndsStalledBus(WatchdogTest):
    """The write address channel stalls past the watchdog with a shot record in flight.

    The job ends normally, waits for its ring, is halted at the watchdog and
    ends without records the watchdog's length later, with status 2 in PULSE_RUN.
    """

    async def body(self):
        board = self.scoreboard
        slots = await self.prepare()
        watchdog, shots, tag = 1500, 3, 0x3C
        address = self.memory.ram.write_if.aw_channel
        address.pause = True
        pushed = self.cycle
        await self.readout_job(slots, tag, shots, watchdog)
        ended = await self.wait_ended(tag, pushed + 2 * watchdog + 400)
        board.check(ended is not None, f"job still running {2 * watchdog + 400} cycles after its push, with a watchdog of {watchdog}")
        if ended is not None:
            board.check(ended >= pushed + 2 * watchdog, f"job ended {ended - pushed} cycles after its push, before twice its watchdog")
        run = await self.apb.read(regs.PULSE_RUN)
        abort = await self.apb.read(regs.PULSE_ABORT)
        board.check((run >> 24) & 0xF == 2, f"PULSE_RUN {run:#x}, expected end status 2 (watchdog)")
        board.check(abort & 0xF == 2 and (abort >> 8) & 0xFF == tag, f"PULSE_ABORT {abort:#x}")
        address.pause = False
        await self.host.wait_cycles(400)
        records = await self.host.collect(regs.RING_READOUT)
        kinds = [record.header.kind for record in records]
        board.check(all(kind == TYPE_SHOT for kind in kinds) and len(kinds) <= shots, f"stalled job's record types {kinds}")
        await self.normal_job_after(slots, 0x3D, 2)


@test(timeout_time=40, timeout_unit="ms")
class WatchdogEndsUnfitRecord(WatchdogTest):
    """A readout ring of four words would take no record at all, so its size is refused.

    The write gets pslverr and leaves the ring as it was, and a job after it runs
    normally on the ring of ordinary size.
    """

    async def body(self):
        board = self.scoreboard
        slots = await self.prepare()
        ring = self.host.rings[regs.RING_READOUT]
        size_register = regs.ring_base(regs.RING_READOUT) + 4
        minimum = await self.apb.read(regs.ring_base(regs.RING_READOUT) + 16)
        board.check(minimum == regs.ring_min_size(regs.RING_READOUT, self.build.num_slots), f"readout MIN_SIZE {minimum}")
        await self.apb.write(size_register, 32, error=True)
        await self.apb.write(size_register, minimum - 8, error=True)
        size = await self.apb.read(size_register)
        board.check(size == ring.size, f"readout SIZE {size:#x} after refused writes, expected {ring.size:#x}")
        await self.normal_job_after(slots, 0x4D, 2)


CASES = [
    "LoopbackDiscrimination",
    "PlayWithoutAcquisition",
    "PlayOutlastsAcquisition",
    "OverlapRefused",
    "FullReadoutRing",
    "ResetMidShot",
    "WindowWithGaps",
    "ShortestAcquisition",
    "SlowBusRecordDrops",
    "WindowWithoutValidBeat",
    "WatchdogEndsStalledBus",
    "WatchdogEndsUnfitRecord",
]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_readout(small, case):
    run_top("test_readout", small, testcase=case)
