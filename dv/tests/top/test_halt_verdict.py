import pytest
from cocotb.triggers import ClockCycles
from pyuvm import test

from env.env import LurioTest
from env.plan import SearchPlan
from env.sweep_check import D_TONE, check_job_end, split_report
from model import registers as regs
from model.descriptor import JOB_TRACK, Descriptor
from model.records import CAUSE_ABORT, STATUS_ABORT, TYPE_ERROR
from tests.top.search_common import AMPLITUDE, hz_to_word, prepare, quiet_feedline, single_tone
from tests.top.test_track import TrackPlan
from tests.top.top_runner import run_top

# Abort times scanned around the dump of a segment's last step, in cycles from
# it. They cover the segment's last rows, its verdict request and ack and its
# release, so one abort meets the request in its halt cycle.
SCAN = range(-10, 20)
SEGMENT_ENDS = 2


# HOST ABORT AT A SEGMENT'S END
async def push_and_time(test, descriptor):
    """Push a job and return the loop's cycle when the push write has completed."""
    test.scoreboard.check(descriptor.error(test.build) is None, f"descriptor refused: {descriptor.error(test.build)}")
    await test.host.push(descriptor)
    return test.loop.cycle


async def job_end(test, descriptor, status, name):
    """Wait for the sweep side to go idle and check the job's end records and abort register."""
    board = test.scoreboard
    await test.host.wait_sweep_idle(descriptor.points * descriptor.step_cycles(test.build) * 12 + 20_000)
    await ClockCycles(test.dut.clk, 20)
    await test.host.collect(regs.RING_TRACE)
    records = await test.host.collect(regs.RING_REPORT)
    check_job_end(board, records, descriptor.tag, status, None, name, descriptor)
    if status == STATUS_ABORT:
        errors = split_report(records)[TYPE_ERROR]
        causes = errors[-1].error()["causes"] if errors else 0
        board.check(causes & CAUSE_ABORT, f"{name}: error record causes {causes:#x}, expected the abort bit {CAUSE_ABORT:#x}")
        abort = await test.apb.read(regs.SWEEP_ABORT)
        board.check((abort & 0xF) == status and ((abort >> 8) & 0xFF) == descriptor.tag, f"{name}: SWEEP_ABORT {abort:#x}")
    await test.apb.write(regs.IRQ_STATUS, 0x1F)
    return records


class HaltAtVerdict(LurioTest):
    """Aborts scanned over the ends of the first two segments.

    A reference run, not aborted, gives the cycle after its push of the dump of
    each segment's last step, from the cycle in which the DAC port showed the step
    (D_TONE after its first settle cycle) and the step's length. The job is then
    run again once for each abort time of SCAN around the first two of those
    dumps, and every run must end with status 1. The checker of the sweep
    sequencer watches the verdict handshake in every run.
    """

    def descriptor(self, tag):
        raise NotImplementedError

    def plan(self, descriptor):
        raise NotImplementedError

    async def setup(self):
        quiet_feedline(self)
        await self.host.setup_rings()

    async def before_run(self):
        pass

    def last_steps(self, events, descriptor):
        """DAC port cycles of the last steps of every segment but the job's last."""
        raise NotImplementedError

    async def body(self):
        await self.setup()
        reference = self.descriptor(0x60)
        await self.before_run()
        self.loop.tracker.plan = self.plan(reference)
        first_event = len(self.loop.tracker.events)
        reference_push = await push_and_time(self, reference)
        await job_end(self, reference, 0, "reference run")
        lasts = self.last_steps(self.loop.tracker.events[first_event:], reference)
        self.scoreboard.check(len(lasts) >= SEGMENT_ENDS, f"last steps of segments seen on the DAC port at {lasts}")
        dumps = [cycle - D_TONE + reference.step_cycles(self.build) for cycle in lasts]

        runs = 0
        for segment, dump in enumerate(dumps[:SEGMENT_ENDS]):
            for delay in SCAN:
                descriptor = self.descriptor(0x61 + runs % 64)
                await self.before_run()
                self.loop.tracker.plan = self.plan(descriptor)
                pushed = await push_and_time(self, descriptor)
                await ClockCycles(self.dut.clk, dump - reference_push + delay)
                name = f"abort {self.loop.cycle - pushed} cycles after the push, {delay} from the last dump of segment {segment}"
                self.logger.info(name)
                await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
                await job_end(self, descriptor, STATUS_ABORT, name)
                runs += 1
        self.logger.info(f"{runs} aborted runs at the ends of {SEGMENT_ENDS} segments")

        # the side still runs a job to its end
        final = self.descriptor(0x5F)
        await self.before_run()
        self.loop.tracker.plan = self.plan(final)
        await push_and_time(self, final)
        await job_end(self, final, 0, "run after the aborts")


@test(timeout_time=200, timeout_unit="ms")
class SearchHaltAtVerdict(HaltAtVerdict):
    """A single-tone search of 40 points, settle 52 and dwell 16, in three segments."""

    def descriptor(self, tag):
        descriptor = single_tone(self.build, tag, points=40, dwell=16)
        descriptor.settle = 52
        return descriptor

    def plan(self, descriptor):
        return SearchPlan(descriptor, self.build, AMPLITUDE)

    async def setup(self):
        await super().setup()
        await prepare(self, self.descriptor(0x60))

    def last_steps(self, events, descriptor):
        return [event.cycle for event in events if isinstance(event.label, tuple) and event.label[0] % 16 == 15]


@test(timeout_time=200, timeout_unit="ms")
class TrackHaltAtVerdict(HaltAtVerdict):
    """A track job of 19 points on three slots, one window of two segments per slot."""

    slots = (1, 3, 4)

    def descriptor(self, tag):
        mask = sum(1 << slot for slot in self.slots)
        return Descriptor(job_type=JOB_TRACK, tag=tag, slot_mask=mask, points=19, start=0, step=hz_to_word(self.build, 75e3), settle=24, dwell=16, trace=True)

    def plan(self, descriptor):
        return TrackPlan(descriptor, self.build, self.centres, AMPLITUDE)

    async def setup(self):
        await super().setup()
        self.centres = {slot: hz_to_word(self.build, 10e6 + 7e6 * index) for index, slot in enumerate(self.slots)}

    async def before_run(self):
        # A track job may retune its slots, so every run starts from the same entries
        for slot, centre in self.centres.items():
            base = regs.TONE_STAGE + 0x10 * slot
            await self.apb.write(base, centre)
            await self.apb.write(base + 4, AMPLITUDE)
        await self.apb.write(regs.TONE_COMMIT, sum(1 << slot for slot in self.slots))
        await ClockCycles(self.dut.clk, 4)

    def last_steps(self, events, descriptor):
        # slot 1's first segment, then its window's last segment
        lasts = []
        for event in events:
            if isinstance(event.label, tuple):
                slot, points, step, _ = event.label
                if step % 16 == 15 or step == points - 1:
                    lasts.append(event.cycle)
        return lasts[:-1]


@pytest.mark.parametrize("case", ["SearchHaltAtVerdict", "TrackHaltAtVerdict"])
@pytest.mark.parametrize("small", [0, 1])
def test_halt_verdict(small, case):
    run_top("test_halt_verdict", small, testcase=case)
