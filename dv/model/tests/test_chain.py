from types import SimpleNamespace

import numpy as np

from env.loop import SampleLoop
from env.plan import SearchPlan
from env.scenario import SearchResult, default_config, match_dips
from env.sweep_check import SweepModel, expected_trace, normalized_values
from model import LARGE, SMALL
from model.descriptor import Descriptor
from model.dips import peak_positions, reference_dips
from model.feedline import Feedline, Resonator, random_resonators
from model.tests.test_tracker import generator_stream


def closed_loop(build, descriptor, feedline, amplitude, retry_segment=None, gain_hook=None, first_cycle=0):
    """Drive the sample loop with a reference tone generator that follows the specified step timing."""
    loop = SampleLoop(None, build, feedline, loop_delay=4)
    loop.tracker.plan = SearchPlan(descriptor, build, None)
    if gain_hook:
        loop.tracker.listeners.append(lambda event: gain_hook(loop, event))
    beats = generator_stream(build, descriptor, amplitude, word_cycle=5, tone_cycle=40, step_cycles=descriptor.step_cycles(build), retry_segment=retry_segment)
    for cycle, (dac_i, dac_q) in enumerate(beats, start=first_cycle):
        loop.cycle = cycle
        beat = loop.next_adc(cycle)
        loop.take_dac(cycle, dac_i, dac_q, False, beat)
    return loop


def search_values(build, descriptor, feedline, amplitude, first_cycle=0, **kwargs):
    loop = closed_loop(build, descriptor, feedline, amplitude, first_cycle=first_cycle, **kwargs)
    assert not loop.tracker.mismatches
    holder = SimpleNamespace(loop=loop, build=build, feedline=feedline)
    config = default_config(holder, descriptor, amplitude, divide=False)
    model = SweepModel(descriptor, build, loop, config)
    segments = model.attempts(loop.tracker.events)
    rows, words = expected_trace(model, segments)
    values = normalized_values(rows, descriptor, config, {})
    return config, rows, words, values


def test_delay_register_flattens_the_phase():
    build = LARGE
    line = Feedline(sample_rate=build.sample_rate, gain=0.5, cable_delay=25e-9, noise_rms=0.0, seed=3)
    descriptor = Descriptor(points=32, start=int(20e6 / build.sample_rate * 2**32), step=int(200e3 / build.sample_rate * 2**32), dwell=32, settle=24)
    config, rows, _, values = search_values(build, descriptor, line, 16000)
    phases = np.angle([values[(step, 0)][0] for step in range(32)])
    assert np.ptp(np.unwrap(phases)) < 0.01
    assert len(rows) == 32


def test_points_do_not_depend_on_the_first_logged_cycle():
    # The testbench loop logs its first beat in cycle 1, this chain in cycle 0
    build = SMALL
    descriptor = Descriptor(points=32, start=int(15e6 / build.sample_rate * 2**32), step=int(150e3 / build.sample_rate * 2**32), dwell=16, settle=24)
    results = []
    for first_cycle in (0, 1, 7):
        line = Feedline(sample_rate=build.sample_rate, gain=0.5 * np.exp(0.7j), cable_delay=15e-9, noise_rms=0.0, seed=6)
        _, rows, _, _ = search_values(build, descriptor, line, 16000, first_cycle=first_cycle)
        results.append({step: [(point.mant_i, point.mant_q, point.exponent) for point in row] for step, row in rows.items()})
    assert len(results[0]) == 32
    assert results[1] == results[0]
    assert results[2] == results[0]


def test_dips_found_near_the_resonators():
    for build in (LARGE, SMALL):
        step_hz = 40e3
        start_hz = 10e6
        rng = np.random.default_rng(5)
        resonators = random_resonators(rng, 4, start_hz + 20 * step_hz, start_hz + 236 * step_hz, 40 * step_hz)
        line = Feedline(sample_rate=build.sample_rate, resonators=resonators, gain=0.5 * np.exp(1j), cable_delay=10e-9, noise_rms=2.0, seed=4)
        descriptor = Descriptor(points=256, start=int(start_hz / build.sample_rate * 2**32), step=int(step_hz / build.sample_rate * 2**32), dwell=16, settle=24)
        config, rows, _, values = search_values(build, descriptor, line, 16000)
        magnitudes = [abs(values[(step, 0)][0]) * 2.0 ** (24 - config["mag_shift"]) for step in range(256)]
        assert max(magnitudes) < 2**31
        dips = reference_dips(magnitudes, config["half_taps"], config["hysteresis"], config["prominence"])
        truth = [(frequency - start_hz) / step_hz for frequency in line.dip_frequencies()]
        positions = [dip.position for dip in dips]
        assert len(positions) == len(truth), (positions, truth)
        assert all(min(abs(p - t) for p in positions) < 1.0 for t in truth), (positions, truth)
        peaks = peak_positions(magnitudes, config["prominence"])
        assert all(min(abs(p - t) for p in peaks) <= 1 for t in truth), (peaks, truth)


def test_retried_segment_is_scaled_back():
    build = LARGE
    line = Feedline(sample_rate=build.sample_rate, gain=0.5, noise_rms=0.0, seed=2)
    descriptor = Descriptor(points=48, start=int(20e6 / build.sample_rate * 2**32), step=int(100e3 / build.sample_rate * 2**32), dwell=32, settle=24)

    def clip_first_pass(loop, event):
        if isinstance(event.label, tuple):
            step, attenuation = event.label
            loop.extra_gain = 8.0 if 16 <= step < 32 and attenuation == 0 else 1.0

    _, rows, words, values = search_values(build, descriptor, line, 16000, retry_segment=1, gain_hook=clip_first_pass)
    assert words[1] & 3 == 1 and (words[1] >> 2) & 3 == 1
    level = [abs(values[(step, 0)][0]) for step in range(48)]
    assert np.max(np.abs(20 * np.log10(np.array(level) / level[0]))) < 0.05
    assert all(row[0].flags & (1 << 2) for step, row in rows.items() if 16 <= step < 32)
