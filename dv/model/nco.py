import math

import numpy as np

PHASE_BITS = 32
PHASE_MASK = (1 << PHASE_BITS) - 1
SAMPLE_MAX = (1 << 15) - 1
SAMPLE_MIN = -(1 << 15)
MAX_ATTENUATION = 3


def _round_half_up(value):
    return int(math.floor(value + 0.5))


# QUARTER-WAVE TABLES
SINE_TABLE = np.array([_round_half_up(32767 * math.sin((i + 0.5) * math.pi / 512)) for i in range(256)], dtype=np.int64)
SLOPE_TABLE = np.array([_round_half_up(int(SINE_TABLE[255 - i]) * math.pi / 512) for i in range(256)], dtype=np.int64)


SINE_LIST = [int(value) for value in SINE_TABLE]
SLOPE_LIST = [int(value) for value in SLOPE_TABLE]


def _quarter_sine_int(x):
    index = (x >> 22) & 0xFF
    return SINE_LIST[index] + ((((x >> 14) & 0xFF) - 128) * SLOPE_LIST[index] >> 8)


def phasor_formula(phase):
    """Scalar (cos, sin) of one 32-bit phase, the same as unit_phasor."""
    quadrant = (phase >> 30) & 3
    low = phase & 0x3FFFFFFF
    direct = _quarter_sine_int(low)
    mirrored = _quarter_sine_int(low ^ 0x3FFFFFFF)
    if quadrant == 0:
        return mirrored, direct
    if quadrant == 1:
        return -direct, mirrored
    if quadrant == 2:
        return -mirrored, -direct
    return direct, -mirrored


# A phasor depends on the top 18 bits of the phase only, so the testbench
# looks it up in a table of 2**18 entries, built on first use.
PHASOR_SHIFT = 14
PHASOR_INDEX_MASK = (1 << (PHASE_BITS - PHASOR_SHIFT)) - 1
_phasors = []


def phasor_table():
    """(cos, sin) for every value of phase >> PHASOR_SHIFT."""
    if not _phasors:
        phases = np.arange(PHASOR_INDEX_MASK + 1, dtype=np.int64) << PHASOR_SHIFT
        cosine, sine = unit_phasor(phases)
        _phasors.extend(zip(cosine.tolist(), sine.tolist()))
    return _phasors


def phasor_int(phase):
    """Scalar (cos, sin) of one 32-bit phase, the same as unit_phasor."""
    return phasor_table()[(phase >> PHASOR_SHIFT) & PHASOR_INDEX_MASK]


def quarter_sine(x):
    """s(x) for 30-bit quarter phases, scalar or array."""
    x = np.asarray(x, dtype=np.int64)
    index = (x >> 22) & 0xFF
    delta = ((x >> 14) & 0xFF) - 128
    return SINE_TABLE[index] + ((delta * SLOPE_TABLE[index]) >> 8)


def unit_phasor(phase):
    """Integer (cos, sin) of 32-bit phases, exactly as the tone generator forms them."""
    phase = np.asarray(phase, dtype=np.int64) & PHASE_MASK
    quadrant = phase >> 30
    low = phase & ((1 << 30) - 1)
    direct = quarter_sine(low)
    mirrored = quarter_sine(low ^ ((1 << 30) - 1))
    odd = (quadrant & 1).astype(bool)
    sine = np.where(odd, mirrored, direct) * np.where(quadrant >= 2, -1, 1)
    cosine = np.where(odd, direct, mirrored) * np.where((quadrant == 1) | (quadrant == 2), -1, 1)
    return cosine, sine


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def lane_phases(base, word, lanes):
    """Phases of the lanes of one beat for a slot with base phase and frequency word."""
    return (base + np.arange(lanes, dtype=np.int64) * (word & PHASE_MASK)) & PHASE_MASK


def tone_sum(phases, amplitudes, attenuations):
    """Vectorized DAC lanes for a block of beats.

    phases has shape (beats, slots, lanes); amplitudes and attenuations have shape (beats, slots).
    Returns I, Q of shape (beats, lanes) and a clip flag per beat.
    """
    cosine, sine = unit_phasor(phases)
    scale = (np.asarray(amplitudes, dtype=np.int64) << (3 - np.asarray(attenuations, dtype=np.int64)))[..., None]
    total_i = (scale * cosine).sum(axis=1)
    total_q = (scale * sine).sum(axis=1)
    out_i = (total_i + (1 << 17)) >> 18
    out_q = (total_q + (1 << 17)) >> 18
    clip_i = (out_i > SAMPLE_MAX) | (out_i < SAMPLE_MIN)
    clip_q = (out_q > SAMPLE_MAX) | (out_q < SAMPLE_MIN)
    clip = (clip_i | clip_q).any(axis=-1)
    return np.clip(out_i, SAMPLE_MIN, SAMPLE_MAX), np.clip(out_q, SAMPLE_MIN, SAMPLE_MAX), clip
