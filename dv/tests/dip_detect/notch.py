"""Seeded synthetic notch resonators swept on a uniform frequency grid."""

import math
from dataclasses import dataclass

import numpy as np

from dip_model import Point

FULL_SCALE = 1 << 24  # magnitude of |S21| = 1 with mag_shift 0


@dataclass
class Notch:
    centre: float  # position in steps
    loaded_q: float
    coupling_q: float
    mismatch: float
    points_per_linewidth: float

    def s21(self, index):
        # The grid step is f0 / (Ql * points_per_linewidth), so the detuning
        # term 2 Ql (f - f0) / f0 becomes 2 (n - centre) / points_per_linewidth.
        ratio = self.loaded_q / self.coupling_q
        detuning = 2j * (index - self.centre) / self.points_per_linewidth
        return 1 - ratio * np.exp(1j * self.mismatch) / (1 + detuning)

    def minimum(self, points):
        """Position and value of the |S21| minimum on a fine grid."""
        grid = np.linspace(max(0.0, self.centre - 3), min(points - 1.0, self.centre + 3), 6001)
        values = np.abs(self.s21(grid))
        best = int(np.argmin(values))
        return float(grid[best]), float(values[best])


def random_notch(rng, centre):
    """A notch with loaded Q 5,000 to 50,000 and at least 6 dB deep."""
    while True:
        loaded_q = float(rng.uniform(5000, 50000))
        ratio = float(rng.uniform(0.5, 0.95))
        notch = Notch(
            centre=centre,
            loaded_q=loaded_q,
            coupling_q=loaded_q / ratio,
            mismatch=float(rng.uniform(-0.3, 0.3)),
            points_per_linewidth=float(rng.uniform(2.5, 8.0)),
        )
        if -20 * math.log10(abs(1 - ratio * np.exp(1j * notch.mismatch))) >= 6.0:
            return notch


@dataclass
class Sweep:
    slot: int
    notches: list
    noise: float  # rms per quadrature, relative to |S21| = 1
    gain: float
    mags: np.ndarray
    flags: np.ndarray

    def s21(self, points):
        index = np.arange(points, dtype=float)
        value = np.ones(points, dtype=complex)
        for notch in self.notches:
            value = value * notch.s21(index)
        return value


def make_sweep(rng, slot, points, notches, noise, gain=None):
    gain = float(rng.uniform(0.4, 1.0)) if gain is None else gain
    sweep = Sweep(slot=slot, notches=notches, noise=noise, gain=gain, mags=None, flags=np.zeros(points, dtype=int))
    value = sweep.s21(points)
    value = value + noise * (rng.standard_normal(points) + 1j * rng.standard_normal(points))
    sweep.mags = np.round(np.abs(value) * gain * FULL_SCALE).astype(np.int64)
    return sweep


def random_sweep(rng, slot, points, noise, max_notches=3, margin=40, spacing=40):
    """Sweep with one to max_notches resonators away from both ends."""
    count = int(rng.integers(1, max_notches + 1))
    centres = []
    for _ in range(200):
        if len(centres) == count:
            break
        centre = float(rng.uniform(margin, points - margin))
        if all(abs(centre - other) >= spacing for other in centres):
            centres.append(centre)
    notches = [random_notch(rng, centre) for centre in sorted(centres)]
    return make_sweep(rng, slot, points, notches, noise)


def interleave(sweeps, points, start_word, step_word, slot_positions=None):
    """Step-major point stream of several slots, as a comb releases rows."""
    stream = []
    for step in range(points):
        for order, sweep in enumerate(sweeps):
            position = order if slot_positions is None else slot_positions[order]
            stream.append(
                Point(
                    slot=sweep.slot,
                    step=step,
                    freq=(start_word + (position * points + step) * step_word) & 0xFFFFFFFF,
                    mag=int(sweep.mags[step]),
                    flags=int(sweep.flags[step]),
                    slot_pos=position,
                    last=step == points - 1,
                    sweep_last=(step == points - 1) and order == len(sweeps) - 1,
                )
            )
    return stream


def shaped_sweep(rng, slot, points, noise, gain, shape, max_notches=3, margin=40, spacing=40):
    """Like random_sweep, but every notch has the coupling and mismatch of shape."""
    count = int(rng.integers(1, max_notches + 1))
    centres = []
    for _ in range(200):
        if len(centres) == count:
            break
        centre = float(rng.uniform(margin, points - margin))
        if all(abs(centre - other) >= spacing for other in centres):
            centres.append(centre)
    ratio = shape.loaded_q / shape.coupling_q
    notches = []
    for centre in sorted(centres):
        loaded_q = float(rng.uniform(5000, 50000))
        notches.append(
            Notch(
                centre=centre,
                loaded_q=loaded_q,
                coupling_q=loaded_q / ratio,
                mismatch=shape.mismatch,
                points_per_linewidth=float(rng.uniform(2.5, 8.0)),
            )
        )
    return make_sweep(rng, slot, points, notches, noise, gain=gain)
