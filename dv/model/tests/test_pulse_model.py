import math

import numpy as np
import pytest

from model import LARGE, SMALL
from model.descriptor import JOB_SEQUENCE
from model.feedline import Feedline, Resonator
from model.nco import phasor_int
from model.pulse_side import PulseTones, ToneTable, discriminator_setting
from model.readout import (
    CAUSE_ILLEGAL,
    CAUSE_OVERFLOW,
    CAUSE_OVERLAP,
    CAUSE_OVERRUN,
    CAUSE_UNDERFLOW,
    WAIT_RESULT,
    WAIT_TRIGGER,
    PulseDescriptor,
    ShotRecord,
    ToneEntry,
    acquire,
    angle_after_retune,
    branch,
    end,
    integral,
    loop,
    next_,
    play,
    play_amplitude,
    ring_capacity,
    rotate,
    state,
    table_words,
    trigger,
    wait,
)
from model.records import Header, Record
from model.sequencer import Sequencer, trigger_edges


def sequence(program, ringdown=0, start=0, edges=(), masks=None, mask=0xFFFF):
    descriptor = PulseDescriptor(job_type=JOB_SEQUENCE, slot_mask=mask)
    padded = list(program) + [0] * (256 - len(program))
    results = masks or {}
    sequencer = Sequencer(LARGE, descriptor, padded, ringdown, start, edges, lambda command: results.get(command.index, 0))
    sequencer.run_to(100_000)
    return sequencer


# ENCODING AND LAYOUT
def test_instruction_fields():
    word = acquire(0x8001, 0x3FF, 1024, delay=0xFFFF, record=True)
    assert word >> 60 == 2 and word & 0xFFFF == 0x8001 and (word >> 16) & 0x3FF == 0x3FF
    assert (word >> 26) & 1 and (word >> 32) & 0x7FF == 1024 and (word >> 44) & 0xFFFF == 0xFFFF
    assert wait(5, WAIT_TRIGGER, free=True) >> 32 == (3 << 28) | 0b101
    assert branch(3, 2, 9) == (4 << 60) | (9 << 32) | (2 << 16) | 3


def test_table_word_layout():
    rows = [[row * 100 + slot for slot in range(16)] for row in range(2)]
    words = table_words(LARGE, rows)
    assert len(words) == 16
    assert words[9] == (102 | (103 << 16))  # row 1, slots 2 and 3
    assert len(table_words(SMALL, [row[:8] for row in rows])) == 8


def test_descriptor_words_and_rules():
    descriptor = PulseDescriptor(tag=7, slot_mask=0x300, play_row=5, play_length=1024, acq_length=3, period=99, shots=65535, acq_delay=13, integrals=True, free_gaps=True)
    assert PulseDescriptor.from_words(descriptor.words()) == descriptor
    assert descriptor.error(LARGE) is None
    assert descriptor.error(SMALL) == "mask"
    assert PulseDescriptor(play_length=1025).error(LARGE) == "length"
    assert PulseDescriptor(acq_length=0).error(LARGE) == "length"
    assert PulseDescriptor(shots=0).error(LARGE) is not None
    assert PulseDescriptor(job_type=JOB_SEQUENCE, play_length=0).error(LARGE) is None


# ARITHMETIC
def test_play_amplitude_range():
    assert play_amplitude(0xFFFF, 0xFFFF) == 65534
    assert play_amplitude(1, 0x8000) == 1
    assert play_amplitude(1, 0x7FFF) == 0


def test_angle_rule_rounds_half_up():
    assert angle_after_retune(100, 1, 1 << 23) == 99  # 0.5 rounds up
    assert angle_after_retune(100, -1, 1 << 23) == 100  # -0.5 rounds up to 0
    assert angle_after_retune(0, 1 << 24, 1) == 0xFFFF
    delta = 5_592_405  # 500 kHz at 384 MS/s
    delay = int(round((16 + 0.5e-6 * 384e6) * 256))
    turns = -delta / 2**32 * delay / 256
    assert angle_after_retune(0, delta, delay) == round(turns * 65536) % 65536


