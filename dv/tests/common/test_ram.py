import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from common.runner import run

CYCLES = 4000


def check_structure(dut, macros):
    # The macro branch must really be built where the size calls for it
    branch = "g_macros" if macros else "g_flops"
    assert getattr(dut, branch, None) is not None, f"{branch} not built"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def single_port_random(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    check_structure(dut, int(cocotb.plusargs["macros"]))
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.cs.value = 0
    dut.we.value = 0
    memory = {}
    expected = None
    reads = 0
    for _ in range(CYCLES):
        await FallingEdge(dut.clk)
        operation = random.choice(("write", "write", "read", "read", "idle"))
        address = random.randrange(depth)
        data = random.getrandbits(width)
        dut.cs.value = int(operation != "idle")
        dut.we.value = int(operation == "write")
        dut.addr.value = address
        dut.wdata.value = data
        await RisingEdge(dut.clk)
        await ReadOnly()
        if operation == "write":
            memory[address] = data
        elif operation == "read":
            expected = memory.get(address)
        if expected is not None:
            assert int(dut.rdata.value) == expected, f"rdata after {operation} of {address}"
            reads += operation == "read"
    assert reads > CYCLES // 10, "too few checked reads"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def two_port_random(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    check_structure(dut, int(cocotb.plusargs["macros"]))
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.wr_en.value = 0
    dut.rd_en.value = 0
    memory = {}
    expected = None
    reads = 0
    for _ in range(CYCLES):
        await FallingEdge(dut.clk)
        write = random.random() < 0.6
        read = random.random() < 0.6
        write_address = random.randrange(depth)
        read_address = random.randrange(depth)
        if write and read and write_address == read_address:
            read = False
        data = random.getrandbits(width)
        dut.wr_en.value = int(write)
        dut.wr_addr.value = write_address
        dut.wr_data.value = data
        dut.rd_en.value = int(read)
        dut.rd_addr.value = read_address
        await RisingEdge(dut.clk)
        await ReadOnly()
        if read:
            expected = memory.get(read_address)
        if write:
            memory[write_address] = data
        if expected is not None:
            assert int(dut.rd_data.value) == expected, f"rd_data after read of {read_address}"
            reads += read
    assert reads > CYCLES // 10, "too few checked reads"


@pytest.mark.parametrize("depth, width, macros", [(256, 64, 1), (128, 64, 1), (16, 32, 0), (200, 20, 0)])
def test_ram_sp(depth, width, macros):
    run(
        toplevel="lr_ram_sp",
        sources=["rtl/common/lr_ram_sp.sv"],
        test_module="test_ram",
        testcase="single_port_random",
        parameters={"DEPTH": depth, "WIDTH": width},
        plusargs=[f"+macros={macros}"],
    )


@pytest.mark.parametrize("depth, width, macros", [(64, 116, 1), (64, 89, 1), (16, 32, 0), (60, 40, 0)])
def test_ram_2p(depth, width, macros):
    run(
        toplevel="lr_ram_2p",
        sources=["rtl/common/lr_ram_2p.sv", "rtl/checkers/lr_ram_2p_checker.sv"],
        test_module="test_ram",
        testcase="two_port_random",
        parameters={"DEPTH": depth, "WIDTH": width},
        plusargs=[f"+macros={macros}"],
    )
