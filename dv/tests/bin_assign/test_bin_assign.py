import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from assign_model import (
    ASSIGNED,
    EXTRA,
    FLAG_UNRELIABLE,
    MASK32,
    MATCHED,
    MERGED,
    MISSING,
    FROM_RESEARCH,
    NO_SLOT,
    RESEARCHED,
    SPACING,
    UNRELIABLE,
    WIDE,
    BinAssignModel,
    Candidate,
    Job,
    nearest_grid,
    signed32,
)
from common.runner import run, simulator

DONE_TIMEOUT = 20000
MEM_DESIGN_LIST = 3
CAND_SPACING = 4  # cycles between candidates, one DIP record each


# PACKING

def pack_fields(fields):
    """Pack (value, width) pairs, first field most significant."""
    value = 0
    for item, width in fields:
        value = value << width | (item & ((1 << width) - 1))
    return value


def pack_cand(cand):
    return pack_fields([
        (cand.freq, 32), (cand.frac, 16), (cand.depth, 32), (cand.prominence, 32),
        (cand.width, 16), (cand.step, 10), (cand.slot, 4), (cand.flags, 8),
        (getattr(cand, "noise", 0), 32),
    ])


def unpack_window(value):
    names = [("slot", 4), ("start", 32), ("points", 11), ("first_pos", 4), ("first_step", 10),
             ("repeats_log2", 3), ("last", 1)]
    result = {}
    for name, width in reversed(names):
        result[name] = value & ((1 << width) - 1)
        value >>= width
    return result


def pack_desc(job):
    control = (job.comb << 2) | (job.tag << 8) | (job.repeats_log2 << 16)
    words = [
        control,
        job.slot_mask | job.points << 16,
        job.start,
        job.step,
        0,
        0,
        0,
        job.expected | job.use_design << 7,
    ]
    return sum((word & MASK32) << (32 * index) for index, word in enumerate(words))


def pack_active(table, num_slots):
    value = 0
    for slot in range(num_slots):
        freq, amp, angle, threshold = table[slot]
        value |= pack_fields([(freq, 32), (amp, 16), (angle, 16), (threshold, 32)]) << (96 * slot)
    return value


def unpack_entry(value):
    return (value >> 64 & MASK32, value >> 48 & 0xFFFF, value >> 32 & 0xFFFF, value & MASK32)


# CANDIDATES

