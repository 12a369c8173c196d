import math
import os
import random
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from common.runner import run, simulator
from norm_model import (
    CLAMP_FLAG,
    MAG_MAX,
    Config,
    NormPoint,
    Point,
    Word,
    bfp_normalized,
    expected_mag,
    normalize,
    ramp_angle,
    s21_error,
)

TARGET_DB = 0.05
TARGET_DEG = 0.2
SETTLE_CYCLES = 6  # clamp threshold settling after a job starts
MAG_TOLERANCE = 10 ** (TARGET_DB / 20) - 1
HALT_DRAIN_CYCLES = 16
RESULT_CYCLES = 47  # point taken to result on out, from the specification


# STIMULUS

def _quantize(value, rng, min_bits=8):
    """Block floating-point word of a complex value with a random mantissa length."""
    if value == 0:
        return Word(0, 0, int(rng.integers(-20, 21)))
    bits = int(rng.integers(min_bits, 25))
    top = max(abs(value.real), abs(value.imag))
    exp = math.floor(math.log2(top)) - (bits - 2)
    exp = max(-128, min(127, exp))
    scale = 2.0**-exp
    limit = (1 << 23) - 1
    mant_i = max(-limit, min(limit, round(value.real * scale)))
    mant_q = max(-limit, min(limit, round(value.imag * scale)))
    return Word(mant_i, mant_q, exp)


def _at_threshold(clamp_mant, clamp_exp, rng):
    """A reference whose squared magnitude equals the threshold squared, where one fits in 24 bits."""
    mant, exp = clamp_mant, clamp_exp
    while mant >= (1 << 23) and mant % 2 == 0:
        mant, exp = mant >> 1, exp + 1
    if mant >= (1 << 23):
        return Word(0, -(1 << 23), exp + 1) if mant == (1 << 23) else _below_threshold(clamp_mant, clamp_exp)
    return Word(0, mant, exp) if rng.random() < 0.5 else Word(-mant, 0, exp)


def _below_threshold(clamp_mant, clamp_exp):
    """The largest real reference a few steps below the threshold."""
    if clamp_mant - 1 < (1 << 23):
        return Word(clamp_mant - 1, 0, clamp_exp)
    return Word((clamp_mant >> 1) - 1, 0, clamp_exp + 1)


def _random_flags(rng):
    # Input flags other than clamp, which the normalizer alone sets
    return int(rng.integers(0, 256)) & ~CLAMP_FLAG if rng.random() < 0.2 else 0


