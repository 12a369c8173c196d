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
    """Negative-to-positive zero crossings after the derivative fell below -hysteresis.

    Returns Dip(c - 1, fraction) for a crossing between points c - 1 and c.
    """
    found = []
    armed = False
    for n in range(1, len(derivative)):
        before = derivative[n - 1]
        here = derivative[n]
        if np.isnan(before) or np.isnan(here):
            continue
        if armed and before < 0 <= here:
            found.append(Dip(n - 1, float(-before / (here - before))))
            armed = False
        if here < -hysteresis:
            armed = True
    return found


NEAR_POINTS = 3  # points on each side of a crossing that never stop a shoulder


def side_maximum(values, minimum):
    """Largest value of a side walked outwards from the dip, up to the first point below the minimum past the near ones."""
    top = minimum
    for index, value in enumerate(values):
        if value < minimum and index >= NEAR_POINTS:
            break
        top = max(top, value)
    return top


def topographic_prominence(values, c, window_end, history=32):
    """Prominence of the dip at the crossing c, each side stopped at the nearest deeper point within the window.

    The three points on each side nearest the crossing (c-3 to c-1 and c to c+2) never stop a side.
    """
    minimum = min(values[c - 1], values[c])
    left = side_maximum(values[max(0, c - history) : c][::-1], minimum)
    right = side_maximum(values[c:window_end], minimum)
    return float(min(left, right) - minimum)


def reference_dips(magnitudes, half_width, hysteresis, min_prominence, history=32, topographic=True):
    """Floating-point dips with the detector's window rules on an exact Savitzky-Golay derivative.

    A crossing at point c opens a window of up to 32 points (closed early by the next
    crossing or the end of the data). The prominence is min(left_max, right_max) - min,
    with min = min(m[c-1], m[c]), left_max over up to 32 points before c and right_max
    over the window, each side stopping at the nearest point below min. Without
    topographic the sides take every point, as the detector did before.
    """
    values = np.asarray(magnitudes, dtype=float)
    derivative = savgol_filter(values, 2 * half_width + 1, 2, deriv=1, mode="interp")
    derivative[:half_width] = np.nan
    derivative[len(values) - half_width :] = np.nan
    found = crossings(derivative, hysteresis)
    dips = []
    for index, dip in enumerate(found):
        c = dip.left + 1
        window_end = min(c + history, len(values))
        if index + 1 < len(found):
            window_end = min(window_end, found[index + 1].left + 2)
        left_max = values[max(0, c - history) : c].max()
        right_max = values[c:window_end].max() if window_end > c else values[c]
        minimum = min(values[c - 1], values[c])
        if topographic:
            dip.depth = topographic_prominence(values, c, window_end, history)
        else:
            dip.depth = float(min(left_max, right_max) - minimum)
        if dip.depth >= min_prominence:
            dips.append(dip)
    return dips


def peak_positions(magnitudes, min_prominence):
    """Independent dip positions from find_peaks on the negated magnitude."""
    peaks, _ = find_peaks(-np.asarray(magnitudes, dtype=float), prominence=min_prominence)
    return peaks