def at_frequency(target, job, rng, **fields):
    """A candidate whose crossing lies at the target frequency word."""
    offset = (target - job.start) & MASK32
    grid = offset // job.step
    freq = (job.start + grid * job.step) & MASK32
    frac = min(((offset - grid * job.step) << 16) // job.step, 0xFFFF)
    fields.setdefault("width", rng.randrange(24, 64))
    return Candidate(freq=freq, frac=frac, step=grid & 0x3FF, **fields)


def on_sweep(job, position, rng, **fields):
    """A candidate at a grid position with a fraction, for a step of either sign."""
    grid = int(position)
    frac = round((position - grid) * 0x10000)
    fields.setdefault("width", rng.randrange(24, 64))
    return Candidate(freq=(job.start + grid * job.step) & MASK32, frac=frac, step=grid % job.points, **fields)


def sweep_word(job, position):
    return (job.start + round(position * signed32(job.step))) & MASK32


def random_job(rng, num_slots, **overrides):
    mask = 0
    while mask & ((1 << num_slots) - 1) == 0:
        mask = rng.getrandbits(16)
    values = dict(
        tag=rng.randrange(256),
        slot_mask=mask,
        points=rng.randrange(64, 1025),
        start=rng.getrandbits(32) & 0x7FFFFFFF if rng.random() < 0.5 else -rng.randrange(1 << 30) & MASK32,
        step=rng.randrange(1 << 10, 1 << 16),
        repeats_log2=rng.randrange(5),
        comb=rng.random() < 0.5,
        expected=0,
        use_design=False,
        tolerance=0,
        min_spacing=0,
        delay=rng.getrandbits(24),
    )
    values.update(overrides)
    return Job(**values)


def span(job, num_slots):
    count = bin(job.slot_mask & ((1 << num_slots) - 1)).count("1") if job.comb else 1
    return count * job.points


# TESTBENCH

class Bench:
    def __init__(self, dut, num_slots, rng):
        self.dut = dut
        self.num_slots = num_slots
        self.rng = rng
        self.records = []
        self.beats = []
        self.windows = []
        self.nearest = []  # the planner's g* of each window taken
        self.commits = []
        self.done_count = 0
        self.drops = 0
        self.last_record_cycle = None
        self.first_commit_cycle = None
        self.done_cycle = None
        self.cycle = 0
        self.record_ready_rate = 0.7
        self.window_ready_rate = 0.5

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("job_start", "job_active", "job_halt", "cands_valid", "cands_ready", "chain_done",
                     "host_mem_wr", "window_ready", "windows_on", "records_ready"):
            getattr(dut, name).value = 0
        dut.desc_raw.value = 0
        dut.tolerance.value = 0
        dut.min_spacing.value = 0
        dut.delay.value = 0
        dut.cands_data.value = 0
        dut.host_mem_sel.value = 0
        dut.host_mem_addr.value = 0
        dut.host_mem_wdata.value = 0
        dut.tone_active.value = 0
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        # Ready changes at the falling edge, and every output is sampled after
        # it, so each sample is what the next rising edge takes.
        while True:
            await FallingEdge(dut.clk)
            self._drive_ready()
            await ReadOnly()
            self.cycle += 1
            if dut.records_valid.value and dut.records_ready.value:
                beat = int(dut.records_data.value)
                self.beats.append(beat >> 1)
                if beat & 1:
                    assert len(self.beats) == 3, f"record of {len(self.beats)} beats"
                    self.records.append(tuple(self.beats))
                    self.beats = []
                    self.last_record_cycle = self.cycle
            if dut.window_valid.value and dut.window_ready.value:
                self.windows.append(unpack_window(int(dut.window_data.value)))
                self.nearest.append(int(dut.u_dut.u_window.nearest.value))
            if dut.commit.value:
                entry = unpack_entry(int(dut.commit_entry.value))
                self.commits.append((int(dut.commit_slot.value),) + entry)
                if self.first_commit_cycle is None:
                    self.first_commit_cycle = self.cycle
            if dut.cand_drop.value:
                self.drops += 1
            if dut.assign_done.value:
                self.done_count += 1
                self.done_cycle = self.cycle

    def _drive_ready(self):
        # Random back-pressure, changed after the sampled edge
        self.dut.records_ready.value = int(self.rng.random() < self.record_ready_rate)
        self.dut.window_ready.value = int(self.rng.random() < self.window_ready_rate)

    async def load_designs(self, designs):
        dut = self.dut
        for index, value in enumerate(designs):
            await RisingEdge(dut.clk)
            dut.host_mem_wr.value = 1
            dut.host_mem_sel.value = MEM_DESIGN_LIST
            dut.host_mem_addr.value = index
            dut.host_mem_wdata.value = value & MASK32
        await RisingEdge(dut.clk)
        dut.host_mem_wr.value = 0

    async def feed(self, cands, settle=None):
        dut = self.dut
        for cand in cands:
            dut.cands_valid.value = 1
            dut.cands_data.value = pack_cand(cand)
            while True:
                ready = int(self.rng.random() < 0.6)
                dut.cands_ready.value = ready
                await RisingEdge(dut.clk)
                if ready:
                    break
            # The dip detector sends one candidate per four-beat DIP record.
            dut.cands_valid.value = 0
            dut.cands_ready.value = 0
            for _ in range(CAND_SPACING - 1 + self.rng.choice([0, 0, 1, 3])):
                await RisingEdge(dut.clk)
        dut.cands_valid.value = 0
        dut.cands_ready.value = 0
        for _ in range(self.rng.randrange(1, 4) if settle is None else settle):
            await RisingEdge(dut.clk)
        dut.chain_done.value = 1
        await RisingEdge(dut.clk)
        dut.chain_done.value = 0

    def reset_log(self):
        self.records, self.beats, self.windows, self.commits = [], [], [], []
        self.nearest = []
        self.done_count = 0
        self.drops = 0
        self.last_record_cycle = self.first_commit_cycle = self.done_cycle = None

    async def begin(self, job, active):
        dut = self.dut
        self.reset_log()
        dut.desc_raw.value = pack_desc(job)
        dut.tolerance.value = job.tolerance
        dut.min_spacing.value = job.min_spacing
        dut.delay.value = job.delay
        dut.tone_active.value = pack_active(active, self.num_slots)
        await RisingEdge(dut.clk)
        dut.job_start.value = 1
        dut.job_active.value = 1
        await RisingEdge(dut.clk)
        dut.job_start.value = 0

    async def end(self):
        await RisingEdge(self.dut.clk)
        self.dut.job_active.value = 0
        for _ in range(20):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit=DONE_TIMEOUT):
        for _ in range(limit):
            if condition():
                return True
            await RisingEdge(self.dut.clk)
        return condition()


def random_active(rng, num_slots):
    return {slot: (rng.getrandbits(32), rng.getrandbits(16), rng.getrandbits(16), rng.getrandbits(32))
            for slot in range(num_slots)}


async def run_case(bench, job, designs, first, research_for=None, label="", settle=None):
    """One search job checked against the model. research_for maps a window to its candidates."""
    rng = bench.rng
    active = random_active(rng, bench.num_slots)
    model = BinAssignModel(job, bench.num_slots, designs, active)
    if designs:
        await bench.load_designs(designs)
    await bench.begin(job, active)
    for cand in first:
        model.add(cand)
    await bench.feed(first, settle)

    windows = model.first_pass()
    if windows:
        got = await bench.wait_for(lambda: any(w["last"] for w in bench.windows))
        assert got, f"{label}: no last window"
        assert bench.windows == windows, f"{label}: windows\n got {bench.windows}\n exp {windows}"
        research = []
        for window in windows:
            research += research_for(window) if research_for else []
        for cand in research:
            model.add(cand, research=True)
        bench.window_ready_rate = 0.5
        await bench.feed(research)

    assert await bench.wait_for(lambda: bench.done_count > 0), f"{label}: no assign_done"
    for _ in range(5):
        await RisingEdge(bench.dut.clk)
    outcome = model.finish()
    assert bench.done_count == 1, f"{label}: {bench.done_count} done pulses"
    assert bench.drops == model.dropped, f"{label}: {bench.drops} drops, expected {model.dropped}"
    assert len(bench.records) == len(outcome.records), (
        f"{label}: {len(bench.records)} records, expected {len(outcome.records)}")
    for index, (got, exp) in enumerate(zip(bench.records, outcome.records)):
        assert got == exp, f"{label}: record {index}\n got {[hex(w) for w in got]}\n exp {[hex(w) for w in exp]}"
    assert bench.commits == outcome.commits, f"{label}: commits\n got {bench.commits}\n exp {outcome.commits}"
    slots = [commit[0] for commit in bench.commits]
    assert len(slots) == len(set(slots)), f"{label}: slot committed twice"
    if bench.commits:
        assert bench.first_commit_cycle > bench.last_record_cycle, f"{label}: commit before the last record"
        assert bench.done_cycle > bench.first_commit_cycle, f"{label}: done before the commits"
    if outcome.records:
        assert bench.done_cycle > bench.last_record_cycle, f"{label}: done before the records"
    await bench.end()
    return outcome


