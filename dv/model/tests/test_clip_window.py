import pytest

from model import LARGE, SMALL
from model.descriptor import Descriptor
from model.sweep import D_TONE, clip_window

STEPS = [
    Descriptor(settle=60, dwell=64),
    Descriptor(settle=4, dwell=16),
    Descriptor(settle=24, dwell=16, repeats_log2=2),
    Descriptor(settle=100, dwell=4096),
]


def timing(descriptor, build):
    settle = descriptor.settle_cycles(build)
    integrate = descriptor.repeats * descriptor.dwell_cycles(build)
    return settle, integrate


@pytest.mark.parametrize("build", [LARGE, SMALL], ids=["large", "small"])
@pytest.mark.parametrize("descriptor", STEPS, ids=["settle60", "stretched", "repeats", "long"])
def test_clip_window_opens_with_the_first_beat(build, descriptor):
    settle, integrate = timing(descriptor, build)
    first_settle = 5000
    first, stop = clip_window(first_settle, settle, integrate)

    # the first D_TONE settle cycles still show the tones before the step
    assert first == first_settle + D_TONE
    assert all(not first <= cycle < stop for cycle in range(first_settle - 40, first_settle + D_TONE))

    # last integrated beat in, the dump cycle out
    assert first <= first_settle + settle + integrate - 1 < stop
    assert stop == first_settle + settle + integrate
    assert stop - first == settle + integrate - D_TONE


@pytest.mark.parametrize("build", [LARGE, SMALL], ids=["large", "small"])
@pytest.mark.parametrize("descriptor", STEPS, ids=["settle60", "stretched", "repeats", "long"])
def test_clip_windows_of_back_to_back_steps_hold_only_their_own_beats(build, descriptor):
    settle, integrate = timing(descriptor, build)
    length = settle + integrate + 2  # settle, integration, dump and one idle cycle
    starts = [1000 + index * length for index in range(4)]
    windows = [clip_window(start, settle, integrate) for start in starts]

    # beats of step n are on the DAC port from its start plus D_TONE to the next start plus D_TONE
    for index, (first, stop) in enumerate(windows):
        own_first = starts[index] + D_TONE
        own_stop = own_first + length
        assert own_first <= first and stop <= own_stop
        if index:
            assert first >= windows[index - 1][1]

    # the rule of the first settle cycle took D_TONE beats of the step before
    for index in range(1, len(starts)):
        previous_beats = range(starts[index - 1] + D_TONE, starts[index] + D_TONE)
        assert sum(starts[index] <= cycle for cycle in previous_beats) == D_TONE
        assert not any(windows[index][0] <= cycle < windows[index][1] for cycle in previous_beats)
