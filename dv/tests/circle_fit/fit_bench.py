import math
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from model import circle_fit as cf
from model.nco import to_signed

JOB_SEARCH = 0
JOB_TRACK = 1
CLOCK_NS = 10
RESET_LIMIT = 0x000CCCCD  # FIT_RESIDUAL_LIMIT at reset
NO_LIMIT = 0xFFFFFFFF
MIN_SPACING = 32  # cycles between the points of one slot
FIT_SLACK = 512

# The read port answers one cycle after read_slot, so a result written at the
# end of the fit's last cycle shows on read_result one cycle later than that
# cycle. The fit's end is taken as the cycle before the result shows.
READ_LATENCY = 1

# Fields of fit_result_t, most significant first, with their widths
RESULT_LAYOUT = (
    ("status", 8), ("window", 2), ("points", 11), ("f0_word", 32), ("f0_frac", 16),
    ("ql", 32), ("qc", 32), ("qi", 32), ("phi", 32), ("diameter", 32), ("p_mag", 24),
    ("residual", 32), ("radius", 24), ("centre_i", 24), ("centre_q", 24), ("exp", 8),
)
SIGNED_FIELDS = {"phi": 32, "centre_i": 24, "centre_q": 24, "exp": 8}
RESULT_BITS = sum(width for _, width in RESULT_LAYOUT)
NO_RESULT_BITS = cf.NO_RESULT << (RESULT_BITS - 8)

# Fields the fit leaves at zero for each status, from the status table of the
# circle fit
ALL_VALUES = ("f0_word", "f0_frac", "ql", "qc", "qi", "phi", "diameter", "p_mag",
              "residual", "radius", "centre_i", "centre_q", "exp")
ZERO_FIELDS = {
    cf.FLAGGED_POINTS: ALL_VALUES,
    cf.DEGENERATE: ALL_VALUES,
    cf.NO_CROSSING: ("f0_word", "f0_frac", "ql", "qc", "qi", "phi", "diameter", "p_mag"),
    cf.QI_NOT_POSITIVE: ("qi",),
    cf.NO_LO: ("ql", "qc", "qi"),
}

# The specification gives no accuracy for the centre, radius, |P| and the
# residual. These bounds are the testbench's own: mantissa units at 2^X, and
# the residual as a value.
CIRCLE_LSB = 2
CIRCLE_REL = 1e-3
RESIDUAL_ABS = 2.0**-14
RESIDUAL_REL = 0.01


def clock_edge():
    """Number of the latest rising clock edge, the clock having started 1 ns into the run."""
    return (int(get_sim_time("ns")) - 1) // CLOCK_NS


# PACKING

def unpack_result(bits, slot=0):
    values = {}
    shift = RESULT_BITS
    for name, width in RESULT_LAYOUT:
        shift -= width
        value = (bits >> shift) & ((1 << width) - 1)
        values[name] = to_signed(value, width) if name in SIGNED_FIELDS else value
    return cf.with_values(cf.FitResult(slot=slot, **values))


def pack_word(word):
    mant_i, mant_q, exp, flags = word
    return ((mant_i & 0xFFFFFF) << 40) | ((mant_q & 0xFFFFFF) << 16) | ((exp & 0xFF) << 8) | (flags & 0xFF)


def pack_norm_point(word, mag, slot, step, freq, last, sweep_last):
    value = word
    value = (value << 32) | (mag & 0xFFFFFFFF)
    value = (value << 4) | slot
    value = (value << 4) | 0
    value = (value << 10) | step
    value = (value << 32) | (freq & cf.WORD_MASK)
    value = (value << 1) | int(last)
    return (value << 1) | int(sweep_last)


# WINDOWS AND JOBS

@dataclass
class Window:
    slot: int
    words: list
    first_freq: int
    kind: int = cf.FIRST
    resonator: cf.Resonator = None
    halt_after: int = None  # halt the job once this many points are taken
    halt_delay: int = 0  # cycles from that point to the halt
    label: str = ""

    # Filled in by the bench
    first_edge: int = None
    last_edge: int = None
    seen_edge: int = None
    result: cf.FitResult = None
    halted: bool = False


