import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.runner import ROOT, run, simulator

ROWS = 1024
VALUE_BITS = 16
BURST_ROWS = 8  # rows of the first read burst, one per cycle
BURST_GAP = 4  # idle cycles before the next burst, as between two plays
STREAM_START = -12  # first host load of the stream before the first read
OFFSETS = range(-6, BURST_ROWS + 2)  # cycle of the swept load from the first read
BASES = (250, 1020, 509, 0)  # bursts across a bank border and the wrap


# MODEL

class RowModel:
    """Rows as the host loaded them. A read sees every load of its own or an earlier cycle."""

    def __init__(self, num_slots):
        self.pairs = num_slots // 2
        self.rows = {}

    def load(self, row, pair, word):
        self.rows.setdefault(row, [None] * self.pairs)[pair] = word

    def known(self, row):
        return self.rows.get(row, [None] * self.pairs)


# DRIVER

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.row_bits = len(dut.read_data)
        self.num_slots = self.row_bits // VALUE_BITS
        self.pairs = self.num_slots // 2
        self.pair_bits = (self.pairs - 1).bit_length()
        self.model = RowModel(self.num_slots)
        self.cycle = 0
        self.loads = {}  # cycle: (row, pair, word)
        self.reads = {}  # cycle: row
        self.checked = 0
        self.scenario = "preload"
        self.failures = {}  # scenario: first wrong read

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.load.value = 0
        self.dut.load_addr.value = 0
        self.dut.load_data.value = 0
        self.dut.read.value = 0
        self.dut.read_row.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def plan_load(self, cycle, row, pair, word):
        assert cycle not in self.loads, "two loads planned in one cycle"
        self.loads[cycle] = (row, pair, word)

    def plan_read(self, cycle, row):
        self.reads[cycle] = row % ROWS

    async def run(self, until):
        """Drive the planned cycles up to until and check each read against the model."""
        pending = None
        while self.cycle < until:
            await FallingEdge(self.dut.clk)
            if pending is not None:
                self.check(*pending)
                pending = None
            load = self.loads.pop(self.cycle, None)
            read = self.reads.pop(self.cycle, None)
            self.dut.load.value = int(load is not None)
            if load is not None:
                row, pair, word = load
                self.dut.load_addr.value = (row << self.pair_bits) | pair
                self.dut.load_data.value = word
                self.model.load(row, pair, word)
            self.dut.read.value = int(read is not None)
            if read is not None:
                self.dut.read_row.value = read
                pending = (self.cycle, read, list(self.model.known(read)))
            self.cycle += 1
        await FallingEdge(self.dut.clk)
        self.dut.load.value = 0
        self.dut.read.value = 0
        if pending is not None:
            self.check(*pending)

    def check(self, cycle, row, expected):
        data = int(self.dut.read_data.value)
        for pair, word in enumerate(expected):
            if word is None:
                continue
            got = (data >> (32 * pair)) & 0xFFFF_FFFF
            if got != word:
                message = f"cycle {cycle}: row {row} pair {pair} read 0x{got:08x}, the host loaded 0x{word:08x}"
                self.failures.setdefault(self.scenario, message)
                # Take the row as read, so that a lost word counts in its own scenario only
                self.model.load(row, pair, got)
        self.checked += 1

    def assert_clean(self):
        assert not self.loads and not self.reads, "planned cycles left over"
        for scenario, message in self.failures.items():
            self.dut._log.error("%s: %s", scenario, message)
        assert not self.failures, f"wrong rows read in {len(self.failures)} scenarios: {', '.join(self.failures)}"


# TESTS

