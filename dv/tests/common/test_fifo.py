import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from common.runner import run

ITEMS = 3000


class FifoModel:
    def __init__(self, depth):
        self.depth = depth
        self.queue = deque()

    def check_outputs(self, dut):
        assert int(dut.count.value) == len(self.queue), "count"
        assert int(dut.in_ready.value) == (len(self.queue) < self.depth), "in_ready"
        assert int(dut.out_valid.value) == (len(self.queue) > 0), "out_valid"
        if self.queue:
            assert int(dut.out_data.value) == self.queue[0], "out_data"


async def reset(dut, cycles=3):
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.flush.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    # Release on the falling edge, so no checker sees the release in the
    # time step of the rising edge that still resets the FIFO.
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def traffic(dut, model, items, push_chance, pop_chance, width):
    """Drive random valid and ready, check every cycle against the model."""
    mask = (1 << width) - 1
    sent = 0
    received = 0
    while received < items:
        word = random.getrandbits(width) & mask
        dut.in_valid.value = int(sent < items and random.random() < push_chance)
        dut.in_data.value = word
        dut.out_ready.value = int(random.random() < pop_chance)
        await ReadOnly()
        model.check_outputs(dut)
        push = dut.in_valid.value and dut.in_ready.value
        pop = dut.out_valid.value and dut.out_ready.value
        if pop:
            model.queue.popleft()
            received += 1
        if push:
            model.queue.append(word)
            sent += 1
        await RisingEdge(dut.clk)
    dut.in_valid.value = 0
    dut.out_ready.value = 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def random_backpressure(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    model = FifoModel(depth)
    for push_chance, pop_chance in ((0.9, 0.3), (0.3, 0.9), (0.6, 0.6), (1.0, 1.0)):
        await traffic(dut, model, ITEMS // 4, push_chance, pop_chance, width)


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def flush_and_reset_mid_traffic(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    model = FifoModel(depth)

    # FLUSH WITH DATA HELD
    for _ in range(depth):
        dut.in_valid.value = 1
        dut.in_data.value = random.getrandbits(width)
        await RisingEdge(dut.clk)
    dut.in_valid.value = 0
    dut.flush.value = 1
    await RisingEdge(dut.clk)
    dut.flush.value = 0
    await ReadOnly()
    model.check_outputs(dut)
    await RisingEdge(dut.clk)
    await traffic(dut, model, 200, 0.7, 0.5, width)

    # RESET WITH DATA HELD, THEN ACCESS IN THE FIRST CYCLE
    for _ in range(depth):
        dut.in_valid.value = 1
        dut.in_data.value = random.getrandbits(width)
        await RisingEdge(dut.clk)
    await reset(dut, cycles=1)
    model.queue.clear()
    await traffic(dut, model, 200, 0.7, 0.5, width)


@pytest.mark.parametrize(
    "width, depth",
    [(8, 1), (16, 3), (64, 4), (24, 8)],
)
def test_fifo(width, depth):
    run(
        toplevel="lr_fifo",
        sources=["rtl/common/lr_fifo.sv", "rtl/checkers/lr_fifo_checker.sv"],
        test_module="test_fifo",
        parameters={"WIDTH": width, "DEPTH": depth},
    )