@dataclass
class Job:
    points: int  # P of the descriptor
    step: int
    lo_freq: int
    limit: int = RESET_LIMIT
    windows: list = field(default_factory=list)
    kind: int = JOB_TRACK
    fit: bool = True

    def model(self, window):
        return cf.fit_window(window.words, window.first_freq, self.step, self.lo_freq, self.limit, window.kind)


def resonator_window(resonator, job, slot, size, offset=0.0, noise=0.0, rng=None, kind=cf.FIRST, label=""):
    """Window of a slot centred offset words from the resonance, as a track job places it."""
    first = cf.centred_start(resonator.f0, size, job.step, offset)
    words = cf.seeded_window(resonator, first, job.step, size, job.lo_freq, noise, rng)
    return Window(slot=slot, words=words, first_freq=first, kind=kind, resonator=resonator, label=label)


def seeded_job(rng, slots, num_slots, noise=0.0, lower=None, downward=None):
    """A fit job with one window per slot inside the envelope of the seeded targets.

    Ql 5,000 to 50,000, Ql/|Qc| 0.2 to 0.9, |phi| up to 0.5 rad, windows of 6 to
    10 linewidths centred within half a linewidth, 8 to 16 points a linewidth.
    """
    lo = int(rng.integers(300_000, 1_500_000))
    if lower if lower is not None else rng.random() < 0.5:
        lo |= cf.LOWER_SIDEBAND
    base = float(rng.uniform(-8e8, 8e8))
    ql_nominal = math.exp(rng.uniform(math.log(5_800), math.log(43_000)))
    density = rng.uniform(9.5, 13.5)
    points = int(round(rng.uniform(7, 9) * density))
    f_rf = abs(cf.rf_frequency(base, lo))
    step = max(1, round(f_rf / (ql_nominal * density)))
    if downward if downward is not None else rng.random() < 0.5:
        step = -step & cf.WORD_MASK
    job = Job(points=points, step=step, lo_freq=lo)
    chosen = rng.choice(num_slots, size=slots, replace=False)
    for slot in sorted(int(s) for s in chosen):
        while True:
            f0 = base + rng.uniform(-5e7, 5e7)
            ql = ql_nominal * rng.uniform(0.9, 1.1)
            linewidth = abs(cf.rf_frequency(f0, lo)) / ql
            span = points * abs(to_signed(step, 32)) / linewidth
            if 5_000 <= ql <= 50_000 and 6 <= span <= 10 and linewidth / abs(to_signed(step, 32)) >= 8:
                break
        resonator = cf.Resonator(
            f0=f0, ql=ql, qc_abs=ql / rng.uniform(0.2, 0.9), phi=rng.uniform(-0.5, 0.5),
            gain=2.0 ** rng.uniform(-10, 40), alpha=rng.uniform(-math.pi, math.pi),
        )
        offset = rng.uniform(-0.5, 0.5) * linewidth
        job.windows.append(resonator_window(resonator, job, slot, points, offset, noise, rng))
    return job


# CHECKS

