import pytest
from pyuvm import test

from env.env import LurioTest
from env.plan import SearchPlan
from env.scenario import drain_until_idle
from env.sweep_check import D_TONE, check_job_end, split_report
from model.point import FLAG_ADC_OVER, FLAG_DAC_CLIP, FLAG_FLAGGED, FLAG_GAP, FLAG_RETRIED, FLAG_UNLOCK
from model.records import TYPE_SEGMENT, TYPE_TRACE
from model.sweep import VERDICT_RELEASE
from tests.top.search_common import comb, prepare, single_tone
from tests.top.top_runner import run_top

MAX_CLIP_RETRIES = 3
FULL_AMPLITUDE = 65535


# CLIP FLAG WINDOW
# A measurement that follows a louder one (a retry 6 dB lower, or the next
# segment) must not flag the louder beats that the DAC port still plays in its
# first D_TONE settle cycles.
def loud_feedline(test):
    """A loop of 4 cycles and a gain of 0.1 from DAC to ADC, with a little noise, so only the DAC clips."""
    test.feedline.gain = 0.1
    test.feedline.cable_delay = 0.0
    test.feedline.noise_rms = 1.0
    test.feedline.resonators = []


def own_windows(test, descriptor, first_event):
    """Clip on the DAC port over the own beats of each step that lasted to its dump, by segment attempt.

    The tracker dates a step's event to the cycle its tones reach the DAC port, D_TONE
    cycles after its first settle cycle, and the flag window runs from there to its
    last integrated beat.
    """
    build = test.build
    loop = test.loop
    length = descriptor.step_cycles(build) - D_TONE
    events = [event for event in loop.tracker.events[first_event:] if isinstance(event.label, tuple)]
    attempts = {}
    for index, event in enumerate(events):
        stop = event.cycle + length
        later = events[index + 1].cycle if index + 1 < len(events) else None
        if later is not None and later < stop:
            continue  # a step dropped before its dump
        step, attenuation = event.label
        segment = attempts.setdefault(step // 16, [])
        if step % 16 == 0 or not segment:
            segment.append({"attenuation": attenuation, "clip": {}})
        segment[-1]["clip"][step] = bool(loop.stream(event.cycle, stop)[5].any())
    return attempts


async def clip_search(test, descriptor, name, released_at):
    """Run a search at full amplitude and check its segments and points against the recovery rule.

    released_at is the attenuation of the first measurement whose own beats never clip.
    Every earlier measurement clipped, so each segment is measured again 6 dB lower
    until then and released clean, with no point carrying dac_clip.
    """
    board = test.scoreboard
    build = test.build
    loud_feedline(test)
    await test.host.setup_rings()
    await prepare(test, descriptor, amplitude=FULL_AMPLITUDE)
    test.loop.tracker.plan = SearchPlan(descriptor, build, FULL_AMPLITUDE)
    first_event = len(test.loop.tracker.events)
    await test.host.push(descriptor)
    limit = descriptor.points * descriptor.step_cycles(build) * 8 + 40_000
    trace, report = await drain_until_idle(test, limit)
    positions = len(descriptor.slots(build))
    check_job_end(board, report, descriptor.tag, 0, descriptor.points * positions, name, descriptor)

    # The premise: each attempt clipped on its own beats exactly below released_at
    attempts = own_windows(test, descriptor, first_event)
    segments = len(descriptor.segments())
    board.check(sorted(attempts) == list(range(segments)), f"{name}: segments seen on the DAC port {sorted(attempts)}")
    for index, tries in sorted(attempts.items()):
        levels = [attempt["attenuation"] for attempt in tries]
        board.check(levels == list(range(released_at + 1)), f"{name}: segment {index} played at attenuations {levels}, expected 0 to {released_at}")
        for attempt in tries:
            clipped = sorted(step for step, clip in attempt["clip"].items() if clip)
            if attempt["attenuation"] < released_at:
                board.check(clipped, f"{name}: segment {index} at attenuation {attempt['attenuation']} did not clip the DAC, so the case was not reached")
            else:
                board.check(not clipped, f"{name}: segment {index} at attenuation {attempt['attenuation']} clipped the DAC on its own beats at steps {clipped}")

    # SEGMENT records: released clean at the first level that does not clip
    records = {record.header.info: record for record in split_report(report)[TYPE_SEGMENT]}
    board.check(sorted(records) == list(range(segments)), f"{name}: segment records {sorted(records)}")
    for index, record in sorted(records.items()):
        word = record.segment()
        got = (word["attenuation"], word["clip_retries"], word["verdict"], word["clipped_seen"])
        expected = (released_at, released_at, VERDICT_RELEASE, int(released_at > 0))
        board.check(
            got == expected,
            f"{name}: segment {index} SEGMENT body {record.body[0]:#x}: attenuation {got[0]}, {got[1]} clip retries, "
            f"verdict {got[2]}, clipped seen {got[3]}; expected attenuation {expected[0]}, {expected[1]} clip retries, verdict {expected[2]}",
        )

    # points: no dac_clip, retried when the segment was measured again, never flagged
    expected_flags = FLAG_RETRIED if released_at > 0 else 0
    checked = FLAG_ADC_OVER | FLAG_DAC_CLIP | FLAG_GAP | FLAG_UNLOCK | FLAG_RETRIED | FLAG_FLAGGED
    traces = [record for record in trace if record.kind == TYPE_TRACE]
    board.check([record.header.info for record in traces] == list(range(descriptor.points)), f"{name}: trace records of steps {[record.header.info for record in traces][:8]}...")
    wrong = []
    for record in traces:
        for position, point in enumerate(record.points()):
            if point.flags & checked != expected_flags:
                wrong.append((record.header.info, position, point.flags))
    board.check(
        not wrong,
        f"{name}: {len(wrong)} points with flags other than {expected_flags:#04x}, first (step, position, flags) {[(s, p, f'{f:#04x}') for s, p, f in wrong[:4]]}",
    )
    return records


@test(timeout_time=20, timeout_unit="ms")
class CombClipsToAttenuation3(LurioTest):
    """Comb tones at full amplitude, whose sum clips the DAC at attenuations 0 to 2 and never at 3.

    A tone at attenuation a peaks at 65535 * 32767 / 2^(15 + a), and the comb
    tones, 2^27 apart, add up to well above full scale at attenuation 2. Four
    tones (mask 0xF) at attenuation 3 reach at most 32767, which does not clip.
    Every segment is measured at all four levels and released clean at
    attenuation 3 after three retries.

    The small build takes three tones (mask 0x7, at most 3/4 of full scale at
    attenuation 3), because the tone tracker cannot follow four tones this far
    into saturation on two lanes a beat and reports a DAC stream mismatch.
    """

    async def body(self):
        slots = 3 if self.build.small else 4
        descriptor = comb(self.build, 0x51, slots, points=64, dwell=64)
        descriptor.step = 1 << 21
        descriptor.settle = 60
        await clip_search(self, descriptor, "comb clipped to attenuation 3", MAX_CLIP_RETRIES)


@test(timeout_time=20, timeout_unit="ms")
class SingleToneClipsAtAttenuation0(LurioTest):
    """One tone at full amplitude, which clips the DAC at attenuation 0 only.

    At attenuation 1 its peak is 65535 * 32767 / 2^16, which rounds to 32767. Every
    segment is released clean at attenuation 1 after one retry.
    """

    async def body(self):
        descriptor = single_tone(self.build, 0x52, points=32, dwell=64)
        descriptor.step = 1 << 21
        descriptor.settle = 60
        await clip_search(self, descriptor, "single tone clipped at attenuation 0", 1)


@pytest.mark.parametrize("case", ["CombClipsToAttenuation3", "SingleToneClipsAtAttenuation0"])
@pytest.mark.parametrize("small", [0, 1])
def test_clip_window(small, case):
    run_top("test_clip_window", small, testcase=case)

