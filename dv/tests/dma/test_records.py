import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from common.runner import ROOT, run, simulator

sys.path.insert(0, str(Path(__file__).resolve().parent))
from ring_model import REC_TRACE, pack_header  # noqa: E402


async def watchdog(dut, limit):
    await ClockCycles(dut.clk, limit)
    raise AssertionError(f"cycle watchdog: test still running after {limit} cycles")


async def reset(dut, limit):
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    cocotb.start_soon(watchdog(dut, limit))
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


# TRACE PACKER MODEL

def trace_records(rows, row_points, tag):
    """Expected beats (data, last) for rows of (step, [words])."""
    beats = []
    for step, words in rows:
        beats.append((pack_header(REC_TRACE, row_points + 1, tag=tag, info=step), 0))
        for index, word in enumerate(words):
            beats.append((word, int(index == len(words) - 1)))
    return beats


class PackBench:
    def __init__(self, dut):
        self.dut = dut
        self.points = deque()
        self.out = []
        self.holding = False
        self.taken = 0
        self.halt = False

    async def cycle(self, in_chance=0.6, out_chance=0.6):
        dut = self.dut
        await RisingEdge(dut.clk)
        if self.points and (self.holding or random.random() < in_chance):
            self.holding = True
            slot_pos, step, word = self.points[0]
            dut.point_valid.value = 1
            dut.point_slot_pos.value = slot_pos
            dut.point_step.value = step
            dut.point_word.value = word
        else:
            dut.point_valid.value = 0
        dut.rec_ready.value = int(random.random() < out_chance)
        dut.halt.value = int(self.halt)
        self.halt = False
        await ReadOnly()
        if int(dut.point_valid.value) and int(dut.point_ready.value):
            self.points.popleft()
            self.holding = False
            self.taken += 1
        if int(dut.rec_valid.value) and int(dut.rec_ready.value):
            self.out.append((int(dut.rec_data.value), int(dut.rec_last.value)))

    async def start_job(self, enable, comb, mask, tag):
        await RisingEdge(self.dut.clk)
        self.dut.start.value = 1
        self.dut.trace_enable.value = enable
        self.dut.comb.value = comb
        self.dut.slot_mask.value = mask
        self.dut.tag.value = tag
        await RisingEdge(self.dut.clk)
        self.dut.start.value = 0

    def queue_rows(self, rows):
        for step, words in rows:
            for slot_pos, word in enumerate(words):
                self.points.append((slot_pos, step, word))


def make_rows(count, row_points, first_step=0):
    return [(first_step + n, [random.getrandbits(64) for _ in range(row_points)]) for n in range(count)]


