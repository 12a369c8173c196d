from dataclasses import dataclass

import numpy as np

from .nco import to_signed

ACCUMULATOR_BITS = 50
MANTISSA_BITS = 24

# POINT FLAGS
FLAG_ADC_OVER = 1 << 7
FLAG_DAC_CLIP = 1 << 6
FLAG_GAP = 1 << 5
FLAG_UNLOCK = 1 << 4
FLAG_CLAMP = 1 << 3
FLAG_RETRIED = 1 << 2
FLAG_FLAGGED = 1 << 1


@dataclass(frozen=True)
class Point:
    mant_i: int
    mant_q: int
    exponent: int
    flags: int = 0

    @property
    def value(self):
        return complex(self.mant_i, self.mant_q) * 2.0**self.exponent

    def word(self):
        return (
            ((self.mant_i & 0xFFFFFF) << 40)
            | ((self.mant_q & 0xFFFFFF) << 16)
            | ((self.exponent & 0xFF) << 8)
            | (self.flags & 0xFF)
        )

    @classmethod
    def from_word(cls, word):
        return cls(
            mant_i=to_signed(word >> 40, 24),
            mant_q=to_signed(word >> 16, 24),
            exponent=to_signed(word >> 8, 8),
            flags=word & 0xFF,
        )


def demodulate_beat(adc_i, adc_q, cosine, sine):
    """Lane sum of one ADC beat times the conjugate unit phasor."""
    adc_i = np.asarray(adc_i, dtype=np.int64)
    adc_q = np.asarray(adc_q, dtype=np.int64)
    y_i = adc_i * cosine + adc_q * sine
    y_q = adc_q * cosine - adc_i * sine
    return int(y_i.sum()), int(y_q.sum())


def fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def block_float(acc_i, acc_q, attenuation, repeats_log2, flags=0):
    """Accumulator pair to a point: smallest shift into 24 bits, exponent scaled back."""
    assert fits(acc_i, ACCUMULATOR_BITS) and fits(acc_q, ACCUMULATOR_BITS), "accumulator overflow"
    shift = 0
    while not (fits(acc_i >> shift, MANTISSA_BITS) and fits(acc_q >> shift, MANTISSA_BITS)):
        shift += 1
    return Point(acc_i >> shift, acc_q >> shift, shift + attenuation - repeats_log2, flags)


def normalized_point(value, flags):
    """Complex value to a point whose larger mantissa magnitude lies in [2^22, 2^23)."""
    if value == 0:
        return Point(0, 0, 0, flags)
    largest = max(abs(value.real), abs(value.imag))
    exponent = int(np.floor(np.log2(largest))) - 22
    scaled = value / 2.0**exponent
    return Point(int(np.floor(scaled.real + 0.5)), int(np.floor(scaled.imag + 0.5)), exponent, flags)
