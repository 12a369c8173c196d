import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

from common.runner import run, simulator

# Register map (Register map, sections Job queue and Shadowed configuration)
DESC = 0x020
PUSH = 0x040
TOLERANCE = 0x128
MIN_SPACING = 0x12C
THRESH_MODE = 0x140
LO_FREQ = 0x14C
FIT_RESIDUAL_LIMIT = 0x150
RESET_VALUES = {TOLERANCE: 0, MIN_SPACING: 0x01000000, THRESH_MODE: 1, LO_FREQ: 0, FIT_RESIDUAL_LIMIT: 0x000CCCCD}

JOB_SEARCH = 0
JOB_TRACK = 1
DESIGN_BIT = 1 << 7
MAX_TRACK_POINTS = 512
DECISION_LIMIT = 64  # cycles from the start to the descriptor check's decision
IDLE_LIMIT = 100
CLOCK_NS = 10


def descriptor_words(kind, design, slots, lanes):
    """A descriptor that passes every other rule of Interface specification, section Descriptor."""
    points = random.randrange(1, MAX_TRACK_POINTS + 1)
    dwell = lanes * random.randrange(1, 4096 // lanes + 1)
    mask = random.randrange(1, 1 << slots)
    control = kind | (random.randrange(256) << 8) | (random.randrange(5) << 16)
    word7 = random.randrange(128) | (DESIGN_BIT if design else 0)
    return [
        control,
        mask | (points << 16),
        random.getrandbits(32),
        random.getrandbits(32),
        random.randrange(1 << 16) | (dwell << 16),
        0,
        0,
        word7,
    ]


def cycle_now():
    """Clock cycle of the current time, counted by the rising edges before it."""
    return int(get_sim_time("ns")) // CLOCK_NS


class Bus:
    """APB transfers, one setup and one access cycle each, driven between clock edges."""

    def __init__(self, dut):
        self.dut = dut

    def idle(self):
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        self.dut.pwrite.value = 0

    async def transfer(self, address, value, write):
        """Returns the read data and the cycle of the access phase, in which a write takes effect."""
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = value
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        access = cycle_now()
        await ReadOnly()
        data, error = int(dut.prdata.value), int(dut.pslverr.value)
        await FallingEdge(dut.clk)
        self.idle()
        assert not error, f"{'write' if write else 'read'} of {address:#x} answered with an error"
        return data, access

    async def write(self, address, value):
        return (await self.transfer(address, value, True))[1]

    async def read(self, address):
        return (await self.transfer(address, 0, False))[0]

    async def push(self, words):
        for index, word in enumerate(words):
            await self.write(DESC + 4 * index, word)
        await self.write(PUSH, 0)


async def wait_for(dut, signal, what, limit):
    """Cycle in which a one-cycle output is high, looked at between edges."""
    for _ in range(limit):
        if int(signal.value):
            return cycle_now()
        await FallingEdge(dut.clk)
    raise AssertionError(f"no {what} within {limit} cycles")


async def decision(dut, what):
    """1 when the descriptor check refuses the job, 0 when it accepts it."""
    for _ in range(DECISION_LIMIT):
        accepted, refused = int(dut.setup_done.value), int(dut.setup_error.value)
        if accepted or refused:
            assert accepted != refused, f"{what}: accepted and refused in one cycle"
            return refused
        await FallingEdge(dut.clk)
    raise AssertionError(f"{what}: no decision within {DECISION_LIMIT} cycles")


async def end_job(dut):
    """Pulse done, as the error monitor does, and wait for the side to be idle."""
    dut.sweep_done.value = 1
    await FallingEdge(dut.clk)
    dut.sweep_done.value = 0
    for _ in range(IDLE_LIMIT):
        await FallingEdge(dut.clk)
        if not int(dut.sweep_active.value):
            return
    raise AssertionError("the sweep side stayed active after done")


def nonzero():
    return random.choice((1, 0x80000000, random.randrange(1, 1 << 32)))


@cocotb.test()
async def design_list_refused_by_dispatch_shadow(dut):
    slots = int(dut.NUM_SLOTS.value)
    lanes = int(dut.LANES.value)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bus = Bus(dut)
    bus.idle()
    dut.sweep_done.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)

    for address, expected in RESET_VALUES.items():
        value = await bus.read(address)
        assert value == expected, f"register {address:#x} resets to {value:#x}, expected {expected:#x}"

    # A search with the design list at the reset TOLERANCE is refused
    await bus.push(descriptor_words(JOB_SEARCH, True, slots, lanes))
    await wait_for(dut, dut.sweep_start, "start", IDLE_LIMIT)
    assert int(dut.sweep_tolerance.value) == 0, "job's TOLERANCE shadow is not the reset value"
    assert await decision(dut, "design list at reset") == 1, "design-list search at the reset TOLERANCE accepted"
    await end_job(dut)

    # Every case of the rule with a TOLERANCE write from three cycles before
    # to three cycles after the dispatch decision. The value the rule must
    # see is zero or not as the case asks, and the other one is the opposite,
    # so a shadow taken in the wrong cycle changes the outcome.
    cases = [(kind, design, zero, offset) for kind in (JOB_SEARCH, JOB_TRACK) for design in (False, True)
             for zero in (False, True) for offset in range(-3, 4)]
    random.shuffle(cases)
    for kind, design, zero, offset in cases:
        what = f"kind {kind}, design list {design}, zero shadow {zero}, write {offset:+d} cycles from the dispatch"
        in_effect = 0 if zero else nonzero()
        other = nonzero() if zero else 0
        # A write in the dispatch cycle or later reaches only later jobs
        before, after = (in_effect, other) if offset >= 0 else (other, in_effect)

        # A first job holds the side, so the job under test waits at the head of the queue
        await bus.write(TOLERANCE, before)
        await bus.push(descriptor_words(JOB_SEARCH, False, slots, lanes))
        await wait_for(dut, dut.sweep_start, "start of the first job", IDLE_LIMIT)
        await bus.push(descriptor_words(kind, design, slots, lanes))
        assert await decision(dut, f"{what}, first job") == 0, f"{what}: the first job was refused"

        # The dispatch is decided in the cycle after the first job's done, and
        # a write called in a cycle has its access phase in the next one
        dispatch = cycle_now() + 6
        done_cycle = dispatch - 1
        write_cycle = dispatch + offset - 1
        write = None
        starts = []
        while cycle_now() <= max(done_cycle, write_cycle) + IDLE_LIMIT and not (write and starts):
            now = cycle_now()
            dut.sweep_done.value = int(now == done_cycle)
            if now == write_cycle:
                write = cocotb.start_soon(bus.write(TOLERANCE, after))
            if int(dut.sweep_start.value):
                starts.append(now)
            await FallingEdge(dut.clk)
        dut.sweep_done.value = 0
        assert len(starts) == 1, f"{what}: starts in cycles {starts}"
        start = starts[0]
        access = await write
        assert access == dispatch + offset, f"{what}: write in cycle {access}, dispatch in {dispatch}"
        assert start == dispatch + 1, f"{what}: start in cycle {start}, expected {dispatch + 1}"

        shadow = int(dut.sweep_tolerance.value)
        assert shadow == in_effect, f"{what}: job's TOLERANCE shadow {shadow:#x}, expected {in_effect:#x}"
        refused = int(kind == JOB_SEARCH and design and zero)
        outcome = await decision(dut, what)
        assert outcome == refused, f"{what}: refused {outcome}, expected {refused}"
        await end_job(dut)