@cocotb.test()
async def trace_rows_become_records(dut):
    num_slots = int(dut.NUM_SLOTS.value)
    await reset(dut, 40000)
    dut.point_valid.value = 0
    dut.rec_ready.value = 0
    dut.halt.value = 0
    dut.windows_on.value = 0
    bench = PackBench(dut)

    jobs = [
        (1, 1, 0xB005, 0x3C),  # comb
        (1, 0, 0x0010, 0x41),  # single tone
        (1, 1, 0xFFFF, 0x07),  # every slot of the build
    ]
    for enable, comb, mask, tag in jobs:
        row_points = bin(mask & ((1 << num_slots) - 1)).count("1") if comb else 1
        rows = make_rows(25, row_points, first_step=random.randrange(100))
        await bench.start_job(enable, comb, mask, tag)
        bench.out.clear()
        bench.queue_rows(rows)
        expected = trace_records(rows, row_points, tag)
        for _ in range(20000):
            if len(bench.out) >= len(expected) and not bench.points:
                break
            await bench.cycle()
        assert bench.out == expected, f"job mask 0x{mask:04x}: {len(bench.out)} beats, {len(expected)} expected"

    # Disabled trace: points are taken and nothing is written
    await bench.start_job(0, 1, 0x00FF, 0x55)
    bench.out.clear()
    bench.queue_rows(make_rows(10, 8))
    for _ in range(2000):
        await bench.cycle()
    assert not bench.points and not bench.out, "disabled trace wrote records or stalled"

    # Halt in the middle of a row drops it
    await bench.start_job(1, 1, 0x000F, 0x21)
    bench.out.clear()
    bench.queue_rows(make_rows(3, 4))
    for _ in range(1000):
        if len(bench.points) <= 6:
            break
        await bench.cycle()
    assert len(bench.points) <= 6, "points not taken before the halt"
    bench.points.clear()
    bench.holding = False
    bench.halt = True
    await bench.cycle(out_chance=0.0)
    await bench.cycle()
    await bench.cycle()
    assert not int(dut.rec_valid.value), "records left after the halt"
    await bench.start_job(1, 1, 0x000F, 0x22)
    bench.out.clear()
    rows = make_rows(5, 4)
    bench.queue_rows(rows)
    expected = trace_records(rows, 4, 0x22)
    for _ in range(5000):
        if len(bench.out) >= len(expected) and not bench.points:
            break
        await bench.cycle()
    assert bench.out == expected, "records after the halt"

    # A comb's own rows, then a re-search window whose points walk the grid
    # positions one at a time and make rows of one point each
    mask = 0x0F0F & ((1 << num_slots) - 1)
    row_points = bin(mask).count("1")
    await bench.start_job(1, 1, mask, 0x5A)
    bench.out.clear()
    rows = make_rows(6, row_points)
    bench.queue_rows(rows)
    expected = trace_records(rows, row_points, 0x5A)
    for _ in range(5000):
        if len(bench.out) >= len(expected) and not bench.points:
            break
        await bench.cycle()
    assert bench.out == expected, "comb rows before the window pass"
    await RisingEdge(dut.clk)
    dut.windows_on.value = 1
    window = [(step, [random.getrandbits(64)]) for step in (62, 63, 0, 1, 2)]
    positions = [1, 1, 2, 2, 2]
    for (step, words), slot_pos in zip(window, positions):
        bench.points.append((slot_pos, step, words[0]))
    expected = trace_records(rows, row_points, 0x5A) + trace_records(window, 1, 0x5A)
    for _ in range(5000):
        if len(bench.out) >= len(expected) and not bench.points:
            break
        await bench.cycle()
    assert bench.out == expected, "window rows are not one point each"
    await RisingEdge(dut.clk)
    dut.windows_on.value = 0


# RECORD MERGER

class MuxBench:
    def __init__(self, dut, inputs):
        self.dut = dut
        self.inputs = inputs
        self.queues = [deque() for _ in range(inputs)]
        self.beat = [0] * inputs
        self.holding = [False] * inputs
        self.sent = [[] for _ in range(inputs)]
        self.out = []
        self.flush = False

    def push(self, source, length):
        words = [(source << 60) | (len(self.sent[source]) << 40) | (n << 32) | random.getrandbits(32)
                 for n in range(length)]
        self.queues[source].append(words)
        self.sent[source].append(words)

    async def cycle(self, in_chance=0.5, out_chance=0.6):
        dut = self.dut
        await RisingEdge(dut.clk)
        valid = 0
        data = 0
        last = 0
        for source in range(self.inputs):
            if self.queues[source] and (self.holding[source] or random.random() < in_chance):
                self.holding[source] = True
                words = self.queues[source][0]
                valid |= 1 << source
                data |= words[self.beat[source]] << (64 * source)
                last |= int(self.beat[source] == len(words) - 1) << source
        dut.in_valid.value = valid
        dut.in_data.value = data
        dut.in_last.value = last
        dut.out_ready.value = int(random.random() < out_chance)
        dut.flush.value = int(self.flush)
        self.flush = False
        await ReadOnly()
        ready = int(dut.in_ready.value)
        for source in range(self.inputs):
            if (valid >> source) & 1 and (ready >> source) & 1:
                self.holding[source] = False
                self.beat[source] += 1
                if self.beat[source] == len(self.queues[source][0]):
                    self.queues[source].popleft()
                    self.beat[source] = 0
        if int(dut.out_valid.value) and int(dut.out_ready.value):
            self.out.append((int(dut.out_data.value), int(dut.out_last.value)))


