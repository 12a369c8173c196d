import math

import numpy as np
import pytest
from pyuvm import test

from env.env import LurioTest
from env.scenario import match_dips, run_search
from model.feedline import Resonator, random_resonators
from tests.top.search_common import REFERENCE_BASE, prepare, quiet_feedline, single_tone, through_reference
from tests.top.top_runner import run_top

# Specification targets, never adjusted from results
DIP_ACCURACY_STEPS = 0.1
DIP_ACCURACY_SHARE = 0.95
DETECTION_SHARE = 0.98
FALSE_SHARE = 0.01
NORMALIZATION_DB = 0.05
NORMALIZATION_DEG = 0.2
DYNAMIC_RANGE_DB = 60

START_HZ = 10e6
STEP_HZ = 40e3
POINTS = 512
SWEEPS = 12


def target_line(logger, test_name, what, value, target, met):
    logger.info(f"TARGET {test_name}: {what} {value} (target {target}) {'met' if met else 'MISSED'}")


class DipTargets(LurioTest):
    """Dip accuracy and detection over seeded notch resonators (long)."""

    sweeps = range(SWEEPS)

    async def body(self):
        board = self.scoreboard
        generator = np.random.default_rng(self.seed)
        await self.host.setup_rings(trace_size=0x10000)
        accurate = total_model = found = truth_total = false = reported_total = 0
        for sweep in range(SWEEPS):
            self.feedline.gain = 0.5 * np.exp(1j * generator.uniform(-3, 3))
            self.feedline.cable_delay = generator.uniform(0, 30e-9)
            self.feedline.noise_rms = 2.0
            resonators = random_resonators(
                generator, 4, START_HZ + 20 * STEP_HZ, START_HZ + (POINTS - 20) * STEP_HZ, 60 * STEP_HZ, q_range=(5_000, 50_000), depth_db=(6.0, 20.0)
            )
            if sweep not in self.sweeps:
                continue  # cases drawn all the same, so each sweep keeps its seeded resonators
            self.feedline.resonators = resonators
            descriptor = single_tone(self.build, 0x40 + sweep, points=POINTS, dwell=16, start_hz=START_HZ, step_hz=STEP_HZ, trace=False)
            config = await prepare(self, descriptor)
            result = await run_search(self, descriptor, config, f"dip sweep {sweep}")
            matched, missed, extra = match_dips(descriptor, result, DIP_ACCURACY_STEPS)
            accurate += len(matched)
            total_model += len(matched) + len(missed)

            # detection against the seeded resonators
            reported = [(dip["left_step"] + dip["fraction"]) for dip in result.dut_dips]
            reported_total += len(reported)
            truth = [(frequency - START_HZ) / STEP_HZ for frequency in self.feedline.dip_frequencies()]
            truth_total += len(truth)
            found += sum(any(abs(value - position) <= 2 for value in reported) for position in truth)
            false += sum(not any(abs(value - position) <= 2 for position in truth) for value in reported)

        accuracy = accurate / total_model if total_model else 0.0
        detection = found / truth_total if truth_total else 0.0
        false_share = false / reported_total if reported_total else 0.0
        name = type(self).__name__
        target_line(self.logger, name, "dip accuracy", f"{accuracy:.3f} of {total_model} within {DIP_ACCURACY_STEPS} step", f">= {DIP_ACCURACY_SHARE}", accuracy >= DIP_ACCURACY_SHARE)
        target_line(self.logger, name, "detection", f"{detection:.3f} of {truth_total}", f">= {DETECTION_SHARE}", detection >= DETECTION_SHARE)
        target_line(self.logger, name, "false detections", f"{false_share:.3f} of {reported_total}", f"<= {FALSE_SHARE}", false_share <= FALSE_SHARE)
        board.check(total_model > 0 and accuracy >= DIP_ACCURACY_SHARE, f"dip accuracy {accuracy:.3f} below {DIP_ACCURACY_SHARE}")
        board.check(detection >= DETECTION_SHARE, f"detection {detection:.3f} below {DETECTION_SHARE}")
        board.check(false_share <= FALSE_SHARE, f"false detections {false_share:.3f} above {FALSE_SHARE}")


