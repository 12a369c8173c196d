import itertools
import math

import numpy as np
import pytest
from pyuvm import test

from env.env import LurioTest
from env.scenario import default_config, magnitude_shift, run_search, set_sweep_amplitude, write_config
from model.dips import peak_positions
from model.dsp import savgol_q15
from model.feedline import Resonator
from model.records import TYPE_DIP, TYPE_TRACE
from tests.dip_detect.dip_model import DipDetector, Point as ModelPoint, derivative_stream, dip_record
from tests.top.search_common import AMPLITUDE, START_HZ, STEP_HZ, single_tone
from tests.top.top_runner import run_top

MAG_BITS = 13  # magnitudes near 2^13, so few points sit within the CORDIC error of a rounding edge
CORDIC_ERROR = 2.0**-20  # relative magnitude error allowed by the normalizer's rules
MAX_FLIPS = 10  # ambiguous points of one slot tried both ways
PEAK_STEPS = 1.5  # a candidate lies this close to a find_peaks minimum
TRUTH_STEPS = 2.0  # a candidate this close to a true minimum finds it


# EXACT MAGNITUDES FROM THE NORMALIZED TRACE
def magnitude_choices(point, mag_shift):
    """Magnitude codes within the normalizer's error of a normalized trace point, nearest first."""
    if point.mant_i == 0 and point.mant_q == 0:
        return [0]
    exact = math.hypot(point.mant_i, point.mant_q) * 2.0 ** (point.exponent + 24 - mag_shift)
    nearest = math.floor(exact + 0.5)
    low = math.floor(exact * (1 - CORDIC_ERROR) + 0.5)
    high = math.floor(exact * (1 + CORDIC_ERROR) + 0.5)
    return [nearest] + [value for value in range(low, high + 1) if value != nearest]


def trace_points(descriptor, build, traces, mag_shift):
    """Detector input from the normalized trace records of a job's own sweep, and each point's magnitude choices."""
    slots = descriptor.slots(build)
    points = []
    choices = []
    for index, record in enumerate(traces):
        step = record.header.info
        last = index == len(traces) - 1
        for position, point in enumerate(record.points()):
            options = magnitude_choices(point, mag_shift)
            points.append(
                ModelPoint(
                    slot=slots[position],
                    step=step,
                    freq=descriptor.word(position, step),
                    mag=options[0],
                    flags=point.flags,
                    slot_pos=position,
                    last=last,
                    sweep_last=last and position == len(slots) - 1,
                )
            )
            choices.append(options)
    return points, choices


# INTEGER MODEL OF THE DETECTOR
class ExactDips:
    """DIP records of the integer detector model on the magnitudes the trace allows."""

    def __init__(self, descriptor, build, config, detector_args):
        self.descriptor = descriptor
        self.build = build
        self.config = config
        self.detector_args = detector_args
        self.flipped = 0
        self.ambiguous = 0

    def run(self, points):
        half = self.config["half_taps"]
        stream = derivative_stream(points, half, savgol_q15(half), self.descriptor.step)
        detector = DipDetector(step_word=self.descriptor.step, **self.detector_args)
        detector.run(stream)
        return detector

    def bodies(self, detector):
        return [dip_record(candidate, self.descriptor.tag)[1:] for candidate in detector.candidates]

    def match(self, points, choices, seen):
        """Model run whose DIP bodies equal the seen ones, trying the ambiguous magnitudes, else the nearest run."""
        nearest = self.run(points)
        ambiguous = [index for index, options in enumerate(choices) if len(options) > 1]
        self.ambiguous = len(ambiguous)
        if self.bodies(nearest) == seen or not ambiguous or len(ambiguous) > MAX_FLIPS:
            return nearest, False
        for count in range(1, len(ambiguous) + 1):
            for chosen in itertools.combinations(ambiguous, count):
                trial = list(points)
                for index in chosen:
                    trial[index] = ModelPoint(**{**points[index].__dict__, "mag": choices[index][1]})
                detector = self.run(trial)
                if self.bodies(detector) == seen:
                    self.flipped = count
                    return detector, True
        return nearest, False


def describe(body):
    first, second, third = body
    return (
        f"step {third & 0x3FF} freq {first & 0xFFFFFFFF:#010x} frac {(first >> 32) & 0xFFFF} width {first >> 48} "
        f"depth {second & 0xFFFFFFFF} prominence {second >> 32} noise {third >> 32} flags {(third >> 24) & 0xFF:#04x}"
    )


def check_exact(test, name, descriptor, result, config, detector_args):
    """DIP records of the job's own sweep against the integer model, bit for bit."""
    board = test.scoreboard
    traces = [record for record in result.trace if record.kind == TYPE_TRACE][: descriptor.points]
    points, choices = trace_points(descriptor, test.build, traces, config["mag_shift"])
    exact = ExactDips(descriptor, test.build, config, detector_args)
    records = [record for record in result.report if record.kind == TYPE_DIP]
    seen = [record.body for record in records]
    detector, flipped = exact.match(points, choices, seen)
    want = exact.bodies(detector)
    if seen != want:
        first = next((index for index, (a, b) in enumerate(zip(seen, want)) if a != b), min(len(seen), len(want)))
        board.fail(
            f"{name}: {len(seen)} DIP records, integer model {len(want)}, first difference at record {first}: "
            f"seen {describe(seen[first]) if first < len(seen) else None}, model {describe(want[first]) if first < len(want) else None} "
            f"({exact.ambiguous} magnitudes within the CORDIC error of a rounding edge)"
        )
    for index, record in enumerate(records):
        header = record.header
        board.check(header.length == 4 and header.tag == descriptor.tag and header.info == (record.body[2] & 0x3FF), f"{name}: DIP record {index} header {header}")
    test.logger.info(
        f"{name}: {len(seen)} DIP records against the integer model, {exact.ambiguous} ambiguous magnitudes, "
        f"{exact.flipped if flipped else 0} taken at the other rounding"
    )
    return detector, points


