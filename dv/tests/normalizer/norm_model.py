"""Double-precision model of the normalizer and the bit layouts of its streams."""

import math
from dataclasses import dataclass, field

MANT_W = 24
EXP_W = 8
MAG_MAX = (1 << 32) - 1

FLAG_BITS = ("adc_over", "dac_clip", "gap", "unlock", "clamp", "retried", "flagged", "reserved")
CLAMP_FLAG = 1 << 3


# BIT LAYOUTS (packed structs, first field most significant)

def _pack(fields, values):
    word = 0
    for name, width in fields:
        value = values[name] & ((1 << width) - 1)
        word = (word << width) | value
    return word


def _unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


WORD_FIELDS = (("mant_i", MANT_W), ("mant_q", MANT_W), ("exp", EXP_W), ("flags", 8))
POINT_FIELDS = (
    ("word", 64),
    ("slot", 4),
    ("slot_pos", 4),
    ("step", 10),
    ("freq", 32),
    ("last", 1),
    ("sweep_last", 1),
)
NORM_FIELDS = (
    ("word", 64),
    ("mag", 32),
    ("slot", 4),
    ("slot_pos", 4),
    ("step", 10),
    ("freq", 32),
    ("last", 1),
    ("sweep_last", 1),
)


@dataclass
class Word:
    mant_i: int
    mant_q: int
    exp: int
    flags: int = 0

    def pack(self):
        return _pack(WORD_FIELDS, self.__dict__)

    @classmethod
    def unpack(cls, raw):
        v = _unpack(WORD_FIELDS, raw)
        return cls(_signed(v["mant_i"], MANT_W), _signed(v["mant_q"], MANT_W), _signed(v["exp"], EXP_W), v["flags"])

    def value(self):
        return complex(self.mant_i, self.mant_q) * 2.0**self.exp


@dataclass
class Point:
    word: Word
    slot: int = 0
    slot_pos: int = 0
    step: int = 0
    freq: int = 0  # unsigned 32-bit word
    last: int = 0
    sweep_last: int = 0

    def pack(self):
        values = dict(self.__dict__)
        values["word"] = self.word.pack()
        return _pack(POINT_FIELDS, values)


@dataclass
class NormPoint:
    word: Word
    mag: int
    slot: int
    slot_pos: int
    step: int
    freq: int
    last: int
    sweep_last: int

    @classmethod
    def unpack(cls, raw):
        v = _unpack(NORM_FIELDS, raw)
        v["word"] = Word.unpack(v["word"])
        return cls(**v)


@dataclass
class Config:
    divide: bool
    trace_normalized: bool
    delay: int  # samples times 2^8, 24 bits
    clamp_mant: int  # 24 bits
    clamp_exp: int  # signed 8 bits
    mag_shift: int  # signed 8 bits


# REFERENCE COMPUTATION

def ramp_angle(freq, delay):
    """Cable-delay angle in turns times 2^32."""
    signed_freq = _signed(freq & 0xFFFFFFFF, 32)
    return ((signed_freq * delay) >> 8) % (1 << 32)


def squared_below(ref, clamp_mant, clamp_exp):
    """Exact test of |r|^2 < T^2 on the integers."""
    a = ref.mant_i**2 + ref.mant_q**2
    b = clamp_mant**2
    d = 2 * (ref.exp - clamp_exp)
    if d >= 0:
        return (a << d) < b
    return a < (b << -d)


@dataclass
class Expected:
    z2: complex
    clamp: bool
    mag_exact: float  # |z2| * 2^(24 - mag_shift) before rounding
    raw: Word
    meta: Point = field(repr=False, default=None)
    ref: Word = None


def normalize(point, ref, cfg):
    """Expected result of one point, in double precision."""
    z = point.word.value()
    theta = ramp_angle(point.freq, cfg.delay)
    z1 = z * complex(math.cos(2 * math.pi * theta / 2**32), math.sin(2 * math.pi * theta / 2**32))
    clamp = False
    if cfg.divide:
        r = ref.value()
        r2 = abs(r) ** 2
        t2 = (cfg.clamp_mant * 2.0**cfg.clamp_exp) ** 2
        clamp = squared_below(ref, cfg.clamp_mant, cfg.clamp_exp)
        denom = t2 if clamp else r2
        z2 = 0j if denom == 0 else z1 * r.conjugate() / denom
    else:
        z2 = z1
    mag_exact = abs(z2) * 2.0 ** (24 - cfg.mag_shift)
    return Expected(z2=z2, clamp=clamp, mag_exact=mag_exact, raw=point.word, meta=point, ref=ref)


def expected_mag(mag_exact):
    if mag_exact >= MAG_MAX + 0.5:
        return MAG_MAX
    return int(math.floor(mag_exact + 0.5))


def bfp_normalized(word):
    """Rule of a normalized word: max(|I|, |Q|) in [2^22, 2^23), or all zero."""
    top = max(abs(word.mant_i), abs(word.mant_q))
    if top == 0:
        return word.exp == 0
    return (1 << 22) <= top < (1 << 23)


def s21_error(measured, expected):
    """Magnitude error in dB and phase error in degrees."""
    if expected == 0:
        return (0.0, 0.0) if measured == 0 else (math.inf, math.inf)
    if measured == 0:
        return math.inf, math.inf
    ratio = measured / expected
    return abs(20 * math.log10(abs(ratio))), abs(math.degrees(math.atan2(ratio.imag, ratio.real)))
