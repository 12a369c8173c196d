import pytest
from pyuvm import test

from env import coverage
from env.env import LurioTest
from env.research import load_design_list, run_assign_search, stage_entries, watchdog_cycles, write_assign_config
from env.scenario import run_search
from model import assign as am
from model.descriptor import Descriptor
from tests.top.search_common import AMPLITUDE, REFERENCE_BASE, START_HZ, STEP_HZ, comb, hz_to_word, prepare, quiet_feedline, resonator_at, single_tone
from tests.top.top_runner import run_top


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


def other_entries(test, descriptor, first_freq):
    """Distinct entries for the masked slots, the swept slot at the sweep amplitude."""
    entries = {}
    for index, slot in enumerate(am.masked_slots(descriptor, test.build)):
        amplitude = AMPLITUDE if index == 0 else 1000 + 111 * slot
        entries[slot] = ((first_freq + slot * 0x10000) & 0xFFFFFFFF, amplitude, (0x1234 * (slot + 1)) & 0xFFFF, -5000 + 77 * slot)
    return entries


class AssignTest(LurioTest):
    tag = 0x30
    resonators = ((50.3, 10_000), (120.6, 10_000), (180.4, 10_000))
    design_steps = (50.3, 120.6, 180.4)
    use_design = True
    expected = None  # resonator count without a design list
    slot_mask = 0x0F
    tolerance_steps = 2.0
    spacing_steps = 4.0
    unlock_step = None
    expect_flags = None  # outcome flags that must appear among the ASSIGN records

    async def body(self):
        build = self.build
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(position, loaded_q=q) for position, q in self.resonators]
        await self.host.setup_rings()
        design = [hz_to_word(build, START_HZ + position * STEP_HZ) for position in self.design_steps]
        expected = len(design) if self.use_design else self.expected
        descriptor = single_tone(build, self.tag, points=256, dwell=16, expected=expected, match_design=self.use_design)
        descriptor.slot_mask = self.slot_mask
        descriptor.watchdog = watchdog_cycles(descriptor, build, len(design))
        config = await prepare(self, descriptor)
        step_word = descriptor.step
        await write_assign_config(self, int(self.tolerance_steps * step_word), int(self.spacing_steps * step_word))
        if self.use_design:
            await load_design_list(self, design)
        await stage_entries(self, other_entries(self, descriptor, descriptor.start))
        if self.unlock_step is not None:
            unlock_on_step(self, self.unlock_step)
        result = await run_assign_search(self, descriptor, config, type(self).__name__, design, int(self.tolerance_steps * step_word), int(self.spacing_steps * step_word))
        self.check_outcome(result)

    def check_outcome(self, result):
        """The scenario really produced the case it is named after."""
        board = self.scoreboard
        flags = [record.flags for record in result.model.records]
        for wanted in self.expect_flags or ():
            board.check(any(flag & wanted == wanted for flag in flags), f"{type(self).__name__}: no ASSIGN outcome with flags {wanted:#x} in the model, scenario does not exercise its case ({[hex(f) for f in flags]})")


@test(timeout_time=60, timeout_unit="ms")
class AssignAllFound(AssignTest):
    expect_flags = (am.MATCHED | am.ASSIGNED,)

    def check_outcome(self, result):
        super().check_outcome(result)
        records = result.model.records
        self.scoreboard.check(len(records) == 3 and all(r.flags == am.MATCHED | am.ASSIGNED for r in records) and not result.model.windows, f"AssignAllFound: model outcome {[hex(r.flags) for r in records]}")


@test(timeout_time=80, timeout_unit="ms")
class AssignResearchFinds(AssignTest):
    tag = 0x31
    unlock_step = 124
    expect_flags = (am.MATCHED | am.ASSIGNED | am.RESEARCHED | am.FROM_RESEARCH,)


@test(timeout_time=80, timeout_unit="ms")
class AssignAbsentFlagged(AssignTest):
    tag = 0x32
    design_steps = (50.3, 120.6, 180.4, 235.0)
    expect_flags = (am.MISSING | am.RESEARCHED,)


@test(timeout_time=60, timeout_unit="ms")
class AssignExtraResonance(AssignTest):
    tag = 0x33
    design_steps = (50.3, 180.4)
    slot_mask = 0x03
    expect_flags = (am.EXTRA,)