async def preload(bench, rows, rng):
    """Every pair of the rows, one load every second cycle as APB allows."""
    cycle = bench.cycle
    for row in rows:
        for pair in range(bench.pairs):
            bench.plan_load(cycle, row % ROWS, pair, rng.getrandbits(32))
            cycle += 2
    await bench.run(cycle + 2)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def load_around_first_read(dut):
    """A host load in every cycle from before the first row read of a burst to after it."""
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    bench = Bench(dut)
    await bench.start()
    for base in BASES:
        await preload(bench, range(base - 2, base + BURST_ROWS + 4), rng)

    targets = {
        "first": 0,  # the burst's first row
        "later": 5,  # a row read in the burst after the load
        "after": BURST_ROWS + 1,  # a row read only in the next burst
    }
    scenarios = 0
    for offset in OFFSETS:
        for name, target in targets.items():
            base = BASES[scenarios % len(BASES)]
            first = bench.cycle + 16
            bench.scenario = f"offset {offset} {name}"

            # Host stream up to the swept load or the first read
            last_stream = min(first + offset - 2, first - 2)
            for cycle in range(first + STREAM_START, last_stream + 1, 2):
                row = base + rng.randrange(-2, BURST_ROWS + 4)
                bench.plan_load(cycle, row % ROWS, rng.randrange(bench.pairs), rng.getrandbits(32))
            bench.plan_load(first + offset, (base + target) % ROWS, rng.randrange(bench.pairs), rng.getrandbits(32))

            # Two bursts of row reads
            for index in range(BURST_ROWS):
                bench.plan_read(first + index, base + index)
            second = first + BURST_ROWS + BURST_GAP
            for index in range(BURST_ROWS + 2):
                bench.plan_read(second + index, base + index)
            await bench.run(second + BURST_ROWS + 2 + 6)
            scenarios += 1

    # Every loaded row read back at the end
    bench.scenario = "read back"
    cycle = bench.cycle
    for row in sorted(bench.model.rows):
        bench.plan_read(cycle, row)
        cycle += 1
    await bench.run(cycle + 2)
    dut._log.info("%d scenarios, %d reads checked", scenarios, bench.checked)
    bench.assert_clean()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def load_in_read_stream(dut):
    """Single loads at random cycles of a long burst, each written back after the burst."""
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 1)
    bench = Bench(dut)
    await bench.start()
    base = 700
    length = 200
    await preload(bench, range(base, base + length), rng)
    for burst in range(6):
        first = bench.cycle + 4
        bench.scenario = f"burst {burst}"
        load_cycle = first + rng.randrange(-1, length)
        bench.plan_load(load_cycle, base + rng.randrange(length), rng.randrange(bench.pairs), rng.getrandbits(32))
        for index in range(length):
            bench.plan_read(first + index, base + index)
        for index in range(length):
            bench.plan_read(first + length + BURST_GAP + index, base + index)
        await bench.run(first + 2 * length + BURST_GAP + 4)
    dut._log.info("%d reads checked", bench.checked)
    bench.assert_clean()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def random_loads_and_reads(dut):
    """Random row reads on a few rows, and a load whenever the loader can take one."""
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 2)
    bench = Bench(dut)
    await bench.start()
    rows = [255, 256, 511, 1023, 0, 40]
    await preload(bench, rows, rng)
    bench.scenario = "random"
    start = bench.cycle
    cycles = 4000
    reading = [False] * cycles
    density = 0.0
    for index in range(cycles):
        if index % 200 == 0:
            density = rng.choice([0.0, 0.3, 0.6, 0.9, 1.0])
        reading[index] = rng.random() < density

    # A word is written by the second of two cycles without a read, from
    # its own cycle on, and the next word may come in the cycle after.
    free_from = 0
    loads = 0
    for index in range(cycles):
        if reading[index]:
            bench.plan_read(start + index, rng.choice(rows))
        if index >= free_from and rng.random() < 0.5:
            bench.plan_load(start + index, rng.choice(rows), rng.randrange(bench.pairs), rng.getrandbits(32))
            loads += 1
            written = index + 1
            while written < cycles and (reading[written - 1] or reading[written]):
                written += 1
            free_from = written + 1
    for index, row in enumerate(rows):
        bench.plan_read(start + cycles + 4 + index, row)
    await bench.run(start + cycles + 4 + len(rows) + 2)
    dut._log.info("%d loads, %d reads checked", loads, bench.checked)
    bench.assert_clean()


# RUNNER

def _sources():
    # LR_RTL_ROOT names another tree, for a run against a copy
    rtl = Path(os.environ.get("LR_RTL_ROOT", ROOT / "rtl"))
    files = [
        rtl / "pkg" / "lr_pkg.sv",
        rtl / "common" / "lr_ram_sp.sv",
        rtl / "readout" / "lr_readout_mem.sv",
        rtl / "checkers" / "lr_readout_mem_checker.sv",
    ]
    return [str(path) for path in files]


@pytest.mark.parametrize("num_slots", [16, 8])
def test_readout_mem(num_slots):
    sim = simulator()
    tree = os.environ.get("LR_RTL_ROOT")
    name = f"slots{num_slots}_{sim}" + ("_" + Path(tree).parent.name if tree else "")
    run(
        toplevel="lr_readout_mem",
        sources=_sources(),
        test_module="test_readout_mem",
        test_dir=Path(__file__).parent,
        build_dir=ROOT / "build" / "readout_mem" / name,
        parameters={"NUM_SLOTS": num_slots},
    )
