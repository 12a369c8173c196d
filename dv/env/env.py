import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadWrite, RisingEdge
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_test

from model import build_for
from model.feedline import Feedline

from . import coverage
from .apb import ApbAgent
from .axi import AxiMemory
from .host import Host
from .loop import SampleLoop

CLOCK_NS = 10.4


def plusarg(name, default):
    return type(default)(cocotb.plusargs.get(name, default))


class Scoreboard(uvm_component):
    """Collects mismatches from every checker and fails the test at the end."""

    def build_phase(self):
        self.failures = []
        self.notes = []

    def fail(self, message):
        self.logger.error(message)
        self.failures.append(message)

    def check(self, condition, message):
        if not condition:
            self.fail(message)
        return condition

    def note(self, message):
        self.logger.info(message)
        self.notes.append(message)

    def check_phase(self):
        assert not self.failures, f"{len(self.failures)} check(s) failed, first: {self.failures[0]}"


class LurioEnv(uvm_env):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.build = ConfigDB().get(self, "", "build")
        seed = ConfigDB().get(self, "", "seed")
        self.scoreboard = Scoreboard("scoreboard", self)
        self.apb = ApbAgent(self.dut)
        self.memory = AxiMemory(self.dut, seed=seed)
        self.feedline = Feedline(sample_rate=self.build.sample_rate, seed=seed)
        self.loop = SampleLoop(self.dut, self.build, self.feedline)
        self.host = Host(self.apb, self.memory, self.build)
        self.jobs = coverage.JobMonitor(self.memory.word, CLOCK_NS)
        self.apb.listeners.append(lambda write, address, data, error, strobe: coverage.sample_apb(write, coverage.register_group(address), error))
        self.apb.listeners.append(self.jobs.apb_access)
        self.memory.listeners.append(coverage.sample_axi)
        self.memory.write_listeners.append(self.jobs.write_answered)
        self.host.listeners.append(self.jobs.ring_records)

    async def run_phase(self):
        await self.jobs.watch_reset(self.dut.rst_n)


class LurioTest(uvm_test):
    """Clock, reset and the environment. Subclasses write body()."""

    reset_cycles = 8

    def build_phase(self):
        dut = cocotb.top
        self.dut = dut
        self.build = build_for(plusarg("small_build", 0))
        self.seed = plusarg("seed", 1)
        ConfigDB().set(None, "*", "dut", dut)
        ConfigDB().set(None, "*", "build", self.build)
        ConfigDB().set(None, "*", "seed", self.seed)
        self.env = LurioEnv("env", self)

    def connect_phase(self):
        self.scoreboard = self.env.scoreboard
        self.apb = self.env.apb
        self.memory = self.env.memory
        self.loop = self.env.loop
        self.host = self.env.host
        self.feedline = self.env.feedline

    async def reset(self, cycles=None):
        dut = self.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles or self.reset_cycles)
        dut.rst_n.value = 1

    async def run_phase(self):
        self.raise_objection()
        dut = self.dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(self.start_clock())
        cocotb.start_soon(self.loop.run())
        await RisingEdge(dut.clk)
        await self.reset()
        try:
            await self.body()
        finally:
            self.check_tracker()
            coverage.export("coverage.yml")
            self.drop_objection()

    async def start_clock(self):
        # The clock toggles inside the simulator, which saves four Python callbacks a
        # cycle. It starts high once the first writes are applied, as a Python clock
        # does, so that the first edge already sees rst_n low.
        await ReadWrite()
        Clock(self.dut.clk, CLOCK_NS, unit="ns", impl="gpi").start()

    async def body(self):
        raise NotImplementedError

    def extract_phase(self):
        # Again for tests that replace run_phase
        coverage.export("coverage.yml")

    def check_tracker(self):
        mismatches = self.loop.tracker.mismatches
        if mismatches:
            cycle, dac_i, dac_q, label = mismatches[0]
            self.scoreboard.fail(
                f"DAC stream differs from the model's tone sum on {len(mismatches)} beats, "
                f"first at cycle {cycle} (I {dac_i}, Q {dac_q}, after {label})"
            )
