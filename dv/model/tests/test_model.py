import math

import numpy as np
from scipy.signal import savgol_coeffs

from model import LARGE, SMALL
from model import registers as regs
from model.descriptor import JOB_TRACK, Descriptor
from model.dips import peak_positions, reference_dips
from model.dsp import derivative, normalize, ramp_angle, savgol_q15
from model.feedline import Feedline, Resonator
from model.point import Point, block_float
from model.records import TYPE_DONE, TYPE_PAD, TYPE_TRACE, Header, Record, read_ring


def test_descriptor_rules():
    assert Descriptor(points=0).error(LARGE) == "points"
    assert Descriptor(points=1025).error(LARGE) == "points"
    assert Descriptor(dwell=6).error(LARGE) == "dwell"
    assert Descriptor(dwell=6).error(SMALL) is None
    assert Descriptor(repeats_log2=5).error(LARGE) == "repeats"
    assert Descriptor(slot_mask=0x100).error(SMALL) == "mask"
    assert Descriptor(slot_mask=0x100).error(LARGE) is None
    comb = Descriptor(comb=True, slot_mask=3, points=64, dwell=16, step=1 << 22)
    assert comb.error(LARGE) is None
    assert Descriptor(comb=True, slot_mask=3, points=64, dwell=16, step=3).error(LARGE) == "comb spacing"
    assert Descriptor(comb=True, slot_mask=3, points=32, dwell=16, step=1 << 23).error(LARGE) == "comb points"
    assert Descriptor(comb=True, slot_mask=3, points=64, dwell=24, step=1 << 22).error(LARGE) == "comb dwell"


def test_design_list_search_needs_a_tolerance():
    listed = Descriptor(expected=2, match_design=True)
    assert listed.error(LARGE) == "tolerance"
    assert listed.error(SMALL, tolerance=0) == "tolerance"
    assert listed.error(LARGE, tolerance=1) is None
    assert listed.error(LARGE, tolerance=1 << 32) == "tolerance"
    assert Descriptor(expected=2).error(LARGE) is None
    assert Descriptor(job_type=JOB_TRACK, expected=2, match_design=True).error(LARGE) is None


def test_reset_values_of_an_unattended_search():
    reset = {reg.name: reg.reset for reg in regs.register_map(LARGE)}
    assert reset["THRESH_MODE"] == 1
    assert reset["MIN_SPACING"] == 0x01000000
    assert reset["TOLERANCE"] == 0
    assert reset["HYSTERESIS"] == 0 and reset["PROMINENCE"] == 0
    assert reset["HYST_MULT"] == 0x40 and reset["PROM_MULT"] == 0x380
    assert {reg.name: reg.reset for reg in regs.register_map(SMALL)}["MIN_SPACING"] == 0x01000000


def test_done_record_counts_candidates_in_the_header():
    body = 3 | (1234 << 16) | (0x89ABCDEF << 32)
    record = Record(Header(TYPE_DONE, 2, 0x41, 0, 9, 8736), [body])
    done = record.done()
    assert (done["status"], done["candidates"], done["zero"], done["points"], done["cycles"]) == (3, 8736, 0, 1234, 0x89ABCDEF)
    assert Record(Header(TYPE_DONE, 2, 0x41, 0, 9, 0), [body | (0x12 << 8)]).done()["zero"] == 0x120


def test_settle_is_stretched_to_32_cycles():
    assert Descriptor(settle=4, dwell=16).step_cycles(LARGE) == 32
    assert Descriptor(settle=40, dwell=64).step_cycles(LARGE) == 56


def test_block_float_shift_and_exponent():
    point = block_float(1 << 30, -5, attenuation=2, repeats_log2=1)
    assert point.mant_i == (1 << 30) >> 8 and point.exponent == 8 + 2 - 1
    assert abs(point.value - complex(1 << 30, -5) * 2) < 2**9
    assert Point.from_word(point.word()) == point


def test_ring_walk_with_pad_and_sequence():
    memory = {}
    base, size = 0x1000, 64
    memory[base + 24] = Header(TYPE_TRACE, 2, 7, 0, 4, 1).word()
    memory[base + 32] = 0x22
    memory[base + 40] = Header(TYPE_PAD, 3, 0, 0, 0, 0).word()
    memory[base + 0] = Header(TYPE_DONE, 2, 7, 0, 5, 0).word()
    memory[base + 8] = 0x11
    records = read_ring(lambda address: memory.get(address, 0), base, size, 24, 16, expect_sequence=4)
    assert [record.kind for record in records] == [TYPE_TRACE, TYPE_DONE]
    assert records[1].body == [0x11]


def test_savgol_coefficients_match_scipy():
    for half in range(2, 8):
        reference = savgol_coeffs(2 * half + 1, 2, deriv=1, use="dot")[half + 1 :]
        ours = np.array(savgol_q15(half)) / 32768
        assert np.max(np.abs(ours - reference)) < 1 / 32768
    assert savgol_q15(2) == [3277, 6554]  # register reset value 0x199A0CCD


def test_integer_derivative_of_a_ramp():
    ramp = [1000 * n for n in range(20)]
    result = derivative(ramp, savgol_q15(2))
    assert all(abs(value - 1000) <= 1 for value in result[2:18])


def test_notch_depth_and_centre():
    resonator = Resonator(frequency=10e6, loaded_q=10_000, coupling_q=20_000)
    line = Feedline(sample_rate=384e6, resonators=[resonator], gain=1.0)
    at_centre = abs(line.response(10e6))
    assert abs(20 * math.log10(at_centre) - 20 * math.log10(0.5)) < 1e-9
    assert abs(line.response(0.0)) > 0.99


def test_delay_rotation_removes_the_ramp():
    word = 0x01234567
    delay_samples = 5.25
    delay = int(delay_samples * 256)
    phase = -2 * math.pi * (word / 2**32) * delay_samples
    value, clamped = normalize(np.exp(1j * phase), word, delay)
    assert abs(value - 1) < 1e-6 and not clamped
    assert ramp_angle(-word & 0xFFFFFFFF, delay) == (-((word * delay) >> 8) - (1 if (word * delay) % 256 else 0)) & 0xFFFFFFFF


def test_float_dips_agree_with_find_peaks():
    steps = np.arange(512)
    centres = [100.3, 260.7, 400.1]
    magnitude = np.ones(512)
    for centre in centres:
        magnitude *= np.abs(1 - 0.7 / (1 + 2j * (steps - centre) / 6))
    dips = reference_dips(magnitude * 1e6, 3, 1e3, 1e5)
    assert [round(dip.position, 1) for dip in dips] == [round(c, 1) for c in centres]
    assert list(peak_positions(magnitude * 1e6, 1e5)) == [round(c) for c in centres]
