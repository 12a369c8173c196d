import math
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.runner import run, simulator
from fit_bench import (
    FIT_SLACK,
    JOB_SEARCH,
    MIN_SPACING,
    NO_LIMIT,
    NO_RESULT_BITS,
    RESET_LIMIT,
    Bench,
    Figures,
    Job,
    Window,
    check_result,
    resonator_window,
    seeded_job,
    unpack_result,
)
from model import circle_fit as cf
from model.nco import to_signed

LO = 1_000_000  # about 6 GHz in the large build
RESIDUAL_PRECISION = 1e-4
LOWER = LO | cf.LOWER_SIDEBAND


def resonator_for(job, density=9.0, d=0.5, phi=0.2, gain=2.0**28, alpha=0.4, f0=2e7):
    """A resonator whose linewidth holds density steps of the job."""
    ql = abs(cf.rf_frequency(f0, job.lo_freq)) / (density * abs(to_signed(job.step, 32)))
    return cf.Resonator(f0=f0, ql=ql, qc_abs=ql / d, phi=phi, gain=gain, alpha=alpha)


def step_for(lo_freq, ql=10_000, density=9.0, f0=2e7, downward=False):
    step = round(abs(cf.rf_frequency(f0, lo_freq)) / (ql * density))
    return -step & cf.WORD_MASK if downward else step


def slots_of(bench, count, rng):
    return sorted(int(slot) for slot in rng.choice(bench.num_slots, size=min(count, bench.num_slots), replace=False))


async def start(dut, seed):
    # Each build draws its own cases
    rng = np.random.default_rng([seed, int(dut.NUM_SLOTS.value)])
    bench = Bench(dut, rng)
    await bench.reset()
    return bench, rng


# FUNCTIONAL ITEMS

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def seeded_windows(dut):
    """Seeded windows over the envelope, both sidebands, both step directions and off-centre windows."""
    bench, rng = await start(dut, 101)
    figures = Figures()
    for lower in (False, True):
        for downward in (False, True):
            job = seeded_job(rng, 3, bench.num_slots, lower=lower, downward=downward)
            for window, model in await bench.run_job(job):
                figures.add(window.result, model, job.step)

    # OFF-CENTRE
    for lower in (False, True):
        job = Job(points=72, step=step_for(LOWER if lower else LO, downward=rng.random() < 0.5),
                  lo_freq=LOWER if lower else LO)
        for slot, lines in zip(slots_of(bench, 3, rng), (-2.5, 1.5, 3.0)):
            resonator = resonator_for(job, density=9, d=rng.uniform(0.3, 0.8), phi=rng.uniform(-0.5, 0.5),
                                      f0=2e7 + 1e6 * slot)
            linewidth = abs(resonator.linewidth(job.lo_freq))
            job.windows.append(resonator_window(resonator, job, slot, 72, lines * linewidth, label=f"{lines} lw off"))
        for window, model in await bench.run_job(job):
            figures.add(window.result, model, job.step)
    dut._log.info(f"seeded_windows: {figures.text()}")
    bench.fail_on_problems("seeded_windows")


