import numpy as np

from model.start_window import dips_with_start, start_candidate


def notch(points, position, width=0.8, depth=0.6, base=1.0e6):
    steps = np.arange(points, dtype=float)
    return base * (1 - depth / (1 + ((steps - position) / (width / 2)) ** 2))


def test_dip_at_the_start():
    mags = notch(32, 0.5)
    found = start_candidate(mags, 3, 4000, 150_000)
    assert found is not None and found.left == 2 and found.fraction == 0.0
    assert abs(found.depth - (mags[3:].max() - mags[:4].min())) < 1e-6


def test_flat_start_gives_none():
    mags = notch(32, 16.3)
    assert start_candidate(mags, 3, 4000, 150_000) is None
    dips = dips_with_start(mags, 3, 4000, 150_000)
    assert len(dips) == 1 and abs(dips[0].position - 16.3) < 0.3


def test_start_window_closed_by_a_crossing():
    # the window ends at the crossing of the second dip, so its maximum is the shoulder between them
    mags = notch(64, 0.5) * notch(64, 9.4) / 1.0e6
    found = start_candidate(mags, 2, 4000, 150_000)
    shoulder = mags[2 : 11].max() - mags[:3].min()
    assert found is not None and abs(found.depth - shoulder) < 1e-6
    assert [round(dip.left) for dip in dips_with_start(mags, 2, 4000, 150_000)] == [1, 9]
