import numpy as np
import pytest
from pyuvm import test

from env import coverage
from env.env import LurioTest
from env.plan import SearchPlan
from env.scenario import check_counters, default_config, drain_until_idle, set_sweep_amplitude, write_config
from env.sweep_check import SweepModel, check_job_end, compare_raw, expected_trace, normalized_values, split_report
from model.descriptor import Descriptor
from model.nco import SAMPLE_MAX, SAMPLE_MIN
from model.point import FLAG_ADC_OVER, FLAG_DAC_CLIP, FLAG_FLAGGED, FLAG_RETRIED
from model.records import TYPE_ERROR, TYPE_SEGMENT, TYPE_TRACE
from model.sweep import D_TONE, VERDICT_RELEASE, VERDICT_RETRY_LOWER
from tests.top.search_common import hz_to_word, quiet_feedline
from tests.top.top_runner import run_top

FULL_AMPLITUDE = 0xFFFF
HALF_AMPLITUDE = 0x7FFF
PHASOR_PEAK = 32767


# DAC SUM BOUNDS
def dac_range(amplitudes, attenuation):
    """Lowest and highest DAC samples the tone sum can reach, with every phasor at its peak."""
    total = sum((amplitude << (3 - attenuation)) * PHASOR_PEAK for amplitude in amplitudes)
    return (-total + (1 << 17)) >> 18, (total + (1 << 17)) >> 18


def clip_free_level(amplitudes):
    """Lowest attenuation at which the tone sum can never saturate the DAC."""
    for attenuation in range(4):
        lowest, highest = dac_range(amplitudes, attenuation)
        if SAMPLE_MIN <= lowest and highest <= SAMPLE_MAX:
            return attenuation
    return None


def expected_segment(level):
    """Segment word of a segment that clips above level and is clean at it."""
    return {"attenuation": level, "clip_retries": level, "verdict": VERDICT_RELEASE, "clipped_seen": int(level > 0), "unlock_seen": 0, "gap_seen": 0}


# STIMULUS
def clip_search(build, tag, slot_mask, comb):
    return Descriptor(
        tag=tag,
        comb=comb,
        slot_mask=slot_mask,
        points=64,
        start=hz_to_word(build, 4e6),
        step=1 << 21,
        settle=60,
        dwell=64,
        trace=True,
        done_irq=True,
    )


def loop_with_gain(test, gain=0.1, noise=1.0):
    quiet_feedline(test, noise=noise)
    test.feedline.gain = gain * np.exp(0.3j)


async def run_clip_search(test, descriptor, amplitude, name):
    """One search checked against the model, with dac_clip taken over each step's own beats.

    The tone tracker is given the amplitude, because saturated beats leave it open to a fit.
    """
    board = test.scoreboard
    build = test.build
    await set_sweep_amplitude(test, descriptor, amplitude)
    config = default_config(test, descriptor, amplitude, divide=False)
    await write_config(test, config)
    test.loop.tracker.plan = SearchPlan(descriptor, build, amplitude)
    first_event = len(test.loop.tracker.events)
    await test.host.push(descriptor)
    trace, report = await drain_until_idle(test, descriptor.points * descriptor.step_cycles(build) * 8 + 40_000)
    positions = len(descriptor.slots(build))
    check_job_end(board, report, descriptor.tag, 0, descriptor.points * positions, name, descriptor)

    events = test.loop.tracker.events[first_event:]
    model = SweepModel(descriptor, build, test.loop, config)
    segments = model.attempts(events)
    problems = []
    rows, words = expected_trace(model, segments, problems)
    for problem in problems:
        board.fail(f"{name}: {problem}")
    board.check(len(rows) == descriptor.points, f"{name}: model saw {len(rows)} released steps of {descriptor.points}")

    kinds = split_report(report)
    records = {}
    for record in kinds[TYPE_SEGMENT]:
        coverage.sample_segment(record.body[0])
        records[record.header.info] = record.segment()
        model_word = words.get(record.header.info)
        board.check(record.body[0] == model_word, f"{name}: segment {record.header.info} word {record.body[0]:#x}, model {model_word if model_word is None else hex(model_word)}")
    board.check(sorted(records) == list(range(len(descriptor.segments()))), f"{name}: segment records {sorted(records)}")
    traces = [record for record in trace if record.kind == TYPE_TRACE]
    compare_raw(board, rows, traces, name)
    if kinds[TYPE_ERROR]:
        check_counters(board, kinds[TYPE_ERROR][-1].error(), rows, normalized_values(rows, descriptor, config, {}), segments, name)
    return segments, records, traces, events