@test(timeout_time=60, timeout_unit="ms")
class AssignMergedPair(AssignTest):
    tag = 0x34
    resonators = ((40.4, 10_000), (100.2, 10_000), (100.8, 10_000))
    design_steps = (40.4, 100.2, 100.8)
    expect_flags = (am.MATCHED | am.MERGED | am.ASSIGNED, am.MATCHED | am.MERGED)


@test(timeout_time=60, timeout_unit="ms")
class AssignSpacingViolation(AssignTest):
    tag = 0x35
    resonators = ((40.4, 20_000), (100.3, 20_000), (110.7, 20_000))
    design_steps = (40.4, 100.3, 110.7)
    spacing_steps = 14.0
    expect_flags = (am.MATCHED | am.SPACING,)


@test(timeout_time=60, timeout_unit="ms")
class AssignExpectedCount(AssignTest):
    """No design list: three resonances on two slots against an expected count of four."""

    tag = 0x37
    use_design = False
    expected = 4
    slot_mask = 0x03
    expect_flags = (am.MATCHED | am.ASSIGNED, am.MATCHED | am.NO_SLOT, am.MISSING)


@test(timeout_time=120, timeout_unit="ms")
class CombResearchAcrossBoundary(LurioTest):
    """A missing resonance near sub-band 1's lower edge gets a window that starts in sub-band 0."""

    divide = True

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        await self.host.setup_rings()
        descriptor = comb(build, 0x36, 3, points=64, dwell=16, divide=self.divide, trace_normalized=self.divide, expected=1, match_design=True)
        descriptor.reference_base = REFERENCE_BASE
        descriptor.watchdog = watchdog_cycles(descriptor, build, 1)
        start_hz = descriptor.start / 2**32 * build.sample_rate
        step_hz = descriptor.step / 2**32 * build.sample_rate
        position = descriptor.points + 2.3
        self.feedline.resonators = [resonator_at(position, loaded_q=5_000, start_hz=start_hz, step_hz=step_hz)]

        references = None
        if self.divide:
            references = await self.through_reference(descriptor)

        # SEARCH WITH THE FIRST SEGMENT UNLOCKED
        config = await prepare(self, descriptor, amplitude=5000, divide=self.divide)
        design = [(descriptor.start + int(round(position * descriptor.step))) & 0xFFFFFFFF]
        await write_assign_config(self, 2 * descriptor.step, descriptor.step)
        await load_design_list(self, design)
        await stage_entries(self, other_entries(self, descriptor, descriptor.start))
        await prepare(self, descriptor, amplitude=5000, divide=self.divide)
        unlock_on_step(self, 3)
        result = await run_assign_search(self, descriptor, config, "comb re-search", design, 2 * descriptor.step, descriptor.step, references, main_dips=False)
        windows = result.model.windows
        board.check(len(windows) == 1 and windows[0].first_pos == 0 and windows[0].first_step + windows[0].points > descriptor.points, f"comb re-search: model window {windows} does not cross into sub-band 1")
        flags = [record.flags for record in result.model.records]
        board.check(flags[:1] == [am.MATCHED | am.ASSIGNED | am.RESEARCHED | am.FROM_RESEARCH], f"comb re-search: model outcome {[hex(f) for f in flags]}")

    async def through_reference(self, descriptor):
        through = Descriptor(**{**descriptor.__dict__, "divide": False, "trace_normalized": False, "tag": 0x7F, "expected": 0, "match_design": False, "watchdog": 0})
        config = await prepare(self, through, amplitude=5000)
        saved = self.feedline.resonators
        self.feedline.resonators = []
        reference = await run_search(self, through, config, "through")
        self.feedline.resonators = saved
        references = {}
        for step, row in reference.rows.items():
            for slot_position, point in enumerate(row):
                self.memory.write_word(REFERENCE_BASE + 8 * (step * len(row) + slot_position), point.word() & ~0xFF)
                references[(step, slot_position)] = point.value
        return references


@test(timeout_time=120, timeout_unit="ms")
class CombResearchRaw(CombResearchAcrossBoundary):
    """The same window without division, raw points in the trace."""

    divide = False


CASES = [
    "AssignAllFound",
    "AssignResearchFinds",
    "AssignAbsentFlagged",
    "AssignExtraResonance",
    "AssignMergedPair",
    "AssignSpacingViolation",
    "AssignExpectedCount",
    "CombResearchAcrossBoundary",
    "CombResearchRaw",
]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_assign(small, case):
    run_top("test_assign", small, testcase=case)