def dip_positions(records, descriptor):
    """Reported dips in steps from the sweep's start."""
    positions = []
    for record in records:
        dip = record.dip()
        positions.append(dip["left_step"] + dip["fraction"])
    return positions


# SCENARIOS
def tone_scale(test, descriptor):
    """Magnitude code of |S21| = 1 at the feedline's gain, as the default configuration scales it."""
    peak_tone = AMPLITUDE * 8 * 32767 / 2**18
    return descriptor.dwell * descriptor.repeats * abs(test.feedline.gain) * peak_tone * 32767


def noise_for(test, descriptor, relative):
    """ADC noise per quadrature that gives a point this rms noise per quadrature, relative to the baseline."""
    peak_tone = AMPLITUDE * 8 * 32767 / 2**18
    return relative * math.sqrt(descriptor.dwell * descriptor.repeats) * abs(test.feedline.gain) * peak_tone


def place_resonators(rng, points, count, ratio=(0.6, 0.9), quality=(10_000, 32_000), margin=24, spacing=40):
    """Resonators at least spacing steps apart and margin steps from both ends."""
    centres = []
    while len(centres) < count:
        centre = float(rng.uniform(margin, points - margin))
        if all(abs(centre - other) >= spacing for other in centres):
            centres.append(centre)
    placed = []
    for centre in sorted(centres):
        loaded_q = float(rng.uniform(*quality))
        placed.append(
            Resonator(
                frequency=START_HZ + centre * STEP_HZ,
                loaded_q=loaded_q,
                coupling_q=loaded_q / float(rng.uniform(*ratio)),
                mismatch=float(rng.uniform(-0.3, 0.3)),
            )
        )
    return placed


def true_minima(test):
    return [(frequency - START_HZ) / STEP_HZ for frequency in test.feedline.dip_frequencies()]


def score(positions, truth, tolerance=TRUTH_STEPS):
    """Found true minima and false candidates of a list of reported positions."""
    used = set()
    false = []
    for position in positions:
        near = [index for index, value in enumerate(truth) if abs(position - value) <= tolerance and index not in used]
        if near:
            used.add(near[0])
        else:
            false.append(round(position, 2))
    missed = [round(value, 2) for index, value in enumerate(truth) if index not in used]
    return missed, false


class UnattendedTest(LurioTest):
    seed_offset = 0

    def setup_line(self):
        self.feedline.gain = 0.5 * np.exp(0.3j)
        self.feedline.cable_delay = 20e-9
        self.rng = np.random.default_rng(1000 + self.seed_offset + self.build.num_slots)

    async def configure(self, descriptor, hysteresis=0.004, prominence=0.15):
        """Magnitudes scaled to MAG_BITS, and absolute thresholds as fractions of the baseline."""
        await set_sweep_amplitude(self, descriptor, AMPLITUDE)
        config = default_config(self, descriptor, AMPLITUDE, divide=False)
        config["mag_shift"] = magnitude_shift(tone_scale(self, descriptor), MAG_BITS)
        scale = tone_scale(self, descriptor) * 2.0 ** (24 - config["mag_shift"])
        config["baseline"] = scale
        config["hysteresis"] = int(config["baseline"] * hysteresis)
        config["prominence"] = int(config["baseline"] * prominence)
        await write_config(self, config)
        return config, scale

    def detector_args(self, config):
        return {"hysteresis": config["hysteresis"], "prominence": config["prominence"]}

    async def search(self, descriptor, config, name):
        result = await run_search(self, descriptor, config, name)
        detector, points = check_exact(self, name, descriptor, result, config, self.detector_args(config))
        return result, detector, points

    def check_positions(self, name, descriptor, result, points, threshold):
        """Reported dips against the true minima and SciPy's find_peaks on the same magnitudes."""
        board = self.scoreboard
        records = [record for record in result.report if record.kind == TYPE_DIP]
        positions = dip_positions(records, descriptor)
        truth = true_minima(self)
        missed, false = score(positions, truth)
        board.check(not missed and not false, f"{name}: true minima missed {missed}, false candidates {false}, reported {[round(p, 2) for p in positions]}")
        mags = np.array([point.mag for point in points], dtype=float)
        peaks = peak_positions(mags, threshold)
        off = [round(p, 2) for p in positions if not any(abs(p - peak) <= PEAK_STEPS for peak in peaks)]
        board.check(not off, f"{name}: candidates {off} lie off every find_peaks minimum {list(peaks)}")
        self.logger.info(f"{name}: truth {[round(t, 2) for t in truth]}, reported {[round(p, 3) for p in positions]}, find_peaks {list(peaks)}")
        return positions


@test(timeout_time=60, timeout_unit="ms")
class AbsoluteThresholds(UnattendedTest):
    """The host's absolute thresholds, checked bit for bit."""

    async def body(self):
        self.setup_line()
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 0x40, points=256, dwell=16, trace_normalized=True)
        self.feedline.resonators = place_resonators(self.rng, descriptor.points, 4)
        config, scale = await self.configure(descriptor)
        self.feedline.noise_rms = noise_for(self, descriptor, 0.01)
        result, detector, points = await self.search(descriptor, config, "absolute")
        self.check_positions("absolute", descriptor, result, points, config["prominence"])


CASES = ["AbsoluteThresholds"]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_unattended(small, case):
    run_top("test_unattended", small, testcase=case)
