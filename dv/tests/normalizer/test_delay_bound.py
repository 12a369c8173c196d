import math
import os
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

from common.runner import run, simulator
from norm_model import Config, NormPoint, Point, Word, normalize, s21_error
from test_normalizer import Bench, _sources

# Bound of the delay-removed point (Interface specification, section Fit accuracy)
Z1_DB = 0.005
Z1_DEG = 0.02
JOBS = 40
POINTS_PER_JOB = 250


# STIMULUS

def random_word(rng, bits):
    """A point word whose larger mantissa magnitude has the given number of bits (24 is -2^23)."""
    if bits == 24:
        top = 1 << 23
    else:
        top = int(rng.integers(1 << (bits - 1), 1 << bits))
    other = int(rng.integers(-top + 1, top))
    mant_i, mant_q = (-top if bits == 24 or rng.random() < 0.5 else top), other
    if rng.random() < 0.5:
        mant_i, mant_q = mant_q, mant_i
    # The result's exponent must stay inside 8 bits, because a clipped exponent
    # is a special case of its own with no bound on the magnitude.
    low = max(-128, -103 - bits)
    high = min(127, 148 - bits)
    return Word(mant_i, mant_q, int(rng.integers(low, high + 1)))


def delay_job(rng, num_slots, count, delay, trace_normalized):
    cfg = Config(False, trace_normalized, delay, 0, 0, int(rng.integers(-20, 20)))
    points = []
    for index in range(count):
        choice = rng.random()
        if choice < 0.02:
            word = Word(0, 0, int(rng.integers(-20, 20)))
        elif choice < 0.04:
            word = Word(-(1 << 23), -(1 << 23), int(rng.integers(-100, 100)))
        else:
            word = random_word(rng, int(rng.integers(1, 25)))
        freq = int(rng.integers(0, 1 << 32))
        if rng.random() < 0.03:
            freq = [0, 1 << 31, (1 << 31) - 1, (1 << 32) - 1][int(rng.integers(0, 4))]
        points.append(Point(word=word, slot=int(rng.integers(0, num_slots)), freq=freq, step=index % 1024,
                            sweep_last=int(index == count - 1)))
    return cfg, points


def job_delays(rng):
    fixed = [0, 1, (1 << 24) - 1, 1 << 23, 0x800000 - 1]
    return fixed + [int(rng.integers(0, 1 << 24)) for _ in range(JOBS - len(fixed))]


# MEASUREMENT

class Bound:
    """Worst error of words against the rotated point, zero points exactly zero."""

    def __init__(self, log, name):
        self.log = log
        self.name = name
        self.worst_db = 0.0
        self.worst_deg = 0.0
        self.measured = 0
        self.zeros = 0
        self.errors = []

    def check(self, expected, word, tag):
        if expected.z2 == 0:
            self.zeros += 1
            if (word.mant_i, word.mant_q) != (0, 0):
                self.error(f"{tag}: zero point gave {word}")
            return
        db, deg = s21_error(word.value(), expected.z2)
        self.measured += 1
        self.worst_db = max(self.worst_db, db)
        self.worst_deg = max(self.worst_deg, deg)
        if db > Z1_DB or deg > Z1_DEG:
            self.error(f"{tag}: {db:.5f} dB {deg:.5f} deg, {word} for {expected.raw} "
                       f"(F {expected.meta.freq:#010x}), expected {expected.z2}")

    def error(self, text):
        if len(self.errors) < 20:
            self.log.error(text)
        self.errors.append(text)

    def report(self):
        self.log.info(f"{self.name}: worst {self.worst_db:.6f} dB and {self.worst_deg:.6f} deg over {self.measured} "
                      f"words, {self.zeros} zero points (bound {Z1_DB} dB, {Z1_DEG} deg)")

    def verdict(self, least):
        assert self.measured >= least, f"{self.name}: only {self.measured} words measured"
        assert not self.errors, f"{self.name}: {len(self.errors)} words outside the bound, first: {self.errors[0]}"