def make_job(rng, num_slots, count, divide, trace_normalized, s21_low_db=-60.0):
    """Configuration, points and reference entries of one job."""
    level = int(rng.integers(-20, 30))  # log2 of the typical reference or point magnitude
    delay = int(rng.integers(0, 1 << 24))
    clamp_level = level - int(rng.integers(6, 24))
    clamp_mant = int(rng.integers(1 << 20, 1 << 24)) if rng.random() < 0.85 else 0
    clamp_exp = clamp_level - 23
    mag_shift = int(rng.integers(-4, 5))
    if not divide:
        mag_shift += level
    if rng.random() < 0.15:
        mag_shift -= 9  # drives the larger magnitudes into saturation
    mag_shift = max(-128, min(127, mag_shift))
    cfg = Config(divide, trace_normalized, delay, clamp_mant, clamp_exp, mag_shift)
    threshold = clamp_mant * 2.0**clamp_exp

    points = []
    refs = []
    for index in range(count):
        freq = int(rng.integers(0, 1 << 32))
        theta = ramp_angle(freq, delay)
        unrotate = complex(math.cos(-2 * math.pi * theta / 2**32), math.sin(-2 * math.pi * theta / 2**32))
        s21_db = rng.uniform(s21_low_db, 0.0)
        s21 = 10 ** (s21_db / 20) * np.exp(1j * rng.uniform(0, 2 * math.pi))
        choice = rng.random()
        if divide:
            if choice < 0.04:
                ref = Word(0, 0, int(rng.integers(-30, 30)))  # zero reference
            elif choice < 0.06 and clamp_mant:
                ref = _at_threshold(clamp_mant, clamp_exp, rng)
            elif choice < 0.08 and clamp_mant:
                ref = _below_threshold(clamp_mant, clamp_exp)
            elif choice < 0.09:
                ref = Word(-(1 << 23), -(1 << 23), int(rng.integers(-30, 30)))  # largest squared magnitude
            elif choice < 0.16 and clamp_mant:
                near = threshold * rng.uniform(0.25, 2.0) * np.exp(1j * rng.uniform(0, 2 * math.pi))
                ref = _quantize(complex(near), rng)
            else:
                magnitude = 2.0 ** (level + rng.uniform(-3, 3))
                ref = _quantize(complex(magnitude * np.exp(1j * rng.uniform(0, 2 * math.pi))), rng)
            ref_value = ref.value()
            if ref_value == 0:
                ref_value = 2.0**level
            z = complex(s21 * ref_value * unrotate)
            refs.append(ref)
        else:
            z = complex(s21 * 2.0**level * unrotate)
        word = _quantize(z, rng)
        if not divide and choice < 0.01:
            word = Word(-(1 << 23), -(1 << 23), int(rng.integers(-30, 30)))
        if choice > 0.98:
            word = Word(0, 0, int(rng.integers(-10, 10)))  # zero point
        word.flags = _random_flags(rng)
        slot = int(rng.integers(0, num_slots))
        point = Point(
            word=word,
            slot=slot,
            slot_pos=int(rng.integers(0, num_slots)),
            step=int(rng.integers(0, 1024)),
            freq=freq,
            last=int(rng.random() < 0.05),
            sweep_last=int(index == count - 1),
        )
        points.append(point)
    return cfg, points, refs


# SCOREBOARD

class Scoreboard:
    def __init__(self, log):
        self.log = log
        self.worst_db = 0.0
        self.worst_deg = 0.0
        self.worst_mag_db = 0.0
        self.words_measured = 0
        self.mags_measured = 0
        self.errors = []
        self.checked = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.log.error(text)
        self.errors.append(text)

    def check(self, expected, got, cfg):
        meta = expected.meta
        tag = f"point {self.checked} (slot {meta.slot} step {meta.step})"
        self.checked += 1
        for name in ("slot", "slot_pos", "step", "freq", "last", "sweep_last"):
            if getattr(got, name) != getattr(meta, name):
                self.error(f"{tag}: {name} {getattr(got, name)} != {getattr(meta, name)}")
        flags = meta.word.flags | (CLAMP_FLAG if expected.clamp else 0)
        if got.word.flags != flags:
            self.error(f"{tag}: flags {got.word.flags:#04x} != {flags:#04x}")

        if cfg.trace_normalized:
            if not bfp_normalized(got.word):
                self.error(f"{tag}: word not normalized {got.word}")
            if expected.z2 == 0:
                if (got.word.mant_i, got.word.mant_q) != (0, 0):
                    self.error(f"{tag}: expected a zero word, got {got.word}")
            else:
                db, deg = s21_error(got.word.value(), expected.z2)
                self.words_measured += 1
                self.worst_db = max(self.worst_db, db)
                self.worst_deg = max(self.worst_deg, deg)
                if db > TARGET_DB or deg > TARGET_DEG:
                    self.error(f"{tag}: S21 error {db:.4f} dB {deg:.4f} deg, {got.word.value()} vs {expected.z2}"
                               f" for {meta.word} ref {expected.ref} clamp {expected.clamp}")
        else:
            raw = expected.raw
            if (got.word.mant_i, got.word.mant_q, got.word.exp) != (raw.mant_i, raw.mant_q, raw.exp):
                self.error(f"{tag}: raw word {got.word} != {raw}")

        exact = expected.mag_exact
        want = expected_mag(exact)
        tolerance = max(1.0, exact * MAG_TOLERANCE)
        if want == MAG_MAX and exact >= MAG_MAX * (1 + MAG_TOLERANCE):
            if got.mag != MAG_MAX:
                self.error(f"{tag}: magnitude {got.mag} should saturate ({exact:.1f})")
        elif abs(got.mag - exact) > tolerance + 0.5:
            self.error(f"{tag}: magnitude {got.mag} vs {exact:.2f}")
        if 2**10 <= exact < MAG_MAX and got.mag > 0:
            self.mags_measured += 1
            self.worst_mag_db = max(self.worst_mag_db, abs(20 * math.log10(got.mag / exact)))

    def report(self, name):
        self.log.info(
            f"{name}: {self.checked} points, worst normalized word error {self.worst_db:.5f} dB "
            f"{self.worst_deg:.5f} deg over {self.words_measured} words, worst magnitude error "
            f"{self.worst_mag_db:.5f} dB over {self.mags_measured} values (target {TARGET_DB} dB, {TARGET_DEG} deg)"
        )


