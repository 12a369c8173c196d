import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env.env import LurioTest
from env.plan import SearchPlan
from model import registers as regs
from model.records import STATUS_ABORT, STATUS_WATCHDOG, TYPE_DONE, TYPE_ERROR
from tests.top.search_common import AMPLITUDE, comb, prepare, quiet_feedline

# These run on a copy of the tree whose trace packer writes rows of the wrong
# length (see test_planted.py), so the last trace record of a comb search
# never completes and the trace ring does not drain after the normal end.

FIRST_WATCHDOG = 12_000
END_MARGIN = 400


class StuckTraceTest(LurioTest):
    async def body(self):
        quiet_feedline(self, noise=0.0)
        await self.host.setup_rings()
        self.slots = min(4, self.build.num_slots)
        self.chain_done_at = None
        cocotb.start_soon(self.watch_chain_done())
        await self.scenario()

    async def watch_chain_done(self):
        """Keep the watchdog count of the sweep side in the cycle of each normal end."""
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.sweep_chain_done.value):
                self.chain_done_at = int(self.dut.u_err_mon.u_sweep.cycles.value)

    async def push_comb(self, tag, watchdog):
        descriptor = comb(self.build, tag, self.slots, points=64, watchdog=watchdog)
        await prepare(self, descriptor, amplitude=AMPLITUDE // self.slots)
        self.loop.tracker.plan = SearchPlan(descriptor, self.build, None)
        self.chain_done_at = None
        pushed = self.loop.cycle
        await self.host.push(descriptor)
        return descriptor, pushed

    async def wait_end(self, tag, limit):
        """Poll SWEEP_RUN until the job with this tag has ended, or give up at the cycle limit."""
        while self.loop.cycle < limit:
            run = await self.apb.read(regs.SWEEP_RUN)
            if (run >> 16) & 0xFF == tag and not run & (1 << 8):
                return self.loop.cycle, (run >> 24) & 0xF
            await ClockCycles(self.dut.clk, 16)
        return None, None

    async def end_records(self, tag):
        await ClockCycles(self.dut.clk, 100)
        await self.host.collect(regs.RING_TRACE)
        report = await self.host.collect(regs.RING_REPORT)
        return [record for record in report if record.header.tag == tag and record.kind in (TYPE_ERROR, TYPE_DONE)]

    def check_end(self, name, records, status):
        board = self.scoreboard
        kinds = [record.kind for record in records]
        board.check(kinds == [TYPE_ERROR, TYPE_DONE], f"{name}: end records {kinds}, expected error then done")
        if kinds == [TYPE_ERROR, TYPE_DONE]:
            seen = records[1].done()["status"]
            board.check(seen == status, f"{name}: done record status {seen}, expected {status}")


@test(timeout_time=30, timeout_unit="ms")
class WatchdogMeetsNormalEnd(StuckTraceTest):
    """The watchdog expires in the very cycle of the normal end.

    A first search finds the watchdog count at its normal end. A second,
    identical search gets exactly that watchdog, so the expiry meets the end of
    the chain. The trace ring never drains, so only a halt at the watchdog lets
    the job write its end records, and it must end within a short margin of
    the watchdog with status 2 and both end records.
    """

    async def scenario(self):
        board = self.scoreboard
        descriptor, pushed = await self.push_comb(0x31, FIRST_WATCHDOG)
        ended, status = await self.wait_end(0x31, pushed + 3 * FIRST_WATCHDOG)
        measured = self.chain_done_at
        board.check(measured is not None, "first search: no normal end seen")
        board.check(ended is not None and status == STATUS_WATCHDOG, f"first search: end at {ended} with status {status}")
        self.check_end("first search", await self.end_records(0x31), STATUS_WATCHDOG)
        if measured is None or ended is None:
            return

        watchdog = measured
        self.logger.info(f"normal end at watchdog count {watchdog}")
        descriptor, pushed = await self.push_comb(0x32, watchdog)
        ended, status = await self.wait_end(0x32, pushed + 3 * watchdog)
        board.check(self.chain_done_at == watchdog, f"second search: normal end at count {self.chain_done_at}, expected {watchdog}")
        board.check(ended is not None and ended <= pushed + watchdog + END_MARGIN, f"second search pushed at {pushed} with a watchdog of {watchdog}: ended at {ended}")
        board.check(status == STATUS_WATCHDOG, f"second search: end status {status}, expected {STATUS_WATCHDOG}")
        self.check_end("second search", await self.end_records(0x32), STATUS_WATCHDOG)


@test(timeout_time=20, timeout_unit="ms")
class AbortAfterNormalEnd(StuckTraceTest):
    """With the watchdog off, the job waits for the trace ring after its normal end, and a host abort must end it."""

    async def scenario(self):
        board = self.scoreboard
        descriptor, pushed = await self.push_comb(0x33, 0)
        while self.chain_done_at is None and self.loop.cycle < pushed + 40_000:
            await ClockCycles(self.dut.clk, 64)
        board.check(self.chain_done_at is not None, "no normal end seen")
        await ClockCycles(self.dut.clk, 1000)
        run = await self.apb.read(regs.SWEEP_RUN)
        board.check(run & (1 << 8), f"search ended {run:#x} although its trace ring cannot drain")
        await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
        aborted = self.loop.cycle
        ended, status = await self.wait_end(0x33, aborted + 2000)
        board.check(ended is not None, "search still running 2000 cycles after the host abort")
        board.check(status == STATUS_ABORT, f"end status {status}, expected {STATUS_ABORT}")
        self.check_end("aborted search", await self.end_records(0x33), STATUS_ABORT)
