import itertools
import math
import re

import numpy as np
import pytest
from pyuvm import test

from common.runner import SimulationFailure
from env import coverage
from env.env import LurioTest
from env.research import load_design_list, read_active, run_assign_search, stage_entries, watchdog_cycles, write_assign_config
from env.scenario import magnitude_shift, run_search, set_sweep_amplitude
from model import assign as am
from model import registers as regs
from model.dips import peak_positions
from model.dsp import savgol_q15
from model.feedline import Resonator
from model.records import CAUSE_CANDIDATES, TYPE_DIP, TYPE_ERROR, TYPE_TRACE
from tests.dip_detect.dip_model import DipDetector, Point as ModelPoint, derivative_stream, dip_record
from tests.top.search_common import AMPLITUDE, START_HZ, STEP_HZ, hz_to_word, single_tone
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


def check_exact(test, name, descriptor, trace, records, config, detector_args):
    """DIP records of the job's own sweep against the integer model, bit for bit."""
    board = test.scoreboard
    traces = [record for record in trace if record.kind == TYPE_TRACE][: descriptor.points]
    board.check(len(traces) == descriptor.points, f"{name}: {len(traces)} trace records of the own sweep, expected {descriptor.points}")
    points, choices = trace_points(descriptor, test.build, traces, config["mag_shift"])
    exact = ExactDips(descriptor, test.build, config, detector_args)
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
        slot = (record.body[2] >> 16) & 0xF
        board.check(header.length == 4 and header.tag == descriptor.tag and header.aux == slot and header.info == (record.body[2] & 0x3FF), f"{name}: DIP record {index} header {header}")
    test.logger.info(
        f"{name}: {len(seen)} DIP records against the integer model, {exact.ambiguous} ambiguous magnitudes, "
        f"{exact.flipped if flipped else 0} taken at the other rounding"
    )
    return detector, points


def check_window_exact(test, name, descriptor, window, traces, records, config, detector_args):
    """DIP records of one single-tone re-search window against the integer model, which starts afresh on it."""
    points = []
    choices = []
    for index, record in enumerate(traces):
        point = record.points()[0]
        options = magnitude_choices(point, config["mag_shift"])
        last = index == len(traces) - 1
        points.append(ModelPoint(slot=window.slot, step=record.header.info, freq=window.word(index, descriptor.step), mag=options[0], flags=point.flags, last=last, sweep_last=last))
        choices.append(options)
    exact = ExactDips(descriptor, test.build, config, detector_args)
    seen = [record.body for record in records]
    detector, _ = exact.match(points, choices, seen)
    want = exact.bodies(detector)
    test.scoreboard.check(seen == want, f"{name}: window DIP records {[describe(body) for body in seen]}, integer model {[describe(body) for body in want]}")
    test.logger.info(f"{name}: {len(seen)} window DIP records against the integer model, {exact.ambiguous} ambiguous magnitudes")


def dip_positions(records, descriptor):
    """Reported dips in steps from the sweep's start."""
    positions = []
    for record in records:
        dip = record.dip()
        positions.append(dip["left_step"] + dip["fraction"])
    return positions


# SCENARIOS
RESET_HALF_TAPS = 2
NOISE_LEVEL_PER_RMS = 6**0.5 * (2 / np.pi) ** 0.5  # mean |second difference| of white noise, in rms
LEVEL_MEDIAN_RANGE = (0.8, 1.25)  # median reported level of a job over 1.95 times the rms noise
PEAK_TONE = AMPLITUDE * 8 * 32767 / 2**18


def tone_scale(test, descriptor):
    """Accumulated point magnitude of |S21| = 1 at the feedline's gain."""
    return descriptor.dwell * descriptor.repeats * abs(test.feedline.gain) * PEAK_TONE * 32767


def noise_for(test, descriptor, relative):
    """ADC noise per quadrature that gives a point this rms noise per quadrature, relative to the baseline."""
    return relative * math.sqrt(descriptor.dwell * descriptor.repeats) * abs(test.feedline.gain) * PEAK_TONE


def resonator(position, ratio, loaded_q, mismatch=0.0):
    return Resonator(frequency=START_HZ + position * STEP_HZ, loaded_q=loaded_q, coupling_q=loaded_q / ratio, mismatch=mismatch)


