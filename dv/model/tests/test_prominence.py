import warnings

import numpy as np
from scipy.signal import peak_prominences

from model.dips import reference_dips, topographic_prominence


def scipy_prominence(values, c, window_end):
    """SciPy's prominence of the dip at min(m[c-1], m[c]) on the window, with the near points raised to the minimum."""
    low = max(0, c - 32)
    minimum = min(values[c - 1], values[c])
    piece = np.array(values[low:window_end], dtype=float)
    near = slice(max(low, c - 3) - low, min(window_end, c + 3) - low)
    piece[near] = np.maximum(piece[near], minimum)
    peak = (c - 1 if values[c - 1] <= values[c] else c) - low
    with warnings.catch_warnings():
        warnings.simplefilter("ignore")  # a side that falls at once gives prominence 0, which SciPy warns about
        return peak_prominences(-piece, [peak])[0][0]


def test_topographic_prominence_against_scipy():
    rng = np.random.default_rng(11)
    checked = 0
    for _ in range(400):
        values = np.cumsum(rng.standard_normal(96)) + 50
        c = int(rng.integers(1, 95))
        window_end = int(rng.integers(c + 1, min(c + 32, 96) + 1))
        assert abs(topographic_prominence(values, c, window_end) - scipy_prominence(values, c, window_end)) < 1e-9
        checked += 1
    assert checked == 400


def test_ripple_on_a_shoulder_fails_the_prominence():
    # The ripple sits on the rising side, so the 32 points before it hold the deep dip's left baseline
    steps = np.arange(160, dtype=float)
    deep = 1 - 0.8 / (1 + ((steps - 80) / 4) ** 2)
    ripple = 0.15 * np.exp(-(((steps - 92) / 2.5) ** 2))
    mags = 1e6 * (deep - ripple)
    old = reference_dips(mags, 3, 100, 1e5, topographic=False)
    new = reference_dips(mags, 3, 100, 1e5)
    assert [round(dip.position) for dip in old] == [80, 91]
    assert [round(dip.position) for dip in new] == [80]