@cocotb.test()
async def fit_registers_shadowed_at_dispatch(dut):
    """LO_FREQ and FIT_RESIDUAL_LIMIT reach a job exactly when written before its dispatch."""
    slots = int(dut.NUM_SLOTS.value)
    lanes = int(dut.LANES.value)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bus = Bus(dut)
    bus.idle()
    dut.sweep_done.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    shadows = {LO_FREQ: dut.sweep_lo_freq, FIT_RESIDUAL_LIMIT: dut.sweep_fit_residual_limit}

    # A job at the reset values
    await bus.push(descriptor_words(JOB_TRACK, False, slots, lanes))
    await wait_for(dut, dut.sweep_start, "start", IDLE_LIMIT)
    for address, shadow in shadows.items():
        assert int(shadow.value) == RESET_VALUES[address], f"job's shadow of {address:#x} is {int(shadow.value):#x} at reset"
    assert await decision(dut, "job at reset") == 0, "track job at reset refused"
    await end_job(dut)

    # A write from three cycles before to three cycles after the dispatch
    cases = [(address, offset) for address in shadows for offset in range(-3, 4)]
    random.shuffle(cases)
    for address, offset in cases:
        what = f"register {address:#x}, write {offset:+d} cycles from the dispatch"
        in_effect = random.getrandbits(32)
        other = in_effect ^ random.randrange(1, 1 << 32)
        before, after = (in_effect, other) if offset >= 0 else (other, in_effect)

        await bus.write(address, before)
        await bus.push(descriptor_words(JOB_SEARCH, False, slots, lanes))
        await wait_for(dut, dut.sweep_start, "start of the first job", IDLE_LIMIT)
        await bus.push(descriptor_words(JOB_TRACK, False, slots, lanes))
        assert await decision(dut, f"{what}, first job") == 0, f"{what}: the first job was refused"

        dispatch = cycle_now() + 6
        done_cycle = dispatch - 1
        write_cycle = dispatch + offset - 1
        write = None
        starts = []
        while cycle_now() <= max(done_cycle, write_cycle) + IDLE_LIMIT and not (write and starts):
            now = cycle_now()
            dut.sweep_done.value = int(now == done_cycle)
            if now == write_cycle:
                write = cocotb.start_soon(bus.write(address, after))
            if int(dut.sweep_start.value):
                starts.append(now)
            await FallingEdge(dut.clk)
        dut.sweep_done.value = 0
        assert len(starts) == 1, f"{what}: starts in cycles {starts}"
        access = await write
        assert access == dispatch + offset, f"{what}: write in cycle {access}, dispatch in {dispatch}"
        assert starts[0] == dispatch + 1, f"{what}: start in cycle {starts[0]}, expected {dispatch + 1}"

        shadow = int(shadows[address].value)
        assert shadow == in_effect, f"{what}: job's shadow {shadow:#x}, expected {in_effect:#x}"
        readback = await bus.read(address)
        assert readback == after, f"{what}: register reads {readback:#x} after the job started, last written {after:#x}"
        assert await decision(dut, what) == 0, f"{what}: track job refused"
        await end_job(dut)


