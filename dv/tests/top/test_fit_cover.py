import pytest
from pyuvm import test

from env.env import LurioTest
from env.fit import KIND_FIRST, KIND_WIDE, RESIDUAL_LIMIT_RESET, fit_descriptor, run_fit_job, write_fit_config
from env.research import stage_entries
from env.tracking import write_track_config
from env.windows import log_window_starts
from model import track as tm
from model.circle_fit import AMBIGUOUS, DEGENERATE, NO_LO, QI_NOT_POSITIVE, RESIDUAL_HIGH, status_text
from model.feedline import Resonator
from tests.top.search_common import AMPLITUDE, START_HZ, STEP_HZ, hz_to_word, prepare, quiet_feedline
from tests.top.top_runner import run_top

MASK32 = 0xFFFFFFFF
BAND_HZ = 35e6  # tone spacing between masked slots
NEVER_RETUNE = (MASK32, MASK32)  # every slot with a reliable candidate holds


class FitCoverTest(LurioTest):
    """One fit job over staged tones, each slot with the resonators its scenario needs.

    A resonator is (offset from the slot's tone in steps, linewidth in steps, Ql / |Qc|, phi).
    """

    tag = 0x70
    points = 64
    noise = 1.0
    scenes = {}  # slot: resonators near its tone
    outcomes = {}  # slot: tracking outcome the scene is built for
    kinds = {}  # slot: kind of the window its FIT record describes
    statuses = {}  # slot: status bits the scene is built for
    residual_limit = RESIDUAL_LIMIT_RESET

    def lo_freq(self):
        return self.feedline.lo_register()

    def resonator(self, centre_hz, offset, linewidth, ratio, mismatch):
        frequency = centre_hz + offset * STEP_HZ
        loaded_q = self.feedline.rf_frequency(frequency) / (linewidth * STEP_HZ)
        return Resonator(frequency=frequency, loaded_q=loaded_q, coupling_q=loaded_q / ratio, mismatch=mismatch)

    async def body(self):
        build = self.build
        board = self.scoreboard
        name = type(self).__name__
        slots = sorted(self.scenes)
        mask = sum(1 << slot for slot in slots)
        quiet_feedline(self, self.noise)
        await self.host.setup_rings()
        descriptor = fit_descriptor(build, self.tag, mask, hz_to_word(build, STEP_HZ), self.points)
        config = await prepare(self, descriptor)
        await write_track_config(self, *NEVER_RETUNE)

        # TONES AND RESONATORS
        entries = {}
        resonators = []
        for index, slot in enumerate(slots):
            centre = START_HZ + index * BAND_HZ
            entries[slot] = (hz_to_word(build, centre), AMPLITUDE, (0x1357 * (slot + 1)) & 0xFFFF, 1000 + slot)
            resonators += [self.resonator(centre, *scene) for scene in self.scenes[slot]]
        self.feedline.resonators = resonators
        await stage_entries(self, entries)
        log_window_starts(self)

        # FIT JOB
        lo_freq = self.lo_freq()
        await write_fit_config(self, lo_freq, self.residual_limit)
        job = await run_fit_job(self, descriptor, config, NEVER_RETUNE, name, lo_freq, self.residual_limit)

        # SCENE
        outcomes = {slot: info & 3 for slot, info, _ in job.run.result.records}
        board.check(outcomes == self.outcomes, f"{name}: model outcomes {outcomes}, the scene is built for {self.outcomes}")
        for slot in slots:
            entry = job.fits.get(slot)
            if not board.check(entry is not None, f"{name}: no checked FIT record of slot {slot}"):
                continue
            seen, expected, fitted = entry
            board.check(seen.window == self.kinds[slot], f"{name}: slot {slot} FIT record of window kind {seen.window}, the scene wants {self.kinds[slot]}")
            wanted = self.statuses[slot]
            board.check(seen.status & wanted == wanted, f"{name}: slot {slot} status {seen.status:#04x} ({status_text(seen.status)}), the scene wants {wanted:#04x} ({status_text(wanted)}) set")


@test(timeout_time=60, timeout_unit="ms")
class FitOvercoupledAndDoubleDip(FitCoverTest):
    """Slot 0 sees a resonator with Ql / |Qc| of 1.3, so 1 - d cos(phi) is negative, and
    slot 1 two resonances 12 steps apart, whose loops cross every level twice."""

    tag = 0x71
    scenes = {0: [(0.3, 8.5, 1.3, 0.1)], 1: [(-6.0, 6.0, 0.6, 0.1), (6.0, 6.0, 0.6, -0.1)]}
    outcomes = {0: tm.HOLD, 1: tm.HOLD}
    kinds = {0: KIND_FIRST, 1: KIND_FIRST}
    statuses = {0: QI_NOT_POSITIVE, 1: AMBIGUOUS}


@test(timeout_time=60, timeout_unit="ms")
class FitNoLoZeroLimit(FitCoverTest):
    """A clean resonator fitted with LO_FREQ zero and a residual limit of zero."""

    tag = 0x72
    scenes = {0: [(0.3, 8.5, 0.6, 0.2)]}
    outcomes = {0: tm.HOLD}
    kinds = {0: KIND_FIRST}
    statuses = {0: NO_LO | RESIDUAL_HIGH}
    residual_limit = 0

    def lo_freq(self):
        return 0


@test(timeout_time=60, timeout_unit="ms")
class FitDegenerate(FitCoverTest):
    """A feedline with no resonator: the slot is lost and its wide re-search is a point cloud."""

    tag = 0x73
    scenes = {0: []}
    outcomes = {0: tm.LOST}
    kinds = {0: KIND_WIDE}
    statuses = {0: DEGENERATE}


CASES = ["FitOvercoupledAndDoubleDip", "FitNoLoZeroLimit", "FitDegenerate"]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_fit_cover(small, case):
    run_top("test_fit_cover", small, testcase=case)