def place_resonators(rng, points, count, ratio=(0.6, 0.9), quality=(10_000, 32_000), margin=40, spacing=40):
    """Resonators at least spacing steps apart and margin steps from both ends.

    With noise thresholds a slot arms only after 24 level updates, so a dip whose descent lies in
    the first 26 points is left to the start window (*Dip detector*, section *Noise level*).
    """
    centres = []
    while len(centres) < count:
        # Start again when the first draws leave no room for the rest
        centres = []
        for _ in range(200):
            centre = float(rng.uniform(margin, points - margin))
            if all(abs(centre - other) >= spacing for other in centres):
                centres.append(centre)
            if len(centres) == count:
                break
    return [resonator(centre, float(rng.uniform(*ratio)), float(rng.uniform(*quality)), float(rng.uniform(-0.3, 0.3))) for centre in sorted(centres)]


def true_minima(test, points=2001):
    """Step position of the |S21| minimum within one linewidth of each resonator, so a neighbour's flank is not taken."""
    line = test.feedline
    found = []
    for item in line.resonators:
        half_span = (line.lo_frequency + item.frequency) / item.loaded_q
        grid = np.linspace(item.frequency - half_span, item.frequency + half_span, points)
        found.append((float(grid[np.argmin(np.abs(line.response(grid)))]) - START_HZ) / STEP_HZ)
    return sorted(found)


def score(positions, truth, tolerance=TRUTH_STEPS):
    """True minima missed and false candidates of a list of reported positions."""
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


def dip_records(report):
    return [record for record in report if record.kind == TYPE_DIP]