def split_records(beats):
    records = []
    current = []
    for data, last in beats:
        current.append(data)
        if last:
            records.append(current)
            current = []
    return records, current


@cocotb.test()
async def records_merge_whole_and_in_turn(dut):
    inputs = int(dut.INPUTS.value)
    await reset(dut, 20000)
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.flush.value = 0
    bench = MuxBench(dut, inputs)
    for _ in range(60):
        for source in range(inputs):
            bench.push(source, random.randint(1, 8))
    total = sum(len(words) for source in bench.sent for words in source)
    for _ in range(40000):
        if len(bench.out) == total:
            break
        await bench.cycle()
    records, partial = split_records(bench.out)
    assert not partial, "output ended inside a record"
    for source in range(inputs):
        mine = [words for words in records if words[0] >> 60 == source]
        assert mine == bench.sent[source], f"input {source} records changed, lost or reordered"
        for words in records:
            assert len({word >> 60 for word in words}) == 1, "a record mixes inputs"

    # Round robin with every input busy: no input waits for more than one record of each other input
    bench.out.clear()
    for source in range(inputs):
        bench.sent[source].clear()
    for _ in range(20):
        for source in range(inputs):
            bench.push(source, 3)
    total = 20 * inputs * 3
    for _ in range(20000):
        if len(bench.out) == total:
            break
        await bench.cycle(in_chance=1.0, out_chance=1.0)
    records, _ = split_records(bench.out)
    order = [words[0] >> 60 for words in records]
    for start in range(0, len(order) - inputs + 1):
        window = order[start:start + inputs]
        assert len(set(window)) == inputs, f"grant order {order[:3 * inputs]} is not round robin"

    # Flush in the middle of a record, then clean records again
    for source in range(inputs):
        bench.push(source, 8)
    for _ in range(6):
        await bench.cycle(in_chance=1.0, out_chance=0.0)
    bench.flush = True
    for source in range(inputs):
        bench.queues[source].clear()
        bench.beat[source] = 0
        bench.holding[source] = False
    await bench.cycle(out_chance=0.0)
    await bench.cycle(out_chance=0.0)
    assert not int(dut.out_valid.value), "beats left after the flush"
    bench.out.clear()
    for source in range(inputs):
        bench.sent[source].clear()
        bench.push(source, 5)
    for _ in range(5000):
        if len(bench.out) == 5 * inputs:
            break
        await bench.cycle()
    records, partial = split_records(bench.out)
    assert not partial and len(records) == inputs
    for source in range(inputs):
        assert [w for w in records if w[0] >> 60 == source] == bench.sent[source]


SOURCES = ["rtl/pkg/lr_pkg.sv", "rtl/if/lr_stream_if.sv", "rtl/if/lr_job_if.sv", "rtl/common/lr_fifo.sv"]


@pytest.mark.parametrize("num_slots", [16, 8])
def test_trace_pack(num_slots):
    run(
        toplevel="tb_lr_trace_pack",
        sources=SOURCES + ["rtl/dma/lr_trace_pack.sv", "rtl/checkers/lr_trace_pack_checker.sv",
                           "dv/tests/dma/tb_lr_trace_pack.sv"],
        test_module="test_records",
        testcase="trace_rows_become_records",
        parameters={"NUM_SLOTS": num_slots},
        build_dir=ROOT / "build" / "dma" / f"trace_pack_{num_slots}_{simulator()}",
    )


@pytest.mark.parametrize("inputs", [3, 2])
def test_rec_mux(inputs):
    run(
        toplevel="tb_lr_rec_mux",
        sources=SOURCES + ["rtl/dma/lr_rec_mux.sv", "rtl/checkers/lr_rec_mux_checker.sv",
                           "dv/tests/dma/tb_lr_rec_mux.sv"],
        test_module="test_records",
        testcase="records_merge_whole_and_in_turn",
        parameters={"INPUTS": inputs},
        build_dir=ROOT / "build" / "dma" / f"rec_mux_{inputs}_{simulator()}",
    )