def status_windows(bench, rng, job):
    """One window for each status the fit can give, in its own slot of the job.

    The points are those of an LO of LO_FREQ 1,000,000 on the job's sideband,
    so a job without an LO frequency still sees a resonance.
    """
    size = job.points
    job = Job(points=job.points, step=job.step, lo_freq=LO | (job.lo_freq & cf.LOWER_SIDEBAND), limit=job.limit)
    resonator = resonator_for(job)
    clean = resonator_window(resonator, job, 0, size)
    cases = []

    # FLAGS
    for flag, name in ((1 << 7, "adc_over"), (1 << 5, "gap"), (1 << 4, "unlock"), (1 << 3, "clamp"),
                       (1 << 1, "flagged")):
        words = list(clean.words)
        index = int(rng.choice([0, size - 1, int(rng.integers(1, size - 1))]))
        words[index] = words[index][:3] + (flag,)
        cases.append((words, f"{name} flag on entry {index}"))
    words = list(clean.words)
    for index, flag in enumerate((1 << 6, 1 << 2, 1 << 0)):
        words[5 * index + 3] = words[5 * index + 3][:3] + (flag,)
    cases.append((words, "dac_clip, retried and reserved flags are fitted"))

    # DEGENERATE
    cases.append(([(3_000_000, -4_000_000, 5, 0)] * size, "constant window"))
    cases.append(([cf.quantize(complex(1e6 + 1e4 * k, 2e5 - 3e3 * k)) for k in range(size)], "points on a line"))
    tiny = resonator_for(job, d=1e-4)
    cases.append((resonator_window(tiny, job, 0, size).words, "circle below the radius floor"))

    # CROSSINGS AND QUALITY FACTORS
    far = resonator_window(resonator, job, 0, size, 20 * abs(resonator.linewidth(job.lo_freq)))
    cases.append((far.words, "far off resonance"))
    model = cf.fit_window(clean.words, clean.first_freq, job.step, job.lo_freq, job.limit, cf.FIRST)
    middle = math.floor(model.crossings[0.0][0])
    words = list(clean.words)
    if cf.rf_reversed(job.lo_freq, job.step):
        middle = size - 2 - middle
    words[middle], words[middle + 1] = words[middle + 1], words[middle]
    cases.append((words, "two entries swapped at the resonance"))
    cases.append((resonator_window(resonator_for(job, d=1.25, phi=0.1), job, 0, size).words, "Ql/|Qc| of 1.25"))
    return clean, cases


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def statuses(dut):
    """Every status from a window built for it, with the fields each status leaves."""
    bench, rng = await start(dut, 102)
    seen = 0
    for lo_freq in (LO, LOWER, 0, cf.LOWER_SIDEBAND):
        job = Job(points=48, step=step_for(LO, density=8), lo_freq=lo_freq, limit=RESET_LIMIT)
        clean, cases = status_windows(bench, rng, job)
        cases = [(clean.words, "clean")] + cases
        for begin in range(0, len(cases), bench.num_slots):
            part = Job(points=job.points, step=job.step, lo_freq=job.lo_freq, limit=job.limit)
            for slot, (words, label) in enumerate(cases[begin:begin + bench.num_slots]):
                part.windows.append(Window(slot=slot, words=words, first_freq=clean.first_freq, label=label))
            for window, model in await bench.run_job(part):
                seen |= model.status
                dut._log.info(f"{window.label}: model {cf.status_text(model.status)}, "
                              f"design {cf.status_text(window.result.status)}")

    # RESIDUAL
    job = Job(points=64, step=step_for(LO, density=8), lo_freq=LO)
    resonator = resonator_for(job, d=0.6)
    noisy = resonator_window(resonator, job, 1, 64, noise=0.003, rng=rng, label="noise 0.3%, limit below rho")
    far = resonator_window(resonator, job, 2, 64, 20 * abs(resonator.linewidth(LO)), noise=0.003, rng=rng,
                           label="far off resonance, limit below rho")
    rhos = [cf.fit_window(window.words, window.first_freq, job.step, LO, NO_LIMIT, cf.FIRST).residual
            for window in (noisy, far)]
    job.limit = min(rhos) // 3
    job.windows = [noisy, far]
    for window, model in await bench.run_job(job):
        seen |= model.status
        assert model.status & cf.RESIDUAL_HIGH
    job = Job(points=64, step=job.step, lo_freq=LO, limit=rhos[0] * 3, windows=[noisy])
    for window, model in await bench.run_job(job):
        assert not model.status & cf.RESIDUAL_HIGH

    # NO RESULT
    # Every item checks the unmeasured slots of its jobs; here a job measures one slot only.
    job = Job(points=64, step=job.step, lo_freq=LO, windows=[resonator_window(resonator, job, bench.num_slots - 1, 64)])
    await bench.run_job(job)

    expected = (cf.FLAGGED_POINTS | cf.DEGENERATE | cf.NO_CROSSING | cf.AMBIGUOUS | cf.QI_NOT_POSITIVE
                | cf.NO_LO | cf.RESIDUAL_HIGH)
    assert seen == expected, f"statuses produced by the model: {cf.status_text(seen)}"
    bench.fail_on_problems("statuses")


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def wide_window(dut):
    """A first window of P = 512, its wide re-search of 1,024 points and that window's unlock re-measure."""
    bench, rng = await start(dut, 103)
    job = Job(points=512, step=step_for(LO, ql=20_000, density=60), lo_freq=LO)
    resonator = resonator_for(job, density=60, d=0.7, phi=-0.3, f0=2e7)
    linewidth = abs(resonator.linewidth(LO))
    slot = int(rng.integers(bench.num_slots))
    job.windows = [
        resonator_window(resonator, job, slot, 512, 0.3 * linewidth, label="first window"),
        resonator_window(resonator, job, slot, 1024, 0.3 * linewidth, kind=cf.WIDE, label="wide re-search"),
        resonator_window(resonator, job, slot, 1024, 0.3 * linewidth, noise=1e-4, rng=rng, kind=cf.WIDE_REMEASURE,
                         label="wide unlock re-measure"),
    ]
    await bench.run_job(job)
    for window in job.windows:
        if window.result is not None:
            dut._log.info(f"{window.label}: {len(window.words)} points, kind {window.result.window}, "
                          f"status {cf.status_text(window.result.status)}")
    dut._log.info(f"wide_window latencies (points, cycles): {bench.latencies}")
    bench.fail_on_problems("wide_window")