# BENCH

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_slots = int(dut.NUM_SLOTS.value)
        self.clock_running = False

    def idle_inputs(self):
        dut = self.dut
        dut.job_start.value = 0
        dut.job_active.value = 0
        dut.job_halt.value = 0
        dut.points_valid.value = 0
        dut.points_data.value = 0
        dut.ref_valid.value = 0
        dut.ref_data.value = 0
        dut.out_ready.value = 0

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        self.idle_inputs()
        if not self.clock_running:
            # Reset is applied before the first clock edge, so the checkers
            # never sample the random start state.
            self.dut.clk.value = 0
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
            self.clock_running = True
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def start_job(self, cfg):
        dut = self.dut
        dut.divide.value = int(cfg.divide)
        dut.trace_normalized.value = int(cfg.trace_normalized)
        dut.delay.value = cfg.delay
        dut.clamp_mant.value = cfg.clamp_mant
        dut.clamp_exp.value = cfg.clamp_exp & 0xFF
        dut.mag_shift.value = cfg.mag_shift & 0xFF
        dut.job_active.value = 1
        dut.job_start.value = 1
        await RisingEdge(dut.clk)
        dut.job_start.value = 0
        for _ in range(SETTLE_CYCLES):
            await RisingEdge(dut.clk)

    async def end_job(self):
        self.dut.job_active.value = 0
        await RisingEdge(self.dut.clk)

    async def stream(self, cfg, points, refs, scoreboard, point_rate, ref_rate, ready_rate, rng,
                     stop_after=None, max_cycles=200000):
        """Drive one job's points and references, check every output.

        stop_after: number of accepted points after which the call returns with traffic still in flight.
        Returns (accepted points, cycles, stall cycles with both inputs offered).
        """
        dut = self.dut
        expected = [normalize(p, refs[i] if cfg.divide else None, cfg) for i, p in enumerate(points)]
        sent = 0
        ref_sent = 0
        received = 0
        offering = False
        ref_offering = False
        stalls = 0
        cycles = 0
        while received < len(points):
            if stop_after is not None and sent >= stop_after:
                break
            if not offering and sent < len(points) and rng.random() < point_rate:
                offering = True
                dut.points_data.value = points[sent].pack()
            dut.points_valid.value = int(offering)
            if cfg.divide:
                if not ref_offering and ref_sent < len(refs) and rng.random() < ref_rate:
                    ref_offering = True
                    dut.ref_data.value = refs[ref_sent].pack()
                dut.ref_valid.value = int(ref_offering)
            dut.out_ready.value = int(rng.random() < ready_rate)
            await ReadOnly()
            if offering and dut.points_ready.value:
                offering = False
                sent += 1
            elif offering and (ref_offering or not cfg.divide) and not dut.points_ready.value:
                stalls += 1
            if ref_offering and dut.ref_ready.value:
                ref_offering = False
                ref_sent += 1
            if dut.out_valid.value and dut.out_ready.value:
                got = NormPoint.unpack(int(dut.out_data.value))
                if received >= sent:
                    scoreboard.error("output without an input")
                else:
                    scoreboard.check(expected[received], got, cfg)
                received += 1
            await RisingEdge(dut.clk)
            cycles += 1
            if cycles > max_cycles:
                raise AssertionError(f"stream stuck: sent {sent}, received {received}")
        dut.points_valid.value = 0
        dut.ref_valid.value = 0
        if cfg.divide:
            assert ref_sent == sent, f"reference entries {ref_sent} taken for {sent} points"
        return sent, received, cycles, stalls