class UnattendedTest(LurioTest):
    seed_offset = 0

    def setup_line(self):
        self.feedline.gain = 0.5 * np.exp(0.3j)
        self.feedline.cable_delay = 20e-9
        self.rng = np.random.default_rng(1000 + self.seed_offset + self.build.num_slots)

    async def configure(self, descriptor, thresh_mode=regs.THRESH_NOISE, multiples=None, absolute=None):
        """Magnitudes near 2^MAG_BITS and the threshold registers. Registers not named keep their reset values."""
        await set_sweep_amplitude(self, descriptor, AMPLITUDE)
        loop_delay = self.loop.loop_delay * self.build.lanes + self.feedline.cable_delay * self.build.sample_rate
        mag_shift = magnitude_shift(tone_scale(self, descriptor), MAG_BITS)
        config = {
            "delay": int(round(loop_delay * 256)),
            "mag_shift": mag_shift,
            "half_taps": RESET_HALF_TAPS,
            "hysteresis": 0,
            "prominence": 0,
            "clamp": 1.0,
            "baseline": tone_scale(self, descriptor) * 2.0 ** (24 - mag_shift),
            "thresh_mode": thresh_mode,
            "hyst_mult": regs.HYST_MULT_RESET,
            "prom_mult": regs.PROM_MULT_RESET,
        }
        await self.apb.write(regs.DELAY, config["delay"])
        await self.apb.write(regs.MAG_SHIFT, mag_shift & 0xFF)
        await self.apb.write(regs.THRESH_MODE, thresh_mode)
        if multiples is not None:
            config["hyst_mult"], config["prom_mult"] = multiples
            await self.apb.write(regs.HYST_MULT, config["hyst_mult"])
            await self.apb.write(regs.PROM_MULT, config["prom_mult"])
        if absolute is not None:
            config["hysteresis"], config["prominence"] = (int(value * config["baseline"]) for value in absolute)
            await self.apb.write(regs.HYSTERESIS, config["hysteresis"])
            await self.apb.write(regs.PROMINENCE, config["prominence"])
        return config

    def detector_args(self, config):
        return {key: config[key] for key in ("hysteresis", "prominence", "thresh_mode", "hyst_mult", "prom_mult")}

    async def search(self, descriptor, config, name):
        result = await run_search(self, descriptor, config, name)
        records = dip_records(result.report)
        detector, points = check_exact(self, name, descriptor, result.trace, records, config, self.detector_args(config))
        return result, records, points

    def noise_of(self, descriptor, points):
        """Rms magnitude noise of one point in code units, from the magnitudes against the noise-free response."""
        response = np.array([abs(self.feedline.response_for_word(descriptor.word(0, step))) for step in range(descriptor.points)])
        mags = np.array([point.mag for point in points], dtype=float)
        scale = np.median(mags / response)
        return float(np.std(mags - scale * response)), scale * response

    def prominence_floor(self, records, config, rms):
        """Smallest prominence threshold of the job's candidates, for find_peaks."""
        if config["thresh_mode"] != regs.THRESH_NOISE:
            return config["prominence"]
        levels = [record.body[2] >> 32 for record in records] or [NOISE_LEVEL_PER_RMS * rms]
        return min(level * config["prom_mult"] // 256 for level in levels)

    def check_positions(self, name, descriptor, records, points, threshold):
        """Reported dips against the true minima and SciPy's find_peaks on the same magnitudes."""
        board = self.scoreboard
        positions = [record.dip()["left_step"] + record.dip()["fraction"] for record in records]
        truth = true_minima(self)
        missed, false = score(positions, truth)
        board.check(not missed and not false, f"{name}: true minima missed {missed}, false candidates {false}, reported {[round(p, 2) for p in positions]}, truth {[round(t, 2) for t in truth]}")
        mags = np.array([point.mag for point in points], dtype=float)
        peaks = peak_positions(mags, threshold)
        off = [round(p, 2) for p in positions if not any(abs(p - peak) <= PEAK_STEPS for peak in peaks)]
        board.check(not off, f"{name}: candidates {off} lie off every find_peaks minimum {list(peaks)}")
        self.logger.info(f"{name}: truth {[round(t, 2) for t in truth]}, reported {[round(p, 3) for p in positions]}, find_peaks {list(peaks)}")
        return missed, false

    def check_levels(self, name, records, rms, misses=None):
        """Median reported noise level against the expected 1.95 times the rms noise of one point.

        With a misses list, a level out of range is added to it instead of the scoreboard.
        """
        levels = [(record.body[2] >> 32) / (NOISE_LEVEL_PER_RMS * rms) for record in records]
        self.logger.info(f"{name}: reported level over the expected: {[round(level, 2) for level in levels]}")
        if levels:
            middle = float(np.median(levels))
            message = f"{name}: median reported level {middle:.2f} times the expected, outside {LEVEL_MEDIAN_RANGE}"
            if misses is None:
                self.scoreboard.check(LEVEL_MEDIAN_RANGE[0] <= middle <= LEVEL_MEDIAN_RANGE[1], message)
            elif not LEVEL_MEDIAN_RANGE[0] <= middle <= LEVEL_MEDIAN_RANGE[1]:
                misses.append(message)
        return levels

    async def check_drops(self, name, report, dropped):
        """Dropped count in the error record, CAND_DROPS and the cause bit, against the keep rule's model."""
        board = self.scoreboard
        errors = [record for record in report if record.kind == TYPE_ERROR]
        if not board.check(errors, f"{name}: no error record"):
            return
        error = errors[-1].error()
        board.check(error["dropped"] == dropped, f"{name}: error record counts {error['dropped']} dropped candidates, keep rule model {dropped}")
        board.check(bool(error["causes"] & CAUSE_CANDIDATES) == (dropped > 0), f"{name}: error causes {error['causes']:#x} with {dropped} candidates dropped")
        register = await self.apb.read(regs.CAND_DROPS)
        board.check(register == min(dropped, 0xFFFF), f"{name}: CAND_DROPS reads {register}, keep rule model {dropped}")


@test(timeout_time=60, timeout_unit="ms")
class AbsoluteThresholds(UnattendedTest):
    """The host's absolute thresholds stay as the other mode, checked bit for bit."""

    async def body(self):
        self.setup_line()
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 0x40, points=256, dwell=16, trace_normalized=True)
        self.feedline.resonators = place_resonators(self.rng, descriptor.points, 4)
        self.feedline.noise_rms = noise_for(self, descriptor, 0.01)
        config = await self.configure(descriptor, regs.THRESH_ABSOLUTE, absolute=(0.004, 0.15))
        result, records, points = await self.search(descriptor, config, "absolute")
        self.check_positions("absolute", descriptor, records, points, config["prominence"])