def full_scale_words(values):
    """Point words with one entry at the Q mantissa of -2^23, whose conjugate does not fit."""
    index = int(np.argmin(values.imag / np.maximum(np.abs(values), 1e-300)))
    target = values[index]
    exp = math.floor(math.log2(abs(target.imag))) - 22
    values = values * (2.0**23 * 2.0**exp / abs(target.imag))
    words = [cf.quantize(complex(value)) for value in values]
    words[index] = (cf.round_half_up(values[index].real * 2.0**-exp), -(1 << 23), exp, 0)
    return words


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def extreme_scale(dut):
    """Full-scale and near-zero point words, and a Q mantissa of -2^23 in both sidebands."""
    bench, rng = await start(dut, 104)
    for lo_freq in (LO, LOWER):
        job = Job(points=64, step=step_for(lo_freq, density=8), lo_freq=lo_freq)
        slots = slots_of(bench, 4, rng)
        big = resonator_for(job, d=0.8, phi=0.4, gain=2.0**140, alpha=-2.9)
        small = resonator_for(job, d=0.3, phi=-0.4, gain=2.0**-98, alpha=1.9)
        deep = resonator_for(job, d=0.95, phi=0.0, gain=2.0**20, alpha=0.1)
        job.windows = [
            resonator_window(big, job, slots[0], 64, label="full scale, exponent near 118"),
            resonator_window(small, job, slots[1], 64, label="near zero, exponent near -120"),
            resonator_window(deep, job, slots[2], 64, label="deep notch, exponents spread by 4 or more"),
        ]
        edge = resonator_window(resonator_for(job, d=0.6, phi=0.3, alpha=-math.pi / 2), job, slots[3], 64)
        values = cf.seeded_values(edge.resonator, edge.first_freq, job.step, 64, lo_freq)
        edge.words = full_scale_words(values)
        edge.label = "Q mantissa of -2^23"
        job.windows.append(edge)
        for window in job.windows:
            exps = [exp for _, _, exp, _ in window.words]
            dut._log.info(f"{window.label}: exponents {min(exps)} to {max(exps)}")
        await bench.run_job(job)
    bench.fail_on_problems("extreme_scale")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def back_to_back(dut):
    """Windows of P = 32 in every slot, rows 32 cycles apart and each window straight after the last."""
    bench, rng = await start(dut, 105)
    for lo_freq in (LO, LOWER):
        job = Job(points=32, step=step_for(lo_freq, density=5), lo_freq=lo_freq)
        for slot in range(bench.num_slots):
            resonator = resonator_for(job, density=5, d=rng.uniform(0.2, 0.9), phi=rng.uniform(-0.5, 0.5),
                                      gain=2.0 ** rng.uniform(0, 30), f0=2e7 + 3e6 * slot)
            job.windows.append(resonator_window(resonator, job, slot, 32))
        await bench.run_job(job, gap=0)
    worst = max(cycles for _, cycles in bench.latencies)
    dut._log.info(f"back_to_back: {len(bench.latencies)} fits of 32 points, longest {worst} cycles "
                  f"(limit {4 * 32 + FIT_SLACK})")
    bench.fail_on_problems("back_to_back")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def replacement(dut):
    """A later window of a slot replaces its earlier result: re-measure, wide re-search and both."""
    bench, rng = await start(dut, 106)
    job = Job(points=48, step=step_for(LO, density=8), lo_freq=LO)
    slots = slots_of(bench, 4, rng)
    resonators = [resonator_for(job, density=8, d=rng.uniform(0.3, 0.8), phi=rng.uniform(-0.4, 0.4),
                                f0=2e7 + 5e6 * index) for index in range(4)]
    linewidth = abs(resonators[0].linewidth(LO))

    # FIRST PASS
    offsets = [rng.uniform(-0.5, 0.5) * linewidth for _ in slots]
    for slot, resonator, offset in zip(slots, resonators, offsets):
        job.windows.append(resonator_window(resonator, job, slot, 48, offset, label="first"))

    # LATER PASSES
    # Kinds follow the tracking decisions: an unlock re-measure repeats its
    # window, a lost outcome gives one wide window of 2P points on the same
    # centre. Each pass measures its windows in ascending slot order.
    def later(index, size, kind, label, noise=2e-4):
        return resonator_window(resonators[index], job, slots[index], size, offsets[index], noise=noise, rng=rng,
                                kind=kind, label=label)

    job.windows += [
        later(0, 48, cf.REMEASURE, "unlock re-measure"),
        later(1, 96, cf.WIDE, "wide re-search"),
        later(2, 48, cf.REMEASURE, "unlock re-measure"),
        later(3, 96, cf.WIDE, "wide re-search"),
        later(2, 96, cf.WIDE, "wide re-search after the re-measure"),
        later(3, 96, cf.WIDE_REMEASURE, "wide unlock re-measure"),
    ]
    await bench.run_job(job)
    for window in job.windows:
        if window.result is not None:
            dut._log.info(f"slot {window.slot} {window.label}: kind {window.result.window}, "
                          f"{window.result.points} points")
    bench.fail_on_problems("replacement")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def halt_and_restart(dut):
    """A halt in mid-window, a halt in mid-fit, a job start in mid-fit and a reset in mid-fit leave no result."""
    bench, rng = await start(dut, 107)
    job = Job(points=64, step=step_for(LO, density=8), lo_freq=LO)
    resonator = resonator_for(job, d=0.6)
    slots = slots_of(bench, 2, rng)

    # HALT IN MID-WINDOW
    # The slot's earlier result of the same job stays in the table.
    first = resonator_window(resonator, job, slots[0], 64, label="before the halt")
    cut = resonator_window(resonator, job, slots[1], 64, noise=1e-4, rng=rng, label="halted in mid-window")
    cut.halt_after = 30
    await bench.start_job(job)
    await bench.send_window(first)
    await bench.drain()
    await bench.send_window(cut)
    await bench.drain()
    table = await bench.read_all()
    assert table[slots[1]] == NO_RESULT_BITS, "the halted window's slot holds a result"
    assert table[slots[0]] == bench.expected_bits[slots[0]], "the halt lost the earlier result"

    # HALT IN MID-FIT
    # Three passes take at least 3 N cycles, so a halt N cycles after the last point falls in the fit.
    again = Job(points=64, step=job.step, lo_freq=LO)
    fitted = resonator_window(resonator, again, slots[1], 64, label="halted in mid-fit")
    fitted.halt_after = 64
    fitted.halt_delay = 64
    await bench.start_job(again)
    await bench.send_window(fitted)
    await bench.drain()
    assert (await bench.read(slots[1])) == NO_RESULT_BITS, "the window halted in its fit gave a result"

    # START IN MID-FIT
    third = Job(points=64, step=job.step, lo_freq=LO)
    dropped = resonator_window(resonator, third, slots[0], 64, label="dropped by a job start")
    await bench.start_job(third)
    await bench.send_window(dropped)
    await ClockCycles(dut.clk, 64)
    bench.pending.remove(dropped)
    fourth = Job(points=64, step=job.step, lo_freq=LO)
    await bench.start_job(fourth)
    await ClockCycles(dut.clk, 4 * 64 + FIT_SLACK + 32)
    table = await bench.read_all()
    assert all(bits == NO_RESULT_BITS for bits in table.values()), "the job start left a result"
    await bench.end_job()

    # RESET IN MID-FIT
    fifth = Job(points=64, step=job.step, lo_freq=LO)
    lost = resonator_window(resonator, fifth, slots[1], 64, label="dropped by a reset")
    await bench.start_job(fifth)
    await bench.send_window(lost)
    await ClockCycles(dut.clk, 64)
    bench.pending.remove(lost)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.job_active.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 4 * 64 + FIT_SLACK)
    table = await bench.read_all()
    assert all(bits == NO_RESULT_BITS for bits in table.values()), "the reset left a result"
    await ReadOnly()
    assert int(dut.idle.value), "idle low after the reset"

    # A JOB AFTER ALL OF THEM
    await bench.run_job(Job(points=64, step=job.step, lo_freq=LO,
                            windows=[resonator_window(resonator, job, slots[0], 64, label="after the reset")]))
    bench.fail_on_problems("halt_and_restart")


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def idle_and_other_jobs(dut):
    """Idle is low while a window is stored and fitted, and a job without the fit leaves the fitter idle."""
    bench, rng = await start(dut, 108)

    # JOBS WITHOUT THE FIT
    for kind, fit in ((1, False), (JOB_SEARCH, True)):
        job = Job(points=48, step=step_for(LO, density=8), lo_freq=LO, kind=kind, fit=fit)
        resonator = resonator_for(job)
        window = resonator_window(resonator, job, int(rng.integers(bench.num_slots)), 48)
        job.windows = [window]
        await bench.start_job(job)
        low = 0
        sender = cocotb.start_soon(bench.send_window(window, watch=False))
        for _ in range(48 * (MIN_SPACING + 4) + 4 * 48 + FIT_SLACK):
            await RisingEdge(dut.clk)
            await ReadOnly()
            low += not int(dut.idle.value)
        await sender
        table = await bench.read_all()
        await bench.end_job()
        assert low == 0, f"idle low in {low} cycles of a job of kind {kind} with fit {fit}"
        assert all(bits == NO_RESULT_BITS for bits in table.values()), f"a job of kind {kind} with fit {fit} gave a result"

    # FIT JOB
    samples = bench.idle_samples
    job = Job(points=64, step=step_for(LO, density=8), lo_freq=LO)
    for slot in slots_of(bench, 3, rng):
        job.windows.append(resonator_window(resonator_for(job, f0=2e7 + 1e6 * slot), job, slot, 64))
    await bench.run_job(job, gap=4 * 64 + FIT_SLACK + 50)
    dut._log.info(f"idle rose {bench.idle_rises} cycles after each window's last point, "
                  f"{bench.idle_samples - samples} cycles checked")
    assert len(bench.idle_rises) == 3, f"idle rose after {len(bench.idle_rises)} of 3 windows"
    bench.fail_on_problems("idle_and_other_jobs")


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def fit_latency(dut):
    """The fit ends within 4 N + 512 cycles of the window's last point, for N from 32 to 1,024."""
    bench, rng = await start(dut, 109)
    for points in (32, 64, 128, 256, 512):
        job = Job(points=points, step=step_for(LO, density=points / 8), lo_freq=LO)
        resonator = resonator_for(job, density=points / 8, d=0.5)
        slot = int(rng.integers(bench.num_slots))
        job.windows = [resonator_window(resonator, job, slot, points)]
        if points == 512:
            job.windows.append(resonator_window(resonator, job, slot, 1024, kind=cf.WIDE))
        await bench.run_job(job)
    for size, cycles in bench.latencies:
        dut._log.info(f"fit of {size} points ended {cycles} cycles after its last point, "
                      f"limit {4 * size + FIT_SLACK}")
    assert len(bench.latencies) == 6, f"{len(bench.latencies)} of 6 fits ended"
    bench.fail_on_problems("fit_latency")


