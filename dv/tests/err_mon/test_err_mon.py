import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from common.runner import run, simulator

REC_ERROR = 0x05
REC_DONE = 0x06
ERROR_WORDS = 4
DONE_WORDS = 2
STATUS_OK = 0
STATUS_HOST_ABORT = 1
STATUS_WATCHDOG = 2
FLAG_WATCHDOG = 1 << 36  # error record word 3
FLAG_HOST_ABORT = 1 << 40
COUNT_MAX = 0xFFFF
RECORD_TIMEOUT = 2000  # cycles from the end of the traffic to done
GUARD_CYCLES = 16
UNITS_BUSY = 40  # cycles with a unit busy after the halt, well past the guard
CLOCK_NS = 10

# Interface specification, section Records and rings: a slot's data of n
# points gives at most floor(n / 2) crossings and one start candidate. A
# search has one slot's data of up to 1,024 points per slot and one re-search
# window of 64 points per design index, a track job up to three windows of
# P, 2P and 2P points per slot with P at most 512.
MAX_POINTS = 1024
MAX_TRACK_POINTS = 512
RESEARCH_POINTS = 64


def window_candidates(points):
    return points // 2 + 1


def search_bound(slots):
    return slots * (window_candidates(MAX_POINTS) + window_candidates(RESEARCH_POINTS))


def track_bound(slots):
    return slots * (window_candidates(MAX_TRACK_POINTS) + 2 * window_candidates(2 * MAX_TRACK_POINTS))


def header_fields(word):
    return {
        "kind": word & 0xFF,
        "length": (word >> 8) & 0xFF,
        "tag": (word >> 16) & 0xFF,
        "aux": (word >> 24) & 0xFF,
        "seq": (word >> 32) & 0xFFFF,
        "info": (word >> 48) & 0xFFFF,
    }