async def stream(bench, cfg, points, rng, on_output, ready_rate):
    """Points in at full rate, the output with random backpressure, every output handed to on_output."""
    dut = bench.dut
    expected = [normalize(point, None, cfg) for point in points]
    sent = 0
    received = 0
    for _ in range(20 * len(points) + 200):
        if received == len(points):
            break
        offering = sent < len(points)
        if offering:
            dut.points_data.value = points[sent].pack()
        dut.points_valid.value = int(offering)
        dut.out_ready.value = int(rng.random() < ready_rate)
        await ReadOnly()
        if offering and dut.points_ready.value:
            sent += 1
        if dut.out_valid.value and dut.out_ready.value:
            assert received < sent, "output without an input"
            on_output(expected[received], NormPoint.unpack(int(dut.out_data.value)))
            received += 1
        await RisingEdge(dut.clk)
    dut.points_valid.value = 0
    assert received == len(points), f"{received} of {len(points)} points came out"


def seeded(name):
    return np.random.default_rng(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) ^ (sum(map(ord, name)) << 8))


# TESTS

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def z1_bound(dut):
    """With division off the normalized word is z1, within the bound of the double-precision rotation."""
    bench = Bench(dut)
    rng = seeded("z1_bound")
    await bench.reset()
    bound = Bound(dut._log, "z1 bound of the normalized word")
    for number, delay in enumerate(job_delays(rng)):
        cfg, points = delay_job(rng, bench.num_slots, POINTS_PER_JOB, delay, True)
        await bench.start_job(cfg)

        def check(expected, got, number=number):
            bound.check(expected, got.word, f"job {number} delay {cfg.delay:#08x} step {got.step}")

        await stream(bench, cfg, points, rng, check, rng.uniform(0.5, 1.0))
        await bench.end_job()
    bound.report()
    bound.verdict(JOBS * POINTS_PER_JOB * 9 // 10)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def fit_word_is_z1(dut):
    """fit_word is z1 of the point on out, within the bound, in both trace modes."""
    bench = Bench(dut)
    rng = seeded("fit_word_is_z1")
    await bench.reset()
    bounds = {mode: Bound(dut._log, f"fit_word with trace_normalized {int(mode)}") for mode in (False, True)}
    raw_errors = []
    for number, delay in enumerate(job_delays(rng)[:12]):
        mode = bool(number % 2)
        cfg, points = delay_job(rng, bench.num_slots, POINTS_PER_JOB, delay, mode)
        await bench.start_job(cfg)

        def check(expected, got, number=number, mode=mode):
            tag = f"job {number} delay {cfg.delay:#08x} step {got.step}"
            bounds[mode].check(expected, Word.unpack(int(dut.fit_word.value)), tag)
            raw = expected.raw
            if not mode and (got.word.mant_i, got.word.mant_q, got.word.exp) != (raw.mant_i, raw.mant_q, raw.exp):
                raw_errors.append(f"{tag}: raw trace word {got.word} != {raw}")

        await stream(bench, cfg, points, rng, check, rng.uniform(0.5, 1.0))
        await bench.end_job()
    for bound in bounds.values():
        bound.report()
    assert not raw_errors, f"{len(raw_errors)} raw words changed, first: {raw_errors[0]}"
    for bound in bounds.values():
        bound.verdict(6 * POINTS_PER_JOB * 9 // 10)


# RUNNER

ROOT = Path(__file__).resolve().parents[3]


def _run(num_slots, testcase):
    sim = simulator()
    extra = ["-Wno-SYMRSVDWORD"] if sim == "verilator" else []
    run(
        toplevel="lr_normalizer_tb",
        sources=_sources(),
        test_module="test_delay_bound",
        test_dir=Path(__file__).parent,
        build_dir=ROOT / "build" / "norm" / f"{testcase}_{num_slots}_{sim}",
        parameters={"NUM_SLOTS": num_slots},
        extra_args=extra,
        testcase=rf"\.{testcase}$",
        timeout=1200,
    )


@pytest.mark.parametrize("num_slots", [16, 8])
def test_z1_bound(num_slots):
    _run(num_slots, "z1_bound")


@pytest.mark.parametrize("num_slots", [16, 8])
def test_fit_word(num_slots):
    _run(num_slots, "fit_word_is_z1")
