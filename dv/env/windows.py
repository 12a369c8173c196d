from dataclasses import dataclass, field

import numpy as np

from model.descriptor import MIN_STEP_CYCLES, SEGMENT_STEPS
from model.dsp import normalize
from model.point import FLAG_DAC_CLIP
from model.sweep import Measurement, SegmentOutcome, integrate, released_points, resolve_segment, segment_word

from .plan import SearchPlan
from .sweep_check import D_TONE


@dataclass(frozen=True)
class WindowKey:
    slot: int
    start: int
    points: int
    repeats_log2: int


@dataclass(frozen=True)
class WindowStep:
    """Tracker label of one step of a single-tone window."""

    key: WindowKey
    step: int
    attenuation: int


@dataclass(frozen=True)
class WindowGlitch:
    """A slot that starts its window sounding at the word of the window before it."""

    key: WindowKey
    word: int


def key_of(window):
    return WindowKey(window.slot, window.start, window.points, window.repeats_log2)


class JobPlan(SearchPlan):
    """Settings of a sweep job with its possible windows, for the tone tracker.

    The job's own search sweep keeps the (step, attenuation) labels of SearchPlan. Each
    window the job may measure adds WindowStep labels, and any label may be followed by the
    first step of any window.
    """

    def __init__(self, descriptor, build, amplitudes, windows, search=True):
        slots = descriptor.slots(build)
        super().__init__(descriptor, build, amplitudes.get(slots[0], 0) if slots else 0)
        self.amplitudes = amplitudes
        self.search = search
        self.keys = []
        for window in windows:
            key = key_of(window)
            if key not in self.keys:
                self.keys.append(key)

    def settings(self, step, attenuation):
        return {slot: (self.descriptor.word(position, step), self.amplitudes.get(slot, 0), attenuation) for position, slot in enumerate(self.slots)}

    def window_settings(self, label):
        key = label.key
        word = (key.start + label.step * self.descriptor.step) & 0xFFFFFFFF
        return {key.slot: (word, self.amplitudes.get(key.slot, 0), label.attenuation)}

    def successors(self, label):
        options = []
        if isinstance(label, WindowGlitch):
            options.append(WindowStep(label.key, 0, 0))
        if isinstance(label, WindowStep):
            step, attenuation, key = label.step, label.attenuation, label.key
            first = step - step % SEGMENT_STEPS
            moves = []
            if step + 1 < key.points:
                moves += [(step + 1, attenuation), (step + 1, 0)]
            moves += [(first, min(attenuation + 1, 3)), (first, attenuation), (step, min(attenuation + 1, 3)), (step, 0)]
            for move in moves:
                option = WindowStep(key, *move)
                if option not in options:
                    options.append(option)
        elif self.search and (label is None or label == "silence" or isinstance(label, tuple)):
            options += [option for option, _ in super().successors(label)]
        options += [WindowStep(key, 0, 0) for key in self.keys if WindowStep(key, 0, 0) not in options]
        if isinstance(label, WindowStep):
            word = (label.key.start + label.step * self.descriptor.step) & 0xFFFFFFFF
            options += [WindowGlitch(key, word) for key in self.keys if key.slot != label.key.slot]
        result = []
        for option in options:
            if isinstance(option, WindowGlitch):
                result.append((option, {option.key.slot: (option.word, self.amplitudes.get(option.key.slot, 0), 0)}))
            elif isinstance(option, WindowStep):
                result.append((option, self.window_settings(option)))
            else:
                result.append((option, self.settings(*option)))
        return result


# WINDOW INSTANCES
@dataclass
class WindowRun:
    key: WindowKey
    events: list = field(default_factory=list)
    segments: dict = None
    rows: list = None  # (n, point) of released points in walk order
    words: dict = None  # segment index -> segment word


def window_runs(events):
    """Split the tracker's window events into measured windows, in order.

    A window starts again at step 0 after any other window, and after its own steps past
    the first segment, which is how a re-measure of the same window shows on the DAC port.
    """
    runs = []
    previous = None
    for event in events:
        label = event.label
        if not isinstance(label, WindowStep):
            if label != "silence":
                previous = None
            continue
        starts = previous is None or previous.key != label.key or (label.step == 0 and previous.step >= SEGMENT_STEPS)
        if starts:
            runs.append(WindowRun(label.key))
        runs[-1].events.append(event)
        previous = label
    return runs


