import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from common.runner import run, simulator
from store_model import (
    FIT_POINT,
    FIT_WINDOW,
    FLAG_ADC_OVER,
    FLAG_CLAMP,
    FLAG_DAC_CLIP,
    FLAG_FLAGGED,
    FLAG_GAP,
    FLAG_RETRIED,
    FLAG_UNLOCK,
    NORM_POINT,
    POINT_WORD,
    Entry,
    StoreModel,
    pack,
    unpack,
)

PASS_LATENCY = 4
FIT_SLACK = 512
CYCLE_LIMIT = 400000


# STIMULUS

def random_entry(rng, centre_exp):
    """A point word around the window's exponent, with the extreme mantissas now and then."""
    choice = rng.random()
    if choice < 0.05:
        mant_i, mant_q = -(1 << 23), -(1 << 23)
    elif choice < 0.08:
        mant_i, mant_q = (1 << 23) - 1, -(1 << 23)
    elif choice < 0.10:
        mant_i, mant_q = 0, 0
    else:
        bits = rng.randint(1, 24)
        mant_i = rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)
        mant_q = rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)
    if rng.random() < 0.03:
        exp = max(-128, centre_exp - rng.randint(20, 60))  # below the scale by more than a coordinate
    else:
        exp = max(-128, min(127, centre_exp + rng.randint(-6, 6)))
    flags = 0
    if rng.random() < 0.01:
        flags = 1 << rng.choice((FLAG_ADC_OVER, FLAG_GAP, FLAG_UNLOCK, FLAG_CLAMP, FLAG_FLAGGED))
    elif rng.random() < 0.03:
        flags = 1 << rng.choice((FLAG_DAC_CLIP, FLAG_RETRIED))  # flags that do not mark a window
    return Entry(mant_i, mant_q, exp, flags)


def track_windows(rng, slots, points):
    """Slot and point count of every window of a track job, in the order the sequencer measures them."""
    windows = [(slot, points) for slot in slots]
    wide = []
    second = []
    for slot in slots:
        outcome = rng.random()
        if outcome < 0.3:
            second.append((slot, points))  # unlock re-measure
        elif outcome < 0.6:
            second.append((slot, 2 * points))  # wide re-search
            wide.append(slot)
    windows += second
    windows += [(slot, 2 * points) for slot in wide if rng.random() < 0.5]
    return windows


# BENCH

