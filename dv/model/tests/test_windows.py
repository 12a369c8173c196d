import numpy as np

from env.tracker import ToneTracker
from env.windows import JobPlan, WindowGlitch, WindowStep, key_of, window_runs
from model import LARGE
from model.assign import research_window
from model.descriptor import JOB_TRACK, Descriptor
from model.nco import PHASE_MASK, tone_sum
from model.track import Tracker

AMPLITUDE = 12000
STEP_CYCLES = 34


def play(build, schedule, total):
    """DAC beats of a reference tone generator. schedule maps a cycle to {slot: (word, amp)}."""
    base = np.zeros(build.num_slots, dtype=np.int64)
    word = np.zeros(build.num_slots, dtype=np.int64)
    amp = np.zeros(build.num_slots, dtype=np.int64)
    atten = np.zeros(build.num_slots, dtype=np.int64)
    lanes = np.arange(build.lanes, dtype=np.int64)
    beats = []
    for cycle in range(total):
        if cycle in schedule:
            amp[:] = 0
            for slot, (slot_word, slot_amp) in schedule[cycle].items():
                word[slot] = slot_word
                amp[slot] = slot_amp
        phases = (base[:, None] + lanes[None, :] * word[:, None]) & PHASE_MASK
        out_i, out_q, _ = tone_sum(phases[None], amp[None], atten[None])
        beats.append((out_i[0], out_q[0]))
        base = (base + build.lanes * word) & PHASE_MASK
    return beats


def follow(build, plan, beats):
    tracker = ToneTracker(build)
    tracker.plan = plan
    for cycle, (dac_i, dac_q) in enumerate(beats):
        tracker.observe(cycle, dac_i, dac_q)
    return tracker


def test_search_then_research_window():
    descriptor = Descriptor(points=128, start=0x01000000, step=0x00100000, expected=1, match_design=True, slot_mask=0x3)
    window = research_window(descriptor.start + 100 * descriptor.step, descriptor, LARGE, 0)
    schedule = {}
    cycle = 40
    for step in range(descriptor.points):
        schedule[cycle] = {0: (descriptor.word(0, step), AMPLITUDE)}
        cycle += STEP_CYCLES
    schedule[cycle] = {}
    cycle += 300
    for step in range(window.points):
        schedule[cycle] = {0: (window.word(step, descriptor.step), AMPLITUDE)}
        cycle += 50
    schedule[cycle] = {}
    plan = JobPlan(descriptor, LARGE, {0: AMPLITUDE, 1: AMPLITUDE}, [window], search=True)
    tracker = follow(LARGE, plan, play(LARGE, schedule, cycle + 20))
    assert not tracker.mismatches
    labels = [event.label for event in tracker.events]
    assert [label for label in labels if isinstance(label, tuple)] == [(step, 0) for step in range(descriptor.points)]
    runs = window_runs(tracker.events)
    assert len(runs) == 1 and runs[0].key == key_of(window)
    assert [event.label.step for event in runs[0].events] == list(range(window.points))
    assert (window.first_pos, window.first_step) == (0, 64)  # 100 - 32 is past G - 64


def test_track_windows_with_a_late_word_and_a_remeasure():
    descriptor = Descriptor(job_type=JOB_TRACK, points=64, step=0x00100000, slot_mask=0x3)
    active = {0: (0x02000000, AMPLITUDE, 0, 0), 1: (0x06000000, AMPLITUDE, 0, 0)}
    model = Tracker(descriptor, LARGE, 0, 0, 0, active)
    first, second = model.first_pass()
    schedule = {}
    cycle = 40
    for window in (first, second, first):
        if window is second:
            # the new slot sounds two beats early at the previous word
            schedule[cycle] = {1: (first.word(63, descriptor.step), AMPLITUDE)}
            cycle += 2
        for step in range(window.points):
            schedule[cycle] = {window.slot: (window.word(step, descriptor.step), AMPLITUDE)}
            cycle += STEP_CYCLES
        if window is second:
            schedule[cycle] = {}
            cycle += 200
    schedule[cycle] = {}
    plan = JobPlan(descriptor, LARGE, {0: AMPLITUDE, 1: AMPLITUDE}, [first, second], search=False)
    tracker = follow(LARGE, plan, play(LARGE, schedule, cycle + 20))
    assert not tracker.mismatches
    assert sum(isinstance(event.label, WindowGlitch) for event in tracker.events) == 1
    runs = window_runs(tracker.events)
    assert [run.key for run in runs] == [key_of(first), key_of(second), key_of(first)]
    assert all(len(run.events) == 64 for run in runs)
    assert all(isinstance(event.label, WindowStep) for run in runs for event in run.events)