def test_integral_and_rotation_of_a_tone():
    lanes = 4
    word = 123_456_789
    value = 800 * np.exp(0.7j)
    beats = []
    for cycle in range(32):
        adc_i = []
        adc_q = []
        cosines = []
        sines = []
        for lane in range(lanes):
            phase = (cycle * lanes + lane) * word % 2**32
            cosine, sine = phasor_int(phase)
            sample = value * np.exp(2j * math.pi * phase / 2**32)
            adc_i.append(int(round(sample.real)))
            adc_q.append(int(round(sample.imag)))
            cosines.append(cosine)
            sines.append(sine)
        beats.append((adc_i, adc_q, True, cosines, sines, 1000))
    z_i, z_q = integral(beats, LARGE)
    expected = value * lanes * 32767 / 1024 * 1000 * 32
    assert abs(complex(z_i, z_q) - expected) < abs(expected) * 2e-3
    angle = int(round(math.atan2(z_q, z_i) / (2 * math.pi) * 65536)) & 0xFFFF
    v_re, v_im = rotate(z_i, z_q, angle)
    assert abs(v_im) < abs(v_re) * 2e-3
    assert abs(v_re - abs(expected) * 32767 / 2**33) < abs(v_re) * 3e-3
    assert state(v_re, v_re - 1) == 1 and state(v_re, v_re) == 0
    assert state(-5, 0xFFFFFFFA) == 1  # signed threshold of -6
    beats[0] = beats[0][:2] + (False,) + beats[0][3:]
    assert integral([beats[0]], LARGE) is None


def test_discriminator_setting_splits_states():
    zero = 1000 + 400j
    one = -200 + 900j
    angle, threshold = discriminator_setting(zero, one, 1.0)
    turn = np.exp(-2j * math.pi * angle / 65536)
    assert (zero * turn).real < threshold < (one * turn).real


def test_shot_record_words():
    record = ShotRecord(tag=9, index=70000, mask=0x5, slots=0x7, values=[(1, -1), (-(2**31), 2**31 - 1), (0, 0)], dropped=300)
    words = record.words(sequence=4)
    header = Header.from_word(words[0])
    assert (header.kind, header.length, header.tag, header.aux, header.sequence, header.info) == (0x10, 5, 9, 255, 4, 70000 & 0xFFFF)
    assert words[1] == 0x5 | (0x7 << 16)
    back = ShotRecord.from_record(Record(header, words[1:]))
    assert back.values == record.values and back.mask == 0x5


def test_ring_capacity():
    assert ring_capacity(0x100, 2) == 15
    assert ring_capacity(0x100, 4) == 7
    assert ring_capacity(0x100, 3) == 10


# SEQUENCER TIMING
def test_readout_job_timing():
    descriptor = PulseDescriptor(slot_mask=0x3, play_length=10, acq_length=20, period=80, shots=3, acq_delay=13, free_gaps=True)
    sequencer = Sequencer(LARGE, descriptor, [], 7, 100)
    sequencer.run_to(10_000)
    plays = [c for c in sequencer.commands if c.kind == "play"]
    acqs = [c for c in sequencer.commands if c.kind == "acquire"]
    assert [c.issue for c in plays] == [109, 189, 269] == [c.issue for c in acqs]
    assert plays[0].end == 109 + 10 + 3
    assert acqs[0].first_beat == 109 + 16 and acqs[0].last_beat == 109 + 2 + 13 + 20
    assert acqs[0].feedback == acqs[0].last_beat + 14 and acqs[0].result == acqs[0].last_beat + 13
    assert sequencer.end_cycle == 108 + 3 * 80
    assert sequencer.busy(109) == 0x3 and sequencer.busy(108) == 0
    interval = sequencer.intervals[0]
    assert (interval.first, interval.last, interval.quiet_last) == (109, 187, 180)
    assert not sequencer.quiet(acqs[0].result)
    assert sequencer.quiet(acqs[0].result + 1) and sequencer.quiet(180) and not sequencer.quiet(181)
    assert sequencer.quiet(99) and not sequencer.quiet(100)


def test_wait_trigger_and_free_ring_down():
    assert trigger_edges([10, 11, 12, 20]) == [12, 22]
    sequencer = sequence([wait(1, WAIT_TRIGGER, free=True), trigger(2), end()], ringdown=5, edges=[3, 40])
    # the first instruction runs in 6, so the edge in 3 is lost
    assert sequencer.trigger_high == {47, 48} and sequencer.intervals[0].last == 40
    plain = sequence([wait(1, WAIT_TRIGGER), trigger(1), end()], ringdown=0, edges=[0, 30])
    assert plain.trigger_high == {32}


def test_wait_cycles_result_and_branch():
    program = [
        acquire(1, 0, 10, delay=0),
        wait(1, WAIT_RESULT),
        branch(1, 1, 5),
        trigger(1),
        end(),
        trigger(4),
        end(),
    ]
    taken = sequence(program, masks={0: 1})
    acq = taken.commands[0]
    assert acq.issue == 2 and acq.result == 2 + 2 + 10 + 13
    # the wait ends in the result cycle, the branch runs one cycle later and sees that result
    assert taken.trigger_high == {acq.result + 3, acq.result + 4, acq.result + 5, acq.result + 6}
    not_taken = sequence(program, masks={0: 0})
    assert not_taken.trigger_high == {acq.result + 3}
    counted = sequence([wait(7), trigger(1), end()])
    assert counted.trigger_high == {1 + 7 + 1}
    zero = sequence([wait(0), trigger(1), end()])
    assert zero.trigger_high == {3}