# Each sweep meets the figures on its own resonators, which implies them over
# all sweeps. One sweep a run keeps the large build near two minutes.
@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep1(DipTargets):
    sweeps = range(0, 1)


@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep2(DipTargets):
    sweeps = range(1, 2)


@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep3(DipTargets):
    sweeps = range(2, 3)


@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep4(DipTargets):
    sweeps = range(3, 4)


@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep5(DipTargets):
    sweeps = range(4, 5)


@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep6(DipTargets):
    sweeps = range(5, 6)


@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep7(DipTargets):
    sweeps = range(6, 7)


@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep8(DipTargets):
    sweeps = range(7, 8)


@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep9(DipTargets):
    sweeps = range(8, 9)


@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep10(DipTargets):
    sweeps = range(9, 10)


@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep11(DipTargets):
    sweeps = range(10, 11)


@test(timeout_time=50, timeout_unit="ms")
class DipTargetsSweep12(DipTargets):
    sweeps = range(11, 12)


@test(timeout_time=200, timeout_unit="ms")
class NormalizationTarget(LurioTest):
    """Normalized points against double precision over 60 dB: a 20 dB notch at three feedline levels."""

    async def body(self):
        board = self.scoreboard
        await self.host.setup_rings(trace_size=0x10000)
        worst_db = worst_deg = 0.0
        count = 0
        levels_db = (0, -20, -40)
        self.feedline.gain = 0.9
        self.feedline.cable_delay = 15e-9
        self.feedline.noise_rms = 0.5
        descriptor = single_tone(self.build, 0x60, points=128, dwell=64, start_hz=START_HZ, step_hz=STEP_HZ, divide=True, trace_normalized=True, reference_base=REFERENCE_BASE)
        references = await through_reference(self, descriptor)
        ratio = 1 - 10 ** (-20 / 20)
        for level in levels_db:
            self.feedline.gain = 0.9 * 10 ** (level / 20)
            self.feedline.resonators = [Resonator(frequency=START_HZ + 64.3 * STEP_HZ, loaded_q=8_000, coupling_q=8_000 / ratio)]
            descriptor.tag = 0x61 - level
            config = await prepare(self, descriptor, divide=True)
            result = await run_search(self, descriptor, config, f"normalization at {level} dB", references)
            if result.norm_error:
                level_db, level_deg, level_count = result.norm_error
                worst_db = max(worst_db, level_db)
                worst_deg = max(worst_deg, level_deg)
                count += level_count
        span = -min(levels_db) + 20
        name = type(self).__name__
        met = count > 0 and worst_db <= NORMALIZATION_DB and worst_deg <= NORMALIZATION_DEG
        target_line(self.logger, name, "normalization error", f"{worst_db:.4f} dB, {worst_deg:.4f} deg over {count} points and {span} dB", f"<= {NORMALIZATION_DB} dB, {NORMALIZATION_DEG} deg over {DYNAMIC_RANGE_DB} dB", met)
        board.check(span >= DYNAMIC_RANGE_DB, f"normalization case covers {span} dB only")
        board.check(met, f"normalization error {worst_db:.4f} dB, {worst_deg:.4f} deg")


# MAXIMUM DWELL AND REPEATS AT FULL SCALE
@test(timeout_time=200, timeout_unit="ms")
class MaximumDwellFullScale(LurioTest):
    async def body(self):
        quiet_feedline(self, noise=0.0)
        self.feedline.gain = 0.999
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 17, points=2, dwell=4096, repeats_log2=4)
        config = await prepare(self, descriptor, amplitude=32767)
        await run_search(self, descriptor, config, "full-scale dwell", timeout_cycles=2_000_000)


# make coverage leaves out the repeated dip sweeps. The first sweep stays for the
# shape of these searches (512 points, no trace records).
STATISTICAL = [f"DipTargetsSweep{sweep}" for sweep in range(2, SWEEPS + 1)]
CASES = ["DipTargetsSweep1"] + [pytest.param(case, marks=pytest.mark.statistical) for case in STATISTICAL] + ["NormalizationTarget", "MaximumDwellFullScale"]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.long
@pytest.mark.parametrize("small", [0, 1])
def test_targets(small, case):
    run_top("test_targets", small, testcase=case)
