import numpy as np

from env.plan import SearchPlan
from env.tracker import ToneTracker
from model import LARGE, SMALL
from model.descriptor import Descriptor
from model.nco import PHASE_MASK, tone_sum
from tests.top.search_common import hz_to_word


def generator_stream(build, descriptor, amplitude, word_cycle, tone_cycle, step_cycles, retry_segment=None, late_lane=None):
    """A reference tone generator: phase from zero at reset, words and amplitudes changing at given cycles.

    With late_lane, that lane takes every new word one beat after the others, which is a DAC fault.
    """
    slots = descriptor.slots(build)
    base = np.zeros(build.num_slots, dtype=np.int64)
    word = np.zeros(build.num_slots, dtype=np.int64)
    amp = np.zeros(build.num_slots, dtype=np.int64)
    atten = np.zeros(build.num_slots, dtype=np.int64)
    schedule = [(step, 0) for step in range(descriptor.points)]
    if retry_segment is not None:
        first = retry_segment * 16
        last = min(first + 16, descriptor.points)
        schedule = schedule[:last] + [(step, 1) for step in range(first, last)] + schedule[last:]
    beats = []
    total = tone_cycle + step_cycles * len(schedule) + 50
    for cycle in range(total):
        previous = word.copy()
        if cycle == word_cycle:
            for position, slot in enumerate(slots):
                word[slot] = descriptor.word(position, 0)
        index = (cycle - tone_cycle) // step_cycles if cycle >= tone_cycle else None
        if index is not None and index < len(schedule):
            step, attenuation = schedule[index]
            for position, slot in enumerate(slots):
                word[slot] = descriptor.word(position, step)
                amp[slot] = amplitude
                atten[slot] = attenuation
        elif index is not None:
            amp[:] = 0
        lanes = np.arange(build.lanes, dtype=np.int64)
        phases = (base[:, None] + lanes[None, :] * word[:, None]) & PHASE_MASK
        if late_lane is not None:
            phases[:, late_lane] = (base + late_lane * previous) & PHASE_MASK
        out_i, out_q, _ = tone_sum(phases[None], amp[None], atten[None])
        beats.append((out_i[0], out_q[0]))
        base = (base + build.lanes * word) & PHASE_MASK
    return beats


def run_tracker(build, descriptor, amplitude, known_amplitude, **kwargs):
    beats = generator_stream(build, descriptor, amplitude, **kwargs)
    tracker = ToneTracker(build)
    tracker.plan = SearchPlan(descriptor, build, amplitude if known_amplitude else None)
    for cycle, (dac_i, dac_q) in enumerate(beats):
        tracker.observe(cycle, dac_i, dac_q)
    return tracker


def test_single_tone_locks_after_silence_with_unknown_amplitude():
    descriptor = Descriptor(points=40, start=0x01000000, step=0x00100000)
    tracker = run_tracker(LARGE, descriptor, 12000, False, word_cycle=37, tone_cycle=90, step_cycles=40)
    assert not tracker.mismatches
    assert tracker.plan.amplitude == 12000
    steps = [event.label for event in tracker.events if event.label != "silence"]
    assert steps == [(step, 0) for step in range(40)]


def test_comb_with_retry_is_followed():
    descriptor = Descriptor(comb=True, slot_mask=0xF, points=64, start=0xF0000000, step=1 << 22, dwell=16)
    tracker = run_tracker(SMALL, descriptor, 6000, True, word_cycle=10, tone_cycle=12, step_cycles=32, retry_segment=1)
    assert not tracker.mismatches
    labels = [event.label for event in tracker.events]
    assert (16, 1) in labels and labels.count((16, 0)) == 1


# STEPS THAT ROUND AWAY
def small_comb(points):
    """The long comb of the reset-value search on the small build, with steps of 2^18."""
    return Descriptor(comb=True, slot_mask=0xFF, points=points, start=hz_to_word(SMALL, 4e6), step=1 << 18, dwell=64)


def test_small_step_is_dated_to_its_first_beat():
    # With two lanes, the first beat of a 2^18 step often rounds to the same DAC samples as
    # the old word, so the step shows only one beat later.
    descriptor = small_comb(64)
    tracker = run_tracker(SMALL, descriptor, 3000, True, word_cycle=10, tone_cycle=165, step_cycles=58)
    assert not tracker.mismatches
    steps = [(event.cycle, event.label) for event in tracker.events if event.label != "silence"]
    assert steps == [(165 + 58 * step, (step, 0)) for step in range(64)]


def test_late_lane_is_reported_with_small_steps():
    descriptor = small_comb(64)
    tracker = run_tracker(SMALL, descriptor, 3000, True, word_cycle=10, tone_cycle=165, step_cycles=58, late_lane=1)
    assert tracker.mismatches