def tail_only_steps(test, events, descriptor):
    """Measured steps that clipped only in the D_TONE cycles before their first DAC beat.

    These cycles are the step's first settle cycles but show the tones played before
    it, so a clip flag opened in the first settle cycle would mark these steps.
    """
    build = test.build
    settle = descriptor.settle_cycles(build)
    integrate = descriptor.repeats * descriptor.dwell_cycles(build)
    found = []
    for index, event in enumerate(events):
        if not isinstance(event.label, tuple):
            continue
        stop = event.cycle - D_TONE + settle + integrate
        if index + 1 < len(events) and events[index + 1].cycle < stop:
            continue
        clip = test.loop.stream(event.cycle - D_TONE, stop)[5]
        if clip[:D_TONE].any() and not clip[D_TONE:].any():
            found.append(event.label)
    return found


def check_released(board, name, traces, flags):
    """Every released point carries exactly these of dac_clip, retried, flagged and adc_over."""
    watched = FLAG_DAC_CLIP | FLAG_RETRIED | FLAG_FLAGGED | FLAG_ADC_OVER
    wrong = []
    for record in traces:
        for position, point in enumerate(record.points()):
            if point.flags & watched != flags:
                wrong.append((record.header.info, position, point.flags))
    board.check(traces and not wrong, f"{name}: {len(wrong)} points with flags other than {flags:#x}, first {wrong[:4]}")


def check_segments(board, name, descriptor, segments, records, level):
    expected = expected_segment(level)
    for index in range(len(descriptor.segments())):
        word = records.get(index)
        board.check(
            word is not None and all(word[key] == value for key, value in expected.items()),
            f"{name}: segment {index} record {word}, expected attenuation {level}, {level} clip retries, verdict {VERDICT_RELEASE}",
        )
    for first, segment in segments.items():
        verdicts = [VERDICT_RETRY_LOWER] * level + [VERDICT_RELEASE]
        board.check(segment.verdicts == verdicts, f"{name}: segment {first // 16} verdicts from the DAC stream {segment.verdicts}, expected {verdicts}")


# CLIPPED AT EVERY LEVEL BUT THE LAST
async def clean_after_retries(test, tag, slot_mask, comb, amplitude, name):
    board = test.scoreboard
    loop_with_gain(test)
    await test.host.setup_rings()
    descriptor = clip_search(test.build, tag, slot_mask, comb)
    level = clip_free_level([amplitude] * len(descriptor.slots(test.build)))
    segments, records, traces, events = await run_clip_search(test, descriptor, amplitude, name)
    check_segments(board, name, descriptor, segments, records, level)
    check_released(board, name, traces, FLAG_RETRIED)

    # the fault needs a louder tail before the first beat of the clean level
    tails = tail_only_steps(test, events, descriptor)
    test.logger.info(f"{name}: steps that clipped only before their first DAC beat {tails}")
    board.check(any(label[1] == level for label in tails), f"{name}: no step at attenuation {level} clipped only before its first DAC beat, so the case was not reached")
    return level


