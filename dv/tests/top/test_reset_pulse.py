import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from pyuvm import test

from env.env import LurioTest
from env.plan import SearchPlan
from env.sweep_check import D_TONE
from model import registers as regs
from tests.top.search_common import prepare, quiet_feedline, resonator_at, single_tone
from tests.top.test_corners import clean_search_after
from tests.top.test_readout import FEEDBACK_LATENCY, MEM_ENVELOPE, MEM_WEIGHT, OWNER_LATENCY, LOOP_DELAY, ReadoutTest, readout_words
from tests.top.top_runner import run_top


class ResetPulse:
    """One-cycle resets at chosen points of the traffic, each followed by a check of every register."""

    def start_width_watch(self):
        self.low_runs = []  # edges in a row that sampled rst_n low, one entry per reset
        cocotb.start_soon(self.watch_reset_width())

    async def watch_reset_width(self):
        # The value read right after the edge is the one the edge sampled, because
        # the writes of this time step are applied later.
        dut = self.dut
        run = 0
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rst_n.value):
                if run:
                    self.low_runs.append(run)
                run = 0
            else:
                run += 1

    async def pulse_reset(self, name, condition=None, release=None):
        """rst_n low for exactly one clock edge, from a falling edge or right after a rising edge.

        condition, if given, must hold for the ports sampled by the reset edge, and
        release is called as rst_n rises.
        """
        dut = self.dut
        resets = len(self.low_runs)
        first = self.loop.cycle
        dut._log.info(f"{name}: one-cycle reset after cycle {first}")
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        if condition is not None:
            self.scoreboard.check(condition(), f"{name}: the ports sampled with the reset do not show the reset point")
        dut.rst_n.value = 1
        if release is not None:
            release()
        self.apb.restart()
        self.memory.set_backpressure(0.0)
        await ClockCycles(self.dut.clk, 2)
        widths = self.low_runs[resets:]
        self.scoreboard.check(widths == [1], f"{name}: rst_n sampled low on {widths} edges in a row, expected exactly one")

        # The loop takes the first cycle after a one-cycle reset as out of reset,
        # and the DAC port still shows a sample from before the reset in that
        # cycle (DacAfterResetPulse checks it). The DAC model starts again after it.
        tracker = self.loop.tracker
        tracker.reset()
        tracker.mismatches[:] = [entry for entry in tracker.mismatches if not first <= entry[0] <= self.loop.cycle]

    async def reset_when(self, condition, limit, name):
        """Assert rst_n for one cycle in the first cycle whose ports meet condition.

        The AXI valids fall with rst_n, so the condition is read before it.
        """
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if condition():
                await self.pulse_reset(name)
                return True
        self.scoreboard.fail(f"{name}: the reset point was not reached in {limit} cycles")
        return False

    async def check_reset_values(self, name):
        board = self.scoreboard
        for reg in regs.register_map(self.build):
            expected = reg.reset if reg.access in ("RO", "RW") else 0
            value = await self.apb.read(reg.offset)
            board.check(value == expected, f"{name}: {reg.name} reads {value:#x} after a one-cycle reset, expected {expected:#x}")


def port(dut, name):
    return int(getattr(dut, name).value)


