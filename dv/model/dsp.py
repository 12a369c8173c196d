import math

import numpy as np

from .nco import PHASE_MASK, to_signed

INT32_MAX = (1 << 31) - 1
INT32_MIN = -(1 << 31)


def sat32(value):
    return min(max(value, INT32_MIN), INT32_MAX)


# NORMALIZATION
def ramp_angle(word, delay):
    """Cable-delay ramp angle in turns times 2^32."""
    return ((to_signed(word & PHASE_MASK, 32) * delay) >> 8) & PHASE_MASK


def normalize(value, word, delay, reference=None, clamp=0.0):
    """Double-precision normalization of one point. Returns (z2, clamped)."""
    rotated = value * np.exp(2j * math.pi * ramp_angle(word, delay) / 2**32)
    if reference is None:
        return rotated, False
    power = abs(reference) ** 2
    floor = clamp * clamp
    clamped = power < floor
    return rotated * np.conj(reference) / max(power, floor), clamped


def magnitude_code(value, mag_shift):
    return sat32(int(math.floor(abs(value) * 2.0 ** (24 - mag_shift) + 0.5)))


def error_db_deg(measured, expected):
    """Magnitude error in dB and phase error in degrees of measured against expected."""
    ratio = measured / expected
    return 20 * math.log10(abs(ratio)), math.degrees(math.atan2(ratio.imag, ratio.real))


# DERIVATIVE
def savgol_q15(half_width):
    """Q1.15 first-derivative coefficients c_1..c_h of a quadratic Savitzky-Golay fit."""
    norm = sum(k * k for k in range(1, half_width + 1)) * 2
    return [int(math.floor(k / norm * 32768 + 0.5)) for k in range(1, half_width + 1)]


def derivative(magnitudes, coefficients):
    """Integer derivative d[n] for h <= n <= P - 1 - h, None elsewhere."""
    half = len(coefficients)
    count = len(magnitudes)
    out = [None] * count
    for n in range(half, count - half):
        total = sum(c * (magnitudes[n + k + 1] - magnitudes[n - k - 1]) for k, c in enumerate(coefficients))
        out[n] = sat32(total >> 15)
    return out


def derivative_float(magnitudes, coefficients):
    half = len(coefficients)
    values = np.asarray(magnitudes, dtype=float)
    out = np.full(len(values), np.nan)
    weights = np.asarray(coefficients, dtype=float) / 32768
    for n in range(half, len(values) - half):
        out[n] = sum(w * (values[n + k + 1] - values[n - k - 1]) for k, w in enumerate(weights))
    return out
