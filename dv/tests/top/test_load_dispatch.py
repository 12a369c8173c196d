import dataclasses

import cocotb
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env.apb import raw_access
from env.pulse import PulseJob, load_program, set_entries
from model import registers as regs
from model.descriptor import Descriptor
from model.readout import MEM_ENVELOPE, MEM_WEIGHT, end, play, wait
from model.records import STATUS_DESCRIPTOR, STATUS_OK, TYPE_DONE
from tests.top.pulse_common import hz_to_word, readout_descriptor, sequence_descriptor
from tests.top.test_pulse import LENGTH, ReadoutBase
from tests.top.top_runner import run_top

SCRATCH_ROW = 800  # probe loads go here, far from the rows the job plays
PROBE_LIMIT = 20_000


@dataclasses.dataclass
class LoadRun:
    target: int  # MEM_DATA access cycle aimed at, from the end of reset
    access: int = None  # MEM_DATA access cycle, from the end of reset
    refused: bool = None
    start: int = None  # job start found from its first DAC beat, from the end of reset
    push: int = None  # PUSH access cycle of the pulse job, from the end of reset


async def access_cycle(test, write, address, data=0):
    """One APB access from the current cycle. Returns its access cycle and pslverr."""
    cycle = {}

    async def watch():
        await RisingEdge(test.dut.clk)
        await ReadOnly()
        cycle["access"] = test.loop.cycle

    watcher = cocotb.start_soon(watch())
    _, error, _ = await raw_access(test.dut, write, address, data)
    await watcher
    return cycle["access"], bool(error)


