import math
import pickle
import re
from dataclasses import dataclass, field

from cocotb.triggers import ClockCycles

from model import registers as regs
from model.dips import reference_dips
from model.dsp import savgol_q15
from model.records import TYPE_DIP, TYPE_ERROR, TYPE_SEGMENT, TYPE_TRACE
from model.sweep import VERDICT_REMEASURE, VERDICT_RELEASED_CLIPPED, VERDICT_RELEASED_GAP, VERDICT_RETRY_LOWER, VERDICT_WAIT_LOCK

from . import coverage
from .plan import SearchPlan
from .sweep_check import (
    SweepModel,
    check_job_end,
    compare_normalized,
    compare_raw,
    diagnose_alignment,
    raw_differences,
    dip_frequency,
    expected_trace,
    normalized_values,
    split_report,
)


@dataclass
class SearchResult:
    name: str
    trace: list = field(default_factory=list)
    report: list = field(default_factory=list)
    rows: dict = field(default_factory=dict)
    values: dict = field(default_factory=dict)
    magnitudes: dict = field(default_factory=dict)
    model_dips: dict = field(default_factory=dict)
    dut_dips: list = field(default_factory=list)
    done: dict = None
    norm_error: tuple = None


def sweep_amplitude_register(slot):
    """The sweep drives each slot at its tone table amplitude."""
    return regs.TONE_STAGE + 0x10 * slot + 4


async def set_sweep_amplitude(test, descriptor, amplitude):
    mask = 0
    for slot in descriptor.slots(test.build):
        await test.apb.write(sweep_amplitude_register(slot), amplitude)
        mask |= 1 << slot
    await test.apb.write(regs.TONE_COMMIT, mask)


def magnitude_shift(expected_peak, target_bits=28):
    return int(round(math.log2(max(expected_peak, 1.0)))) + 24 - target_bits


async def write_config(test, config):
    await test.apb.write(regs.DELAY, config["delay"])
    clamp_exponent, clamp_mantissa = config.get("clamp_code", (0, 1))
    await test.apb.write(regs.CLAMP, (clamp_mantissa & 0xFFFFFF) | ((clamp_exponent & 0xFF) << 24))
    await test.apb.write(regs.MAG_SHIFT, config["mag_shift"] & 0xFF)
    half = config["half_taps"]
    coefficients = savgol_q15(half)
    await test.apb.write(regs.SG_TAPS, half)
    packed = coefficients + [0] * (8 - len(coefficients))
    for index in range(4):
        await test.apb.write(regs.SG_COEF + 4 * index, (packed[2 * index] & 0xFFFF) | ((packed[2 * index + 1] & 0xFFFF) << 16))
    await test.apb.write(regs.THRESH_MODE, regs.THRESH_ABSOLUTE)
    await test.apb.write(regs.HYSTERESIS, config["hysteresis"])
    await test.apb.write(regs.PROMINENCE, config["prominence"])


def default_config(test, descriptor, amplitude, divide, half_taps=3):
    """Configuration scaled to the expected magnitude of the measurement."""
    loop_delay_samples = test.loop.loop_delay * test.build.lanes + test.feedline.cable_delay * test.build.sample_rate
    peak_tone = amplitude * 8 * 32767 / 2**18
    if divide:
        peak = 1.0
    else:
        peak = descriptor.dwell * abs(test.feedline.gain) * peak_tone * 32767
    mag_shift = magnitude_shift(peak)
    baseline = peak * 2.0 ** (24 - mag_shift)
    return {
        "delay": int(round(loop_delay_samples * 256)),
        "mag_shift": mag_shift,
        "half_taps": half_taps,
        "hysteresis": int(baseline * 0.004),
        "prominence": int(baseline * 0.15),
        "clamp": 2.0**0 * 1,
        "baseline": baseline,
    }


