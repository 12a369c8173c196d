import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from cocotb.utils import get_sim_time

from common.runner import run, simulator

# Register map, sections Identification and control, Job queue, Rings and bus, Pulse-side memories
STATUS = 0x00C
DESC = 0x020
PUSH = 0x040
TRACE_BASE = 0x200
MEM_SELECT = 0x800
MEM_ADDR = 0x804
MEM_DATA = 0x808
MEM_DESIGN_LIST = 3
QUEUE_DEPTH = 16
COUNT_MASK = 0x1F

JOB_SEARCH = 0
CLOCK_NS = 10
START_LIMIT = 100
OFFSETS = range(-2, 3)  # access cycle from the cycle of the state change


def cycle_now():
    """Clock cycle of the current time, counted by the rising edges before it."""
    return int(get_sim_time("ns")) // CLOCK_NS


def search_words(slots, lanes):
    """A single-tone search that the descriptor check accepts."""
    points = random.randrange(1, 513)
    dwell = lanes * random.randrange(1, 4096 // lanes + 1)
    mask = random.randrange(1, 1 << slots)
    return [JOB_SEARCH, mask | (points << 16), random.getrandbits(32), random.getrandbits(32),
            random.randrange(1 << 16) | (dwell << 16), 0, 0, 0]


class Bus:
    """APB transfers that report pslverr instead of failing on it."""

    def __init__(self, dut):
        self.dut = dut

    def idle(self):
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        self.dut.pwrite.value = 0

    async def transfer(self, address, value, write):
        """Returns the read data, pslverr and the cycle of the access phase."""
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
        return data, bool(error), access

    async def write(self, address, value):
        _, error, access = await self.transfer(address, value, True)
        return error, access

    async def read(self, address):
        data, error, _ = await self.transfer(address, 0, False)
        assert not error, f"read of {address:#x} answered with an error"
        return data

    async def write_ok(self, address, value):
        error, _ = await self.write(address, value)
        assert not error, f"write of {address:#x} answered with an error"


async def restart(dut, bus):
    bus.idle()
    dut.sweep_done.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def write_around(dut, bus, address, value, access_target, done_cycle):
    """pslverr of a write whose access phase falls in access_target, with sweep_done pulsed in
    done_cycle."""
    write = None
    while cycle_now() <= done_cycle or write is None or not write.done():
        now = cycle_now()
        assert now <= max(done_cycle, access_target) + START_LIMIT, "write did not complete"
        dut.sweep_done.value = int(now == done_cycle)
        if now == access_target - 1:
            write = cocotb.start_soon(bus.write(address, value))
        await FallingEdge(dut.clk)
    dut.sweep_done.value = 0
    error, access = await write
    assert access == access_target, f"access phase in cycle {access}, aimed at {access_target}"
    return error


async def start_sweep_job(dut, bus, slots, lanes):
    """One sweep job active and nothing queued behind it."""
    for index, word in enumerate(search_words(slots, lanes)):
        await bus.write_ok(DESC + 4 * index, word)
    await bus.write_ok(PUSH, 0)
    for _ in range(START_LIMIT):
        if int(dut.sweep_start.value):
            await FallingEdge(dut.clk)
            return
        await FallingEdge(dut.clk)
    raise AssertionError(f"no start within {START_LIMIT} cycles")


@cocotb.test()
async def ring_base_blocked_by_access_cycle(dut):
    """A BASE write is refused exactly when the sweep side is active in its access cycle.

    The done pulse in cycle D leaves the side active in D and idle from D + 1, so an access in
    D + 1, whose setup cycle saw the side active, is taken."""
    slots, lanes = int(dut.NUM_SLOTS.value), int(dut.LANES.value)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bus = Bus(dut)
    for offset in OFFSETS:
        await restart(dut, bus)
        old, new = random.getrandbits(29) << 3, random.getrandbits(29) << 3
        await bus.write_ok(TRACE_BASE, old)
        await start_sweep_job(dut, bus, slots, lanes)
        done_cycle = cycle_now() + 4
        error = await write_around(dut, bus, TRACE_BASE, new, done_cycle + offset, done_cycle)
        refused = offset <= 0
        assert error == refused, f"BASE write {offset:+d} cycles from done: pslverr {error}, expected {refused}"
        value = await bus.read(TRACE_BASE)
        expected = old if refused else new
        assert value == expected, f"BASE write {offset:+d} cycles from done: BASE {value:#x}, expected {expected:#x}"


@cocotb.test()
async def design_list_load_blocked_by_access_cycle(dut):
    """A design list load is refused, leaving MEM_ADDR, exactly when the sweep side is active in
    its access cycle."""
    slots, lanes = int(dut.NUM_SLOTS.value), int(dut.LANES.value)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bus = Bus(dut)
    for offset in OFFSETS:
        await restart(dut, bus)
        start = random.randrange(slots)
        await bus.write_ok(MEM_SELECT, MEM_DESIGN_LIST)
        await bus.write_ok(MEM_ADDR, start)
        await start_sweep_job(dut, bus, slots, lanes)
        done_cycle = cycle_now() + 4
        error = await write_around(dut, bus, MEM_DATA, random.getrandbits(32), done_cycle + offset, done_cycle)
        refused = offset <= 0
        assert error == refused, f"load {offset:+d} cycles from done: pslverr {error}, expected {refused}"
        address = await bus.read(MEM_ADDR)
        expected = start if refused else start + 1
        assert address == expected, f"load {offset:+d} cycles from done: MEM_ADDR {address}, expected {expected}"


@cocotb.test()
async def push_refused_by_access_cycle(dut):
    """A push is refused exactly when the queue is full in its access cycle.

    With the queue full behind an active job, done in cycle D makes D + 1 the dispatch cycle, in
    which the queue is still full. It has room from D + 2, whose setup cycle saw it full."""
    slots, lanes = int(dut.NUM_SLOTS.value), int(dut.LANES.value)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bus = Bus(dut)
    for offset in OFFSETS:
        await restart(dut, bus)
        await start_sweep_job(dut, bus, slots, lanes)
        for _ in range(QUEUE_DEPTH):
            await bus.write_ok(PUSH, 0)
        count = (await bus.read(STATUS)) & COUNT_MASK
        assert count == QUEUE_DEPTH, f"{count} descriptors queued, expected {QUEUE_DEPTH}"
        done_cycle = cycle_now() + 4
        error = await write_around(dut, bus, PUSH, 0, done_cycle + 1 + offset, done_cycle)
        refused = offset <= 0
        assert error == refused, f"push {offset:+d} cycles from the dispatch: pslverr {error}, expected {refused}"
        # The read's setup cycle, in which STATUS is taken, comes after the dispatch
        while cycle_now() <= done_cycle + 1:
            await FallingEdge(dut.clk)
        count = (await bus.read(STATUS)) & COUNT_MASK
        expected = QUEUE_DEPTH - 1 if refused else QUEUE_DEPTH
        assert count == expected, f"push {offset:+d} cycles from the dispatch: {count} queued, expected {expected}"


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
def test_regs_access(num_slots, lanes):
    sim = simulator()
    extra = ["-Wno-SYMRSVDWORD"] if sim == "verilator" else []
    run(
        toplevel="tb_lr_regs_setup",
        sources=_sources(),
        test_module="test_regs_access",
        test_dir=Path(__file__).parent,
        build_dir=ROOT / "build" / "regs" / f"regs_access_{num_slots}_{sim}",
        parameters={"NUM_SLOTS": num_slots, "LANES": lanes},
        extra_args=extra,
        timeout=600,
    )
