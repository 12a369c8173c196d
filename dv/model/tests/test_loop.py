import numpy as np

from env.loop import SampleLoop
from model import LARGE
from model.feedline import Feedline


def beat_of(cycle, lanes):
    values = np.full(lanes, cycle, dtype=np.int64)
    return values, -values, np.zeros(lanes, dtype=bool), cycle % 5 != 0, cycle % 7 != 0


def test_stream_is_indexed_by_absolute_cycle():
    build = LARGE
    loop = SampleLoop(None, build, Feedline(sample_rate=build.sample_rate, noise_rms=0.0, seed=1), loop_delay=4)
    silent = np.zeros(build.lanes, dtype=np.int64)
    # Cycle 1 is the first one logged, as in the clocked loop
    for cycle in range(1, 60):
        loop.take_dac(cycle, silent, silent, cycle < 10, beat_of(cycle, build.lanes))
    adc_i, adc_q, over, valid, lock, clip = loop.stream(20, 40)
    assert adc_i[:, 0].tolist() == list(range(20, 40))
    assert adc_q[:, 0].tolist() == [-cycle for cycle in range(20, 40)]
    assert valid.tolist() == [cycle % 5 != 0 for cycle in range(20, 40)]
    assert lock.tolist() == [cycle % 7 != 0 for cycle in range(20, 40)]
    assert loop.stream(1, 2)[0][0, 0] == 1


def test_stream_refuses_cycles_not_logged():
    build = LARGE
    loop = SampleLoop(None, build, Feedline(sample_rate=build.sample_rate, noise_rms=0.0, seed=1), loop_delay=4)
    silent = np.zeros(build.lanes, dtype=np.int64)
    for cycle in range(1, 20):
        loop.take_dac(cycle, silent, silent, False, beat_of(cycle, build.lanes))
    for first, last in ((0, 5), (10, 21)):
        try:
            loop.stream(first, last)
        except AssertionError:
            continue
        raise AssertionError(f"cycles {first}..{last - 1} were returned")