async def run_search(test, descriptor, config, name, references=None, timeout_cycles=None):
    """Push one search, wait for its end, and check its records against the model."""
    board = test.scoreboard
    build = test.build
    test.loop.tracker.plan = SearchPlan(descriptor, build, None)
    first_event = len(test.loop.tracker.events)
    await test.host.push(descriptor)
    limit = timeout_cycles or descriptor.points * descriptor.step_cycles(build) * 8 + 40_000
    result = SearchResult(name)
    result.trace, result.report = await drain_until_idle(test, limit)
    kinds = split_report(result.report)
    positions = len(descriptor.slots(build))
    result.done = check_job_end(board, result.report, descriptor.tag, 0, descriptor.points * positions, name, descriptor)

    # trace records: one per step, in order, K points each
    traces = [record for record in result.trace if record.kind == TYPE_TRACE]
    if descriptor.trace:
        board.check([record.header.info for record in traces] == list(range(descriptor.points)), f"{name}: trace steps {[r.header.info for r in traces][:10]}...")
        board.check(all(record.header.length == positions + 1 and record.header.tag == descriptor.tag for record in traces), f"{name}: trace record length or tag")

    # model of the measurement
    model = SweepModel(descriptor, build, test.loop, config)
    segments = model.attempts(test.loop.tracker.events[first_event:])
    problems = []
    rows, words = expected_trace(model, segments, problems)
    for problem in problems:
        board.fail(f"{name}: {problem}")
    result.rows = rows
    board.check(len(rows) == descriptor.points, f"{name}: model saw {len(rows)} released steps of {descriptor.points} on the DAC port")
    segment_records = kinds.get(TYPE_SEGMENT, [])
    board.check(len(segment_records) == len(descriptor.segments()), f"{name}: {len(segment_records)} segment records, expected {len(descriptor.segments())}")
    for record in segment_records:
        index = record.header.info
        coverage.sample_segment(record.body[0])
        if index in words:
            board.check(record.body[0] == words[index], f"{name}: segment {index} word {record.body[0]:#x}, model {words[index]:#x}")

    values = normalized_values(rows, descriptor, config, references or {})
    result.values = values
    if descriptor.trace and not descriptor.trace_normalized:
        if not compare_raw(board, rows, traces, name):
            dump_case(test, descriptor, traces, name)
            events = test.loop.tracker.events[first_event:]
            found = diagnose_alignment(model, traces, events)
            board.note(f"{name}: model matches the first raw points with (window shift, phasor shift) in {found}")
            for window_shift, phasor_shift in found:
                differ = raw_differences(model, traces, events, window_shift, phasor_shift)
                board.note(f"{name}: with window shift {window_shift} and phasor shift {phasor_shift}, points differing (count, total): {differ}")
    elif descriptor.trace:
        result.norm_error = compare_normalized(board, values, traces, name)

    # error record counters
    errors = kinds.get(TYPE_ERROR, [])
    if errors:
        check_counters(board, errors[-1].error(), rows, values, segments, name)

    # dips: model floating point against the reported candidates
    result.dut_dips = [record.dip() for record in kinds.get(TYPE_DIP, [])]
    for position, slot in enumerate(descriptor.slots(build)):
        mags = [abs(values[(step, position)][0]) * 2.0 ** (24 - config["mag_shift"]) for step in range(descriptor.points) if (step, position) in values]
        result.magnitudes[position] = mags
        if len(mags) <= 2 * config["half_taps"] + 1:
            result.model_dips[position] = []
            continue
        result.model_dips[position] = reference_dips(mags, config["half_taps"], config["hysteresis"], config["prominence"])
    return result


async def drain_until_idle(test, limit, poll=400):
    """Read the sweep side's rings as a host does, until the queue is empty and the side idle."""
    trace = []
    report = []
    waited = 0
    while True:
        await ClockCycles(test.dut.clk, poll)
        waited += poll
        trace += await test.host.collect(regs.RING_TRACE)
        report += await test.host.collect(regs.RING_REPORT)
        status = await test.host.status()
        if (status & 0x1F) == 0 and not status & regs.STATUS_SWEEP_ACTIVE:
            break
        if waited >= limit:
            raise TimeoutError(f"sweep side still busy after {waited} cycles (STATUS {status:#x})")
    await ClockCycles(test.dut.clk, 50)
    trace += await test.host.collect(regs.RING_TRACE)
    report += await test.host.collect(regs.RING_REPORT)
    return trace, report


def check_counters(board, seen, rows, values, segments, name):
    """Error record counters against the released points and the segment verdicts."""
    expected = {"adc_over": 0, "dac_clip": 0, "gap": 0, "unlock": 0, "clamp": 0, "retries": 0, "flagged_segments": 0}
    bits = {"adc_over": 7, "dac_clip": 6, "gap": 5, "unlock": 4}
    for step, row in rows.items():
        for position, point in enumerate(row):
            for field_name, bit in bits.items():
                expected[field_name] += (point.flags >> bit) & 1
            expected["clamp"] += int(values.get((step, position), (0, False))[1])
    for segment in segments.values():
        expected["retries"] += sum(verdict in (VERDICT_RETRY_LOWER, VERDICT_WAIT_LOCK, VERDICT_REMEASURE) for verdict in segment.verdicts)
        expected["flagged_segments"] += int(bool(segment.verdicts) and segment.verdicts[-1] in (VERDICT_RELEASED_CLIPPED, VERDICT_RELEASED_GAP))
    for field_name, count in expected.items():
        board.check(seen[field_name] == min(count, 0xFFFF), f"{name}: error record {field_name} {seen[field_name]}, model {count}")


def dump_case(test, descriptor, traces, name):
    """Keep the logged stream of a failing comparison in the run folder for diagnosis."""
    loop = test.loop
    case = {
        "descriptor": descriptor,
        "cycle_base": loop.cycle_base,
        "log": (loop.log_i, loop.log_q, loop.log_over, loop.log_valid, loop.log_lock, loop.log_clip),
        "events": loop.tracker.events,
        "traces": [(record.header.info, record.body) for record in traces],
        "lanes": test.build.lanes,
        "small": test.build.small,
    }
    with open(re.sub(r"[^A-Za-z0-9]+", "_", name) + ".pkl", "wb") as handle:
        pickle.dump(case, handle)


def match_dips(descriptor, result, tolerance_steps):
    """Pairs of model and reported dips within a tolerance, in steps. Returns (matched, missed, extra)."""
    step = descriptor.step if descriptor.step < 1 << 31 else descriptor.step - (1 << 32)
    reported = [(dip_frequency(descriptor, dip) - (descriptor.start if descriptor.start < 1 << 31 else descriptor.start - (1 << 32))) / step for dip in result.dut_dips]
    used = set()
    matched = []
    missed = []
    for position, dips in result.model_dips.items():
        for dip in dips:
            target = dip.position + position * descriptor.points
            best = None
            for index, value in enumerate(reported):
                if index in used:
                    continue
                if best is None or abs(value - target) < abs(reported[best] - target):
                    best = index
            if best is not None and abs(reported[best] - target) <= tolerance_steps:
                used.add(best)
                matched.append((target, reported[best]))
            else:
                missed.append(target)
    extra = [value for index, value in enumerate(reported) if index not in used]
    return matched, missed, extra