def flags_of(outcome):
    return [record[0] >> 48 for record in outcome.records]


# SCENARIOS

OUTCOMES = {"assigned": ASSIGNED, "missing": MISSING, "extra": EXTRA, "merged": MERGED, "wide": WIDE,
            "spacing": SPACING, "unreliable": UNRELIABLE, "no_slot": NO_SLOT, "researched": RESEARCHED,
            "from_research": FROM_RESEARCH}

def design_layout(rng, job, num_slots, count, gap_steps=40):
    """Ascending design frequencies on the span, at least gap_steps apart."""
    total = span(job, num_slots)
    usable = total - 2 * gap_steps
    if usable < count * gap_steps:
        return None
    picks = sorted(rng.sample(range(0, usable // gap_steps), count))
    return [(job.start + ((gap_steps + pick * gap_steps) * job.step + rng.randrange(job.step))) & MASK32
            for pick in picks]


def near(rng, value, distance):
    return (value + rng.randint(-distance, distance)) & MASK32


def num_masked(job, num_slots):
    return bin(job.slot_mask & ((1 << num_slots) - 1)).count("1")


@cocotb.test()
async def directed(dut):
    num_slots = int(dut.NUM_SLOTS.value)
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    bench = Bench(dut, num_slots, rng)
    await bench.start()
    full_mask = (1 << num_slots) - 1

    # All found
    job = random_job(rng, num_slots, slot_mask=full_mask, comb=True, points=256, use_design=True,
                     expected=num_slots, tolerance=4 * 4096, step=4096, min_spacing=8 * 4096)
    designs = design_layout(rng, job, num_slots, num_slots)
    cands = [at_frequency(near(rng, d, 3000), job, rng) for d in designs]
    rng.shuffle(cands)
    outcome = await run_case(bench, job, designs, cands, label="all found")
    assert all(f & ASSIGNED for f in flags_of(outcome)) and len(outcome.commits) == num_slots

    # One missing, found by the re-search
    job = random_job(rng, num_slots, slot_mask=full_mask, comb=True, points=200, use_design=True,
                     expected=num_slots, tolerance=4 * 4096, step=4096, min_spacing=4096)
    designs = design_layout(rng, job, num_slots, num_slots)
    lost = rng.randrange(num_slots)
    cands = [at_frequency(near(rng, d, 3000), job, rng) for n, d in enumerate(designs) if n != lost]

    def found_again(window):
        # The missing one, and a copy of a neighbour that must be dropped
        result = [at_frequency(near(rng, designs[lost], 3000), job, rng, slot=window["slot"])]
        if lost + 1 < num_slots:
            result.append(at_frequency(near(rng, designs[lost + 1], 3000), job, rng, slot=window["slot"]))
        return result

    outcome = await run_case(bench, job, designs, cands, found_again, label="one missing")
    flags = flags_of(outcome)
    assert flags[lost] & ASSIGNED and len(outcome.records) == num_slots

    # Really absent
    job = random_job(rng, num_slots, slot_mask=full_mask, use_design=True, expected=num_slots,
                     tolerance=2 * 4096, step=4096, points=1024, comb=False)
    designs = design_layout(rng, job, num_slots, num_slots, gap_steps=50)
    absent = sorted(rng.sample(range(num_slots), 3))
    cands = [at_frequency(near(rng, d, 2000), job, rng) for n, d in enumerate(designs) if n not in absent]
    outcome = await run_case(bench, job, designs, cands, lambda w: [], label="absent")
    flags = flags_of(outcome)
    assert all(flags[n] & MISSING for n in absent) and len(outcome.commits) == num_slots - 3

    # An empty first pass that ends in the cycle after the start, so that the
    # planner starts in the earliest cycle the grid size must be ready for
    job = random_job(rng, num_slots, slot_mask=full_mask, comb=True, points=300, use_design=True,
                     expected=num_slots, tolerance=4096, step=4096)
    designs = design_layout(rng, job, num_slots, num_slots)
    outcome = await run_case(bench, job, designs, [], lambda w: [], label="empty first pass", settle=0)
    assert all(f & MISSING for f in flags_of(outcome)) and not outcome.commits

    # Extra, merged by two design frequencies, wide, unreliable and spacing
    job = random_job(rng, num_slots, slot_mask=full_mask, comb=True, points=128, use_design=True,
                     expected=6, tolerance=3 * 2048, step=2048, min_spacing=4 * 2048)
    designs = design_layout(rng, job, num_slots, 6, gap_steps=30)
    designs[3] = (designs[2] + 2048) & MASK32
    designs = sorted(designs, key=lambda v: v - (1 << 32) if v >> 31 else v)
    cands = [at_frequency(near(rng, d, 500), job, rng, width=30) for n, d in enumerate(designs) if n != 3]
    cands.append(at_frequency((designs[5] + 20 * 2048) & MASK32, job, rng, width=30))  # extra
    cands.append(at_frequency((designs[0] + 2 * 2048) & MASK32, job, rng, width=90))  # wide, too close
    cands.append(at_frequency((designs[4] + 15 * 2048) & MASK32, job, rng, width=30, flags=FLAG_UNRELIABLE))
    outcome = await run_case(bench, job, designs, cands, lambda w: [], label="mixed")
    flags = flags_of(outcome)
    assert any(f & MERGED for f in flags) and any(f & EXTRA for f in flags) and any(f & UNRELIABLE for f in flags)

    # Spacing violation between two matched design frequencies
    job = random_job(rng, num_slots, slot_mask=full_mask, comb=False, points=512, use_design=True,
                     expected=3, tolerance=2048, step=4096, min_spacing=10 * 4096)
    base = (job.start + 100 * 4096) & MASK32
    designs = [base, (base + 5 * 4096) & MASK32, (base + 50 * 4096) & MASK32]
    cands = [at_frequency(d, job, rng) for d in designs]
    outcome = await run_case(bench, job, designs, cands, label="design spacing")
    flags = flags_of(outcome)
    assert flags[1] & SPACING and not flags[1] & ASSIGNED and flags[2] & ASSIGNED

    # Spacing exactly at the limit is kept, one word below it is not
    job = random_job(rng, num_slots, slot_mask=full_mask, comb=False, points=512, expected=0,
                     step=4096, min_spacing=5 * 4096)
    base = (job.start + 100 * 4096) & MASK32
    cands = [at_frequency((base + o * 4096) & MASK32, job, rng) for o in (0, 5, 9)]
    outcome = await run_case(bench, job, [], cands, label="spacing limit")
    flags = flags_of(outcome)
    assert flags[1] & ASSIGNED and flags[2] & SPACING

    # Two candidates at the same distance from a design frequency: the lower one matches
    job = random_job(rng, num_slots, slot_mask=full_mask, comb=False, points=512, use_design=True,
                     expected=1, tolerance=3 * 4096, step=4096)
    design = (job.start + 200 * 4096) & MASK32
    cands = [at_frequency((design + o * 4096) & MASK32, job, rng) for o in (2, -2)]
    outcome = await run_case(bench, job, [design], cands, label="tie")
    assert outcome.records[0][2] & MASK32 == (design - 2 * 4096) & MASK32 and flags_of(outcome)[1] & EXTRA

    # No design list: expected count, spacing, extra and unreliable
    job = random_job(rng, num_slots, slot_mask=0b1011, comb=False, points=1024, expected=3,
                     step=4096, min_spacing=6 * 4096)
    base = (job.start + 50 * 4096) & MASK32
    offsets = [0, 3, 40, 80, 120, 160]
    cands = [at_frequency((base + o * 4096) & MASK32, job, rng) for o in offsets]
    cands[4].flags = FLAG_UNRELIABLE
    outcome = await run_case(bench, job, [], cands, label="count")
    flags = flags_of(outcome)
    assert flags[1] & SPACING and flags[4] & UNRELIABLE and flags[5] & EXTRA

    # Fewer slots than resonances, and missing records without a design list
    job = random_job(rng, num_slots, slot_mask=0b101, comb=False, points=1024, expected=5, step=4096)
    cands = [at_frequency((job.start + (100 + 90 * n) * 4096) & MASK32, job, rng) for n in range(4)]
    outcome = await run_case(bench, job, [], cands, label="few slots")
    flags = flags_of(outcome)
    assert sum(1 for f in flags if f & NO_SLOT) == 2 and flags[-1] & MISSING

    # 64 candidates, no limit
    job = random_job(rng, num_slots, comb=False, points=1024, expected=0, step=8192)
    cands = [at_frequency((job.start + rng.randrange(1000) * 8192 + rng.randrange(8192)) & MASK32, job, rng)
             for _ in range(64)]
    outcome = await run_case(bench, job, [], cands, label="64 candidates")
    assert len(outcome.records) == 64

    # 90 candidates with repeated prominences: the 64 most prominent are kept
    job = random_job(rng, num_slots, comb=False, points=1024, expected=0, step=8192)
    cands = [at_frequency((job.start + rng.randrange(1000) * 8192 + rng.randrange(8192)) & MASK32, job, rng,
                          prominence=rng.choice([5, 6, 7, 1000 + rng.randrange(1000)]))
             for _ in range(90)]
    outcome = await run_case(bench, job, [], cands, label="keep the most prominent")
    assert len(outcome.records) == 64 and bench.drops == 26
    kept = {record[1] for record in outcome.records}
    for cand in cands:
        if cand.prominence >= 1000:
            assert (cand.freq | cand.frac << 32 | cand.width << 48) in kept, "a prominent candidate was dropped"

    # A full list still gives the re-search candidate a place
    job = random_job(rng, num_slots, slot_mask=1, comb=False, points=1024, use_design=True, expected=2,
                     tolerance=4000, step=8192)
    designs = [(job.start + 200 * 8192 + 100) & MASK32, (job.start + 700 * 8192 + 100) & MASK32]
    cands = [at_frequency(designs[0], job, rng, prominence=2000)]
    cands += [at_frequency((job.start + (300 + 5 * n) * 8192) & MASK32, job, rng, prominence=1000)
              for n in range(70)]
    found = lambda window: [at_frequency(designs[1], job, rng, prominence=3)]
    outcome = await run_case(bench, job, designs, cands, found, label="re-search into a full list")
    assert flags_of(outcome)[1] & FROM_RESEARCH and flags_of(outcome)[1] & MATCHED

    # Design list longer than the mask, windows at both ends of the span
    job = random_job(rng, num_slots, slot_mask=0b110, comb=True, points=100, use_design=True,
                     expected=num_slots + 3, tolerance=1000, step=5000, repeats_log2=3)
    designs = sorted(rng.sample(range(0, 199), num_slots))
    designs[0], designs[-1] = 1, 198
    designs = [(job.start + d * 5000 + 100) & MASK32 for d in sorted(set(designs))]
    designs += [(designs[-1] + 5000 * (n + 1)) & MASK32 for n in range(num_slots - len(designs))]
    cands = [at_frequency(designs[1], job, rng)]
    outcome = await run_case(bench, job, designs, cands, lambda w: [], label="edges")

    # Empty pass and a track job, which the assigner leaves alone
    job = random_job(rng, num_slots, expected=0)
    await run_case(bench, job, [], [], label="empty")
    track = random_job(rng, num_slots)
    dut.desc_raw.value = pack_desc(track) | 1
    bench.reset_log()
    await RisingEdge(dut.clk)
    dut.job_start.value = 1
    dut.job_active.value = 1
    await RisingEdge(dut.clk)
    dut.job_start.value = 0
    await bench.feed([at_frequency(track.start, track, rng)])
    for _ in range(200):
        await RisingEdge(dut.clk)
    assert bench.done_count == 0 and not bench.records and not bench.commits, "track job touched"
    await bench.end()


# RE-SEARCH WINDOW PLACEMENT
# Windows are checked against the model, and their first grid index and the
# planner's g* against values worked out from the specification's rule.

def window_first(window, job):
    return window["first_pos"] * job.points + window["first_step"]


async def research_across(bench, job, label):
    """Resonators at steps 20, 20.25, 45 and 110 of five design positions, the one at 110 missed."""
    rng = bench.rng
    positions = [20, 20.25, 45, 70, 110]
    designs = sorted((sweep_word(job, x) for x in positions), key=signed32)
    index = {x: designs.index(sweep_word(job, x)) for x in positions}
    cands = [on_sweep(job, x, rng) for x in (20, 20.25, 45)]

    def found(window):
        first = window_first(window, job)
        return [on_sweep(job, 110, rng, slot=window["slot"])] if first <= 110 < first + window["points"] else []

    outcome = await run_case(bench, job, designs, cands, found, label=label)
    grid = job.points
    expected = {70: min(max(70 - 32, 0), grid - 64), 110: min(max(110 - 32, 0), grid - 64)}
    order = sorted(expected, key=lambda x: index[x])
    firsts = [window_first(window, job) for window in outcome.windows]
    assert firsts == [expected[x] for x in order], f"{label}: windows start at grid {firsts}"
    assert bench.nearest == order, f"{label}: g* {bench.nearest}"
    flags = flags_of(outcome)
    want = MATCHED | ASSIGNED | RESEARCHED | FROM_RESEARCH
    assert flags[index[110]] & want == want, f"{label}: step 110 outcome {flags[index[110]]:#x}"
    assert flags[index[70]] & (MISSING | RESEARCHED) == MISSING | RESEARCHED, f"{label}: step 70 outcome"


async def window_edges(bench, job, cases, label):
    """Every design frequency missing: cases are (design word, g* by the specification)."""
    cases = sorted(cases, key=lambda case: signed32(case[0]))
    designs = [word for word, _ in cases]
    grid = span(job, bench.num_slots)
    for word, nearest in cases:
        assert nearest_grid(word, job, grid) == nearest, f"{label}: model g* of {word:#010x}"
    outcome = await run_case(bench, job, designs, [], lambda window: [], label=label)
    assert bench.nearest == [nearest for _, nearest in cases], f"{label}: g* {bench.nearest}"
    for window, (word, nearest) in zip(outcome.windows, cases):
        first = 0 if grid <= 64 else min(max(nearest - 32, 0), grid - 64)
        assert window_first(window, job) == first, f"{label}: window of {word:#010x} at {window_first(window, job)}"
        assert window["start"] == (job.start + first * job.step) & MASK32, f"{label}: window start of {word:#010x}"


MAGNITUDE = 5 << 20
HALF_TURN = 1 << 31


async def window_bench(dut, salt):
    num_slots = int(dut.NUM_SLOTS.value)
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + salt)
    bench = Bench(dut, num_slots, rng)
    await bench.start()
    return bench


def window_job(rng, num_slots, step, start, points, expected, **overrides):
    values = dict(slot_mask=(1 << num_slots) - 1, comb=False, points=points, start=start, step=step & MASK32,
                  use_design=True, expected=expected, tolerance=min(2 * abs(signed32(step)), MASK32),
                  min_spacing=0)
    values.update(overrides)
    return random_job(rng, num_slots, **values)


@cocotb.test()
async def research_downward(dut):
    """A downward sweep on one side of 2^31, its missing resonance at step 110."""
    bench = await window_bench(dut, 17)
    job = window_job(bench.rng, bench.num_slots, -MAGNITUDE, 0x6000_0000, 128, 5, slot_mask=0b1111)
    await research_across(bench, job, "downward")


@cocotb.test()
async def research_across_half_turn(dut):
    """An upward sweep that crosses 2^31 at step 30, so later design words are negative."""
    bench = await window_bench(dut, 19)
    start = HALF_TURN - int(30.5 * MAGNITUDE)
    job = window_job(bench.rng, bench.num_slots, MAGNITUDE, start, 128, 5, slot_mask=0b1111)
    await research_across(bench, job, "across 2^31")


@cocotb.test()
async def window_downward_edges(dut):
    """Half a step rounds up, beyond the last point clamps, a distance of -2^31 lies ahead."""
    bench = await window_bench(dut, 23)
    start = 0x6000_0000
    half = start - 100 * MAGNITUDE - MAGNITUDE // 2
    cases = [
        (half & MASK32, 101),
        ((half + 1) & MASK32, 100),
        ((start - 255 * MAGNITUDE - MAGNITUDE // 2) & MASK32, 255),
        ((start - 33 * MAGNITUDE) & MASK32, 33),
        ((start + HALF_TURN) & MASK32, 255),
        ((start + HALF_TURN - 1) & MASK32, 0),
        ((start + MAGNITUDE) & MASK32, 0),
        (start, 0),
    ]
    job = window_job(bench.rng, bench.num_slots, -MAGNITUDE, start, 256, len(cases))
    await window_edges(bench, job, cases, "downward edges")


@cocotb.test()
async def window_upward_edges(dut):
    """A distance of -2^31 lies behind the start, and 2^31 - 1 beyond the last point."""
    bench = await window_bench(dut, 29)
    start = 0x1000_0000
    half = start + 100 * MAGNITUDE + MAGNITUDE // 2
    cases = [
        (half & MASK32, 101),
        ((half - 1) & MASK32, 100),
        ((start + 255 * MAGNITUDE + MAGNITUDE // 2) & MASK32, 255),
        ((start + 33 * MAGNITUDE) & MASK32, 33),
        ((start + HALF_TURN) & MASK32, 0),
        ((start + HALF_TURN - 1) & MASK32, 255),
        ((start - 1) & MASK32, 0),
    ]
    job = window_job(bench.rng, bench.num_slots, MAGNITUDE, start, 256, len(cases))
    await window_edges(bench, job, cases, "upward edges")


@cocotb.test()
async def window_half_turn_step(dut):
    """A step word of 2^31 is downward with a magnitude of 2^31."""
    bench = await window_bench(dut, 31)
    start = 0x1000_0000
    cases = [
        ((start + HALF_TURN) & MASK32, 1),
        ((start + HALF_TURN + 1) & MASK32, 1),
        ((start - (1 << 30)) & MASK32, 1),
        ((start - (1 << 30) + 1) & MASK32, 0),
        ((start + 1) & MASK32, 0),
        (start, 0),
    ]
    job = window_job(bench.rng, bench.num_slots, HALF_TURN, start, 128, len(cases))
    await window_edges(bench, job, cases, "step of 2^31")


@cocotb.test()
async def window_zero_step(dut):
    """A step of 0 gives G - 1 unless the distance is negative."""
    bench = await window_bench(dut, 37)
    start = 0x2000_0000
    cases = [
        (start + 5, 127),
        (start, 127),
        (start - 1, 0),
        ((start + 0x7000_0000) & MASK32, 127),
        ((start + HALF_TURN) & MASK32, 0),
    ]
    job = window_job(bench.rng, bench.num_slots, 0, start, 128, len(cases), tolerance=0)
    await window_edges(bench, job, cases, "step of 0")


@cocotb.test()
async def halt_and_restart(dut):
    num_slots = int(dut.NUM_SLOTS.value)
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 7)
    bench = Bench(dut, num_slots, rng)
    await bench.start()
    job = random_job(rng, num_slots, comb=False, points=1024, expected=0, step=4096)
    cands = [at_frequency((job.start + (10 + 20 * n) * 4096) & MASK32, job, rng) for n in range(8)]
    await bench.begin(job, random_active(rng, num_slots))
    bench.record_ready_rate = 0.1
    await bench.feed(cands)
    assert await bench.wait_for(lambda: len(bench.records) >= 2)
    dut.job_halt.value = 1
    await RisingEdge(dut.clk)
    dut.job_halt.value = 0
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert not dut.records_valid.value, "records after halt"
    assert bench.commits == [] and bench.done_count == 0, "commit or done after a halt before the commits"
    await bench.end()
    bench.record_ready_rate = 0.7
    job = random_job(rng, num_slots, comb=False, points=1024, expected=2, step=4096)
    cands = [at_frequency((job.start + (10 + 20 * n) * 4096) & MASK32, job, rng) for n in range(3)]
    await run_case(bench, job, [], cands, label="after halt")

    # Halt at the first commit: the rest of the commits still follow
    full_mask = (1 << num_slots) - 1
    job = random_job(rng, num_slots, slot_mask=full_mask, comb=False, points=1024, expected=0, step=4096)
    cands = [at_frequency((job.start + (10 + 30 * n) * 4096) & MASK32, job, rng) for n in range(num_slots)]
    active = random_active(rng, num_slots)
    model = BinAssignModel(job, num_slots, [], active)
    for cand in cands:
        model.add(cand)
    await bench.begin(job, active)
    await bench.feed(cands)
    assert await bench.wait_for(lambda: bool(bench.commits)), "no commit"
    dut.job_halt.value = 1
    await RisingEdge(dut.clk)
    dut.job_halt.value = 0
    for _ in range(100):
        await RisingEdge(dut.clk)
    outcome = model.finish()
    assert bench.commits == outcome.commits, "commits cut by a halt"
    assert bench.done_count == 0, "assign_done after a halt"
    await bench.end()

    # Halt while a re-search window waits for the sequencer
    job = random_job(rng, num_slots, comb=False, points=1024, use_design=True, expected=2,
                     tolerance=4096, step=4096)
    designs = [(job.start + 100 * 4096) & MASK32, (job.start + 400 * 4096) & MASK32]
    await bench.load_designs(designs)
    await bench.begin(job, random_active(rng, num_slots))
    bench.window_ready_rate = 0.0
    await bench.feed([at_frequency(designs[0], job, rng)])
    assert await bench.wait_for(lambda: bool(dut.window_valid.value)), "no window offered"
    dut.job_halt.value = 1
    await RisingEdge(dut.clk)
    dut.job_halt.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    bench.window_ready_rate = 1.0
    for _ in range(200):
        await RisingEdge(dut.clk)
        assert not dut.window_valid.value, "window offered after a halt"
    assert bench.windows == [] and not bench.records and not bench.commits and bench.done_count == 0
    await bench.end()
    bench.window_ready_rate = 0.5
    job = random_job(rng, num_slots, comb=False, points=1024, expected=0, step=4096)
    await run_case(bench, job, [], [at_frequency(job.start, job, rng)], label="after halted window")


STATE_COMMIT = 6  # lr_bin_assign state_e


@cocotb.test()
async def halt_early_in_commits(dut):
    """A halt in the first cycles of a commit sequence over every slot.

    Every commit still follows, idle stays low until the last one has left
    the committer, and no commit comes once idle is high. At 16 slots the
    sequence outlasts the error monitor's 16-cycle guard.
    """
    num_slots = int(dut.NUM_SLOTS.value)
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 13)
    bench = Bench(dut, num_slots, rng)
    await bench.start()
    full_mask = (1 << num_slots) - 1

    for delay in (0, 1, 2):
        job = random_job(rng, num_slots, slot_mask=full_mask, comb=False, points=1024, expected=0, step=4096)
        cands = [at_frequency((job.start + (10 + 30 * n) * 4096) & MASK32, job, rng) for n in range(num_slots)]
        active = random_active(rng, num_slots)
        model = BinAssignModel(job, num_slots, [], active)
        for cand in cands:
            model.add(cand)
        await bench.begin(job, active)
        await bench.feed(cands)
        assert await bench.wait_for(lambda: int(dut.u_dut.state.value) == STATE_COMMIT), "no commit sequence"
        for _ in range(delay):
            await RisingEdge(dut.clk)
        dut.job_halt.value = 1
        await RisingEdge(dut.clk)
        dut.job_halt.value = 0

        # Cycles counted from the one after the halt cycle
        idle_cycle = None
        commit_cycles = []
        for cycle in range(100):
            await ReadOnly()
            if dut.commit.value:
                commit_cycles.append(cycle)
                assert idle_cycle is None, f"commit {cycle - idle_cycle} cycles after idle rose (delay {delay})"
            if dut.idle.value and idle_cycle is None:
                idle_cycle = cycle
            if idle_cycle is not None:
                assert dut.idle.value, f"idle fell again without a start (delay {delay})"
            await RisingEdge(dut.clk)

        outcome = model.finish()
        assert bench.commits == outcome.commits, f"commits cut by a halt (delay {delay})"
        assert len(commit_cycles) == num_slots, f"{len(commit_cycles)} commits after the halt (delay {delay})"
        assert idle_cycle is not None, f"idle never rose after the halt (delay {delay})"
        assert idle_cycle > commit_cycles[-1], f"idle rose before the last commit (delay {delay})"
        assert bench.done_count == 0, "assign_done after a halt"
        if num_slots == 16:
            assert commit_cycles[-1] >= 16, \
                f"last commit {commit_cycles[-1]} cycles after the halt, within the guard (delay {delay})"
        dut._log.info(f"halt {delay} cycles into the commits: last commit at +{commit_cycles[-1]}, "
                      f"idle at +{idle_cycle}")
        await bench.end()


@cocotb.test()
async def reset_in_traffic(dut):
    num_slots = int(dut.NUM_SLOTS.value)
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 11)
    bench = Bench(dut, num_slots, rng)
    await bench.start()
    job = random_job(rng, num_slots, comb=False, points=1024, expected=0, step=4096)
    cands = [at_frequency((job.start + (10 + 20 * n) * 4096) & MASK32, job, rng) for n in range(8)]
    await bench.begin(job, random_active(rng, num_slots))
    bench.record_ready_rate = 0.2
    await bench.feed(cands)
    assert await bench.wait_for(lambda: len(bench.records) >= 1)
    dut.rst_n.value = 0
    dut.job_active.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.reset_log()
    # A new job starts in the first cycle after reset
    bench.record_ready_rate = 0.7
    job = random_job(rng, num_slots, comb=False, points=1024, expected=3, step=4096)
    cands = [at_frequency((job.start + (10 + 20 * n) * 4096) & MASK32, job, rng) for n in range(4)]
    active = random_active(rng, num_slots)
    model = BinAssignModel(job, num_slots, [], active)
    dut.desc_raw.value = pack_desc(job)
    dut.min_spacing.value = 0
    dut.delay.value = job.delay
    dut.tone_active.value = pack_active(active, num_slots)
    dut.job_start.value = 1
    dut.job_active.value = 1
    await RisingEdge(dut.clk)
    dut.job_start.value = 0
    for cand in cands:
        model.add(cand)
    await bench.feed(cands)
    assert await bench.wait_for(lambda: bench.done_count > 0), "no assign_done after reset"
    for _ in range(5):
        await RisingEdge(dut.clk)
    outcome = model.finish()
    assert bench.records == outcome.records, "records after reset"
    assert bench.commits == outcome.commits, "commits after reset"
    await bench.end()


@cocotb.test()
async def random_jobs(dut):
    num_slots = int(dut.NUM_SLOTS.value)
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 13)
    bench = Bench(dut, num_slots, rng)
    await bench.start()
    seen = dict.fromkeys(OUTCOMES, 0)
    windows = 0
    for trial in range(int(os.environ.get("ASSIGN_JOBS", "25"))):
        use_design = rng.random() < 0.6
        step = rng.randrange(1 << 10, 1 << 15)
        job = random_job(rng, num_slots, step=step, use_design=use_design,
                         tolerance=rng.randrange(step // 4, 4 * step),
                         min_spacing=rng.choice([0, step, 5 * step, 20 * step]))
        count = rng.randrange(1, num_slots + 1)
        job.expected = count if use_design else rng.randrange(0, num_slots + 4)
        designs = design_layout(rng, job, num_slots, count, gap_steps=rng.choice([3, 10, 40])) or []
        if use_design and not designs:
            job.use_design = False
        if job.use_design and rng.random() < 0.4 and len(designs) < num_slots:
            # A second design frequency beside one that gets a candidate, so both match it
            twin = rng.randrange(len(designs))
            designs.insert(twin + 1, (designs[twin] + rng.randrange(1, max(2, job.tolerance // 2))) & MASK32)
            job.expected = len(designs)
        cands = []
        for d in designs:
            roll = rng.random()
            if roll < 0.75:
                width = rng.randrange(100, 200) if rng.random() < 0.1 else rng.randrange(24, 64)
                cands.append(at_frequency(near(rng, d, job.tolerance), job, rng, width=width))
            elif roll < 0.85:
                cands.append(at_frequency(near(rng, d, job.tolerance), job, rng, flags=FLAG_UNRELIABLE))
        total = span(job, num_slots)
        while len(cands) < min(64, len(designs) + rng.randrange(0, 12)):
            cands.append(at_frequency((job.start + rng.randrange(total) * job.step) & MASK32, job, rng,
                                      flags=FLAG_UNRELIABLE if rng.random() < 0.15 else 0))
        rng.shuffle(cands)

        def research(window, designs=designs, job=job):
            result = []
            for d in designs:
                if rng.random() < 0.5:
                    result.append(at_frequency(near(rng, d, job.tolerance * 2), job, rng, slot=window["slot"]))
            return result[:3]

        outcome = await run_case(bench, job, designs if job.use_design else [], cands, research,
                                 label=f"random {trial}")
        windows += len(outcome.windows)
        for flags in flags_of(outcome):
            for name, bit in OUTCOMES.items():
                seen[name] += bool(flags & bit)
    dut._log.info(f"random jobs: {windows} windows, outcomes {seen}")
    assert windows > 0 and all(seen.values()), f"random jobs left an outcome unexercised: {seen}"


# RUNNER

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"


def _sources():
    files = [RTL / "pkg" / "lr_pkg.sv"]
    files += sorted((RTL / "if").glob("*.sv"))
    files += [RTL / line.strip() for line in (RTL / "assign" / "files.f").read_text().splitlines() if line.strip()]
    files += [RTL / "checkers" / name for name in ("lr_stream_checker.sv", "lr_bin_assign_checker.sv")]
    files.append(Path(__file__).parent / "lr_bin_assign_tb.sv")
    return [str(path) for path in files]


@pytest.mark.parametrize("num_slots", [16, 8])
def test_bin_assign(num_slots):
    sim = simulator()
    extra = ["-Wno-SYMRSVDWORD"] if sim == "verilator" else []
    run(
        toplevel="lr_bin_assign_tb",
        sources=_sources(),
        test_module="test_bin_assign",
        test_dir=Path(__file__).parent,
        build_dir=ROOT / "build" / "bin_assign" / f"slots{num_slots}_{sim}",
        parameters={"NUM_SLOTS": num_slots},
        extra_args=extra,
        timeout=1800,
    )