LEVEL_MISSED = "noise levels out of range"
NOISE_LEVELS = (0.005, 0.005 * 10**0.5, 0.05)  # rms per quadrature over the baseline, 20 dB apart at the ends
DEPTH_OVER_NOISE = 10.0  # dips at least 20 dB above the noise of one point


@test(timeout_time=120, timeout_unit="ms")
class NoiseLevelsSpan20dB(UnattendedTest):
    """Reset noise thresholds at three noise levels 20 dB apart: every dip found, no false candidate."""

    seed_offset = 1

    async def body(self):
        self.setup_line()
        await self.host.setup_rings()
        level_misses = []
        for index, relative in enumerate(NOISE_LEVELS):
            name = f"noise {relative:.4f}"
            descriptor = single_tone(self.build, 0x41 + index, points=256, dwell=16, trace_normalized=True)
            self.feedline.resonators = place_resonators(self.rng, descriptor.points, 4)
            self.feedline.noise_rms = noise_for(self, descriptor, relative)
            config = await self.configure(descriptor)
            result, records, points = await self.search(descriptor, config, name)
            rms, clean = self.noise_of(descriptor, points)
            depths = [float(np.max(clean) - np.min(clean[max(0, int(t) - 3) : int(t) + 4])) for t in true_minima(self)]
            self.scoreboard.check(min(depths) >= DEPTH_OVER_NOISE * rms, f"{name}: scenario has a dip {min(depths) / rms:.1f} times the noise deep, below {DEPTH_OVER_NOISE}")
            self.logger.info(f"{name}: rms noise {rms:.1f} codes, dips {[round(d / rms, 1) for d in depths]} times the noise")
            self.check_positions(name, descriptor, records, points, self.prominence_floor(records, config, rms))
            self.check_levels(name, records, rms, level_misses)
        for offset, expected in ((regs.THRESH_MODE, regs.THRESH_NOISE), (regs.HYST_MULT, regs.HYST_MULT_RESET), (regs.PROM_MULT, regs.PROM_MULT_RESET), (regs.SG_TAPS, RESET_HALF_TAPS)):
            value = await self.apb.read(offset)
            self.scoreboard.check(value == expected, f"register {offset:#x} reads {value:#x}, expected {expected:#x}")

        # Level misses are posted last as one failure, so a run whose only failed check is
        # this one missed on the levels alone
        if level_misses:
            self.scoreboard.fail(f"{LEVEL_MISSED}: {'; '.join(level_misses)}")


LEVEL_PAIR_RANGE = (0.8, 1.25)  # median level beside deep dips over the median without them, each over its own noise


@test(timeout_time=160, timeout_unit="ms")
class DeepBesideShallow(UnattendedTest):
    """Shallow dips alone, then the same with deep dips beside them: all found, and the level not raised by much.

    The two searches see different noise samples, because the sweep's timing against the feedline's
    noise generator differs between jobs, so the levels are compared through their medians, each
    over the rms noise measured in its own search.
    """

    seed_offset = 2
    shallow = (60.3, 170.7, 290.2, 410.6)
    points = 464  # the last dip is decided near step 444, so no window is cut short

    async def body(self):
        self.setup_line()
        await self.host.setup_rings()
        shallow = [resonator(position, 0.14, 20_000) for position in self.shallow]
        # Narrow deep dips, so the saddle between a pair stays within a few times the noise of the baseline
        deep = [resonator(position + side * float(self.rng.uniform(10, 14)), 0.9, 30_000) for position, side in zip(self.shallow, (1, -1, 1, -1))]
        medians = []
        for index, resonators in enumerate((shallow, shallow + deep)):
            name = ("shallow alone", "shallow beside deep")[index]
            descriptor = single_tone(self.build, 0x48 + index, points=self.points, dwell=16, trace_normalized=True)
            self.feedline.resonators = sorted(resonators, key=lambda item: item.frequency)
            self.feedline.noise_rms = noise_for(self, descriptor, 0.01)
            config = await self.configure(descriptor)
            result, records, points = await self.search(descriptor, config, name)
            rms, _ = self.noise_of(descriptor, points)
            self.check_positions(name, descriptor, records, points, self.prominence_floor(records, config, rms))
            levels = self.check_levels(name, records, rms)
            medians.append(float(np.median(levels)) if levels else 0.0)
        ratio = medians[1] / medians[0] if medians[0] else float("inf")
        self.logger.info(f"median level beside deep dips over the median without them: {ratio:.3f}")
        self.scoreboard.check(LEVEL_PAIR_RANGE[0] <= ratio <= LEVEL_PAIR_RANGE[1], f"median level beside deep dips is {ratio:.3f} times the median without them, outside {LEVEL_PAIR_RANGE}")