class Side:
    """Signal names and the record beats of one side."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.beats = []
        self.first_valid = None

    def signal(self, suffix):
        return getattr(self.dut, f"{self.name}_{suffix}")


async def collect_records(side, stop):
    """Take the side's record beats with a random ready until stop is set.

    Valid and data are read and ready is set between clock edges, so a beat
    read with ready set is taken at the next edge.
    """
    while not stop["done"]:
        await FallingEdge(side.dut.clk)
        ready = int(random.random() < 0.6)
        side.signal("rec_ready").value = ready
        if int(side.signal("rec_valid").value):
            if side.first_valid is None:
                side.first_valid = clock_edges()
            if ready:
                side.beats.append((int(side.signal("rec_data").value), int(side.signal("rec_last").value)))


def clock_edges():
    """Rising clock edges so far, read between edges."""
    return int(get_sim_time("ns")) // CLOCK_NS


def check_records(side, tag, status, candidates, points, start_cycle):
    beats = side.beats
    what = f"{side.name} job with tag {tag:#04x}"
    assert len(beats) == ERROR_WORDS + DONE_WORDS, f"{what}: {len(beats)} record beats"
    lasts = [last for _, last in beats]
    assert lasts == [0, 0, 0, 1, 0, 1], f"{what}: last flags {lasts}"

    error_header = header_fields(beats[0][0])
    assert (error_header["kind"], error_header["length"], error_header["tag"]) == (REC_ERROR, ERROR_WORDS, tag), \
        f"{what}: error header {error_header}"
    assert error_header["info"] == 0, f"{what}: error header information field {error_header['info']}"

    done_header = header_fields(beats[4][0])
    assert (done_header["kind"], done_header["length"], done_header["tag"]) == (REC_DONE, DONE_WORDS, tag), \
        f"{what}: done header {done_header}"
    assert done_header["aux"] == 0 and done_header["seq"] == 0, f"{what}: done header {done_header}"
    assert done_header["info"] == candidates, \
        f"{what}: done header counts {done_header['info']} candidates, {candidates} were taken"

    body = beats[5][0]
    assert body & 0xF == status, f"{what}: status {body & 0xF}, expected {status}"
    assert (body >> 4) & 0xFFF == 0, f"{what}: done record bits 15:4 are {(body >> 4) & 0xFFF:#x}"
    assert (body >> 16) & 0xFFFF == min(points, COUNT_MAX), \
        f"{what}: done record counts {(body >> 16) & 0xFFFF} points, {points} were taken"
    # Cycles from the start cycle to the cycle before the error header is
    # first presented, each cycle numbered by the clock edge that ends it
    expected_cycles = side.first_valid - start_cycle
    assert body >> 32 == expected_cycles, f"{what}: {body >> 32} cycles, expected {expected_cycles}"


async def reset(dut):
    for name in ("sweep_start", "sweep_active", "sweep_abort", "sweep_tag", "sweep_watchdog", "pulse_start", "pulse_active",
                 "pulse_tag", "point_valid", "point_ready", "cand_valid", "cand_ready", "sweep_chain_done",
                 "pulse_chain_done", "pulse_result", "sweep_rec_ready", "pulse_rec_ready"):
        getattr(dut, name).value = 0
    dut.sweep_units_idle.value = 1
    dut.sweep_rings_idle.value = 1
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


async def sweep_job(dut, candidates, abort=False, pulse_results=None):
    """One sweep job that takes the given number of candidates and ends normally or by a host abort.

    With pulse_results, a pulse job runs beside it and counts that many results.
    """
    sweep = Side(dut, "sweep")
    pulse = Side(dut, "pulse")
    tag = random.randrange(256)
    pulse_tag = random.randrange(256)
    stop = {"done": False}

    await FallingEdge(dut.clk)
    dut.sweep_start.value = 1
    dut.sweep_active.value = 1
    dut.sweep_tag.value = tag
    if pulse_results is not None:
        dut.pulse_start.value = 1
        dut.pulse_active.value = 1
        dut.pulse_tag.value = pulse_tag
    await FallingEdge(dut.clk)
    start_cycle = clock_edges()  # the clock edge that takes the start
    dut.sweep_start.value = 0
    dut.pulse_start.value = 0

    # Random traffic in runs of a few cycles with the same inputs, so that
    # the test need not wake up every cycle. Transfers are counted here from
    # what is driven.
    taken = 0
    points = 0
    results = 0
    while taken < candidates or (pulse_results is not None and results < pulse_results):
        length = random.choice((1, 1, 2, 3, random.randrange(4, 64)))
        valid = int(taken < candidates and random.random() < 0.8)
        ready = int(random.random() < 0.85)
        if valid and ready:
            length = min(length, candidates - taken)
        point_valid = int(random.random() < 0.5)
        point_ready = int(random.random() < 0.7)
        result = int(pulse_results is not None and results < pulse_results and random.random() < 0.5)
        if result:
            length = min(length, pulse_results - results)
        dut.cand_valid.value = valid
        dut.cand_ready.value = ready
        dut.point_valid.value = point_valid
        dut.point_ready.value = point_ready
        dut.pulse_result.value = result
        taken += length * (valid & ready)
        points += length * (point_valid & point_ready)
        results += length * result
        # A timer of whole cycles ends on a falling edge, like the wait it stands for
        await Timer(length * CLOCK_NS, unit="ns")
    dut.cand_valid.value = 0
    dut.point_valid.value = 0
    dut.pulse_result.value = 0
    await ClockCycles(dut.clk, random.randrange(1, 5), rising=False)

    # No record comes before the end of the chain or the abort
    collectors = [cocotb.start_soon(collect_records(sweep, stop))]
    if pulse_results is not None:
        collectors.append(cocotb.start_soon(collect_records(pulse, stop)))
    if abort:
        dut.sweep_abort.value = 1
        await FallingEdge(dut.clk)
        dut.sweep_abort.value = 0
    else:
        dut.sweep_chain_done.value = 1
        await FallingEdge(dut.clk)
        dut.sweep_chain_done.value = 0
    if pulse_results is not None:
        dut.pulse_chain_done.value = 1
        await FallingEdge(dut.clk)
        dut.pulse_chain_done.value = 0

    # Each side's dispatcher drops active in the cycle after done
    sides = [("sweep", dut.sweep_done, dut.sweep_active)]
    if pulse_results is not None:
        sides.append(("pulse", dut.pulse_done, dut.pulse_active))
    open_sides = {name for name, _, _ in sides}
    ended = []
    for _ in range(RECORD_TIMEOUT):
        await RisingEdge(dut.clk)
        for name, _, active in sides:
            if name in ended:
                active.value = 0
                open_sides.discard(name)
        if not open_sides:
            break
        await ReadOnly()
        ended = [name for name, done, _ in sides if name in open_sides and int(done.value)]
    assert not open_sides, f"no done within {RECORD_TIMEOUT} cycles on {sorted(open_sides)}"
    stop["done"] = True
    for collector in collectors:
        await collector

    check_records(sweep, tag, STATUS_HOST_ABORT if abort else STATUS_OK, taken, points, start_cycle)
    if pulse_results is not None:
        check_records(pulse, pulse_tag, STATUS_OK, 0, results, start_cycle)
    return taken


@cocotb.test()
async def done_record_counts_every_candidate(dut):
    slots = int(dut.NUM_SLOTS.value)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await reset(dut)

    bound = max(search_bound(slots), track_bound(slots))
    assert bound <= COUNT_MAX, f"bound {bound} does not fit the 16-bit field"
    # The count passes through every value up to the bound in the last job
    counts = [0, 255, 256, random.randrange(257, 1024), bound]
    for candidates in counts:
        await sweep_job(dut, candidates)

    # A host abort keeps the count, and a pulse job beside the sweep reports no candidates
    await sweep_job(dut, random.randrange(256, 2048), abort=True)
    await sweep_job(dut, random.randrange(256, 2048), pulse_results=random.randrange(1, 300))


async def watch_quiet(dut, cycles):
    """Count sweep record beats presented and done pulses over the given cycles."""
    seen = {"records": 0, "done": 0, "halt": 0}
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        seen["records"] += int(dut.sweep_rec_valid.value)
        seen["done"] += int(dut.sweep_done.value)
        seen["halt"] += int(dut.sweep_halt.value)
    return seen


async def wait_done(dut, limit):
    """Cycles until the sweep side's done, then drop active as the dispatcher does."""
    for cycle in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.sweep_done.value):
            await RisingEdge(dut.clk)
            dut.sweep_active.value = 0
            return cycle
    raise AssertionError(f"no done within {limit} cycles")


