import numpy as np
import pytest
from pyuvm import test

from env.env import LurioTest
from env.scenario import default_config, match_dips, run_search, set_sweep_amplitude, write_config
from model import registers as regs
from model.feedline import Resonator
from tests.top.top_runner import run_top

from tests.top.search_common import AMPLITUDE, REFERENCE_BASE, single_tone


def two_resonators(start_hz, step_hz):
    return [
        Resonator(frequency=start_hz + 70.4 * step_hz, loaded_q=10_000, coupling_q=16_000, mismatch=0.1),
        Resonator(frequency=start_hz + 181.7 * step_hz, loaded_q=20_000, coupling_q=40_000, mismatch=-0.2),
    ]


def report_dips(test, descriptor, result, resonators, step_hz, start_hz):
    board = test.scoreboard
    matched, missed, extra = match_dips(descriptor, result, 0.1)
    board.check(not missed and not extra, f"{result.name}: dips off the model by more than 0.1 step: missed {missed}, extra {extra}, matched {matched}")
    truth = [(frequency - start_hz) / step_hz for frequency in test.feedline.dip_frequencies()]
    for position in truth:
        board.check(any(abs(model.position - position) < 2 for model in result.model_dips.get(0, [])), f"{result.name}: model finds no dip near step {position:.1f}")
    test.logger.info(f"{result.name}: model dips {[round(d.position, 3) for d in result.model_dips.get(0, [])]}, reported {[round(a, 3) for _, a in matched]}")


class SearchTest(LurioTest):
    divide = False

    async def body(self):
        board = self.scoreboard
        build = self.build
        start_hz, step_hz = 12e6, 75e3
        self.feedline.gain = 0.5 * np.exp(0.3j)
        self.feedline.cable_delay = 20e-9
        self.feedline.noise_rms = 1.5
        resonators = two_resonators(start_hz, step_hz)
        await self.host.setup_rings()
        await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_SWEEP_DONE | regs.IRQ_SWEEP_ABNORMAL)

        references = {}
        if self.divide:
            # THROUGH MEASUREMENT FOR THE REFERENCE
            through = single_tone(build, 1, points=256, dwell=32, start_hz=start_hz, step_hz=step_hz)
            await set_sweep_amplitude(self, through, AMPLITUDE)
            config = default_config(self, through, AMPLITUDE, divide=False)
            await write_config(self, config)
            self.feedline.resonators = []
            first = await run_search(self, through, config, "through")
            for step, row in first.rows.items():
                for position, point in enumerate(row):
                    self.memory.write_word(REFERENCE_BASE + 8 * (step * len(row) + position), point.word() & ~0xFF)
                    references[(step, position)] = point.value
            await self.apb.write(regs.IRQ_STATUS, 0x1F)

        descriptor = single_tone(build, 2, points=256, dwell=32, divide=self.divide, trace_normalized=self.divide, start_hz=start_hz, step_hz=step_hz)
        descriptor.reference_base = REFERENCE_BASE
        await set_sweep_amplitude(self, descriptor, AMPLITUDE)
        config = default_config(self, descriptor, AMPLITUDE, divide=self.divide)
        await write_config(self, config)
        self.feedline.resonators = resonators
        result = await run_search(self, descriptor, config, "divided search" if self.divide else "raw search", references)
        report_dips(self, descriptor, result, resonators, step_hz, start_hz)

        # DONE INTERRUPT
        status = await self.apb.read(regs.IRQ_STATUS)
        board.check(status & regs.IRQ_SWEEP_DONE and not status & regs.IRQ_SWEEP_ABNORMAL, f"IRQ_STATUS {status:#x} after a clean search")
        board.check(int(self.dut.irq.value) == 1, "irq low with the done cause enabled")
        await self.apb.write(regs.IRQ_STATUS, regs.IRQ_SWEEP_DONE)
        await self.host.wait_cycles(3)
        after = await self.apb.read(regs.IRQ_STATUS)
        board.check(int(self.dut.irq.value) == 0, f"irq still high after the done cause was cleared (IRQ_STATUS {after:#x})")
        run = await self.apb.read(regs.SWEEP_RUN)
        board.check(((run >> 16) & 0xFF) == descriptor.tag and ((run >> 24) & 0xF) == 0, f"SWEEP_RUN {run:#x} after the search")


@test(timeout_time=40, timeout_unit="ms")
class SingleToneRawSearch(SearchTest):
    divide = False


@test(timeout_time=60, timeout_unit="ms")
class SingleToneDividedSearch(SearchTest):
    divide = True


@pytest.mark.parametrize("case", ["SingleToneRawSearch", "SingleToneDividedSearch"])
@pytest.mark.parametrize("small", [0, 1])
def test_search(small, case):
    run_top("test_search", small, testcase=case)