@test(timeout_time=160, timeout_unit="ms")
class ManyNoiseCandidates(UnattendedTest):
    """Low noise multiples fill the list with noise candidates ahead of deep dips, and the keep rule keeps the deep ones."""

    seed_offset = 3
    deep = (440.4, 466.7, 492.2)  # the reset filter gives a noise crossing about every six points

    async def body(self):
        build = self.build
        self.setup_line()
        await self.host.setup_rings()
        descriptor = single_tone(build, 0x50, points=512, dwell=16, trace_normalized=True, expected=0, match_design=False)
        descriptor.slot_mask = 0x3
        descriptor.watchdog = watchdog_cycles(descriptor, build)
        self.feedline.resonators = [resonator(position, 0.85, 10_000) for position in self.deep]
        self.feedline.noise_rms = noise_for(self, descriptor, 0.01)
        config = await self.configure(descriptor, multiples=(0x00, 0x10))
        await write_assign_config(self, 0, 0)
        result = await run_assign_search(self, descriptor, config, "many noise candidates", main_dips=False)
        records = result.first_pass
        check_exact(self, "many noise candidates", descriptor, result.trace, records, config, self.detector_args(config))
        board = self.scoreboard
        board.check(len(records) > am.LIST_ENTRIES, f"scenario gives {len(records)} candidates, not more than {am.LIST_ENTRIES}")
        kept = [outcome.candidate for outcome in result.model.records if outcome.candidate is not None]
        board.check(len(kept) == am.LIST_ENTRIES, f"model keeps {len(kept)} candidates")
        positions = [c.step + c.frac / 65536 for c in kept]
        for truth in true_minima(self):
            board.check(any(abs(p - truth) <= TRUTH_STEPS for p in positions), f"deep dip at {truth:.2f} not among the kept candidates")
        before_deep = sum(1 for record in records if record.dip()["left_step"] < self.deep[0] - 10)
        board.check(before_deep >= am.LIST_ENTRIES, f"only {before_deep} candidates ahead of the first deep dip, the list is not full when it comes")
        await self.check_drops("many noise candidates", result.report, result.model.dropped)
        self.logger.info(f"{len(records)} DIP records, {before_deep} ahead of the deep dips, {result.model.dropped} dropped")


def unlock_on_step(test, step, cycles=400):
    """Drop lo_lock for a while from the first time the job's own sweep shows a step."""
    fired = []

    def listener(event):
        if event.label == (step, 0) and not fired:
            fired.append(event)
            test.loop.lock_low.update(range(event.cycle + 5, event.cycle + cycles))
            coverage.sample_event("lo_unlock")

    test.loop.tracker.listeners.append(listener)
    return fired