class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.num_slots = int(dut.NUM_SLOTS.value)
        self.result_w = len(dut.result)
        self.empty = 1 << (self.result_w - 1)  # status.no_result alone
        self.cycle = 0
        self.errors = []
        self.windows_fitted = 0
        self.pass_points = 0
        self.reads_checked = 0
        self.halts = 0
        self.windows_sent = 0
        self.slow_accept = True
        self.table = {}
        self.read_pending = None
        self.reset_job_state()

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(f"cycle {self.cycle}: {text}")
        self.errors.append(text)

    def reset_job_state(self):
        self.model = None
        self.fitting = None
        self.plan = []
        self.expect = []
        self.pass_due = None
        self.pass_wait = 0
        self.accept_wait = None
        self.result_sent = False
        self.done_wait = None
        self.outstanding = 0  # windows begun whose result is not in the table
        self.open_window = False

    def idle_inputs(self):
        dut = self.dut
        for name in ("job_start", "job_active", "job_halt", "job_track", "job_fit", "points_valid",
                     "points_ready", "window_ready", "pass_start", "pass_ends", "window_done",
                     "result_valid", "datapath_busy"):
            getattr(dut, name).value = 0
        dut.desc_points.value = 0
        dut.desc_step.value = 0
        dut.lo_freq.value = 0
        dut.points_data.value = 0
        dut.point_word.value = 0
        dut.result_slot.value = 0
        dut.result.value = 0
        dut.read_slot.value = 0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        dut.clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.table = {}

    # ONE CYCLE
    # Outputs are read at the falling edge, where they hold the values that the
    # next rising edge samples together with the inputs written here.

    async def step(self, fit_job=True, quiet=None):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if self.cycle > CYCLE_LIMIT:
            raise AssertionError("cycle limit reached")
        dut = self.dut
        for name in ("job_start", "job_halt", "points_valid", "window_ready", "pass_start", "window_done",
                     "result_valid"):
            getattr(dut, name).value = 0
        self.check_idle()
        self.check_read()
        if fit_job:
            self.play_datapath()
        elif quiet is not False:
            self.check_quiet()

    def check_idle(self):
        dut = self.dut
        idle = int(dut.idle.value)
        if idle != int(not (int(dut.busy.value) or int(dut.datapath_busy.value))):
            self.error("idle is not the inverse of the busy inputs")
        if idle and self.outstanding:
            self.error(f"idle with {self.outstanding} windows begun and no result in the table")

    def check_quiet(self):
        dut = self.dut
        if int(dut.window_valid.value) or int(dut.busy.value) or int(dut.pass_valid.value):
            self.error("store active outside a fit job")

    # RESULT TABLE
    def check_read(self):
        dut = self.dut
        if self.read_pending is not None:
            slot, want = self.read_pending
            got = int(dut.read_result.value)
            if got != want:
                self.error(f"read of slot {slot}: {got:#x} != {want:#x}")
            self.reads_checked += 1
        slot = self.rng.randrange(16)
        dut.read_slot.value = slot
        want = self.table.get(slot, self.empty) if slot < self.num_slots else self.empty
        self.read_pending = (slot, want)

    # DATAPATH SIDE
    def play_datapath(self):
        dut = self.dut
        rng = self.rng

        if self.pass_due is not None:
            self.take_pass_point()
        elif int(dut.pass_valid.value):
            self.error("pass point outside a pass")

        if self.fitting is None:
            if int(dut.window_valid.value):
                if self.accept_wait is None:
                    waits = (0, 0, 1, 3, 7, rng.randint(20, 120)) if self.slow_accept else (0, 1, 2)
                    self.accept_wait = rng.choice(waits)
                if self.accept_wait == 0:
                    self.accept()
                else:
                    self.accept_wait -= 1
            elif self.model and self.model.stored and self.cycle > self.model.stored[0].last_cycle:
                self.error("stored window not presented in the cycle after its last point")
            return

        if self.pass_due is None and self.plan:
            if self.pass_wait == 0:
                self.start_pass(self.plan.pop(0))
            else:
                self.pass_wait -= 1
            return

        if self.pass_due is None and not self.plan:
            if not self.result_sent:
                dut.result_valid.value = 1
                dut.result_slot.value = self.fitting.slot
                value = rng.getrandbits(self.result_w)
                dut.result.value = value
                self.table[self.fitting.slot] = value
                self.result_sent = True
                # The result is in the table from the next cycle on
                self.outstanding -= 1
                self.done_wait = rng.choice((0, 0, 1, 2))
                self.result_cycle = self.cycle
                if self.result_cycle - self.fitting.last_cycle > 4 * self.fitting.points + FIT_SLACK:
                    raise AssertionError("the testbench's own datapath missed the fit deadline")
            if self.done_wait == 0:
                dut.window_done.value = 1
                self.fitting = None
                self.result_sent = False
                self.done_wait = None
                self.windows_fitted += 1
                dut.datapath_busy.value = int(rng.random() < 0.2)
            else:
                self.done_wait -= 1

    def accept(self):
        dut = self.dut
        self.accept_wait = None
        got = unpack(FIT_WINDOW, int(dut.window.value))
        if not self.model.stored:
            self.error("window presented with none stored")
            return
        window = self.model.stored.pop(0)
        want = window.fields()
        if got != want:
            self.error(f"window {got} != {want}")
        dut.window_ready.value = 1
        dut.datapath_busy.value = 1
        self.fitting = window
        passes = [False, False, True, False]
        self.plan = passes
        # A pass may be asked for in the cycle of the acceptance
        self.pass_wait = self.rng.choice((0, 1, 2))
        if self.pass_wait == 0 and self.rng.random() < 0.5:
            self.start_pass(self.plan.pop(0))

    def start_pass(self, ends):
        dut = self.dut
        dut.pass_start.value = 1
        dut.pass_ends.value = int(ends)
        self.expect = self.fitting.pass_points(ends)
        self.pass_due = self.cycle + PASS_LATENCY
        self.pass_wait = self.rng.choice((0, 0, 1, 5))

    def take_pass_point(self):
        dut = self.dut
        valid = int(dut.pass_valid.value)
        if self.cycle < self.pass_due:
            if valid:
                self.error("pass point before the pass latency")
            return
        if not valid:
            self.error(f"no pass point in cycle {self.cycle - self.pass_due} of the pass")
            self.pass_due = None
            return
        got = unpack(FIT_POINT, int(dut.pass_point.value))
        want = self.expect.pop(0)
        self.pass_points += 1
        if got != want:
            self.error(f"pass point {got} != {want}")
        if not self.expect:
            self.pass_due = None
            # The next pass may start in the cycle of the last point
            if self.plan and self.pass_wait == 0 and self.fitting is not None:
                self.start_pass(self.plan.pop(0))

    # JOBS
    async def start_job(self, points, step, lo_freq, track=True, fit=True):
        dut = self.dut
        await self.step(fit_job=fit and track)
        dut.job_start.value = 1
        dut.job_active.value = 1
        dut.job_track.value = int(track)
        dut.job_fit.value = int(fit)
        dut.desc_points.value = points
        dut.desc_step.value = step
        dut.lo_freq.value = lo_freq
        self.reset_job_state()
        self.table = {}
        if track and fit:
            self.model = StoreModel(points, step, lo_freq)

    async def end_job(self, fit=True):
        # Let the last fit finish, as the job's end waits for it
        while self.fitting is not None or (self.model and (self.model.stored or self.model.open)):
            await self.step(fit_job=fit)
        for _ in range(3):
            await self.step(fit_job=fit)
        self.dut.job_active.value = 0
        await self.step(fit_job=fit)

    async def halt(self):
        dut = self.dut
        await self.step(fit_job=False, quiet=False)
        dut.job_halt.value = 1
        dut.datapath_busy.value = 0
        self.halts += 1
        self.reset_job_state()
        await self.step(fit_job=False)
        dut.job_active.value = 0
        await self.step(fit_job=False)
        await self.step(fit_job=False)

    async def send_window(self, slot, count, first_freq, step, rng, fit=True, gap_range=(1, 8), stop_at=None):
        """Drive one window's points with random gaps and ready, the model taking what the store takes."""
        dut = self.dut
        centre_exp = rng.randint(-20, 20)
        index = 0
        while index < count:
            if stop_at is not None and index == stop_at:
                return
            # Room rule of the specification: a window begins only when a bank is free
            if index == 0 and fit:
                while self.model.stored and (len(self.model.stored) + (self.fitting is not None)) >= 2:
                    await self.step()
            for _ in range(rng.randint(*gap_range)):
                await self.step(fit_job=fit)
            await self.step(fit_job=fit)
            entry = random_entry(rng, centre_exp)
            last = int(index == count - 1)
            freq = (first_freq + index * step) & 0xFFFFFFFF
            word = pack(POINT_WORD, mant_i=entry.mant_i, mant_q=entry.mant_q, exp=entry.exp, flags=entry.flags)
            # The stream's word is the trace word, z1 comes on point_word. Both carry the flags.
            trace_word = pack(POINT_WORD, mant_i=rng.getrandbits(24), mant_q=rng.getrandbits(24),
                              exp=rng.getrandbits(8), flags=entry.flags)
            dut.points_data.value = pack(NORM_POINT, word=trace_word, mag=rng.getrandbits(32), slot=slot,
                                         step=index, freq=freq, last=last)
            dut.point_word.value = word
            dut.points_valid.value = 1
            ready = int(rng.random() < 0.8)
            dut.points_ready.value = ready
            if ready:
                if fit:
                    if index == 0:
                        self.outstanding += 1
                    window = self.model.take(slot, index, freq, last, entry)
                    if window is not None:
                        window.last_cycle = self.cycle
                        self.windows_sent += 1
                index += 1