# RUNNER

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"


def _sources():
    files = [RTL / "pkg" / "lr_pkg.sv"]
    files += [RTL / "if" / name for name in (
        "lr_job_if.sv", "lr_tone_table_if.sv", "lr_pulse_state_if.sv", "lr_dma_csr_if.sv", "lr_err_event_if.sv")]
    files += [RTL / "common" / "lr_fifo.sv"]
    files += [RTL / line.strip() for line in (RTL / "regs" / "files.f").read_text().splitlines() if line.strip()]
    files += [RTL / "sweep" / "lr_sweep_setup.sv"]
    files += [RTL / "checkers" / name for name in (
        "lr_fifo_checker.sv", "lr_regs_checker.sv", "lr_job_queue_checker.sv", "lr_tone_table_checker.sv")]
    files.append(Path(__file__).parent / "tb_lr_regs_setup.sv")
    return [str(path) for path in files]


@pytest.mark.parametrize("num_slots, lanes", [(16, 4), (8, 2)])
def test_regs_setup(num_slots, lanes):
    sim = simulator()
    # The job interface has a member named abort, which Verilator flags as a
    # C++ word even with lint warnings off.
    extra = ["-Wno-SYMRSVDWORD"] if sim == "verilator" else []
    run(
        toplevel="tb_lr_regs_setup",
        sources=_sources(),
        test_module="test_regs_setup",
        test_dir=Path(__file__).parent,
        build_dir=ROOT / "build" / "regs" / f"regs_setup_{num_slots}_{sim}",
        parameters={"NUM_SLOTS": num_slots, "LANES": lanes},
        extra_args=extra,
        timeout=600,
    )
