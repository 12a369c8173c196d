from dataclasses import dataclass

import numpy as np
from scipy.signal import find_peaks, savgol_filter


@dataclass
class Dip:
    left: int  # step index of the point left of the crossing
    fraction: float
    depth: float = 0.0
    width: float = 0.0

    @property
    def position(self):
        return self.left + self.fraction


def crossings(derivative, hysteresis):
    """Negative-to-positive zero crossings after the derivative fell below -hysteresis."""
    found = []
    armed = False
    for n in range(len(derivative) - 1):
        here = derivative[n]
        after = derivative[n + 1]
        if np.isnan(here) or np.isnan(after):
            continue
        if here < -hysteresis:
            armed = True
        if armed and here < 0 <= after:
            found.append(Dip(n, float(-here / (after - here))))
            armed = False
    return found


def reference_dips(magnitudes, half_width, hysteresis, min_prominence):
    """Floating-point dip positions: Savitzky-Golay derivative zero crossings kept by prominence."""
    values = np.asarray(magnitudes, dtype=float)
    derivative = savgol_filter(values, 2 * half_width + 1, 2, deriv=1, mode="interp")
    derivative[:half_width] = np.nan
    derivative[len(values) - half_width :] = np.nan
    dips = []
    for dip in crossings(derivative, hysteresis):
        lo = max(0, dip.left - 32)
        hi = min(len(values), dip.left + 34)
        window = values[lo:hi]
        minimum = values[max(0, dip.left - 1) : dip.left + 3].min()
        baseline = min(window[0], window[-1]) if len(window) > 2 else values.max()
        dip.depth = float(baseline - minimum)
        if dip.depth >= min_prominence:
            dips.append(dip)
    return dips


def peak_positions(magnitudes, min_prominence):
    """Independent dip positions from find_peaks on the negated magnitude."""
    peaks, _ = find_peaks(-np.asarray(magnitudes, dtype=float), prominence=min_prominence)
    return peaks