class WindowModel:
    """Expected points and segment words of one measured window, from the logged stream."""

    def __init__(self, descriptor, build, loop):
        self.descriptor = descriptor
        self.build = build
        self.loop = loop

    def timing(self, key):
        dwell_cycles = self.descriptor.dwell // self.build.lanes
        integrate_cycles = (1 << key.repeats_log2) * dwell_cycles
        settle = max(self.descriptor.settle, MIN_STEP_CYCLES - integrate_cycles)
        return settle, integrate_cycles

    def measure(self, run, measured_points=None):
        key = run.key
        count = key.points if measured_points is None else measured_points
        settle, integrate_cycles = self.timing(key)
        segments = {first: SegmentOutcome(first, min(first + SEGMENT_STEPS, count)) for first in range(0, count, SEGMENT_STEPS)}
        steps = []
        events = run.events
        for index, event in enumerate(events):
            stop = event.cycle - D_TONE + settle + integrate_cycles
            later = events[index + 1].cycle if index + 1 < len(events) else None
            if later is not None and later < stop:
                continue
            steps.append(event)
        for index, event in enumerate(steps):
            step, attenuation = event.label.step, event.label.attenuation
            if step >= count:
                continue
            first = step - step % SEGMENT_STEPS
            start = event.cycle - D_TONE + settle
            stop = start + integrate_cycles
            adc_i, adc_q, over, valid, lock, clip = self.loop.stream(start, stop)
            dac_clip = self.loop.stream(event.cycle, stop)[5].any()
            next_cycle = steps[index + 1].cycle if index + 1 < len(steps) else stop
            lock_window = self.loop.stream(event.cycle, max(next_cycle, stop))[4]
            cosine, sine = self.loop.tracker.phasors_between(key.slot, start, stop)
            lanes = self.build.lanes
            acc_i, acc_q, flags = integrate(adc_i, adc_q, valid[:, None].repeat(lanes, 1), over[:, None].repeat(lanes, 1), cosine, sine)
            if dac_clip:
                flags |= FLAG_DAC_CLIP
            measurement = Measurement(step, attenuation, [(acc_i, acc_q)], flags, not lock_window.all())
            segment = segments[first]
            if step == first or not segment.attempts:
                segment.attempts.append([])
            segment.attempts[-1].append(measurement)
        problems = []
        rows = []
        words = {}
        for first, segment in segments.items():
            if not segment.attempts:
                problems.append(f"window on slot {key.slot} from {key.start:#x}: segment {first // SEGMENT_STEPS} never measured")
                continue
            resolve_segment(segment)
            problems += segment.problems
            if segment.released is None:
                continue
            for step, row in released_points(segment, key.repeats_log2):
                rows.append((step, row[0]))
            words[first // SEGMENT_STEPS] = segment_word(segment)
        run.segments = segments
        run.rows = sorted(rows, key=lambda item: item[0])
        run.words = words
        return problems


def window_values(run, walk, descriptor, delay, references=None, clamp=1.0):
    """Double-precision normalized value of each window point, keyed by its walk index."""
    values = {}
    for n, point in run.rows:
        word = (run.key.start + n * descriptor.step) & 0xFFFFFFFF
        position, step = walk[n]
        reference = references.get((step, position)) if references is not None else None
        values[n] = normalize(point.value, word, delay, reference, clamp)
    return values


def log_window_starts(test):
    """Log every window start and silence the tracker sees, with the DAC mismatches so far."""
    reported = []

    def listener(event):
        label = event.label
        if label == "silence" or (isinstance(label, WindowStep) and label.step == 0) or label == (0, 0) or isinstance(label, WindowGlitch):
            name = label if not isinstance(label, WindowStep) else f"slot {label.key.slot} from {label.key.start:#x}, {label.key.points} points, level {label.attenuation}"
            if isinstance(label, WindowGlitch):
                name = f"slot {label.key.slot} sounding at the previous window's word {label.word:#x}"
            mismatches = test.loop.tracker.mismatches
            test.logger.info(f"DAC port at cycle {event.cycle}: {name}, {len(mismatches)} mismatches so far")
            if mismatches and not reported:
                reported.append(True)
                test.logger.info(f"first DAC mismatches {mismatches[:3]}")
                rate = test.build.sample_rate
                seen = []
                for cycle, dac_i, dac_q, _ in mismatches[::50][:40]:
                    lanes = [complex(i, q) for i, q in zip(dac_i, dac_q)]
                    turn = np.angle(lanes[1] * np.conj(lanes[0])) / (2 * np.pi)
                    seen.append((cycle, round(turn * rate / 1e6, 4), round(abs(lanes[0]))))
                test.logger.info(f"unexplained beats as (cycle, MHz, amplitude): {seen}")
                events = test.loop.tracker.events
                test.logger.info(f"tracker events before: {[(e.cycle, e.label, e.amp.tolist(), e.word.tolist()) for e in events[-4:]]}")

    test.loop.tracker.listeners.append(listener)