async def run_job(bench, rng, points, slots, gap_range=(1, 8), slow_accept=True):
    bench.slow_accept = slow_accept
    step = rng.getrandbits(32)
    lo_freq = rng.getrandbits(32)
    await bench.start_job(points, step, lo_freq)
    for slot, count in track_windows(rng, slots, points):
        first = rng.getrandbits(32)
        await bench.send_window(slot, count, first, step, rng, gap_range=gap_range)
    await bench.end_job()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def fit_store_windows(dut):
    rng = random.Random(int(cocotb.RANDOM_SEED))
    bench = Bench(dut, rng)
    await bench.reset()
    slots_all = list(range(bench.num_slots))

    # Short windows in every sideband and step direction
    for _ in range(6):
        slots = sorted(rng.sample(slots_all, rng.randint(1, min(4, bench.num_slots))))
        await run_job(bench, rng, rng.randint(32, 48), slots)

    # Windows back to back, so that one is written while another waits or is fitted
    await run_job(bench, rng, 32, sorted(rng.sample(slots_all, 3)), gap_range=(0, 1), slow_accept=False)

    # The largest window, 1,024 points in a whole bank
    await run_job(bench, rng, 512, [rng.choice(slots_all)], gap_range=(0, 2), slow_accept=False)

    assert not bench.errors, bench.errors[0]
    assert bench.windows_fitted == bench.windows_sent, f"{bench.windows_fitted} of {bench.windows_sent} windows fitted"
    assert bench.windows_sent >= 12
    assert bench.reads_checked > 1000
    dut._log.info(f"{bench.windows_fitted} windows, {bench.pass_points} pass points, "
                  f"{bench.reads_checked} table reads checked")


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def fit_store_halts(dut):
    rng = random.Random(int(cocotb.RANDOM_SEED) + 1)
    bench = Bench(dut, rng)
    await bench.reset()
    slots_all = list(range(bench.num_slots))

    for case in range(8):
        points = 32
        step = rng.getrandbits(32)
        lo_freq = rng.getrandbits(32)
        await bench.start_job(points, step, lo_freq)
        slot = rng.choice(slots_all)
        await bench.send_window(slot, points, rng.getrandbits(32), step, rng)
        if case % 2:
            # Halt in the middle of the next window
            await bench.send_window(slot, points, rng.getrandbits(32), step, rng, stop_at=rng.randint(1, 30))
        else:
            # Halt while the first window waits or is being fitted
            for _ in range(rng.randint(0, 60)):
                await bench.step()
        await bench.halt()
        for _ in range(20):
            await bench.step(fit_job=False)
        if int(dut.busy.value) or int(dut.window_valid.value) or not int(dut.idle.value):
            bench.error("store not empty after a halt")

        # The next job starts afresh: an empty table and first windows again
        await run_job(bench, rng, 32, [slot])

    assert not bench.errors, bench.errors[0]
    assert bench.halts == 8


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def fit_store_other_jobs(dut):
    rng = random.Random(int(cocotb.RANDOM_SEED) + 2)
    bench = Bench(dut, rng)
    await bench.reset()

    # A track job without the fit bit and a search job with it store nothing
    for track, fit in ((True, False), (False, True)):
        step = rng.getrandbits(32)
        await bench.start_job(32, step, rng.getrandbits(32), track=track, fit=fit)
        for slot in range(min(3, bench.num_slots)):
            await bench.send_window(slot, 32, rng.getrandbits(32), step, rng, fit=False)
        await bench.end_job(fit=False)

    assert not bench.errors, bench.errors[0]


# RUNNER

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"


def _sources():
    files = [RTL / "pkg" / "lr_pkg.sv"]
    files += sorted((RTL / "if").glob("*.sv"))
    files += [RTL / "common" / "lr_ram_sp.sv"]
    files += [RTL / "fit" / "lr_fit_store.sv", RTL / "fit" / "lr_fit_results.sv"]
    files += [RTL / "checkers" / "lr_circle_fit_checker.sv"]
    files.append(Path(__file__).parent / "lr_fit_store_tb.sv")
    return [str(path) for path in files]


@pytest.mark.parametrize("num_slots", [16, 8])
def test_fit_store(num_slots):
    sim = simulator()
    extra = ["-Wno-SYMRSVDWORD"] if sim == "verilator" else []
    run(
        toplevel="lr_fit_store_tb",
        sources=_sources(),
        test_module="test_fit_store",
        test_dir=Path(__file__).parent,
        build_dir=ROOT / "build" / "fit_store" / f"slots{num_slots}_{sim}",
        parameters={"NUM_SLOTS": num_slots},
        extra_args=extra,
        timeout=1800,
    )