@test(timeout_time=40, timeout_unit="ms")
class CombCleanAtLowestLevel(LurioTest):
    """Comb tones that saturate the DAC at attenuation 0 to 2 and can never at 3.

    Every segment is measured four times and released clean at attenuation 3, and its
    first step at attenuation 3 must not take dac_clip from the louder tones before it.
    The large build plays four slots at full amplitude. The small build plays all eight
    slots at half amplitude, which reach the same peaks with fewer saturated beats,
    because with two lanes a beat the tone tracker lost four tones saturated this far.
    """

    async def body(self):
        if self.build.small:
            mask, amplitude = 0xFF, HALF_AMPLITUDE
        else:
            mask, amplitude = 0xF, FULL_AMPLITUDE
        level = await clean_after_retries(self, 0x51, mask, True, amplitude, "comb")
        self.scoreboard.check(level == 3, f"the comb is clip-free from attenuation {level} by the DAC sum, expected 3")


@test(timeout_time=40, timeout_unit="ms")
class SingleToneCleanAfterOneRetry(LurioTest):
    """One tone at full amplitude saturates the DAC at attenuation 0 only."""

    async def body(self):
        level = await clean_after_retries(self, 0x52, 1, False, FULL_AMPLITUDE, "single tone")
        self.scoreboard.check(level == 1, f"one tone at full amplitude is clip-free from attenuation {level} by the DAC sum, expected 1")


# CLEAN SEGMENT AFTER A CLIPPED ONE
# Start words found with the model's tone sum over the step timing and the cycles
# between measurements seen on the DAC port
TURNING_START = {False: -805_180, True: -819_490}
TURNING_STEP = 1 << 15
TURNING_AMPLITUDE = 35_000


@test(timeout_time=40, timeout_unit="ms")
class CleanSegmentAfterClipped(LurioTest):
    """A single tone whose segment 0 clips at attenuation 0 and whose segment 1 never does.

    The tone sweeps through zero frequency within segment 1, so its phase turns slowly,
    and 0.6 dB above full scale it saturates the DAC only while its phase is within
    about 20 degrees of an axis. The start word places the phase so that it leaves that
    range within the D_TONE beats before segment 1's first beat, after segment 0 was
    measured again 6 dB lower, and turns back before it reaches the range again. A timing
    change that moves the crossing fails the item as not reached.
    """

    async def body(self):
        board = self.scoreboard
        name = "clean after clipped"
        loop_with_gain(self)
        await self.host.setup_rings()
        descriptor = clip_search(self.build, 0x53, 1, False)
        descriptor.start = TURNING_START[self.build.small] & 0xFFFFFFFF
        descriptor.step = TURNING_STEP
        level = clip_free_level([TURNING_AMPLITUDE])
        board.check(level == 1, f"{name}: the tone is clip-free from attenuation {level} by the DAC sum, expected 1")
        segments, records, traces, events = await run_clip_search(self, descriptor, TURNING_AMPLITUDE, name)

        # segment 0 clips once, segment 1 is clean
        expected = {0: (1, [VERDICT_RETRY_LOWER, VERDICT_RELEASE], FLAG_RETRIED), 1: (0, [VERDICT_RELEASE], 0)}
        for index, (attenuation, verdicts, flags) in expected.items():
            word = records.get(index)
            wanted = expected_segment(attenuation)
            board.check(
                word is not None and all(word[key] == value for key, value in wanted.items()),
                f"{name}: segment {index} record {word}, expected attenuation {attenuation}, {attenuation} clip retries, verdict {VERDICT_RELEASE}",
            )
            seen = segments[16 * index].verdicts
            board.check(seen == verdicts, f"{name}: segment {index} verdicts from the DAC stream {seen}, expected {verdicts}")
            check_released(board, f"{name}, segment {index}", [record for record in traces if record.header.info // 16 == index], flags)

        tails = tail_only_steps(self, events, descriptor)
        self.logger.info(f"{name}: steps that clipped only before their first DAC beat {tails}")
        board.check((16, 0) in tails, f"{name}: segment 1's first step did not clip only before its first DAC beat, so the case was not reached")


@pytest.mark.parametrize("case", ["CombCleanAtLowestLevel", "SingleToneCleanAfterOneRetry", "CleanSegmentAfterClipped"])
@pytest.mark.parametrize("small", [0, 1])
def test_clip_recovery(small, case):
    run_top("test_clip_recovery", small, testcase=case)