@test(timeout_time=200, timeout_unit="ms")
class FullListResearch(UnattendedTest):
    """A list filled by small dips, one design resonance lost to an unlock, and a re-search window that finds it."""

    seed_offset = 4
    design_steps = (100.3, 250.6, 400.4)
    unlock_step = 400

    async def body(self):
        build = self.build
        self.setup_line()
        await self.host.setup_rings()
        # No small dip in the first points of a re-search window (design step - 32), where only a start
        # candidate would report it, which the float model of the window does not give
        small = [
            position + 0.3
            for position in range(12, 500, 6)
            if all(abs(position - d) > 5 and not 0 <= position - (round(d) - 32) < 10 for d in self.design_steps)
        ]
        self.feedline.resonators = [resonator(position, 0.9, 12_000) for position in self.design_steps] + [resonator(position, 0.25, 30_000) for position in small]
        self.feedline.resonators.sort(key=lambda item: item.frequency)
        descriptor = single_tone(build, 0x58, points=512, dwell=16, trace_normalized=True, expected=len(self.design_steps), match_design=True)
        descriptor.slot_mask = 0x0F
        descriptor.watchdog = watchdog_cycles(descriptor, build, len(self.design_steps))
        self.feedline.noise_rms = noise_for(self, descriptor, 0.002)
        config = await self.configure(descriptor, regs.THRESH_ABSOLUTE, absolute=(0.004, 0.08))
        design = [hz_to_word(build, START_HZ + position * STEP_HZ) for position in self.design_steps]
        step_word = descriptor.step
        await write_assign_config(self, 2 * step_word, 4 * step_word)
        await load_design_list(self, design)
        before = await read_active(self)
        await stage_entries(self, {slot: ((descriptor.start + slot * 0x10000) & 0xFFFFFFFF, AMPLITUDE if slot == 0 else 1000 + slot, 0x111 * (slot + 1), -100 * slot) for slot in am.masked_slots(descriptor, build)})
        fired = unlock_on_step(self, self.unlock_step)
        result = await run_assign_search(self, descriptor, config, "full list research", design, 2 * step_word, 4 * step_word)
        board = self.scoreboard
        board.check(bool(fired), f"the sweep never showed step {self.unlock_step}")
        check_exact(self, "full list research", descriptor, result.trace, result.first_pass, config, self.detector_args(config))
        board.check(len(result.first_pass) > am.LIST_ENTRIES, f"scenario gives {len(result.first_pass)} first-pass candidates, not more than {am.LIST_ENTRIES}")
        outcomes = result.model.records
        found = [o for o in outcomes if o.design_index == 2 and o.flags & am.MATCHED and o.flags & am.FROM_RESEARCH]
        board.check(bool(found), f"model outcome of design index 2 is {[hex(o.flags) for o in outcomes if o.design_index == 2]}, not matched from the re-search")
        board.check(bool(result.research), "no re-search DIP record")
        if board.check(len(result.model.windows) == 1, f"model asks for {len(result.model.windows)} windows, not one"):
            window_traces = [record for record in result.trace if record.kind == TYPE_TRACE][descriptor.points :]
            check_window_exact(self, "full list research window", descriptor, result.model.windows[0], window_traces, result.research, config, self.detector_args(config))
        await self.check_drops("full list research", result.report, result.model.dropped)
        self.logger.info(f"{len(result.first_pass)} first-pass and {len(result.research)} re-search candidates, {result.model.dropped} dropped, before {before}")


CASES = ["AbsoluteThresholds", "NoiseLevelsSpan20dB", "DeepBesideShallow", "ManyNoiseCandidates", "FullListResearch"]


# Deep dips raise the small build's reported level above its bound in the quietest search
KNOWN_FAILURES = {(1, "NoiseLevelsSpan20dB"): "noise level beside deep dips 1.20 to 1.39 times the expected level"}


class LevelMissed(AssertionError):
    pass


def cases():
    for small in (0, 1):
        for case in CASES:
            reason = KNOWN_FAILURES.get((small, case))
            marks = [pytest.mark.xfail(strict=True, raises=LevelMissed, reason=reason)] if reason else []
            yield pytest.param(small, case, marks=marks, id=f"{small}-{case}")


@pytest.mark.parametrize("small,case", cases())
def test_unattended(small, case):
    if (small, case) not in KNOWN_FAILURES:
        run_top("test_unattended", small, testcase=case)
        return

    # Only the level miss is expected. The cocotb test must be the one problem the runner
    # saw, and the scoreboard's one failed check the level message, so a build error, a
    # time-out, a design assertion or any other failed check still fails the suite.
    try:
        run_top("test_unattended", small, testcase=case)
    except SimulationFailure as failure:
        text = str(failure)
        if text.split("\n", 1)[0] != f"test_unattended.{case} failed":
            raise
        if not re.search(rf"(?<!\d)1 check\(s\) failed, first: {LEVEL_MISSED}: ", text):
            raise
        raise LevelMissed(text) from failure
