from model.descriptor import Descriptor
from model.dsp import error_db_deg, magnitude_code, normalize
from model.nco import to_signed
from model.point import FLAG_CLAMP
from model.records import TYPE_DIP, TYPE_DONE, TYPE_ERROR, TYPE_SEGMENT
from model.sweep import Measurement, SegmentOutcome, clip_window, integrate, released_points, resolve_segment, segment_word

from . import coverage

# Tone generator latency from the step's presentation to the DAC port, in cycles
D_TONE = 8


class SweepModel:
    """Expected points of one search, from the stream the loop logged and the tracker's step events."""

    def __init__(self, descriptor: Descriptor, build, loop, config, window_shift=0, phasor_shift=0):
        self.window_shift = window_shift  # for diagnosis only: cycles added to every window
        self.phasor_shift = phasor_shift  # for diagnosis only: beats between the ADC beat and its phasor
        self.descriptor = descriptor
        self.build = build
        self.loop = loop
        self.config = config
        self.slots = descriptor.slots(build)

    def attempts(self, events):
        """Group the tracker's step events into per-segment attempts of measurements."""
        descriptor = self.descriptor
        build = self.build
        settle = descriptor.settle_cycles(build)
        integrate_cycles = descriptor.repeats * descriptor.dwell_cycles(build)
        segments = {first: SegmentOutcome(first, last) for first, last in descriptor.segments()}
        steps = []
        for index, event in enumerate(events):
            if not isinstance(event.label, tuple):
                continue
            stop = event.cycle - D_TONE + settle + self.window_shift + integrate_cycles
            later = events[index + 1].cycle if index + 1 < len(events) else None
            if later is not None and later < stop:
                continue  # settings that did not last to the end of the window
            steps.append(event)
        current = None
        for index, event in enumerate(steps):
            step, attenuation = event.label
            first = step - step % 16
            start = event.cycle - D_TONE + settle + self.window_shift
            stop = start + integrate_cycles
            adc_i, adc_q, over, valid, lock, clip = self.loop.stream(start, stop)
            # The clip flag sees the step's own beats on the DAC port only
            clip_first, _ = clip_window(event.cycle - D_TONE, settle, integrate_cycles)
            dac_clip = self.loop.stream(clip_first, stop)[5].any()
            next_cycle = steps[index + 1].cycle if index + 1 < len(steps) else stop
            lock_window = self.loop.stream(event.cycle, max(next_cycle, stop))[4]
            acc = []
            flags = 0
            for slot in self.slots:
                cosine, sine = self.loop.tracker.phasors_between(slot, start + self.phasor_shift, stop + self.phasor_shift)
                acc_i, acc_q, raw = integrate(adc_i, adc_q, valid[:, None].repeat(self.build.lanes, 1), over[:, None].repeat(self.build.lanes, 1), cosine, sine)
                acc.append((acc_i, acc_q))
                flags |= raw
            if dac_clip:
                flags |= 1 << 6
            measurement = Measurement(step, attenuation, acc, flags, not lock_window.all())
            segment = segments[first]
            if step == first or current is None:
                segment.attempts.append([])
            segment.attempts[-1].append(measurement)
            current = segment
        return segments