def test_branch_sees_only_earlier_results():
    program = [acquire(1, 0, 4, delay=0), wait(4 + 2 + 13), branch(1, 1, 4), end(), trigger(1), end()]
    sequencer = sequence(program, masks={0: 1})
    acq = sequencer.commands[0]
    branch_cycle = [cycle for cycle, address in sequencer.executed if address == 2][0]
    assert branch_cycle == acq.result and not sequencer.trigger_high


def test_trigger_restart():
    sequencer = sequence([trigger(10), trigger(2), end()])
    assert sequencer.trigger_high == {2, 3, 4}


def test_loops_and_stack_errors():
    sequencer = sequence([loop(3), loop(2), trigger(1), next_(), next_(), end()])
    assert len([a for _, a in sequencer.executed if a == 2]) == 6 and sequencer.error is None
    assert sequence([loop(0), trigger(1), next_(), end()]).executed.count((3, 2)) == 1
    assert sequence([loop(1)] * 5 + [end()]).error == (CAUSE_OVERFLOW, 5)
    assert sequence([next_()]).error == (CAUSE_UNDERFLOW, 1)


def test_program_errors():
    assert sequence([0x9 << 60]).error == (CAUSE_ILLEGAL, 1)
    assert sequence([0]).error == (CAUSE_ILLEGAL, 1)
    assert sequence([wait(4, 3)]).error == (CAUSE_ILLEGAL, 1)
    illegal = sequence([play(1, 0, 0)])
    assert illegal.error == (CAUSE_ILLEGAL, 1) and not illegal.commands
    assert sequence([play(1, 0, 1025)]).error[0] == CAUSE_ILLEGAL
    overrun = sequence([trigger(1)] * 256)
    assert overrun.error == (CAUSE_OVERRUN, 257) and 256 in overrun.trigger_high
    overlap = sequence([play(1, 0, 10), play(2, 0, 10)])
    assert not overlap.commands[1].accepted and overlap.error == (CAUSE_OVERLAP, 4)
    after = sequence([play(1, 0, 10)] + [wait(13), play(1, 0, 10), end()])
    assert all(c.accepted for c in after.commands)
    both = sequence([play(1, 0, 10), acquire(2, 0, 10), end()])
    assert all(c.accepted for c in both.commands)


def test_slot_sets_are_limited_by_the_mask():
    sequencer = sequence([play(0xFFFF, 0, 4), end()], mask=0x0F0F)
    assert sequencer.commands[0].slots == 0x0F0F


# TONES AND ENTRIES
def test_tone_table_waits_for_pulse_boundary():
    table = ToneTable(LARGE)
    entry = ToneEntry(5, 6, 7, 8)
    table.commit(1, entry, 10)
    busy = {11: 0x2, 12: 0x2}
    for cycle in range(9, 16):
        table.step(cycle, busy.get(cycle, 0))
    assert table.entry(1, 13) == ToneEntry() and table.entry(1, 14) == entry
    idle = ToneTable(LARGE)
    idle.commit(0, entry, 10)
    for cycle in range(9, 14):
        idle.step(cycle, 0)
    assert idle.entry(0, 11) == ToneEntry() and idle.entry(0, 12) == entry


@pytest.mark.parametrize("early", [False, True])
def test_pulse_tones_follow_ownership(early):
    table = ToneTable(LARGE)
    table.set_active(0, ToneEntry(freq=1000, amp=100))
    envelope = [[0xFFFF] * 16 for _ in range(8)]
    tones = PulseTones(LARGE, envelope, table, early_advance=early)
    sequencer = sequence([play(1, 0, 4), end()], start=0)
    plays = sequencer.commands
    amps = []
    for cycle in range(30):
        amp, phases = tones.beat(cycle, sequencer.busy, plays)
        amps.append(int(amp[0]))
    issue = plays[0].issue
    assert [cycle for cycle, value in enumerate(amps) if value] == [issue + 12 + n for n in range(4)]
    base, inc = tones.history[issue + 9]
    assert inc[0] == 1000 and tones.history[issue + 8][1][0] == 0
    assert base[0] == (4 * 1000 if early else 0)
    assert tones.history[29][0][0] == 4 * 1000 * (29 - issue - 9 + int(early))


def test_dispersive_shift_moves_the_dip():
    resonator = Resonator(10e6, loaded_q=8000, coupling_q=12000, dispersive_shift=1e6)
    feedline = Feedline(sample_rate=384e6, resonators=[resonator])
    ground = feedline.dip_frequencies()[0]
    feedline.qubit_states = (1,)
    excited = feedline.dip_frequencies()[0]
    assert abs(excited - ground - 1e6) < 2e3
