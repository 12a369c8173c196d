import math

import numpy as np

from model.nco import PHASOR_SHIFT, SINE_TABLE, SLOPE_TABLE, phasor_formula, phasor_int, phasor_table, tone_sum, unit_phasor


def test_tables_follow_their_formulas():
    assert SINE_TABLE[0] == round(32767 * math.sin(0.5 * math.pi / 512))
    assert SINE_TABLE[255] == round(32767 * math.sin(255.5 * math.pi / 512))
    assert SLOPE_TABLE[0] == round(SINE_TABLE[255] * math.pi / 512)


def test_phasor_close_to_float_sine_and_cosine():
    phases = np.arange(0, 1 << 32, 104729 * 4099, dtype=np.int64)
    cosine, sine = unit_phasor(phases)
    angle = 2 * math.pi * phases / 2**32
    assert np.max(np.abs(sine - 32767 * np.sin(angle))) < 4
    assert np.max(np.abs(cosine - 32767 * np.cos(angle))) < 4


def test_quadrants_are_symmetric():
    phase = np.int64(0x12345678)
    c0, s0 = unit_phasor(phase)
    c1, s1 = unit_phasor(phase + (1 << 30))
    assert (int(c1), int(s1)) == (-int(s0), int(c0))


def test_tone_sum_rounds_once_and_saturates():
    phases = np.zeros((1, 1, 2), dtype=np.int64)
    out_i, out_q, clip = tone_sum(phases, np.array([[16384]]), np.array([[0]]))
    cosine, _ = unit_phasor(np.int64(0))
    assert out_i[0, 0] == (16384 * int(cosine) * 8 + (1 << 17)) >> 18
    assert not clip[0]
    out_i, _, clip = tone_sum(np.zeros((1, 2, 2), dtype=np.int64), np.array([[40000, 40000]]), np.array([[0, 0]]))
    assert out_i[0, 0] == 32767 and clip[0]
    half, _, _ = tone_sum(phases, np.array([[16384]]), np.array([[1]]))
    assert half[0, 0] == (16384 * int(cosine) * 4 + (1 << 17)) >> 18


def test_phasor_table_matches_the_scalar_formula():
    table = phasor_table()
    assert len(table) == 1 << 18
    for index, pair in enumerate(table):
        assert pair == phasor_formula(index << PHASOR_SHIFT), f"entry {index}"
    rng = np.random.default_rng(3)
    for phase in rng.integers(0, 1 << 32, 20_000).tolist() + [-1, -(1 << 40) + 12345, (1 << 40) + 0x3FFF]:
        assert phasor_int(phase) == phasor_formula(phase), f"phase {phase:#x}"