def expected_trace(model, segments, problems=None):
    """Released rows per step index, and the segment words, from the verdict table."""
    rows = {}
    words = {}
    problems = [] if problems is None else problems
    for first, segment in segments.items():
        if not segment.attempts:
            continue
        resolve_segment(segment)
        problems += segment.problems
        if segment.released is None:
            continue
        for step, row in released_points(segment, model.descriptor.repeats_log2):
            rows[step] = row
        words[first // 16] = segment_word(segment)
    return rows, words


def compare_raw(board, rows, trace_records, name):
    """Raw trace points against the model, exactly."""
    by_step = {record.header.info: record for record in trace_records}
    missing = [step for step in rows if step not in by_step]
    board.check(not missing, f"{name}: trace records missing for steps {missing[:8]}")
    wrong = []
    compared = 0xFF
    for step, row in rows.items():
        record = by_step.get(step)
        if record is None:
            continue
        seen = record.points()
        for position, (expected, got) in enumerate(zip(row, seen)):
            coverage.sample_point(got.flags)
            if (expected.mant_i, expected.mant_q, expected.exponent, expected.flags & compared) != (got.mant_i, got.mant_q, got.exponent, got.flags & compared):
                wrong.append((step, position, expected, got))
    if wrong:
        step, position, expected, got = wrong[0]
        board.fail(f"{name}: {len(wrong)} raw points differ from the model, first step {step} position {position}: expected {expected}, seen {got}")
    return not wrong


def normalized_values(rows, descriptor, config, references):
    """Double-precision z2 per (step, position), with the clamp decision."""
    values = {}
    for step, row in rows.items():
        for position, point in enumerate(row):
            word = descriptor.word(position, step)
            reference = references.get((step, position)) if descriptor.divide else None
            values[(step, position)] = normalize(point.value, word, config["delay"], reference, config["clamp"])
    return values


def compare_normalized(board, values, trace_records, name, max_db=0.05, max_deg=0.2):
    """Normalized trace points against double precision, at the normalization target."""
    worst_db = worst_deg = 0.0
    count = 0
    for record in trace_records:
        step = record.header.info
        for position, got in enumerate(record.points()):
            coverage.sample_point(got.flags)
            expected, clamped = values.get((step, position), (None, False))
            if expected is None:
                continue
            board.check(bool(got.flags & FLAG_CLAMP) == clamped, f"{name}: clamp flag of step {step} is {bool(got.flags & FLAG_CLAMP)}, model says {clamped}")
            if expected == 0 or got.value == 0:
                board.check(expected == got.value, f"{name}: step {step} zero mismatch")
                continue
            larger = max(abs(got.mant_i), abs(got.mant_q))
            board.check((1 << 22) <= larger < (1 << 23), f"{name}: normalized point of step {step} has mantissa {larger:#x}")
            error_db, error_deg = error_db_deg(got.value, expected)
            worst_db = max(worst_db, abs(error_db))
            worst_deg = max(worst_deg, abs(error_deg))
            count += 1
    board.check(count > 0, f"{name}: no normalized points to compare")
    board.check(worst_db <= max_db and worst_deg <= max_deg, f"{name}: normalization error {worst_db:.4f} dB, {worst_deg:.4f} deg over {count} points (target {max_db} dB, {max_deg} deg)")
    return worst_db, worst_deg, count


def magnitudes_by_slot(values, descriptor, build, mag_shift):
    slots = descriptor.slots(build)
    result = {}
    for position, _ in enumerate(slots):
        result[position] = [magnitude_code(values[(step, position)][0], mag_shift) if (step, position) in values else 0 for step in range(descriptor.points)]
    return result


def dip_frequency(descriptor, dip):
    left = dip["left_word"]
    return to_signed(left, 32) + dip["fraction"] * to_signed(descriptor.step, 32)


def check_job_end(board, records, tag, status, points, name, descriptor=None):
    """Error record then done record, last, with the expected status."""
    kinds = [record.kind for record in records]
    board.check(len(records) >= 2 and kinds[-2:] == [TYPE_ERROR, TYPE_DONE], f"{name}: job does not end with error and done records ({kinds[-4:]})")
    if len(records) < 2 or kinds[-1] != TYPE_DONE:
        return None
    done = records[-1].done()
    board.check(records[-1].header.tag == tag, f"{name}: done record tag {records[-1].header.tag}, expected {tag}")
    board.check(done["status"] == status, f"{name}: done status {done['status']}, expected {status}")
    board.check(done["zero"] == 0, f"{name}: done record body bits 15:4 hold {done['zero']:#x}, expected zero")
    if points is not None:
        board.check(done["points"] == points, f"{name}: done record counts {done['points']} points, expected {points}")
    return done


def split_report(records):
    kinds = {TYPE_DIP: [], TYPE_SEGMENT: [], TYPE_ERROR: [], TYPE_DONE: []}
    for record in records:
        kinds.setdefault(record.kind, []).append(record)
    return kinds


def diagnose_alignment(model, trace_records, events, shifts=range(-3, 4)):
    """Window and phasor shifts under which the model reproduces the first trace records exactly."""
    by_step = {record.header.info: record.points() for record in trace_records}
    found = []
    for phasor_shift in (-1, 0, 1):
        for window_shift in shifts:
            trial = SweepModel(model.descriptor, model.build, model.loop, model.config, window_shift, phasor_shift)
            try:
                rows, _ = expected_trace(trial, trial.attempts(events))
            except AssertionError:
                continue
            steps = [step for step in sorted(rows) if step in by_step][:8]
            same = steps and all(
                (point.mant_i, point.mant_q, point.exponent) == (got.mant_i, got.mant_q, got.exponent)
                for step in steps
                for point, got in zip(rows[step], by_step[step])
            )
            if same:
                found.append((window_shift, phasor_shift))
    return found


def raw_differences(model, trace_records, events, window_shift, phasor_shift):
    """Points that differ from the model under a given alignment, for the report only."""
    trial = SweepModel(model.descriptor, model.build, model.loop, model.config, window_shift, phasor_shift)
    try:
        rows, _ = expected_trace(trial, trial.attempts(events))
    except AssertionError as problem:
        return None, str(problem)
    by_step = {record.header.info: record.points() for record in trace_records}
    differ = 0
    total = 0
    for step, row in rows.items():
        for point, got in zip(row, by_step.get(step, [])):
            total += 1
            differ += (point.mant_i, point.mant_q, point.exponent, point.flags) != (got.mant_i, got.mant_q, got.exponent, got.flags)
    return differ, total