# TARGETS

@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def target_model(dut):
    """Against the double-precision fit of the same point words, with and without noise."""
    bench, rng = await start(dut, 110)
    figures = Figures()
    for index in range(50):
        noise = 0.001 if index % 2 else 0.0
        job = seeded_job(rng, 3, bench.num_slots, noise=noise)
        for window, model in await bench.run_job(job):
            figures.add(window.result, model, job.step)
    dut._log.info(f"target_model: {figures.text()}")
    assert figures.count == 150, f"{figures.count} of 150 windows fitted"
    bench.fail_on_problems("target_model")


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def target_seeded(dut):
    """Against the seeded resonator without noise: Ql and |Qc| within 1%, f0 within 0.02 linewidth."""
    bench, rng = await start(dut, 111)
    worst = {"ql_rel": 0.0, "qc_rel": 0.0, "f0_linewidths": 0.0}
    count = 0
    for _ in range(50):
        job = seeded_job(rng, 3, bench.num_slots)
        await bench.run_job(job)
        for window in job.windows:
            if window.result is None:
                continue
            count += 1
            errors = cf.seeded_errors(window.result, window.resonator, window.first_freq, job.step, job.lo_freq)
            for name in worst:
                worst[name] = max(worst[name], abs(errors[name]))
            if abs(errors["ql_rel"]) > 0.01 or abs(errors["qc_rel"]) > 0.01 or abs(errors["f0_linewidths"]) > 0.02:
                bench.problems.append(f"slot {window.slot}: against the seeded resonator {errors}")
    dut._log.info(f"target_seeded: {count} windows, largest errors {worst}")
    assert count == 150, f"{count} of 150 windows fitted"
    bench.fail_on_problems("target_seeded")


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def target_noise(dut):
    """With Gaussian noise of 0.1% of |P| on I and Q: Ql and |Qc| within 2% on 95% of seeded cases."""
    bench, rng = await start(dut, 112)
    spreads = {"design": [], "model": [], "least squares": []}
    for _ in range(67):
        job = seeded_job(rng, 3, bench.num_slots, noise=0.001)
        checked = await bench.run_job(job)
        for window, model in checked:
            resonator = window.resonator
            fit = cf.scipy_fit(*cf.window_points(window.words, window.first_freq, job.step, job.lo_freq))
            for name, result in (("design", window.result), ("model", model)):
                errors = cf.seeded_errors(result, resonator, window.first_freq, job.step, job.lo_freq)
                spreads[name].append(max(abs(errors["ql_rel"]), abs(errors["qc_rel"])))
            spreads["least squares"].append(max(abs(fit.ql / resonator.ql - 1), abs(fit.qc_abs / resonator.qc_abs - 1)))
    cases = len(spreads["design"])
    hits = sum(error <= 0.02 for error in spreads["design"])
    for name, errors in spreads.items():
        dut._log.info(f"target_noise, {name}: Ql and |Qc| within 2% on {sum(e <= 0.02 for e in errors)}/{cases}, "
                      f"95th percentile {np.percentile(errors, 95):.4f}, largest {max(errors):.4f}")
    assert cases == 201, f"{cases} of 201 windows fitted"
    assert hits >= 0.95 * cases, f"Ql and |Qc| within 2% on {hits} of {cases} cases"
    bench.fail_on_problems("target_noise")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def residual_precision(dut):
    """The residual of noisy windows against the model, relative to its own size.

    The residual has no target of its own. The fit's note bounds its error by
    the centre's error, which moves the residual of a window whose points lie
    0.1% or more off the circle by far less than 10^-4 of itself, so the
    testbench holds it to that.
    """
    bench, rng = await start(dut, 707)
    worst = 0.0
    count = 0
    for _ in range(6):
        job = seeded_job(rng, min(4, bench.num_slots), bench.num_slots, noise=0.003)
        for window, model in await bench.run_job(job):
            if model.status & (cf.FLAGGED_POINTS | cf.DEGENERATE) or model.residual_value < 1e-3:
                continue
            error = abs(window.result.residual_value - model.residual_value) / model.residual_value
            worst = max(worst, error)
            count += 1
            if error > RESIDUAL_PRECISION:
                bench.problems.append(f"slot {window.slot}: residual {window.result.residual_value:.8g}, "
                                      f"model {model.residual_value:.8g}, relative error {error:.3g}")
    dut._log.info(f"residual_precision: {count} windows, largest relative error {worst:.3g}")
    assert count >= 12, f"only {count} windows with a residual of 10^-3 or more"
    bench.fail_on_problems("residual_precision")