def check_result(design, model, window, job):
    """Differences of a design result from the model, empty when it agrees."""
    problems = []
    what = f"slot {window.slot} {window.label}".strip()
    if design.status != model.status:
        problems.append(f"{what}: status {cf.status_text(design.status)} ({design.status:#04x}), "
                        f"model {cf.status_text(model.status)} ({model.status:#04x})")
    for name in ("window", "points"):
        if getattr(design, name) != getattr(model, name):
            problems.append(f"{what}: {name} {getattr(design, name)}, model {getattr(model, name)}")
    if not model.status & (cf.FLAGGED_POINTS | cf.DEGENERATE) and design.exp != model.exp:
        problems.append(f"{what}: exponent {design.exp}, model {model.exp}")
    for bit, names in ZERO_FIELDS.items():
        if model.status & bit:
            for name in names:
                if getattr(design, name) != 0:
                    problems.append(f"{what}: {name} is {getattr(design, name)} with {cf.STATUS_NAMES[bit]}")

    # FIELDS WITH TARGETS
    for name, error in cf.compare(design, model, job.step).items():
        if not error.ok:
            problems.append(f"{what}: {name} error {error.value:.6g}, target {error.limit}")
    if design.f0_word or design.f0_frac:
        step = to_signed(job.step, 32)
        whole = round(to_signed((design.f0_word - window.first_freq) & cf.WORD_MASK, 32) / step)
        if (window.first_freq + whole * job.step) & cf.WORD_MASK != design.f0_word:
            problems.append(f"{what}: f0 word {design.f0_word:#010x} is not a whole step from {window.first_freq:#010x}")

    # FIELDS WITHOUT TARGETS
    if not model.status & (cf.FLAGGED_POINTS | cf.DEGENERATE):
        bound = CIRCLE_LSB + CIRCLE_REL * model.radius
        for name in ("radius", "centre_i", "centre_q", "p_mag"):
            if abs(getattr(design, name) - getattr(model, name)) > bound:
                problems.append(f"{what}: {name} {getattr(design, name)}, model {getattr(model, name)} "
                                f"(testbench bound {bound:.1f})")
        rho_bound = RESIDUAL_ABS + RESIDUAL_REL * model.residual_value
        if abs(design.residual_value - model.residual_value) > rho_bound:
            problems.append(f"{what}: residual {design.residual_value:.6g}, model {model.residual_value:.6g} "
                            f"(testbench bound {rho_bound:.3g})")
    return problems


class Figures:
    """Largest error of each target over a run, as a fraction of its target."""

    def __init__(self):
        self.worst = {}
        self.count = 0

    def add(self, design, model, step):
        self.count += 1
        for name, error in cf.compare(design, model, step).items():
            self.worst[name] = max(self.worst.get(name, 0.0), abs(error.value))

    def text(self):
        parts = [f"{name} {value:.3g} (target {cf.TARGETS[name]})" for name, value in sorted(self.worst.items())]
        return f"{self.count} windows, largest errors: " + ", ".join(parts)


# BENCH

