import pytest
from pyuvm import test

from env.env import LurioTest
from env.research import run_assign_search, stage_entries, watchdog_cycles, write_assign_config
from model import registers as regs
from model.nco import to_signed
from model.records import TYPE_DIP
from tests.top.search_common import comb, prepare, quiet_feedline, resonator_at
from tests.top.top_runner import run_top

SWEEP_AMPLITUDE = 1500  # every slot of the comb sounds at once, so the sum stays below full scale
COMB_POINTS = 64
COMB_DWELL = 32


@test(timeout_time=100, timeout_unit="ms")
class DipsBeforeSplit(LurioTest):
    """A comb search of 64 points over every slot, one resonance per sub-band from step 26.3 to 33.3.

    With 64 points and a 7-tap filter, a window that opens in a sub-band's own data at step
    29 to 31 is decided by a point of the stitch pass. Such a dip belongs to the stitch pass
    of the sub-band below, so every dip must still be reported exactly once.
    """

    tag = 0x58

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self, noise=0.0)
        await self.host.setup_rings()
        search = comb(build, self.tag, build.num_slots, points=COMB_POINTS, dwell=COMB_DWELL, expected=build.num_slots, match_design=False)
        search.watchdog = watchdog_cycles(search, build, 0)
        self.feedline.resonators = self.resonators(search)
        config = await prepare(self, search, amplitude=SWEEP_AMPLITUDE)
        await write_assign_config(self, 0, 4 * search.step)
        entries = {slot: ((search.start + 0x10000 * (slot + 1)) & 0xFFFFFFFF, SWEEP_AMPLITUDE, 0, 0) for slot in range(build.num_slots)}
        await stage_entries(self, entries)
        await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_SWEEP_DONE)
        result = await run_assign_search(self, search, config, "split search", min_spacing=4 * search.step)

        # one DIP record per sub-band
        dips = [record for record in result.first_pass if record.kind == TYPE_DIP]
        listed = [(record.header.aux, record.header.info, record.dip()["flags"]) for record in dips]
        self.logger.info(f"split search: DIP records (slot, step, flags) {listed}")
        board.check(len(dips) == build.num_slots, f"split search: {len(dips)} DIP records for {build.num_slots} resonances: {listed}")

    def positions(self):
        """Steps of the resonances, one per sub-band, spread over the split region."""
        count = self.build.num_slots
        return [26.3 + 7.0 * slot / (count - 1) for slot in range(count)]

    def resonators(self, search):
        build = self.build
        step_hz = search.step / 2**32 * build.sample_rate
        resonators = []
        for slot, position in enumerate(self.positions()):
            whole = int(position)
            start_hz = to_signed(search.word(slot, whole), 32) / 2**32 * build.sample_rate
            resonators.append(resonator_at(position - whole, loaded_q=10_000, start_hz=start_hz, step_hz=step_hz))
        return resonators


@pytest.mark.parametrize("small", [0, 1])
def test_comb_split(small):
    run_top("test_comb_split", small, testcase="DipsBeforeSplit")
