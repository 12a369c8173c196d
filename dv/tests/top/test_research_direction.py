import pytest
from pyuvm import test

from env import coverage
from env.env import LurioTest
from env.research import check_assign_search, check_tone_table, load_design_list, read_active, stage_entries, start_assign_search, watchdog_cycles, write_assign_config
from env.scenario import drain_until_idle
from env.sweep_check import D_TONE
from model import assign as am
from model.feedline import Resonator
from model.nco import PHASE_MASK, to_signed
from tests.top.search_common import AMPLITUDE, prepare, quiet_feedline, single_tone
from tests.top.top_runner import run_top

STEP_SIZE = 5 << 20
POINTS = 128
DESIGN_STEPS = (20.3, 20.55, 45.4, 70.2, 110.4)  # along the sweep, from its start
ABSENT_STEP = 70.2
HIDDEN_STEP = 110.4  # its beats are missing in the job's own sweep
HIDDEN_GAPS = range(104, 118)
WINDOW_FIRST = {70.2: 38, 110.4: 64}  # g0 = min(max(g* - 32, 0), G - 64)
LINEWIDTH_STEPS = 4.0
TOLERANCE_STEPS = 2
SPACING_STEPS = 4


def other_entries(test, descriptor):
    """Distinct entries for the masked slots, the swept slot at the sweep amplitude."""
    entries = {}
    for index, slot in enumerate(am.masked_slots(descriptor, test.build)):
        amplitude = AMPLITUDE if index == 0 else 1000 + 111 * slot
        entries[slot] = ((descriptor.start + slot * 0x10000) & PHASE_MASK, amplitude, (0x1234 * (slot + 1)) & 0xFFFF, -5000 + 77 * slot)
    return entries


def drop_beats(test, descriptor, steps):
    """Two missing ADC beats in every step of the job's own sweep named in steps, remeasures included."""
    middle = descriptor.settle_cycles(test.build) - D_TONE + 1

    def listener(event):
        # Window steps carry WindowStep labels, so the windows keep every beat
        if isinstance(event.label, tuple) and event.label[0] in steps:
            test.loop.gaps.update(range(event.cycle + middle, event.cycle + middle + 2))
            coverage.sample_event("adc_gap")

    test.loop.tracker.listeners.append(listener)


class DirectionTest(LurioTest):
    """A design list over a sweep of 128 points, one resonance absent and one hidden by missing beats.

    The hidden one must be found by its re-search window, which sits about it along the sweep
    whatever the step's sign and wherever the words cross 2^31.
    """

    tag = 0x60
    start = 0x38000000
    step = STEP_SIZE

    def word_at(self, steps):
        return (self.start + int(round(steps * to_signed(self.step, 32)))) & PHASE_MASK

    async def body(self):
        board = self.scoreboard
        build = self.build
        name = type(self).__name__
        quiet_feedline(self)
        await self.host.setup_rings()

        # SCENARIO
        descriptor = single_tone(build, self.tag, points=POINTS, dwell=16, expected=len(DESIGN_STEPS), match_design=True)
        descriptor.start = self.start
        descriptor.step = self.step & PHASE_MASK
        descriptor.slot_mask = 0x0F
        descriptor.watchdog = watchdog_cycles(descriptor, build, 2)
        step_hz = STEP_SIZE / 2**32 * build.sample_rate
        loaded_q = self.feedline.lo_frequency / (LINEWIDTH_STEPS * step_hz)
        self.feedline.resonators = sorted(
            (Resonator(frequency=self.feedline.word_to_hz(self.word_at(steps)), loaded_q=loaded_q, coupling_q=loaded_q / 0.6, mismatch=0.1) for steps in DESIGN_STEPS if steps != ABSENT_STEP),
            key=lambda item: item.frequency,
        )
        design = sorted((self.word_at(steps) for steps in DESIGN_STEPS), key=lambda word: to_signed(word, 32))
        index_of = {steps: design.index(self.word_at(steps)) for steps in DESIGN_STEPS}
        tolerance = TOLERANCE_STEPS * STEP_SIZE
        spacing = SPACING_STEPS * STEP_SIZE
        config = await prepare(self, descriptor)
        await write_assign_config(self, tolerance, spacing)
        await load_design_list(self, design)
        await stage_entries(self, other_entries(self, descriptor))
        drop_beats(self, descriptor, HIDDEN_GAPS)

        # SEARCH
        before, first_event = await start_assign_search(self, descriptor, design)
        limit = (POINTS + 64 * 4 * len(design)) * descriptor.step_cycles(build) * 8 + 60_000
        trace, report = await drain_until_idle(self, limit)
        events = self.loop.tracker.events[first_event:]
        result = check_assign_search(self, descriptor, config, name, before, events, trace, report, design, tolerance, spacing)
        result.after = await read_active(self)
        check_tone_table(board, result.before, result.after, result.model.commits, name)

        # WINDOWS AND OUTCOMES
        windows = {window.design_index: window.first_pos * POINTS + window.first_step for window in result.model.windows}
        wanted = {index_of[steps]: first for steps, first in WINDOW_FIRST.items()}
        board.check(windows == wanted, f"{name}: model windows from grid points {windows}, expected {wanted}")
        played = [round(to_signed((run.key.start - descriptor.start) & PHASE_MASK, 32) / to_signed(descriptor.step, 32)) for run in result.runs]
        self.logger.info(f"{name}: windows played from words {[hex(run.key.start) for run in result.runs]}, grid points {played}")
        flags = {record.design_index: record.flags for record in result.model.records if record.design_index is not None}
        # A design index past the masked slots has no slot, so only the match from the re-search is asked for
        found = am.MATCHED | am.RESEARCHED | am.FROM_RESEARCH
        hidden = flags.get(index_of[HIDDEN_STEP], 0)
        board.check(hidden & found == found, f"{name}: outcome of the hidden resonance (design index {index_of[HIDDEN_STEP]}) is {hidden:#x}, not found by its re-search")
        absent = flags.get(index_of[ABSENT_STEP], 0)
        board.check(absent & (am.MISSING | am.RESEARCHED) == am.MISSING | am.RESEARCHED, f"{name}: outcome of the absent resonance (design index {index_of[ABSENT_STEP]}) is {absent:#x}")


@test(timeout_time=80, timeout_unit="ms")
class DownwardStep(DirectionTest):
    """Every word below 2^31, stepping down."""

    tag = 0x61
    start = 0x38000000
    step = -STEP_SIZE


@test(timeout_time=80, timeout_unit="ms")
class UpwardAcross2To31(DirectionTest):
    """Upward from 30.5 steps below 2^31, so the words from step 31 on are negative."""

    tag = 0x62
    start = 0x80000000 - 61 * STEP_SIZE // 2
    step = STEP_SIZE


@test(timeout_time=80, timeout_unit="ms")
class UpwardStep(DirectionTest):
    """The same search stepping up below 2^31."""

    tag = 0x63
    start = 0x38000000 - (POINTS - 1) * STEP_SIZE
    step = STEP_SIZE


CASES = ["DownwardStep", "UpwardAcross2To31", "UpwardStep"]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_research_direction(small, case):
    run_top("test_research_direction", small, testcase=case)