def _rng(dut, name):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) ^ (hash(name) & 0xFFFF)
    random.seed(seed)
    return np.random.default_rng(seed)


# TESTS

@cocotb.test(timeout_time=50, timeout_unit="ms")
async def random_jobs(dut):
    """Divide on and off, raw and normalized trace, gaps on both inputs and output backpressure."""
    bench = Bench(dut)
    rng = np.random.default_rng(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    await bench.reset()
    total = Scoreboard(dut._log)
    modes = [(True, True), (True, False), (False, True), (False, False)] * 2
    for number, (divide, normalized) in enumerate(modes):
        cfg, points, refs = make_job(rng, bench.num_slots, 250, divide, normalized)
        await bench.start_job(cfg)
        rates = (rng.uniform(0.3, 1.0), rng.uniform(0.3, 1.0), rng.uniform(0.2, 1.0))
        await bench.stream(cfg, points, refs, total, *rates, rng)
        await bench.end_job()
        dut._log.info(f"job {number}: divide {divide} normalized {normalized} rates {np.round(rates, 2)}")
    total.report("random_jobs")
    assert not total.errors, f"{len(total.errors)} mismatches, first: {total.errors[0]}"
    assert total.words_measured > 400 and total.mags_measured > 800


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def accuracy_over_60db(dut):
    """S21 error of the divided, normalized trace against double precision over 60 dB."""
    bench = Bench(dut)
    rng = np.random.default_rng(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 7)
    await bench.reset()
    total = Scoreboard(dut._log)
    for _ in range(3):
        cfg, points, refs = make_job(rng, bench.num_slots, 400, True, True)
        await bench.start_job(cfg)
        await bench.stream(cfg, points, refs, total, 1.0, 1.0, 1.0, rng)
        await bench.end_job()
    total.report("accuracy_over_60db")
    assert not total.errors, f"{len(total.errors)} mismatches, first: {total.errors[0]}"
    assert total.worst_db <= TARGET_DB and total.worst_deg <= TARGET_DEG


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def full_rate(dut):
    """One point per cycle in and out once the pipeline is full."""
    bench = Bench(dut)
    rng = np.random.default_rng(3)
    await bench.reset()
    total = Scoreboard(dut._log)
    cfg, points, refs = make_job(rng, bench.num_slots, 300, True, True)
    await bench.start_job(cfg)
    sent, received, cycles, stalls = await bench.stream(cfg, points, refs, total, 1.0, 1.0, 1.0, rng)
    await bench.end_job()
    dut._log.info(f"full_rate: {received} points in {cycles} cycles, {stalls} input stall cycles")
    assert not total.errors, total.errors[0]
    assert stalls == 0, f"input stalled {stalls} cycles at full rate"
    assert cycles <= len(points) + RESULT_CYCLES + 9, f"{cycles} cycles for {len(points)} points"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def credit_fill(dut):
    """With the output held off exactly 64 points are taken, and they all come out in order."""
    bench = Bench(dut)
    rng = np.random.default_rng(9)
    await bench.reset()
    total = Scoreboard(dut._log)
    cfg, points, refs = make_job(rng, bench.num_slots, 100, True, True)
    expected = [normalize(p, refs[i], cfg) for i, p in enumerate(points)]
    await bench.start_job(cfg)

    # FILL
    taken = 0
    first_out = None
    for cycle in range(200):
        dut.points_data.value = points[taken].pack()
        dut.ref_data.value = refs[taken].pack()
        dut.points_valid.value = 1
        dut.ref_valid.value = 1
        dut.out_ready.value = 0
        await ReadOnly()
        if first_out is None and dut.out_valid.value:
            first_out = cycle
        if dut.points_ready.value:
            assert dut.ref_ready.value, "point taken without its reference"
            taken += 1
        await RisingEdge(dut.clk)
    dut._log.info(f"credit_fill: {taken} points taken, first result valid {first_out} cycles after the first point")
    assert taken == 64, f"{taken} points taken with the output held off"
    assert first_out == RESULT_CYCLES, f"first result after {first_out} cycles"

    # DRAIN
    # The waiting point stays offered until taken, then the rest follow.
    received = 0
    for _ in range(1000):
        offering = taken < len(points)
        if offering:
            dut.points_data.value = points[taken].pack()
            dut.ref_data.value = refs[taken].pack()
        dut.points_valid.value = int(offering)
        dut.ref_valid.value = int(offering)
        dut.out_ready.value = int(rng.random() < 0.5)
        await ReadOnly()
        if offering and dut.points_ready.value:
            taken += 1
        if dut.out_valid.value and dut.out_ready.value:
            total.check(expected[received], NormPoint.unpack(int(dut.out_data.value)), cfg)
            received += 1
        await RisingEdge(dut.clk)
    await bench.end_job()
    assert received == len(points), f"{received} of {len(points)} points drained"
    assert not total.errors, total.errors[0]


async def _check_quiet(bench, cycles):
    dut = bench.dut
    for _ in range(cycles):
        await ReadOnly()
        assert not dut.out_valid.value, "output valid after flush"
        await RisingEdge(dut.clk)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def halt_and_reset_mid_stream(dut):
    """Halt and reset with points in flight drop them, and the next job starts clean."""
    bench = Bench(dut)
    rng = np.random.default_rng(11)
    await bench.reset()
    total = Scoreboard(dut._log)

    # HALT
    cfg, points, refs = make_job(rng, bench.num_slots, 120, True, True)
    await bench.start_job(cfg)
    await bench.stream(cfg, points, refs, Scoreboard(dut._log), 1.0, 1.0, 0.3, rng, stop_after=60)
    dut.job_halt.value = 1
    await ReadOnly()
    assert not dut.points_ready.value and not dut.ref_ready.value, "input taken in the halt cycle"
    await RisingEdge(dut.clk)
    dut.job_halt.value = 0
    dut.points_valid.value = 0
    dut.ref_valid.value = 0
    dut.out_ready.value = 1
    await _check_quiet(bench, HALT_DRAIN_CYCLES + 30)
    await bench.end_job()
    cfg, points, refs = make_job(rng, bench.num_slots, 120, True, True)
    await bench.start_job(cfg)
    await bench.stream(cfg, points, refs, total, 0.8, 0.8, 0.6, rng)
    await bench.end_job()

    # RESET
    cfg, points, refs = make_job(rng, bench.num_slots, 120, False, True)
    await bench.start_job(cfg)
    await bench.stream(cfg, points, refs, Scoreboard(dut._log), 1.0, 1.0, 0.3, rng, stop_after=70)
    dut.rst_n.value = 0
    dut.points_valid.value = 0
    dut.ref_valid.value = 0
    for _ in range(3):
        await ReadOnly()
        assert not dut.points_ready.value, "input taken in reset"
        assert not dut.out_valid.value, "output valid in reset"
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.points_valid.value = 0
    dut.job_active.value = 0
    dut.out_ready.value = 1
    await _check_quiet(bench, HALT_DRAIN_CYCLES + 30)
    cfg, points, refs = make_job(rng, bench.num_slots, 120, True, False)
    await bench.start_job(cfg)
    await bench.stream(cfg, points, refs, total, 0.9, 0.7, 0.7, rng)
    await bench.end_job()

    total.report("halt_and_reset_mid_stream")
    assert not total.errors, total.errors[0]
    assert total.checked == 240


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def exponent_limits(dut):
    """Results beyond the 8-bit exponent keep their direction, clip the exponent and saturate or zero the magnitude."""
    bench = Bench(dut)
    rng = np.random.default_rng(5)
    await bench.reset()
    cfg = Config(True, True, int(rng.integers(0, 1 << 24)), 0, 0, 0)
    cases = [
        (Word(1 << 22, 12345, 120), Word(1, 0, -120), 127, MAG_MAX),
        (Word(-3000001, 77, 127), Word(5, -9, -128), 127, MAG_MAX),
        (Word(1, -1, -120), Word(1 << 22, 0, 100), -128, 0),
        (Word(-70000, 123, -128), Word(-5000000, 4000000, 127), -128, 0),
    ]
    points = [Point(word=z, slot=index, freq=int(rng.integers(0, 1 << 32))) for index, (z, _, _, _) in enumerate(cases)]
    refs = [r for _, r, _, _ in cases]
    results = []

    class Collector(Scoreboard):
        def check(self, expected, got, cfg):
            results.append((expected, got))

    await bench.start_job(cfg)
    await bench.stream(cfg, points, refs, Collector(dut._log), 1.0, 1.0, 1.0, rng)
    await bench.end_job()
    assert len(results) == len(cases)
    for (expected, got), (_, _, want_exp, want_mag) in zip(results, cases):
        word = got.word
        assert bfp_normalized(word), f"not normalized: {word}"
        assert word.exp == want_exp, f"exponent {word.exp}, expected {want_exp}"
        assert got.mag == want_mag, f"magnitude {got.mag}, expected {want_mag}"
        phase = math.degrees(math.atan2((word.value() / expected.z2).imag, (word.value() / expected.z2).real))
        assert abs(phase) <= TARGET_DEG, f"phase error {phase} deg"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def undivided_after_clamped_reference(dut):
    """A job without division starts one cycle after a divided job whose last reference was zero.

    The divisor still clamps that reference with the old divide bit for a few cycles after the
    start. No point of the new job may carry the flag, and the checker must stay quiet.
    """
    bench = Bench(dut)
    rng = np.random.default_rng(23)
    await bench.reset()
    total = Scoreboard(dut._log)

    # DIVIDED JOB, LAST REFERENCE CLAMPED
    cfg, points, refs = make_job(rng, bench.num_slots, 40, True, True)
    cfg.clamp_mant = cfg.clamp_mant or (1 << 23)
    refs[-1] = Word(0, 0, 0)
    await bench.start_job(cfg)
    await bench.stream(cfg, points, refs, total, 1.0, 1.0, 1.0, rng)
    await bench.end_job()
    assert int(dut.ref_data.value) == refs[-1].pack(), "the clamped reference left the reference input"

    # UNDIVIDED JOB
    # A threshold above one would clamp the unit reference if division were ignored.
    cfg, points, refs = make_job(rng, bench.num_slots, 40, False, True)
    cfg.clamp_mant, cfg.clamp_exp = 1 << 23, 0
    await bench.start_job(cfg)
    await bench.stream(cfg, points, refs, total, 1.0, 1.0, 1.0, rng)
    await bench.end_job()

    total.report("undivided_after_clamped_reference")
    assert not total.errors, total.errors[0]
    assert total.checked == 80


# RUNNER

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"


def _sources():
    files = [RTL / "pkg" / "lr_pkg.sv"]
    files += sorted((RTL / "if").glob("*.sv"))
    files += sorted((RTL / "common").glob("*.sv"))
    files += [RTL / line.strip() for line in (RTL / "norm" / "files.f").read_text().splitlines() if line.strip()]
    # The RAM wrapper's own checker is left out because its address range
    # rule rejects every address of a RAM whose depth is a power of two. The
    # normalizer checker covers read and write collisions on its RAMs.
    files += [RTL / "checkers" / name for name in (
        "lr_stream_checker.sv", "lr_fifo_checker.sv", "lr_normalizer_checker.sv")]
    files.append(Path(__file__).parent / "lr_normalizer_tb.sv")
    return [str(path) for path in files]


@pytest.mark.parametrize("num_slots", [16, 8])
def test_normalizer(num_slots):
    sim = simulator()
    # The job interface has a member named abort, which Verilator flags as a
    # C++ word even with lint warnings off.
    extra = ["-Wno-SYMRSVDWORD"] if sim == "verilator" else []
    run(
        toplevel="lr_normalizer_tb",
        sources=_sources(),
        test_module="test_normalizer",
        test_dir=Path(__file__).parent,
        build_dir=ROOT / "build" / "norm" / f"slots{num_slots}_{sim}",
        parameters={"NUM_SLOTS": num_slots},
        extra_args=extra,
        timeout=1800,
    )