@test(timeout_time=150, timeout_unit="ms")
class EnvelopeLoadBeforeDispatch(ReadoutBase):
    """A host load of the envelope row that a pulse job plays first, completing in the cycle
    before the job's dispatch decision.

    A pulse job pushed to an idle pulse side is dispatched in the cycle after its PUSH access,
    so no other access can complete in the cycle before that decision. Here the pulse job waits
    in the queue behind a refused search, which itself waits for a search of silent tones, and
    is dispatched right after the refused search. The feedline carries no noise, so the searches
    take the same cycles in every run.

    The ports show the dispatch decision only through the load rule: a MEM_DATA write that
    completes in the dispatch cycle, or later while the job is active, gets pslverr. A first
    run from reset loads a scratch row back to back until a load is refused, which gives the
    dispatch cycle within two cycles. Three more runs, each from reset with the same stimulus,
    make one load of the played row one cycle apart around it. The first refused load marks the
    dispatch cycle, so the run one cycle earlier completed its load in the cycle before the
    dispatch decision, and its job must play the new row on the DAC port. The dispatch cycle is
    also checked against the start that the pulse model finds from the job's first DAC beat,
    which is the cycle after the dispatch.
    """

    slots_used = [2, 3]
    row = 0
    loaded = MEM_ENVELOPE
    base_value = 0x2000
    new_value = 0x7000
    silent_slot = 0

    def pulse_job(self):
        """The job and its program. Its first play starts at the loaded row."""
        program = [play(0b1100, self.row, LENGTH), wait(LENGTH + 20), end()]
        return sequence_descriptor(0x32, self.slots()), program

    async def body(self):
        board = self.scoreboard
        half = self.build.num_slots // 2
        await self.prepare(length=LENGTH)
        self.feedline.noise_rms = 0.0
        self.address = self.row * half + self.slots_used[0] // 2
        self.descriptor, self.program = self.pulse_job()

        probe = await self.run_once(None)
        if not board.check(probe.access is not None, f"probe: no load refused within {PROBE_LIMIT} cycles of the pulse job's push"):
            return
        runs = [await self.run_once(probe.access + offset) for offset in (-2, -1, 0)]
        self.logger.info(f"probe {probe}, runs {runs}")
        board.check(len({run.push for run in [probe] + runs}) == 1, f"PUSH access cycles differ between runs: {[run.push for run in [probe] + runs]}")
        board.check(len({run.start for run in [probe] + runs}) == 1, f"job starts differ between runs: {[run.start for run in [probe] + runs]}")
        for run in runs:
            board.check(run.access == run.target, f"load aimed at cycle {run.target} completed in {run.access}")
        refused = [run for run in runs if run.refused]
        if not board.check(refused and not runs[0].refused, f"loads refused {[(run.access, run.refused) for run in runs]}, expected the first accepted and a later one refused"):
            return
        dispatch = refused[0].access
        before = [run for run in runs if run.access == dispatch - 1]
        board.check(before and not before[0].refused, f"load in cycle {dispatch - 1}, before the dispatch in {dispatch}, refused or not run")
        board.check(all(run.refused for run in runs if run.access >= dispatch), f"a load from the dispatch cycle on was accepted: {[(run.access, run.refused) for run in runs]}")
        board.check(dispatch + 1 == probe.start, f"first refused load in cycle {dispatch}, job start from the DAC port in {probe.start}, expected the start one cycle after the dispatch")
        self.logger.info(f"dispatch decision in cycle {dispatch} after reset, pulse job pushed in {probe.push}, the load of cycle {dispatch - 1} landed")

    async def run_once(self, target):
        name = "probe" if target is None else f"load in cycle {target}"
        board = self.scoreboard
        build = self.build
        await self.reset(6)
        reset_end = self.loop.cycle
        self.apb.restart()
        self.pulse.queue.clear()
        await self.host.setup_rings()
        await set_entries(self, self.entries)
        await load_program(self, self.program or [end()])
        await self.set_word(self.base_value)
        scratch = SCRATCH_ROW * (build.num_slots // 2)
        await self.apb.write(regs.MEM_ADDR, scratch if target is None else self.address)
        await self.apb.write(regs.RINGDOWN, 0)
        await self.apb.quiet()
        called = self.loop.cycle
        access, _ = await access_cycle(self, False, regs.ID)
        lead = access - called
        self.apb.restart()

        # silent search, refused search, then the pulse job
        silent = Descriptor(tag=0x30, slot_mask=1 << self.silent_slot, points=16, start=hz_to_word(build, 30e6), step=hz_to_word(build, 100e3), settle=24, dwell=16, trace=False, done_irq=False)
        refused = Descriptor(tag=0x31, slot_mask=1 << self.silent_slot, points=0, trace=False, done_irq=False)
        await self.host.push(silent)
        await self.host.push(refused)
        descriptor = self.descriptor
        for index, word in enumerate(descriptor.words()):
            await self.apb.write(regs.DESC + 4 * index, word)
        await self.apb.quiet()
        job = self.pulse.expect(PulseJob(descriptor, self.program or [], 0, "dac", name))
        push, error = await access_cycle(self, True, regs.PUSH, 1)
        job.pushed = self.loop.cycle
        board.check(not error, f"{name}: push refused")
        run = LoadRun(target, push=push - reset_end)

        if target is None:
            landed = 0
            while self.loop.cycle < push + PROBE_LIMIT:
                access, refused_load = await access_cycle(self, True, regs.MEM_DATA, self.word(self.new_value))
                if refused_load:
                    run.access = access - reset_end
                    break
                for slot in self.slots_used:
                    self.table()[SCRATCH_ROW + landed // (build.num_slots // 2)][slot] = self.value(self.new_value)
                landed += 1
        else:
            while self.loop.cycle < reset_end + target - lead:
                await ClockCycles(self.dut.clk, 1)
            access, run.refused = await access_cycle(self, True, regs.MEM_DATA, self.word(self.new_value))
            run.access = access - reset_end
            if not run.refused:
                # an accepted load lands before the job starts
                self.set_model(self.new_value)
        self.apb.restart()
        await self.finish(job, name)
        run.start = job.start - reset_end if job.start is not None else None
        if target is not None:
            address = await self.apb.read(regs.MEM_ADDR)
            board.check(address == self.address + (0 if run.refused else 1), f"{name}: MEM_ADDR {address} after a load {'refused' if run.refused else 'accepted'}")
        report = await self.host.collect(regs.RING_REPORT)
        ends = [(record.header.tag, record.done()["status"]) for record in report if record.kind == TYPE_DONE]
        board.check(ends == [(silent.tag, STATUS_OK), (refused.tag, STATUS_DESCRIPTOR)], f"{name}: search ends {ends}")
        self.logger.info(f"{name}: {run}")
        return run

    def word(self, value):
        return value | (value << 16)

    async def set_word(self, value):
        await self.apb.write(regs.MEM_SELECT, self.loaded)
        await self.apb.write(regs.MEM_ADDR, self.address)
        await self.apb.write(regs.MEM_DATA, self.word(value))
        self.set_model(value)

    def table(self):
        return self.pulse.envelope if self.loaded == MEM_ENVELOPE else self.pulse.weights

    def value(self, value):
        """A table word's 16-bit value as the model holds it, weights signed."""
        return value if self.loaded == MEM_ENVELOPE else ((value + 0x8000) & 0xFFFF) - 0x8000

    def set_model(self, value):
        for slot in self.slots_used:
            self.table()[self.row][slot] = self.value(value)


@test(timeout_time=150, timeout_unit="ms")
class EnvelopeLoadBeforeReadout(EnvelopeLoadBeforeDispatch):
    """The same load of the first played row, before the dispatch of a readout job."""

    def pulse_job(self):
        return readout_descriptor(self.build, 0x32, self.slots(), length=LENGTH, shots=2, period=LENGTH + 40, integrals=True, play_row=self.row), None


@test(timeout_time=150, timeout_unit="ms")
class WeightLoadBeforeReadout(EnvelopeLoadBeforeDispatch):
    """A load of the first weight row of a readout job's acquisitions, before its dispatch.
    The shot records' integrals show the new weights."""

    loaded = MEM_WEIGHT
    base_value = 0x1800
    new_value = 0xC000  # negative

    def pulse_job(self):
        return readout_descriptor(self.build, 0x32, self.slots(), length=LENGTH, shots=2, period=LENGTH + 40, integrals=True, weight_row=self.row), None


CASES = ["EnvelopeLoadBeforeDispatch", "EnvelopeLoadBeforeReadout", "WeightLoadBeforeReadout"]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_load_dispatch(small, case):
    run_top("test_load_dispatch", small, testcase=case)