class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.num_slots = int(dut.NUM_SLOTS.value)
        self.pending = []  # windows whose result has not shown yet
        self.expected_bits = {}  # slot to its read_result in this job
        self.problems = []
        self.latencies = []  # (points, cycles from the last point to the fit's end)
        self.idle_rises = []  # cycles from a window's last point to idle high
        self.idle_deadline = None
        self.idle_samples = 0
        self.monitor_slot = None
        self.job = None
        self.last_take = None  # edge of the latest point taken

    # CLOCK, RESET AND JOBS

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        self.quiet_inputs()
        dut.clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.monitor())
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def quiet_inputs(self):
        dut = self.dut
        for name in ("job_start", "job_active", "job_halt", "job_kind", "job_fit", "job_points", "job_first",
                     "job_step", "lo_freq", "residual_limit", "points_valid", "points_ready", "points_data",
                     "point_word", "read_slot"):
            getattr(dut, name).value = 0

    async def start_job(self, job):
        """Start a job in the cycle after the current one."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.job_kind.value = job.kind
        dut.job_fit.value = int(job.fit)
        dut.job_points.value = job.points
        dut.job_first.value = job.windows[0].first_freq if job.windows else 0
        dut.job_step.value = job.step
        dut.lo_freq.value = job.lo_freq
        dut.residual_limit.value = job.limit
        dut.job_active.value = 1
        dut.job_start.value = 1
        await RisingEdge(dut.clk)
        dut.job_start.value = 0
        self.job = job
        self.expected_bits = {}

    async def end_job(self):
        await RisingEdge(self.dut.clk)
        self.dut.job_active.value = 0
        self.job = None

    async def halt(self):
        """Halt the job in the next cycle and end it."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.job_halt.value = 1
        dut.points_valid.value = 0
        await RisingEdge(dut.clk)
        self.halt_edge = clock_edge()
        for window in self.pending:
            window.halted = True
            if window.last_edge is None:
                window.last_edge = self.halt_edge
        dut.job_halt.value = 0
        dut.job_active.value = 0
        self.job = None

    # POINTS

    async def send_window(self, window, spacing=MIN_SPACING, ready_wait=3, sweep_last=False, watch=True):
        """Offer the window's points one at a time, each taken spacing cycles or more after the one before.

        Each point is offered with ready low for up to ready_wait cycles first.
        Returns False when the window was cut by its halt.
        """
        dut = self.dut
        job = self.job
        size = len(window.words)
        window.first_edge = window.last_edge = window.seen_edge = window.result = None
        window.halted = False
        if watch:
            self.pending.append(window)
        await RisingEdge(dut.clk)
        for k, word in enumerate(window.words):
            freq = (window.first_freq + k * job.step) & cf.WORD_MASK
            last = k == size - 1
            wait = int(self.rng.integers(0, ready_wait + 1))
            if self.last_take is not None:
                early = self.last_take + spacing - (clock_edge() + 1 + wait)
                if early > 0:
                    await ClockCycles(dut.clk, early)
            dut.points_valid.value = 1
            dut.points_ready.value = 0
            # The trace word on the stream is not z1, so a fit that took it would be caught. Its
            # flags are the point's own, as the normalizer passes them to both words.
            trace_word = (int(self.rng.integers(0, 1 << 56)) << 8) | word[3]
            dut.points_data.value = pack_norm_point(trace_word, int(self.rng.integers(0, 1 << 32)),
                                                    window.slot, k, freq, last, last and sweep_last)
            dut.point_word.value = pack_word(word)
            if wait:
                await ClockCycles(dut.clk, wait)
            dut.points_ready.value = 1
            await RisingEdge(dut.clk)
            self.last_take = clock_edge()
            if k == 0:
                window.first_edge = self.last_take
            if last:
                window.last_edge = self.last_take

            # A ready cycle without valid and a scrambled word between points
            dut.points_valid.value = 0
            dut.points_ready.value = int(self.rng.random() < 0.5)
            dut.point_word.value = int(self.rng.integers(0, 1 << 63))
            if window.halt_after is not None and k + 1 == window.halt_after:
                if window.halt_delay:
                    await ClockCycles(dut.clk, window.halt_delay)
                await self.halt()
                return False
        return True

    # MONITOR

    async def monitor(self):
        """Count edges, check idle and catch each window's result on the read port."""
        dut = self.dut
        held = None
        while True:
            await RisingEdge(dut.clk)
            self.edge = clock_edge()
            current = self.pending[0] if self.pending else None
            slot = current.slot if current else None
            if slot is not None and slot != self.monitor_slot:
                dut.read_slot.value = slot
            await ReadOnly()
            idle = int(dut.idle.value) if int(dut.rst_n.value) else None
            if current is not None and slot == self.monitor_slot:
                self.watch(current, int(dut.read_result.value))
            self.monitor_slot = slot if current is not None else self.monitor_slot
            if held is not None:
                self.check_idle(*held)
            busy = [w for w in self.pending if not w.halted and w.first_edge is not None and self.edge > w.first_edge]
            held = (self.edge, idle, busy)

    def check_idle(self, edge, idle, busy):
        """Idle one edge late, once it is known whether a result showed at the next edge.

        A result written at an edge shows on the read port one edge later, so
        idle may already be high in the edge before the result shows.
        """
        if idle is None:
            return
        self.idle_samples += 1
        for window in busy:
            if idle and (window.seen_edge is None or window.seen_edge > edge + 1):
                self.problems.append(f"idle high at edge {edge} while the window of slot {window.slot} "
                                     f"(first point at edge {window.first_edge}) had no result")
                break
        if self.idle_deadline is not None:
            window, deadline = self.idle_deadline
            if idle:
                self.idle_rises.append(edge - window.last_edge)
                self.idle_deadline = None
            elif self.pending:
                self.idle_deadline = None
            elif edge > deadline:
                self.problems.append(f"idle still low at edge {edge}, {edge - window.last_edge} cycles after the "
                                     f"last point of slot {window.slot}")
                self.idle_deadline = None

    def watch(self, window, bits):
        previous = self.expected_bits.get(window.slot, NO_RESULT_BITS)
        changed = bits != previous
        size = len(window.words)
        if window.last_edge is None:
            if changed and window.first_edge is not None:
                self.problems.append(f"slot {window.slot}: result changed at edge {self.edge} before the window's "
                                     f"last point")
                self.expected_bits[window.slot] = bits
            return
        waited = self.edge - window.last_edge - READ_LATENCY
        if window.halted:
            if changed:
                self.problems.append(f"slot {window.slot}: a result of the halted window showed at edge {self.edge}")
                self.expected_bits[window.slot] = bits
            if waited > 4 * size + FIT_SLACK + 64:
                self.pending.remove(window)
            return
        if changed:
            window.seen_edge = self.edge
            window.result = unpack_result(bits, window.slot)
            self.expected_bits[window.slot] = bits
            self.latencies.append((size, waited))
            if waited > 4 * size + FIT_SLACK:
                self.problems.append(f"slot {window.slot}: fit of {size} points ended {waited} cycles after its "
                                     f"last point, limit {4 * size + FIT_SLACK}")
            self.pending.remove(window)
            self.idle_deadline = (window, window.last_edge + 4 * size + FIT_SLACK + 2)
        elif waited > 4 * size + FIT_SLACK + 64:
            self.problems.append(f"slot {window.slot}: no result {waited} cycles after the window's last point")
            self.pending.remove(window)

    async def drain(self, limit=20_000):
        """Wait until every pending window has its result or has timed out."""
        for _ in range(limit):
            if not self.pending:
                break
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 4)

    # READS

    async def read(self, slot):
        dut = self.dut
        assert not self.pending, "the read port is in use by the monitor"
        await RisingEdge(dut.clk)
        dut.read_slot.value = slot
        self.monitor_slot = slot
        await RisingEdge(dut.clk)
        await ReadOnly()
        bits = int(dut.read_result.value)
        await RisingEdge(dut.clk)
        return bits

    async def read_all(self):
        return {slot: await self.read(slot) for slot in range(self.num_slots)}

    # WHOLE JOBS

    async def run_job(self, job, spacing=MIN_SPACING, gap=40, check_table=True):
        """Run a job's windows in order and check every result against the model."""
        await self.start_job(job)
        for window in job.windows:
            await self.send_window(window, spacing=spacing)
            if gap:
                await ClockCycles(self.dut.clk, gap)
        await self.drain()
        checked = []
        for window in job.windows:
            if window.result is None:
                self.problems.append(f"slot {window.slot} {window.label}: no result")
                continue
            model = job.model(window)
            self.problems += check_result(window.result, model, window, job)
            checked.append((window, model))
        if check_table:
            table = await self.read_all()
            self.check_table(job, table)
        await self.end_job()
        return checked

    def check_table(self, job, table):
        """Every measured slot holds its last window's result, every other slot no result."""
        last = {}
        for window in job.windows:
            if not window.halted:
                last[window.slot] = window
        for slot, bits in table.items():
            result = unpack_result(bits, slot)
            if slot in last:
                if bits != self.expected_bits.get(slot):
                    self.problems.append(f"slot {slot}: table holds another result than the last window's")
            elif bits != NO_RESULT_BITS:
                self.problems.append(f"slot {slot} was not measured but holds {cf.status_text(result.status)} "
                                     f"{bits:#x}")

    def fail_on_problems(self, name):
        log = self.dut._log
        for problem in self.problems[:40]:
            log.error(problem)
        assert not self.problems, f"{name}: {len(self.problems)} problems, first: {self.problems[0]}"