# TONE TABLE
@test(timeout_time=30, timeout_unit="ms")
class ToneTableThenReset(LurioTest, ResetPulse):
    """Host commits active in several slots, then a one-cycle reset that lands in an APB setup phase."""

    async def write_entries(self, entries):
        for slot, entry in entries.items():
            for index, word in enumerate(entry):
                await self.apb.write(regs.TONE_STAGE + 0x10 * slot + 4 * index, word)
        await self.apb.write(regs.TONE_COMMIT, sum(1 << slot for slot in entries))
        for _ in range(16):
            if await self.apb.read(regs.TONE_PENDING) == 0:
                break
        board = self.scoreboard
        for slot, entry in entries.items():
            active = [await self.apb.read(regs.TONE_ACTIVE + 0x10 * slot + 4 * index) for index in range(4)]
            board.check(active == list(entry), f"slot {slot}: active entry {[hex(word) for word in active]}, expected {[hex(word) for word in entry]}")

    async def body(self):
        dut = self.dut
        self.start_width_watch()
        slots = self.build.num_slots
        entries = {
            slot: (0x01234567 + 0x01000000 * slot, 0x4000 + slot, 0x1000 * (slot + 1) & 0xFFFF, 0x80000000 | slot)
            for slot in (0, 1, slots // 2, slots - 1)
        }
        await self.write_entries(entries)

        # The reset edge also samples the setup phase of a write, which the host
        # drops with the reset
        await self.apb.write(regs.IRQ_ENABLE, 0x3)
        await self.apb.quiet()
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = 1
        dut.paddr.value = regs.IRQ_ENABLE
        dut.pwdata.value = 0x1F
        dut.pstrb.value = 0xF
        await self.pulse_reset("reset in an APB setup phase", lambda: port(dut, "psel") and not port(dut, "penable"), self.drop_request)
        await self.check_reset_values("reset in an APB setup phase")

        await self.write_entries({1: (0x0A0B0C0D, 0x1234, 0x5678, 0x7FFFFFFF)})
        await self.host.setup_rings()
        await clean_search_after(self, "search after a one-cycle reset", 9)

    def drop_request(self):
        self.dut.psel.value = 0
        self.dut.pwrite.value = 0


# SEARCH TRAFFIC
@test(timeout_time=60, timeout_unit="ms")
class ResetsInSearch(LurioTest, ResetPulse):
    """One-cycle resets near the dispatch of a search, in its sweep and in its ring writes."""

    async def start_search(self, tag, backpressure=0.0):
        quiet_feedline(self)
        self.feedline.resonators = [resonator_at(30.3)]
        await self.host.setup_rings()
        descriptor = single_tone(self.build, tag, points=64)
        await prepare(self, descriptor)
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        self.memory.set_backpressure(backpressure)
        await self.host.push(descriptor)
        return descriptor

    async def body(self):
        dut = self.dut
        self.start_width_watch()

        # DISPATCH
        for offset in range(5):
            name = f"reset {offset} cycles after the push"
            await self.start_search(0x20 + offset)
            if offset:
                await ClockCycles(dut.clk, offset)
            await self.pulse_reset(name)
            await self.check_reset_values(name)

        # SWEEP
        descriptor = await self.start_search(0x30)
        await ClockCycles(dut.clk, 20 * descriptor.step_cycles(self.build))
        await self.pulse_reset("reset in the sweep")
        await self.check_reset_values("reset in the sweep")

        # RING WRITES
        await self.start_search(0x31, backpressure=0.5)
        await self.reset_when(lambda: port(dut, "m_axi_wvalid") and not port(dut, "m_axi_wready") and not port(dut, "m_axi_wlast"),
                              100_000, "reset while a write beat waits")
        await self.check_reset_values("reset while a write beat waits")

        await self.start_search(0x32, backpressure=0.5)
        await self.reset_when(lambda: port(dut, "m_axi_awvalid") and not port(dut, "m_axi_awready"), 100_000, "reset while a write burst waits")
        await self.check_reset_values("reset while a write burst waits")

        await self.host.setup_rings()
        await clean_search_after(self, "search after one-cycle resets", 0x33)


# DAC PORT AFTER A ONE-CYCLE RESET
@test(timeout_time=30, timeout_unit="ms")
class DacAfterResetPulse(LurioTest, ResetPulse):
    """dac_valid low and the DAC samples zero for the first D_TONE cycles after a one-cycle reset in a sweep."""

    async def body(self):
        board = self.scoreboard
        dut = self.dut
        self.start_width_watch()
        quiet_feedline(self)
        await self.host.setup_rings()
        descriptor = single_tone(self.build, 0x40, points=64)
        await prepare(self, descriptor)
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        await self.host.push(descriptor)
        for _ in range(100_000):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if port(dut, "dac_valid") and (port(dut, "dac_i") or port(dut, "dac_q")):
                break
        await ClockCycles(dut.clk, 100)
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        seen = []
        for cycle in range(D_TONE + 4):
            await ReadOnly()
            seen.append((cycle, port(dut, "dac_valid"), port(dut, "dac_i"), port(dut, "dac_q")))
            await RisingEdge(dut.clk)
        for cycle, valid, dac_i, dac_q in seen:
            dut._log.info(f"cycle {cycle} after the reset edge: dac_valid {valid} dac_i {dac_i:#x} dac_q {dac_q:#x}")
        early = [entry for entry in seen[:D_TONE] if entry[1] or entry[2] or entry[3]]
        board.check(not early, f"DAC port in the first {D_TONE} cycles after a one-cycle reset (cycle, dac_valid, dac_i, dac_q): {early}")


# READOUT TRAFFIC
@test(timeout_time=60, timeout_unit="ms")
class ResetsInReadout(ReadoutTest, ResetPulse):
    """One-cycle resets in the window of a shot and in the cycle of its result."""

    PERIOD = 200
    PLAY_ROW = 40
    ACQ_ROW = 80
    LENGTH = 48

    async def start_readout(self, slots, tag):
        """Start a readout job and return after the falling edge that first shows fb_valid."""
        for slot in slots:
            slot.first_owned = None
        await self.start()
        await self.set_tones(slots)
        mask = sum(1 << slot.index for slot in slots)
        delay = OWNER_LATENCY + LOOP_DELAY
        await self.push_words(readout_words(tag, mask, self.PLAY_ROW, self.LENGTH, self.ACQ_ROW, self.LENGTH, self.PERIOD, 8, delay))
        for _ in range(20_000):
            await FallingEdge(self.dut.clk)
            if port(self.dut, "fb_valid"):
                return True
        self.scoreboard.fail(f"readout job {tag:#x}: no fb_valid")
        return False

    async def body(self):
        board = self.scoreboard
        dut = self.dut
        self.start_width_watch()
        slots = self.make_slots()[:2]
        await self.start()
        await self.load_memory(MEM_ENVELOPE, self.random_rows(self.PLAY_ROW, self.LENGTH, 20000, 65535), self.envelope)
        await self.load_memory(MEM_WEIGHT, self.random_rows(self.ACQ_ROW, self.LENGTH, -32768, 32767), self.weight)

        # The shot period is fixed, so the next shot's result is sampled exactly
        # one period after the edge that raised fb_valid
        if await self.start_readout(slots, 0x51):
            await ClockCycles(dut.clk, self.PERIOD - FEEDBACK_LATENCY - self.LENGTH // 2)
            await self.pulse_reset("reset in the window of a shot")
            await self.check_reset_values("reset in the window of a shot")

        if await self.start_readout(slots, 0x52):
            await ClockCycles(dut.clk, self.PERIOD - 1)
            before = self.cycle
            await self.pulse_reset("reset in the result cycle of a shot")
            late = [cycle for cycle in self.fb if cycle >= before]
            board.check(not late, f"fb_valid in cycles {late} after the reset in the result cycle")
            await self.check_reset_values("reset in the result cycle of a shot")

        for slot in slots:
            slot.first_owned = None
        await self.start()
        await self.set_tones(slots)
        shots = await self.run_readout("after one-cycle resets", slots, 0x53, self.PLAY_ROW, self.LENGTH, self.ACQ_ROW, self.LENGTH, self.PERIOD, 2)
        self.check_feedback("after one-cycle resets", shots)
        records = await self.host.collect(regs.RING_READOUT)
        shot_records = [record for record in records if record.header.kind == 0x10]
        board.check(len(shot_records) == len(shots), f"{len(shot_records)} shot records after the resets for {len(shots)} shots")
        for index, (record, (states, rotated, _, _)) in enumerate(zip(shot_records, shots)):
            self.check_shot_record(f"shot {index} after one-cycle resets", record, 0x53, index, states, slots, rotated)


CASES = ["ToneTableThenReset", "ResetsInSearch", "ResetsInReadout", "DacAfterResetPulse"]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_reset_pulse(small, case):
    run_top("test_reset_pulse", small, testcase=case)
