import math

import pytest

from model import LARGE, SMALL
from model.nco import PHASE_MASK, SAMPLE_MAX, SAMPLE_MIN
from model.pulse_limits import ZeroForEmptyWindow, engine_drop_fields, full_scale_beat, integral_bound, lane_phasors, still_word, uncounted_drops
from model.readout import MAX_LENGTH, integral, lane_sum, readout_drop, round_lane_sum


@pytest.mark.parametrize("build", [LARGE, SMALL])
def test_still_word_keeps_the_base(build):
    word = still_word(build)
    assert build.lanes * word & PHASE_MASK == 0
    assert word != 0


@pytest.mark.parametrize("build", [LARGE, SMALL])
@pytest.mark.parametrize("sign", [-1, 1])
def test_full_scale_beat_reaches_the_rails(build, sign):
    phasors = lane_phasors(build, still_word(build))
    adc_i, adc_q = full_scale_beat(phasors, sign)
    assert set(adc_i + adc_q) <= {SAMPLE_MAX, SAMPLE_MIN}
    y_i, y_q = lane_sum(adc_i, adc_q, [c for c, _ in phasors], [s for _, s in phasors])

    # no other choice of rails gives a larger sum in the same direction
    best = build.lanes * -SAMPLE_MIN * max(abs(c) + abs(s) for c, s in phasors)
    for value in (y_i, y_q):
        assert value * sign > 0
        assert abs(value) >= best * (SAMPLE_MAX / -SAMPLE_MIN)


@pytest.mark.parametrize("build", [LARGE, SMALL])
def test_integral_bound_within_fifty_bits(build):
    bound = integral_bound(build)
    assert bound < 1 << 49
    lane_rails = build.lanes * -SAMPLE_MIN * SAMPLE_MAX
    assert bound >= MAX_LENGTH * -SAMPLE_MIN * (lane_rails >> readout_drop(build))
    assert math.log2(bound) == pytest.approx(47.5, abs=0.01)


@pytest.mark.parametrize("build", [LARGE, SMALL])
def test_rounded_sum_of_the_rails(build):
    phasors = lane_phasors(build, still_word(build))
    adc_i, adc_q = full_scale_beat(phasors, -1)
    y_i, _ = lane_sum(adc_i, adc_q, [c for c, _ in phasors], [s for _, s in phasors])
    assert round_lane_sum(y_i, build) == (y_i + (1 << (readout_drop(build) - 1))) >> readout_drop(build)
    assert abs(round_lane_sum(y_i, build)) < 1 << 23


def test_engine_drop_fields():
    assert engine_drop_fields([0, 1, 2]) == [0, 0, 0]
    assert engine_drop_fields([0, 1, 2, 3, 4, 24, 25]) == [0, 0, 0, 0, 0, 19, 0]
    assert engine_drop_fields([3, 4]) == [3, 0]
    assert engine_drop_fields([0, 300]) == [0, 255]


def test_uncounted_drops():
    assert uncounted_drops(48, list(range(29)), 19) == 0
    assert uncounted_drops(24, [0, 1], 15) == 7


def test_empty_window_integrates_to_zero():
    beats = [([100] * 4, [50] * 4, False, [32767] * 4, [0] * 4, 1000)] * 3
    last = ZeroForEmptyWindow()
    assert integral(beats, LARGE) is None
    assert last.get(5) == (0, 0)