async def halted_sweep_job(dut, late_abort):
    """A sweep job halted by a host abort while a unit of the side stays busy.

    The end records must wait for the unit, and come once it is idle. With
    late_abort, a second abort comes while the unit is busy. It halts the side
    again but ends the job only once the unit is idle, without records.
    """
    sweep = Side(dut, "sweep")
    stop = {"done": False}
    tag = random.randrange(256)

    await FallingEdge(dut.clk)
    dut.sweep_start.value = 1
    dut.sweep_active.value = 1
    dut.sweep_tag.value = tag
    await FallingEdge(dut.clk)
    start_cycle = clock_edges()
    dut.sweep_start.value = 0
    await ClockCycles(dut.clk, random.randrange(4, 20), rising=False)

    collector = cocotb.start_soon(collect_records(sweep, stop))
    dut.sweep_units_idle.value = 0
    dut.sweep_abort.value = 1
    await FallingEdge(dut.clk)
    dut.sweep_abort.value = 0

    if late_abort:
        await ClockCycles(dut.clk, GUARD_CYCLES // 2, rising=False)
        dut.sweep_abort.value = 1
        await FallingEdge(dut.clk)
        dut.sweep_abort.value = 0
        assert int(dut.sweep_halt.value) == 1, "no halt after the late abort"
        busy_left = UNITS_BUSY - GUARD_CYCLES // 2 - 1
    else:
        busy_left = UNITS_BUSY

    seen = await watch_quiet(dut, busy_left)
    assert seen["records"] == 0, f"{seen['records']} end record beats while a unit was busy"
    assert seen["done"] == 0, "done while a unit was busy"

    await FallingEdge(dut.clk)
    dut.sweep_units_idle.value = 1
    cycles = await wait_done(dut, RECORD_TIMEOUT)
    stop["done"] = True
    await collector

    if late_abort:
        assert cycles <= 2, f"late abort ended {cycles} cycles after the unit went idle"
        assert sweep.beats == [], f"{len(sweep.beats)} record beats after a late abort"
    else:
        # The guard is long over, so the records follow the idle unit at once
        idle_cycle = clock_edges() - cycles - 2
        assert sweep.first_valid - idle_cycle <= 3, \
            f"first end record {sweep.first_valid - idle_cycle} cycles after the unit went idle"
        check_records(sweep, tag, STATUS_HOST_ABORT, 0, 0, start_cycle)


@cocotb.test()
async def drain_waits_for_busy_units(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await reset(dut)
    await halted_sweep_job(dut, late_abort=False)
    await halted_sweep_job(dut, late_abort=True)
    # A normal job after them still ends with its records
    await sweep_job(dut, random.randrange(1, 64))


async def watched_sweep_job(dut, watchdog, chain_done_at=None, rings_idle=True):
    """One sweep job with the given watchdog, ended by the watchdog unless chain_done_at ends it first.

    Cycle n is the n-th cycle after the start cycle. The inputs and the
    outputs are read on the falling edge inside each cycle. Returns the
    cycles with halt, the cycle with done, the cycle in which the first
    record beat was presented, the record beats and the status.
    """
    sweep = Side(dut, "sweep")
    limit = 2 * watchdog + RECORD_TIMEOUT
    halts = []
    done_at = None

    await FallingEdge(dut.clk)
    dut.sweep_start.value = 1
    dut.sweep_active.value = 1
    dut.sweep_tag.value = random.randrange(256)
    dut.sweep_watchdog.value = watchdog
    for cycle in range(1, limit):
        await FallingEdge(dut.clk)
        dut.sweep_start.value = 0
        dut.sweep_chain_done.value = int(cycle == chain_done_at)
        dut.sweep_rings_idle.value = int(rings_idle)
        if int(dut.sweep_halt.value):
            halts.append(cycle)
        if int(dut.sweep_done.value):
            done_at = cycle
            status = int(dut.sweep_status.value)
            break
        # Ready set here is taken at the edge that ends this cycle
        ready = int(random.random() < 0.6)
        dut.sweep_rec_ready.value = ready
        if int(dut.sweep_rec_valid.value):
            if sweep.first_valid is None:
                sweep.first_valid = cycle
            if ready:
                sweep.beats.append((int(dut.sweep_rec_data.value), int(dut.sweep_rec_last.value)))
    assert done_at is not None, f"watchdog {watchdog}: no done within {limit} cycles"

    # The dispatcher drops active in the cycle after done
    await RisingEdge(dut.clk)
    dut.sweep_active.value = 0
    dut.sweep_rec_ready.value = 0
    dut.sweep_rings_idle.value = 1
    await ClockCycles(dut.clk, random.randrange(1, 4), rising=False)
    return halts, done_at, sweep, status


@cocotb.test()
async def watchdog_halts_at_its_cycle(dut):
    """The watchdog W halts the job in cycle W + 1 and, if the rings never drain, ends it in cycle 2 W + 1.

    The expected cycles are those of Error monitor, sections Abnormal end and
    Late end. The watchdogs come in a random order, so that each job starts
    with the watchdog of the last one still in the side.
    """
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await reset(dut)

    # Halt at W + 1, then the end records after the drain. Two of them meet
    # the count in the cycle where it first passes 16 bits.
    halted = [random.randrange(60, 400) for _ in range(3)] + [1 << 16, (1 << 16) + 1, 0xFFFF_FFFF]
    # Rings held busy, so the job ends at 2 W + 1 without records
    stuck = [1, 2, 3, GUARD_CYCLES, random.randrange(4, 200), random.randrange(200, 600),
             random.randrange(1 << 15, 1 << 16)]
    # Chain done some cycles before, in or after the deadline cycle
    met = [(watchdog, watchdog + offset) for watchdog in random.sample(range(60, 400), 2) for offset in (-5, 0, 1)]
    cases = [("halted", watchdog, None) for watchdog in halted]
    cases += [("stuck", watchdog, None) for watchdog in stuck]
    cases += [("met", watchdog, chain_done_at) for watchdog, chain_done_at in met]
    random.shuffle(cases)

    for kind, watchdog, chain_done_at in cases:
        what = f"{kind} job with watchdog {watchdog}"
        if kind == "halted" and watchdog == 0xFFFF_FFFF:
            # Far beyond a simulation, so the job ends by its chain instead
            halts, done_at, sweep, status = await watched_sweep_job(dut, watchdog, chain_done_at=30)
            assert halts == [], f"{what}: halt in cycles {halts}"
            assert status == STATUS_OK, f"{what}: status {status}"
            assert len(sweep.beats) == ERROR_WORDS + DONE_WORDS, f"{what}: {len(sweep.beats)} record beats"
            continue

        halts, done_at, sweep, status = await watched_sweep_job(dut, watchdog, chain_done_at=chain_done_at,
                                                              rings_idle=(kind != "stuck"))
        dut._log.info(f"{what}: halt in cycles {halts}, done in cycle {done_at}, status {status}")
        assert status == STATUS_WATCHDOG, f"{what}: status {status}"
        if kind == "stuck":
            assert halts == [watchdog + 1, 2 * watchdog + 1], f"{what}: halt in cycles {halts}"
            assert done_at == 2 * watchdog + 1, f"{what}: done in cycle {done_at}"
            assert sweep.beats == [], f"{what}: {len(sweep.beats)} record beats"
            continue

        assert halts == [watchdog + 1], f"{what}: halt in cycles {halts}"
        assert done_at <= 2 * watchdog + 1, f"{what}: done in cycle {done_at}"
        assert len(sweep.beats) == ERROR_WORDS + DONE_WORDS, f"{what}: {len(sweep.beats)} record beats"
        flags = sweep.beats[3][0]
        assert flags & FLAG_WATCHDOG, f"{what}: watchdog flag clear in {flags:#x}"
        assert not flags & FLAG_HOST_ABORT, f"{what}: host abort flag set in {flags:#x}"
        body = sweep.beats[5][0]
        assert body & 0xF == STATUS_WATCHDOG, f"{what}: done record status {body & 0xF}"
        # The count is n in cycle n, and the done record holds that of the
        # cycle before the error header
        assert body >> 32 == sweep.first_valid - 1, \
            f"{what}: {body >> 32} cycles, error header first presented in cycle {sweep.first_valid}"

    # A job without watchdog after them ends normally
    dut.sweep_watchdog.value = 0
    await sweep_job(dut, random.randrange(1, 64))


# RUNNER

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"


def _sources():
    files = [RTL / "pkg" / "lr_pkg.sv"]
    files += [RTL / "if" / name for name in (
        "lr_job_if.sv", "lr_verdict_if.sv", "lr_err_event_if.sv", "lr_stream_if.sv")]
    files += [RTL / line.strip() for line in (RTL / "err" / "files.f").read_text().splitlines() if line.strip()]
    files += [RTL / "checkers" / name for name in ("lr_err_side_checker.sv", "lr_err_mon_checker.sv")]
    files.append(Path(__file__).parent / "tb_lr_err_mon.sv")
    return [str(path) for path in files]


@pytest.mark.parametrize("num_slots", [16, 8])
def test_err_mon(num_slots):
    sim = simulator()
    # The job interface has a member named abort, which Verilator flags as a
    # C++ word even with lint warnings off.
    extra = ["-Wno-SYMRSVDWORD"] if sim == "verilator" else []
    run(
        toplevel="tb_lr_err_mon",
        sources=_sources(),
        test_module="test_err_mon",
        test_dir=Path(__file__).parent,
        build_dir=ROOT / "build" / "err_mon" / f"slots{num_slots}_{sim}",
        parameters={"NUM_SLOTS": num_slots},
        extra_args=extra,
        timeout=600,
    )
