import numpy as np
from scipy.signal import savgol_filter

from .dips import Dip, crossings, reference_dips, side_maximum


def start_candidate(magnitudes, half_width, hysteresis, min_prominence, window=32):
    """Floating-point start window of a slot's data, or None when its prominence is too low.

    The window opens at the first derivative point s = h with min(m[0..h]) as its minimum and
    is decided at its 32nd point, at the next crossing, or at the last point. Its shoulder
    stops at the first window point below the minimum.
    """
    values = np.asarray(magnitudes, dtype=float)
    first = half_width
    if len(values) <= first + 1:
        return None
    derivative = savgol_filter(values, 2 * half_width + 1, 2, deriv=1, mode="interp")
    derivative[:half_width] = np.nan
    derivative[len(values) - half_width :] = np.nan
    decision = min(first + window - 1, len(values) - 1)
    for dip in crossings(derivative, hysteresis):
        if dip.left + 1 > first:
            decision = min(decision, dip.left + 1)
            break
    minimum = values[: first + 1].min()
    depth = float(side_maximum(values[first : decision + 1], minimum) - minimum)
    if depth < min_prominence:
        return None
    return Dip(first - 1, 0.0, depth, 0.0)


def dips_with_start(magnitudes, half_width, hysteresis, min_prominence):
    """Crossing dips of reference_dips with the start candidate, in detector order."""
    found = reference_dips(magnitudes, half_width, hysteresis, min_prominence)
    start = start_candidate(magnitudes, half_width, hysteresis, min_prominence)
    return ([start] if start is not None else []) + found