# RUNNER

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"
FUNCTIONAL = ["seeded_windows", "statuses", "wide_window", "extreme_scale", "back_to_back", "replacement",
              "halt_and_restart", "idle_and_other_jobs", "fit_latency", "residual_precision"]
TARGETS = ["target_model", "target_seeded", "target_noise"]


def _sources():
    # The whole design list keeps its compile order, and only the modules under the testbench elaborate
    files = [RTL / "lr_vna.f", RTL / "checkers" / "lr_stream_checker.sv"]
    files += sorted((RTL / "checkers").glob("lr_*fit*_checker.sv"))
    files.append(Path(__file__).parent / "lr_circle_fit_tb.sv")
    return [str(path) for path in files]


def _run(testcase, num_slots):
    sim = simulator()
    extra = ["-Wno-SYMRSVDWORD"] if sim == "verilator" else []
    run(
        toplevel="lr_circle_fit_tb",
        sources=_sources(),
        test_module="test_circle_fit",
        test_dir=Path(__file__).parent,
        build_dir=ROOT / "build" / "circle_fit" / f"{testcase}_slots{num_slots}_{sim}",
        parameters={"NUM_SLOTS": num_slots},
        extra_args=extra,
        testcase=testcase,
        timeout=1800,
    )


@pytest.mark.parametrize("num_slots", [16, 8])
@pytest.mark.parametrize("testcase", FUNCTIONAL)
def test_circle_fit(testcase, num_slots):
    _run(testcase, num_slots)


@pytest.mark.statistical
@pytest.mark.parametrize("num_slots", [16, 8])
@pytest.mark.parametrize("testcase", TARGETS)
def test_circle_fit_targets(testcase, num_slots):
    _run(testcase, num_slots)
