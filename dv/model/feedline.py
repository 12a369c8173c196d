import math
from dataclasses import dataclass, field, replace

import numpy as np

from .nco import PHASE_MASK, SAMPLE_MAX, SAMPLE_MIN, to_signed


@dataclass
class Resonator:
    frequency: float  # Hz, baseband frequency of the resonance, on either sideband
    loaded_q: float
    coupling_q: float
    mismatch: float = 0.0  # phi, radians
    dispersive_shift: float = 0.0  # chi, Hz, added to the frequency while the qubit is in state 1

    def depth_db(self):
        return -20 * math.log10(abs(1 - self.loaded_q / self.coupling_q))

    def s21(self, frequency, lo_frequency, sideband=1):
        absolute = lo_frequency + sideband * np.asarray(frequency, dtype=float)
        centre = lo_frequency + sideband * self.frequency
        ratio = self.loaded_q / self.coupling_q
        detuning = 2j * self.loaded_q * (absolute - centre) / centre
        return 1 - ratio * np.exp(1j * self.mismatch) / (1 + detuning)


@dataclass
class Feedline:
    """Quasi-static feedline between the DAC and ADC ports."""

    sample_rate: float
    resonators: list = field(default_factory=list)
    gain: complex = 0.5
    cable_delay: float = 0.0  # seconds
    noise_rms: float = 0.0  # ADC counts per quadrature
    lo_frequency: float = 6.0e9
    lower_sideband: bool = False  # RF at the LO minus the baseband frequency, points conjugated
    seed: int = 1
    qubit_states: tuple = ()  # state per resonator, 0 when missing

    def __post_init__(self):
        self.rng = np.random.default_rng(self.seed)
        self._cache = {}

    def __setattr__(self, name, value):
        if name != "_cache":
            self.__dict__["_cache"] = {}
        super().__setattr__(name, value)

    def word_to_hz(self, word):
        return to_signed(int(word) & PHASE_MASK, 32) / 2**32 * self.sample_rate

    @property
    def sideband(self):
        return -1 if self.lower_sideband else 1

    def rf_frequency(self, frequency):
        """RF frequency in Hz of a baseband frequency."""
        return self.lo_frequency + self.sideband * frequency

    def lo_register(self):
        """LO_FREQ value for this feedline: the LO in units of 2^16 frequency words, bit 31 the lower sideband."""
        units = int(round(self.lo_frequency / self.sample_rate * 2**16))
        return (units & 0x7FFFFFFF) | (int(self.lower_sideband) << 31)

    def response(self, frequency):
        frequency = np.asarray(frequency, dtype=float)
        value = self.gain * np.exp(-2j * math.pi * frequency * self.cable_delay) * np.ones_like(frequency, dtype=complex)
        if self.lower_sideband:
            return value * np.conj(self.notches(frequency))
        for index, resonator in enumerate(self.resonators):
            value = value * self.resonator_now(index, resonator).s21(frequency, self.lo_frequency)
        return value

    def resonator_now(self, index, resonator):
        if index < len(self.qubit_states) and self.qubit_states[index]:
            return replace(resonator, frequency=resonator.frequency + resonator.dispersive_shift)
        return resonator

    def notches(self, frequency):
        """Product of the resonators' S21 at the RF frequencies of baseband frequencies.

        On the lower sideband the mixer passes down the conjugate of this, so a resonance's
        circle turns the other way at baseband.
        """
        value = np.ones_like(np.asarray(frequency, dtype=float), dtype=complex)
        for index, resonator in enumerate(self.resonators):
            value = value * self.resonator_now(index, resonator).s21(frequency, self.lo_frequency, self.sideband)
        return value

    def dip_frequencies(self, points=4001):
        """Baseband frequency of the magnitude minimum near each resonator."""
        found = []
        for resonator in self.resonators:
            half_span = 2 * self.rf_frequency(resonator.frequency) / resonator.loaded_q
            grid = np.linspace(resonator.frequency - half_span, resonator.frequency + half_span, points)
            found.append(float(grid[np.argmin(np.abs(self.response(grid)))]))
        return found

    def response_for_word(self, word):
        """Response at a frequency word, cached until the feedline changes."""
        value = self._cache.get(word)
        if value is None:
            value = complex(self.response(self.word_to_hz(word)))
            self._cache[word] = value
        return value

    def adc_beat(self, tones, lanes):
        """ADC lanes from the per-slot tones of the DAC beat that reaches the ADC now.

        tones is a list of (word, complex lane values in DAC counts). Returns lists of I, Q
        and the overrange flag per lane.
        """
        total = [0j] * lanes
        cache = self._cache
        for word, values in tones:
            response = cache.get(word)
            if response is None:
                response = self.response_for_word(word)
            total = [value + response * tone for value, tone in zip(total, values)]
        if self.noise_rms > 0:
            noise = (self.rng.standard_normal(2 * lanes) * self.noise_rms).tolist()
            total = [value + complex(noise[2 * lane], noise[2 * lane + 1]) for lane, value in enumerate(total)]
        return quantize(total)


def quantize(values):
    """16-bit ADC with an overrange flag where either quadrature leaves the range."""
    out_i = []
    out_q = []
    over = []
    floor = math.floor
    for value in values:
        real = floor(value.real + 0.5)
        imag = floor(value.imag + 0.5)
        outside = False
        if real > SAMPLE_MAX:
            real = SAMPLE_MAX
            outside = True
        elif real < SAMPLE_MIN:
            real = SAMPLE_MIN
            outside = True
        if imag > SAMPLE_MAX:
            imag = SAMPLE_MAX
            outside = True
        elif imag < SAMPLE_MIN:
            imag = SAMPLE_MIN
            outside = True
        out_i.append(real)
        out_q.append(imag)
        over.append(outside)
    return out_i, out_q, over


def random_resonators(rng, count, low, high, min_spacing, q_range=(5_000, 50_000), depth_db=(6.0, 20.0)):
    """Seeded notch resonators placed in [low, high] Hz with a minimum spacing."""
    placed = []
    attempts = 0
    while len(placed) < count and attempts < 1000:
        attempts += 1
        centre = rng.uniform(low, high)
        if any(abs(centre - other.frequency) < min_spacing for other in placed):
            continue
        loaded_q = float(np.exp(rng.uniform(np.log(q_range[0]), np.log(q_range[1]))))
        depth = rng.uniform(*depth_db)
        ratio = 1 - 10 ** (-depth / 20)
        placed.append(
            Resonator(frequency=centre, loaded_q=loaded_q, coupling_q=loaded_q / ratio, mismatch=rng.uniform(-0.3, 0.3))
        )
    return sorted(placed, key=lambda item: item.frequency)
