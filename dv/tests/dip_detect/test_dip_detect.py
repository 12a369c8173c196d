import random
import warnings

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, ReadWrite, RisingEdge
from scipy.optimize import brentq
from scipy.signal import find_peaks, peak_prominences, savgol_filter
from scipy.special import i0e, i1e

from common.runner import BuildFailure, SimulationFailure, WallClockTimeout, run, simulator
from dip_model import (
    CAND_EDGE,
    CAND_STITCHED,
    CAND_UNRELIABLE,
    FLAG_ADC_OVER,
    FLAG_CLAMP,
    FLAG_DAC_CLIP,
    FLAG_RETRIED,
    FLAG_UNLOCK,
    HYST_MULT_RESET,
    MAX_CANDIDATES,
    MULT_SHIFT,
    PROM_MULT_RESET,
    SUPPRESS_POINTS,
    THRESH_ABSOLUTE,
    THRESH_NOISE,
    DipDetector,
    Point,
    derivative_stream,
    dip_record,
    sg_coefficients,
    sg_coefficients_q15,
    stitched_input,
)
from notch import FULL_SCALE, Notch, interleave, make_sweep, random_notch, random_sweep, shaped_sweep

# Targets from the requirements
FREQ_TOLERANCE_STEPS = 0.1
FREQ_CASES_MIN = 0.95
FOUND_MIN = 0.98
FALSE_MAX = 0.01

# Settings of the testbench, not targets
MATCH_STEPS = 2.0  # a candidate within this distance of a true minimum finds it
PEAK_AGREEMENT_MIN = 0.95
HALF_TAPS = 4
HYSTERESIS = int(0.01 * FULL_SCALE)
PROMINENCE = int(0.2 * FULL_SCALE)
NOISE_RANGE = (0.003, 0.03)
NEAR_NOISE_RATIO = 2**0.5  # dip depth over rms magnitude noise, 3 dB
RESET_HALF_TAPS = 2  # SG_TAPS after reset
HISTORY_POINTS = 32
NEAR_POINTS = 3  # points beside a crossing that never stop a shoulder
NEAR_NOISE_HYSTERESIS = 2.0  # in rms derivative noise
NOISE_LEVEL_PER_RMS = 6**0.5 * (2 / np.pi) ** 0.5  # mean |second difference| of white noise, in rms
NOISE_RATIO_RANGE = (0.8, 1.5)  # median reported level over the expected one, dips included
LEVEL_RATIO_EACH = (0.8, 1.25)  # level with deep dips over the level of the same noise without them
LEVEL_RATIO_MEDIAN = (0.95, 1.12)
DECISION_POINTS = 31  # window points after the crossing's own
JOB_SEARCH = 0
JOB_TRACK = 1
START_WORD = 0x1234_5678
STEP_WORD = 0x0001_0000


class Layout:
    """Packed struct layout, first field in the most significant bits."""

    def __init__(self, fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


NORM_POINT = Layout(
    [
        ("mant_i", 24),
        ("mant_q", 24),
        ("exp", 8),
        ("flags", 8),
        ("mag", 32),
        ("slot", 4),
        ("slot_pos", 4),
        ("step", 10),
        ("freq", 32),
        ("last", 1),
        ("sweep_last", 1),
    ]
)
DERIV_POINT = Layout(
    [
        ("mag", 32),
        ("deriv", 32),
        ("flags", 8),
        ("slot", 4),
        ("slot_pos", 4),
        ("step", 10),
        ("freq", 32),
        ("last", 1),
        ("sweep_last", 1),
        ("stitch", 1),
    ]
)
CAND = Layout(
    [
        ("freq", 32),
        ("frac", 16),
        ("depth", 32),
        ("prominence", 32),
        ("width", 16),
        ("step", 10),
        ("slot", 4),
        ("flags", 8),
        ("noise", 32),
    ]
)


def signed32(value):
    return value - (1 << 32) if value & (1 << 31) else value


class Settings:
    def __init__(
        self,
        half_taps=HALF_TAPS,
        hysteresis=HYSTERESIS,
        prominence=PROMINENCE,
        tag=0x5A,
        comb=None,
        kind=JOB_SEARCH,
        windows_from=None,
        thresh_mode=THRESH_ABSOLUTE,
        hyst_mult=HYST_MULT_RESET,
        prom_mult=PROM_MULT_RESET,
    ):
        self.half_taps = half_taps
        self.coef = sg_coefficients_q15(half_taps)
        self.hysteresis = hysteresis
        self.prominence = prominence
        self.thresh_mode = thresh_mode
        self.hyst_mult = hyst_mult
        self.prom_mult = prom_mult
        self.tag = tag
        self.comb = comb  # (slot mask, points per sub-band) with the comb bit set, else None
        self.kind = kind
        self.windows_from = windows_from  # index of the first re-search window point, else None

    def positions(self):
        return bin(self.comb[0]).count("1") if self.comb else 0

    def split(self, points):
        """The sweep's own points and the re-search window points after it."""
        if self.windows_from is None:
            return points, []
        return points[: self.windows_from], points[self.windows_from :]

    def filter_input(self, points):
        """What the filter takes: the live points, plus the stitch pass in a comb, then any windows."""
        own, windows = self.split(points)
        if self.stitched():
            own = stitched_input(own, self.positions(), self.comb[1], STEP_WORD)
        return own + windows

    def sweep_ends(self, points):
        return sum(1 for point in self.split(points)[1] if point.sweep_last) + 1

    def stitched(self):
        return self.comb is not None and self.kind == JOB_SEARCH and self.positions() >= 2

    def stitch_points(self):
        return self.comb[1] if self.stitched() else None

    def _model(self, points, integer):
        # Every slot has ended before the first window, so the window points
        # start the filter afresh, and nothing is stitched or suppressed.
        own, windows = self.split(points)
        if self.stitched():
            own = stitched_input(own, self.positions(), self.comb[1], STEP_WORD)
        stream = derivative_stream(own, self.half_taps, self.coef, STEP_WORD, integer=integer)
        window_stream = derivative_stream(windows, self.half_taps, self.coef, STEP_WORD, integer=integer)
        convert = int if integer else float
        detector = DipDetector(
            convert(self.hysteresis),
            convert(self.prominence),
            STEP_WORD,
            integer=integer,
            stitch_points=self.stitch_points(),
            thresh_mode=self.thresh_mode,
            hyst_mult=self.hyst_mult,
            prom_mult=self.prom_mult,
        )
        detector.run(stream)
        detector.stitch_points = None
        detector.run(window_stream)
        return stream + window_stream, detector

    def integer_model(self, points):
        return self._model(points, True)

    def float_model(self, points):
        return self._model(points, False)[1]


class JobResult:
    def __init__(self):
        self.derivs = []
        self.cands = []
        self.beats = []
        self.done_count = 0
        self.cycles = 0
        self.stalls = 0
        self.late_outputs = 0


def port_reader(handle):
    """Reads a port as an unsigned integer, with ValueError on X or Z bits as int() of its value.

    The job loop reads a dozen ports every cycle, and the simulator's bit string costs far
    less than a Logic or LogicArray.
    """
    read = handle._handle.get_signal_val_binstr
    return lambda: int(read(), 2)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_slots = int(dut.NUM_SLOTS.value)
        ports = [
            "in_ready",
            "deriv_valid",
            "deriv_ready",
            "deriv_data",
            "cand_valid",
            "cand_ready",
            "cand_data",
            "rec_valid",
            "rec_ready",
            "rec_data",
            "chain_done",
        ]
        self.read = {name: port_reader(getattr(dut, name)) for name in ports}
        cocotb.start_soon(self.start_clock())

    async def start_clock(self):
        # The clock toggles inside the simulator, which saves four Python callbacks a
        # cycle. It starts high once the first writes are applied, as a Python clock
        # does, so that the first edge already sees them.
        await ReadWrite()
        Clock(self.dut.clk, 10, unit="ns", impl="gpi").start()

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.job_start.value = 0
        dut.job_active.value = 0
        dut.job_halt.value = 0
        dut.windows_on.value = 0
        dut.in_valid.value = 0
        dut.in_data.value = 0
        dut.rec_ready.value = 0
        dut.desc_step.value = STEP_WORD
        dut.desc_tag.value = 0
        dut.desc_comb.value = 0
        dut.desc_kind.value = JOB_SEARCH
        dut.desc_points.value = 0
        dut.desc_slot_mask.value = 0
        dut.sg_half_taps.value = HALF_TAPS
        dut.sg_coef.value = 0
        dut.hysteresis.value = 0
        dut.prominence.value = 0
        dut.thresh_mode.value = THRESH_ABSOLUTE
        dut.hyst_mult.value = HYST_MULT_RESET
        dut.prom_mult.value = PROM_MULT_RESET
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def configure(self, settings):
        dut = self.dut
        coef = 0
        for index, value in enumerate(settings.coef):
            coef |= (value & 0xFFFF) << (16 * index)
        dut.sg_half_taps.value = settings.half_taps
        dut.sg_coef.value = coef
        dut.hysteresis.value = settings.hysteresis
        dut.prominence.value = settings.prominence
        dut.thresh_mode.value = settings.thresh_mode
        dut.hyst_mult.value = settings.hyst_mult
        dut.prom_mult.value = settings.prom_mult
        dut.desc_step.value = STEP_WORD
        dut.desc_tag.value = settings.tag
        dut.desc_kind.value = settings.kind
        dut.desc_comb.value = int(settings.comb is not None)
        dut.desc_points.value = settings.comb[1] if settings.comb else 0
        dut.desc_slot_mask.value = settings.comb[0] if settings.comb else 0

    async def run_job(
        self,
        points,
        settings,
        ready_chance=0.7,
        gap_chance=0.1,
        halt_after=None,
        halt_at_sweep_end=False,
        drain=64,
        count_stalls=False,
        ready_hold=0,
    ):
        """Stream the points through one job and collect every output."""
        dut = self.dut
        read = self.read
        if count_stalls and "advance" not in read:
            read["advance"] = port_reader(dut.u_detect.advance)
        self.configure(settings)
        result = JobResult()
        words = [
            NORM_POINT.pack(
                flags=p.flags,
                mag=p.mag,
                slot=p.slot,
                slot_pos=p.slot_pos,
                step=p.step,
                freq=p.freq,
                last=p.last,
                sweep_last=p.sweep_last,
            )
            for p in points
        ]
        dut.job_active.value = 1
        dut.job_start.value = 1
        await RisingEdge(dut.clk)
        dut.job_start.value = 0

        index = 0
        presenting = False
        windows_from = settings.windows_from
        ends = settings.sweep_ends(points)
        dut.windows_on.value = 0
        limit = len(points) * 40 + 4000
        after_done = None
        halted_at = None
        sweep_end_taken = False
        cycle = 0
        job_halt, windows_on, in_data, in_valid, rec_ready = dut.job_halt, dut.windows_on, dut.in_data, dut.in_valid, dut.rec_ready
        while True:
            cycle += 1
            if cycle > limit:
                raise AssertionError(f"job did not finish within {limit} cycles ({index} of {len(points)} points in)")
            if halt_after is not None and halted_at is None and index >= halt_after:
                halted_at = cycle
                job_halt.value = 1
            elif sweep_end_taken and halted_at is None:
                halted_at = cycle
                job_halt.value = 1
            elif halted_at is not None:
                job_halt.value = 0
            # Windows follow the end of the sweep, with windows_on high until the job ends
            held = windows_from is not None and index >= windows_from and result.done_count == 0
            if windows_from is not None and index >= windows_from and result.done_count > 0:
                windows_on.value = 1
            if (
                halted_at is None
                and not presenting
                and not held
                and index < len(words)
                and self.rng.random() >= gap_chance
            ):
                presenting = True
                in_data.value = words[index]
            in_valid.value = int(presenting and halted_at is None)
            rec_ready.value = int(cycle > ready_hold and self.rng.random() < ready_chance)

            await ReadOnly()
            if count_stalls and not read["advance"]():
                result.stalls += 1
            if halted_at is not None and cycle - halted_at > 16:
                moving = (read["deriv_valid"]() and read["deriv_ready"]()) or (read["cand_valid"]() and read["cand_ready"]())
                if moving or (read["rec_valid"]() and read["rec_ready"]()):
                    result.late_outputs += 1
            if presenting and halted_at is None and read["in_ready"]():
                index += 1
                presenting = False
            if read["deriv_valid"]() and read["deriv_ready"]():
                result.derivs.append(DERIV_POINT.unpack(read["deriv_data"]()))
                sweep_end_taken = halt_at_sweep_end and bool(result.derivs[-1]["sweep_last"])
            if read["cand_valid"]() and read["cand_ready"]():
                result.cands.append(CAND.unpack(read["cand_data"]()))
            if read["rec_valid"]() and read["rec_ready"]():
                beat = read["rec_data"]()
                result.beats.append((beat >> 1, beat & 1))
            if read["chain_done"]():
                result.done_count += 1
                if after_done is None and result.done_count == ends:
                    after_done = cycle
                    assert index == len(words), "chain_done before every point was taken"
            await RisingEdge(dut.clk)
            if after_done is not None and cycle - after_done >= drain:
                break
            if halted_at is not None and cycle - halted_at >= drain:
                break
        dut.in_valid.value = 0
        dut.job_active.value = 0
        dut.windows_on.value = 0
        await RisingEdge(dut.clk)
        result.cycles = cycle
        return result


# CHECKS AGAINST THE INTEGER MODEL


def check_exact(dut, points, settings, result):
    stream, detector = settings.integer_model(points)
    assert len(result.derivs) == len(stream), f"{len(result.derivs)} derivative points, model {len(stream)}"
    for number, (got, want) in enumerate(zip(result.derivs, stream)):
        expected = {
            "mag": want.mag,
            "deriv": want.deriv & 0xFFFFFFFF,
            "flags": want.flags,
            "slot": want.slot,
            "slot_pos": want.slot_pos,
            "step": want.step,
            "freq": want.freq,
            "last": int(want.last),
            "sweep_last": int(want.sweep_last),
            "stitch": int(want.stitch),
        }
        assert got == expected, f"derivative point {number}: got {got}, model {expected}"

    assert len(result.cands) == len(detector.candidates), (
        f"{len(result.cands)} candidates, model {len(detector.candidates)}"
    )
    for number, (got, want) in enumerate(zip(result.cands, detector.candidates)):
        expected = {
            "freq": want.freq,
            "frac": want.frac,
            "depth": want.depth,
            "prominence": want.prominence,
            "width": want.width,
            "step": want.step,
            "slot": want.slot,
            "flags": want.flags,
            "noise": want.noise,
        }
        assert got == expected, f"candidate {number}: got {got}, model {expected}"

    beats = []
    for want in detector.candidates:
        record = dip_record(want, settings.tag)
        beats += [(word, int(position == 3)) for position, word in enumerate(record)]
    assert result.beats == beats, "DIP records differ from the model's candidates"
    ends = settings.sweep_ends(points)
    assert result.done_count == ends, f"chain_done pulsed {result.done_count} times, {ends} sweep ends"
    return stream, detector


def check_savgol(points, settings, result):
    """Derivative against SciPy's Savitzky-Golay filter, within the coefficient rounding bound."""
    exact = sg_coefficients(settings.half_taps)
    error = [abs(q / 32768 - c) for q, c in zip(settings.coef, exact)]
    by_slot = {}
    for point in settings.filter_input(points):
        by_slot.setdefault(point.slot, []).append(point.mag)
    worst = 0.0
    checked = 0
    for slot, mags in by_slot.items():
        mags = np.array(mags, dtype=float)
        h = settings.half_taps
        if len(mags) < 2 * h + 1:
            continue
        reference = savgol_filter(mags, 2 * h + 1, 2, deriv=1)
        got = [d for d in result.derivs if d["slot"] == slot]
        assert len(got) == len(mags) - 2 * h
        for offset, entry in enumerate(got):
            centre = offset + h
            diffs = [abs(mags[centre + k] - mags[centre - k]) for k in range(1, h + 1)]
            bound = 1.0 + sum(e * d for e, d in zip(error, diffs)) + 1e-9 * abs(reference[centre])
            deviation = abs(signed32(entry["deriv"]) - reference[centre])
            assert deviation <= bound, (
                f"slot {slot} centre {centre}: derivative {signed32(entry['deriv'])}, savgol {reference[centre]:.1f}"
            )
            worst = max(worst, deviation)
            checked += 1
    return checked, worst


class Score:
    """Accuracy and detection counts over seeded cases."""

    def __init__(self):
        self.cases = 0
        self.cases_within = 0
        self.dips = 0
        self.found = 0
        self.candidates = 0
        self.false = 0
        self.peak_checked = 0
        self.peak_agree = 0

    def add(self, sweeps, points_per_slot, settings, rtl_cands, float_cands, peak_prominence=None):
        for sweep in sweeps:
            rtl = [c for c in rtl_cands if c["slot"] == sweep.slot]
            model = [c for c in float_cands if c.slot == sweep.slot]
            truth = [notch.minimum(points_per_slot)[0] for notch in sweep.notches]
            positions = [c["step"] + c["frac"] / 65536 for c in rtl]

            # Detection against the true minima
            used = set()
            for position in positions:
                matches = [i for i, t in enumerate(truth) if abs(position - t) <= MATCH_STEPS and i not in used]
                if matches:
                    used.add(matches[0])
                else:
                    self.false += 1
            self.candidates += len(positions)
            self.dips += len(truth)
            self.found += len(used)

            # Frequency against the floating-point model, one case per resonator
            for t in truth:
                self.cases += 1
                near_rtl = [p for p in positions if abs(p - t) <= MATCH_STEPS]
                near_model = [c.position(False) for c in model if abs(c.position(False) - t) <= MATCH_STEPS]
                if near_rtl and near_model and abs(near_rtl[0] - near_model[0]) <= FREQ_TOLERANCE_STEPS:
                    self.cases_within += 1

            # Dip positions against SciPy's peak finder on the raw magnitudes
            minimum = settings.prominence if peak_prominence is None else peak_prominence
            peaks, _ = find_peaks(-sweep.mags.astype(float), prominence=minimum)
            for position in positions:
                self.peak_checked += 1
                if any(abs(position - peak) <= MATCH_STEPS for peak in peaks):
                    self.peak_agree += 1

    def report(self, log):
        within = self.cases_within / max(1, self.cases)
        found = self.found / max(1, self.dips)
        false = self.false / max(1, self.candidates)
        agree = self.peak_agree / max(1, self.peak_checked)
        log.info(
            "frequency within %.1f step of the float model: %d of %d cases (%.2f %%, target >= %.0f %%)",
            FREQ_TOLERANCE_STEPS,
            self.cases_within,
            self.cases,
            100 * within,
            100 * FREQ_CASES_MIN,
        )
        log.info("dips found: %d of %d (%.2f %%, target >= %.0f %%)", self.found, self.dips, 100 * found, 100 * FOUND_MIN)
        log.info(
            "false detections: %d of %d candidates (%.2f %%, target <= %.0f %%)",
            self.false,
            self.candidates,
            100 * false,
            100 * FALSE_MAX,
        )
        log.info("candidates next to a find_peaks minimum: %d of %d (%.2f %%)", self.peak_agree, self.peak_checked, 100 * agree)
        return within, found, false, agree


def seeded(dut, name):
    return sum(map(ord, name)) * 1000 + int(dut.NUM_SLOTS.value)


# TESTS


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def seeded_notches(dut):
    """Random notch sweeps on every slot, checked bit for bit and for the accuracy targets."""
    bench = Bench(dut, seeded(dut, "seeded_notches"))
    rng = np.random.default_rng(seeded(dut, "seeded_notches"))
    await bench.reset()
    settings = Settings()
    score = Score()
    jobs = 160 // bench.num_slots
    derivs_checked = 0
    worst = 0.0
    noise_ratios = []
    for job in range(jobs):
        points_per_slot = int(rng.integers(128, 513))
        slots = list(range(bench.num_slots))
        sweeps = [random_sweep(rng, slot, points_per_slot, float(rng.uniform(*NOISE_RANGE))) for slot in slots]
        points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
        result = await bench.run_job(points, settings, ready_chance=0.4 + 0.5 * (job % 2))
        check_exact(dut, points, settings, result)
        checked, deviation = check_savgol(points, settings, result)
        derivs_checked += checked
        worst = max(worst, deviation)
        float_cands = settings.float_model(points).candidates
        score.add(sweeps, points_per_slot, settings, result.cands, float_cands)
        for sweep in sweeps:
            rms = sweep.gain * magnitude_noise(sweep.noise) * FULL_SCALE
            noise_ratios += [c["noise"] / (NOISE_LEVEL_PER_RMS * rms) for c in result.cands if c["slot"] == sweep.slot]
        dut._log.info("job %d: %d points per slot, %d candidates, %d cycles", job, points_per_slot, len(result.cands), result.cycles)
    dut._log.info("derivative points against savgol_filter: %d, largest deviation %.2f", derivs_checked, worst)
    low, middle, high = np.percentile(noise_ratios, [10, 50, 90])
    dut._log.info("reported noise level over %.2f times the rms magnitude noise: median %.2f, 10 %% %.2f, 90 %% %.2f", NOISE_LEVEL_PER_RMS, middle, low, high)
    assert NOISE_RATIO_RANGE[0] <= middle <= NOISE_RATIO_RANGE[1], "reported noise level off the sweep's noise"
    within, found, false, agree = score.report(dut._log)
    assert within >= FREQ_CASES_MIN, "frequency accuracy target missed"
    assert found >= FOUND_MIN, "detection target missed"
    assert false <= FALSE_MAX, "false detection target missed"
    assert agree >= PEAK_AGREEMENT_MIN, "dip positions disagree with find_peaks"


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def close_resonances(dut):
    """Two resonances closer than one step show as one dip."""
    bench = Bench(dut, seeded(dut, "close_resonances"))
    rng = np.random.default_rng(seeded(dut, "close_resonances"))
    await bench.reset()
    settings = Settings()
    points_per_slot = 256
    sweeps = []
    for slot in range(bench.num_slots):
        centre = float(rng.uniform(60, 190))
        first = random_notch(rng, centre)
        second = random_notch(rng, centre + float(rng.uniform(0.1, 0.9)))
        sweeps.append(make_sweep(rng, slot, points_per_slot, [first, second], 0.01))
    points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
    result = await bench.run_job(points, settings)
    check_exact(dut, points, settings, result)
    for sweep in sweeps:
        near = [
            c
            for c in result.cands
            if c["slot"] == sweep.slot and abs(c["step"] + c["frac"] / 65536 - sweep.notches[0].centre) <= 3
        ]
        assert len(near) == 1, f"slot {sweep.slot}: {len(near)} candidates for a pair closer than one step"
    dut._log.info("%d close pairs, one candidate each", len(sweeps))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def edge_dips(dut):
    """Dips in the first and last 32 points are reported as edge candidates."""
    bench = Bench(dut, seeded(dut, "edge_dips"))
    rng = np.random.default_rng(seeded(dut, "edge_dips"))
    await bench.reset()
    settings = Settings()
    points_per_slot = int(rng.integers(128, 300))
    sweeps = []
    for slot in range(bench.num_slots):
        if slot % 2 == 0:
            centre = float(rng.uniform(12, 28))
        else:
            centre = float(rng.uniform(points_per_slot - 28, points_per_slot - 8))
        sweeps.append(make_sweep(rng, slot, points_per_slot, [random_notch(rng, centre)], 0.01))
    points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
    result = await bench.run_job(points, settings)
    check_exact(dut, points, settings, result)
    for sweep in sweeps:
        centre = sweep.notches[0].minimum(points_per_slot)[0]
        near = [c for c in result.cands if c["slot"] == sweep.slot and abs(c["step"] + c["frac"] / 65536 - centre) <= 2]
        assert len(near) == 1, f"slot {sweep.slot}: dip at {centre:.1f} gave {len(near)} candidates"
        assert near[0]["flags"] & CAND_EDGE, f"slot {sweep.slot}: dip at {centre:.1f} not flagged as an edge candidate"
    dut._log.info("%d edge dips found and flagged", len(sweeps))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def start_dips(dut):
    """Dips whose minimum lies in the first h points, where no centre falls, give a start edge candidate."""
    bench = Bench(dut, seeded(dut, "start_dips"))
    rng = np.random.default_rng(seeded(dut, "start_dips"))
    await bench.reset()
    for half_taps in (2, 4, 7):
        settings = Settings(half_taps=half_taps)
        points_per_slot = int(rng.integers(96, 200))
        sweeps = []
        for slot in range(bench.num_slots):
            notch = random_notch(rng, float(rng.uniform(0.0, half_taps - 1.0)))
            sweeps.append(make_sweep(rng, slot, points_per_slot, [notch], 0.01, gain=0.8))
        points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
        result = await bench.run_job(points, settings)
        check_exact(dut, points, settings, result)
        for sweep in sweeps:
            cands = [c for c in result.cands if c["slot"] == sweep.slot]
            assert len(cands) == 1, f"h {half_taps}, slot {sweep.slot}: {len(cands)} candidates"
            cand = cands[0]
            assert cand["step"] == half_taps - 1 and cand["frac"] == 0 and cand["width"] == 0
            assert cand["flags"] & CAND_EDGE, f"h {half_taps}, slot {sweep.slot}: start candidate not an edge candidate"
        dut._log.info("h %d: %d dips before the first centre reported as start candidates", half_taps, len(sweeps))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def candidate_overflow(dut):
    """More than 64 accepted dips under heavy backpressure: every one is sent and none pulses the overflow event."""
    bench = Bench(dut, seeded(dut, "candidate_overflow"))
    rng = np.random.default_rng(seeded(dut, "candidate_overflow"))
    await bench.reset()
    settings = Settings()
    points_per_slot = 512
    per_slot = 96 // bench.num_slots + 1
    sweeps = []
    for slot in range(bench.num_slots):
        centres = [40 + index * (points_per_slot - 80) / max(1, per_slot - 1) for index in range(per_slot)]
        sweeps.append(make_sweep(rng, slot, points_per_slot, [random_notch(rng, c) for c in centres], 0.005))
    points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
    result = await bench.run_job(points, settings, ready_chance=0.05)
    _, detector = check_exact(dut, points, settings, result)
    accepted = sum(1 for _, prominence in detector.decisions if prominence >= settings.prominence)
    assert len(result.cands) == accepted > MAX_CANDIDATES, f"{len(result.cands)} candidates sent, {accepted} accepted"
    dut._log.info("%d candidates sent, none dropped", len(result.cands))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stalls_single_tone(dut):
    """Dense dips on one or two slots while the record output crawls, so the detector stalls."""
    bench = Bench(dut, seeded(dut, "stalls_single_tone"))
    rng = np.random.default_rng(seeded(dut, "stalls_single_tone"))
    await bench.reset()
    settings = Settings()
    points_per_slot = 400
    # Gaps between the points of a row leave one slot's point inside the
    # pipeline when another slot's decision starts a stall.
    for slots, gap_chance, ready_chance, hold in ((1, 0.0, 0.3, 20), (2, 0.8, 0.006, 0), (3, 0.8, 0.006, 0)):
        sweeps = []
        for slot in range(slots):
            centres = [20 + index * 18 + float(rng.uniform(-2, 2)) for index in range(20)]
            notches = [random_notch(rng, c) for c in centres]
            for notch in notches:
                notch.points_per_linewidth = float(rng.uniform(2.5, 4.0))
            sweeps.append(make_sweep(rng, bench.num_slots - 1 - slot, points_per_slot, notches, 0.005))
        points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
        result = await bench.run_job(
            points,
            settings,
            ready_chance=ready_chance,
            gap_chance=gap_chance,
            count_stalls=True,
            ready_hold=points_per_slot * hold,
        )
        check_exact(dut, points, settings, result)
        dut._log.info("%d slots: %d candidates, %d stall cycles", slots, len(result.cands), result.stalls)
        assert result.stalls > 0, "the detector never stalled"


class BandSlice:
    """One comb sub-band cut from a sweep of the whole band."""

    def __init__(self, slot, mags, flags):
        self.slot = slot
        self.mags = mags
        self.flags = flags


def comb_mask(num_slots):
    """Slots of the comb, with gaps so that positions and slots differ."""
    slots = [0, 2, 3, 5, 7, 8, 11, 12, 14, 15] if num_slots == 16 else [0, 1, 3, 4, 6, 7]
    return sum(1 << slot for slot in slots), slots


def comb_layout(rng, slots, points_per_slot):
    """Sub-bands of one sweep across the whole band, with dips near every inner
    boundary, one inside the lowest sub-band's first 32 points and one inside
    the top sub-band's last 32 points.

    The boundary dips keep a few points clear of the 32-point split, where the
    two passes may each see the crossing one step off.
    """
    positions = len(slots)
    band = positions * points_per_slot
    centres = []
    for boundary in range(1, positions):
        offset = float(rng.choice([rng.uniform(-20, 26), rng.uniform(38, 45)]))
        centres.append(boundary * points_per_slot + offset)
    centres.append(float(rng.uniform(12, 28)))
    centres.append(band - float(rng.uniform(8, 28)))
    notches = [random_notch(rng, centre) for centre in centres]
    whole = make_sweep(rng, 0, band, notches, 0.01, gain=0.8)
    slices = [
        BandSlice(
            slot,
            whole.mags[position * points_per_slot : (position + 1) * points_per_slot],
            whole.flags[position * points_per_slot : (position + 1) * points_per_slot],
        )
        for position, slot in enumerate(slots)
    ]
    truth = [notch.minimum(band)[0] for notch in notches]
    return slices, truth


def locate(result, slots, points_per_slot):
    """Candidates placed on the whole band, in steps."""
    return [
        (slots.index(cand["slot"]) * points_per_slot + cand["step"] + cand["frac"] / 65536, cand)
        for cand in result.cands
    ]


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def comb_boundaries(dut):
    """Dips on and near the boundaries of comb sub-bands are found once, across the stitch pass."""
    bench = Bench(dut, seeded(dut, "comb_boundaries"))
    rng = np.random.default_rng(seeded(dut, "comb_boundaries"))
    await bench.reset()
    mask, slots = comb_mask(bench.num_slots)
    positions = len(slots)
    found_stitched = 0
    boundary_dips = 0
    for sweep_number in range(2):
        points_per_slot = int(rng.integers(96, 161))
        settings = Settings(comb=(mask, points_per_slot))
        slices, truth = comb_layout(rng, slots, points_per_slot)
        points = interleave(slices, points_per_slot, START_WORD, STEP_WORD)
        result = await bench.run_job(points, settings)
        check_exact(dut, points, settings, result)
        check_savgol(points, settings, result)

        located = locate(result, slots, points_per_slot)
        for index, centre in enumerate(truth):
            near = [cand for place, cand in located if abs(place - centre) <= MATCH_STEPS]
            assert len(near) == 1, f"sweep {sweep_number}: dip at {centre:.1f} gave {len(near)} candidates"
            if index < positions - 1:
                boundary_dips += 1
                found_stitched += bool(near[0]["flags"] & CAND_STITCHED)
            else:
                assert near[0]["flags"] & CAND_EDGE, f"sweep {sweep_number}: end dip at {centre:.1f} not an edge"
        unmatched = [place for place, _ in located if all(abs(place - t) > MATCH_STEPS for t in truth)]
        assert not unmatched, f"sweep {sweep_number}: false candidates at {unmatched}"
    dut._log.info("%d boundary dips found once each, %d of them by a stitch pass", boundary_dips, found_stitched)
    dut._log.info("dips at the start of the lowest and the end of the top sub-band found as edge candidates")
    assert found_stitched > 0


SPLIT_OFFSETS = range(-4, 5)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def comb_split_offsets(dut):
    """A dip at every offset from -4 to +4 steps around the 32-point split of every inner boundary, reported once."""
    bench = Bench(dut, seeded(dut, "comb_split_offsets"))
    rng = np.random.default_rng(seeded(dut, "comb_split_offsets"))
    await bench.reset()
    mask, slots = comb_mask(bench.num_slots)
    positions = len(slots)
    stitched = 0
    checked = 0
    for offset in SPLIT_OFFSETS:
        points_per_slot = int(rng.integers(96, 161))
        band = positions * points_per_slot
        settings = Settings(comb=(mask, points_per_slot))
        centres = [
            boundary * points_per_slot + SUPPRESS_POINTS + offset + float(rng.uniform(-0.5, 0.5))
            for boundary in range(1, positions)
        ]
        notches = [random_notch(rng, centre) for centre in centres]
        whole = make_sweep(rng, 0, band, notches, float(rng.uniform(*NOISE_RANGE)), gain=0.8)
        slices = [
            BandSlice(
                slot,
                whole.mags[position * points_per_slot : (position + 1) * points_per_slot],
                whole.flags[position * points_per_slot : (position + 1) * points_per_slot],
            )
            for position, slot in enumerate(slots)
        ]
        points = interleave(slices, points_per_slot, START_WORD, STEP_WORD)
        result = await bench.run_job(points, settings)
        check_exact(dut, points, settings, result)

        located = locate(result, slots, points_per_slot)
        model = [
            slots.index(cand.slot) * points_per_slot + cand.position(False)
            for cand in settings.float_model(points).candidates
        ]
        for notch in notches:
            centre = notch.minimum(band)[0]
            near = [(place, cand) for place, cand in located if abs(place - centre) <= MATCH_STEPS]
            assert len(near) == 1, f"offset {offset}: dip at {centre:.2f} gave {len(near)} candidates"
            near_model = [place for place in model if abs(place - centre) <= MATCH_STEPS]
            assert len(near_model) == 1, f"offset {offset}: the float model gives {len(near_model)} candidates"
            error = abs(near[0][0] - near_model[0])
            assert error <= FREQ_TOLERANCE_STEPS, f"offset {offset}: dip at {centre:.2f} is {error:.3f} steps off the model"
            stitched += bool(near[0][1]["flags"] & CAND_STITCHED)
            checked += 1
        unmatched = [place for place, _ in located if all(abs(place - n.minimum(band)[0]) > MATCH_STEPS for n in notches)]
        assert not unmatched, f"offset {offset}: false candidates at {unmatched}"
    dut._log.info("%d dips around the split reported once each, %d by a stitch pass", checked, stitched)


SHORT_SUB_BAND = 64  # the smallest comb sub-band
SHORT_SPLIT_STEPS = range(24, 35)
SHORT_HALF_TAPS = (2, 3, 7)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def comb_split_short_sub_bands(dut):
    """Dips from step 24 to 34 of every inner sub-band of a 64-point comb, reported once.

    With 64 points, a window that opens in a sub-band's own data shortly before the split is
    decided by a point of the stitch pass, and must still be left to the sub-band below.
    """
    bench = Bench(dut, seeded(dut, "comb_split_short_sub_bands"))
    rng = np.random.default_rng(seeded(dut, "comb_split_short_sub_bands"))
    await bench.reset()
    mask, slots = comb_mask(bench.num_slots)
    positions = len(slots)
    band = positions * SHORT_SUB_BAND
    sweeps = -(-len(SHORT_SPLIT_STEPS) // (positions - 1))
    checked = 0
    stitched = 0
    for half_taps in SHORT_HALF_TAPS:
        settings = Settings(half_taps=half_taps, comb=(mask, SHORT_SUB_BAND))
        for sweep_number in range(sweeps):
            offsets = [SHORT_SPLIT_STEPS[(sweep_number * (positions - 1) + index) % len(SHORT_SPLIT_STEPS)] for index in range(positions - 1)]
            centres = [
                boundary * SHORT_SUB_BAND + offset + float(rng.uniform(0.1, 0.9))
                for boundary, offset in zip(range(1, positions), offsets)
            ]
            notches = [random_notch(rng, centre) for centre in centres]
            whole = make_sweep(rng, 0, band, notches, NOISE_RANGE[0], gain=0.8)
            slices = [
                BandSlice(
                    slot,
                    whole.mags[position * SHORT_SUB_BAND : (position + 1) * SHORT_SUB_BAND],
                    whole.flags[position * SHORT_SUB_BAND : (position + 1) * SHORT_SUB_BAND],
                )
                for position, slot in enumerate(slots)
            ]
            points = interleave(slices, SHORT_SUB_BAND, START_WORD, STEP_WORD)
            result = await bench.run_job(points, settings)
            check_exact(dut, points, settings, result)

            label = f"h = {half_taps}, sweep {sweep_number}"
            located = locate(result, slots, SHORT_SUB_BAND)
            for notch in notches:
                centre = notch.minimum(band)[0]
                near = [(place, cand) for place, cand in located if abs(place - centre) <= MATCH_STEPS]
                described = [(cand["slot"], cand["step"], cand["flags"]) for _, cand in near]
                assert len(near) == 1, f"{label}: dip at {centre:.2f} gave {len(near)} candidates (slot, step, flags) {described}"
                stitched += bool(near[0][1]["flags"] & CAND_STITCHED)
                checked += 1
            unmatched = [place for place, _ in located if all(abs(place - n.minimum(band)[0]) > MATCH_STEPS for n in notches)]
            assert not unmatched, f"{label}: false candidates at {unmatched}"
    dut._log.info("%d dips from step %d to %d of 64-point sub-bands reported once each, %d by a stitch pass", checked, SHORT_SPLIT_STEPS[0], SHORT_SPLIT_STEPS[-1], stitched)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def track_windows_not_stitched(dut):
    """Windows of a track job are never stitched and suppress nothing, even with the comb bit set."""
    bench = Bench(dut, seeded(dut, "track_windows_not_stitched"))
    rng = np.random.default_rng(seeded(dut, "track_windows_not_stitched"))
    await bench.reset()
    mask, slots = comb_mask(bench.num_slots)
    points_per_slot = int(rng.integers(96, 161))
    settings = Settings(comb=(mask, points_per_slot), kind=JOB_TRACK)
    slices, truth = comb_layout(rng, slots, points_per_slot)
    points = interleave(slices, points_per_slot, START_WORD, STEP_WORD)
    result = await bench.run_job(points, settings)
    check_exact(dut, points, settings, result)
    assert all(d["stitch"] == 0 for d in result.derivs)
    assert all(not c["flags"] & CAND_STITCHED for c in result.cands)
    early = [c for c in result.cands if slots.index(c["slot"]) > 0 and c["step"] < 32]
    dut._log.info("%d candidates, %d of them in the first 32 points of a window above the lowest", len(result.cands), len(early))
    assert early, "no dip early in a window was reported"


WINDOW_POINTS = 64


def window_points(rng, slots, position, centre):
    """A re-search window of one slot with a dip early in it, ending with sweep_last as a window does."""
    notch = random_notch(rng, centre)
    sweep = make_sweep(rng, slots[position], WINDOW_POINTS, [notch], 0.01, gain=0.8)
    points = interleave([sweep], WINDOW_POINTS, START_WORD + 0x0100_0000 * position, STEP_WORD, [position])
    return points, notch.minimum(WINDOW_POINTS)[0]


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def windows_after_comb(dut):
    """Re-search windows after a comb's own sweep: no second stitch pass, nothing suppressed."""
    bench = Bench(dut, seeded(dut, "windows_after_comb"))
    rng = np.random.default_rng(seeded(dut, "windows_after_comb"))
    await bench.reset()
    mask, slots = comb_mask(bench.num_slots)
    points_per_slot = int(rng.integers(96, 161))
    slices, truth = comb_layout(rng, slots, points_per_slot)
    points = interleave(slices, points_per_slot, START_WORD, STEP_WORD)
    windows_from = len(points)

    # Each window's dip lies in its first 32 steps, where a comb's own pass
    # would drop it, on a slot above the lowest comb position.
    window_truth = []
    for position in (1, len(slots) - 1):
        window, centre = window_points(rng, slots, position, float(rng.uniform(12, 24)))
        points += window
        window_truth.append((slots[position], centre))
    settings = Settings(comb=(mask, points_per_slot), windows_from=windows_from)
    result = await bench.run_job(points, settings)
    check_exact(dut, points, settings, result)

    window_derivs = len(window_truth) * (WINDOW_POINTS - 2 * settings.half_taps)
    assert any(d["stitch"] for d in result.derivs[:-window_derivs]), "no stitch pass after the sweep"
    assert not any(d["stitch"] for d in result.derivs[-window_derivs:]), "a stitch pass after a window"
    assert sum(d["sweep_last"] for d in result.derivs) == 1 + len(window_truth)
    window_cands = result.cands[-len(window_truth) :]
    for (slot, centre), cand in zip(window_truth, window_cands):
        place = cand["step"] + cand["frac"] / 65536
        assert cand["slot"] == slot and abs(place - centre) <= MATCH_STEPS, f"window dip at {centre:.1f} on slot {slot}"
        assert not cand["flags"] & CAND_STITCHED
    dut._log.info("%d window dips in the first 32 steps reported, no stitch pass after the sweep", len(window_truth))


def end_notch_sweep(rng, slot, settings, points_per_slot=128):
    """A dip still open at the end of the data and a narrow notch at the last centre.

    The notch crosses zero on the slot's last derivative point, so that point
    decides both windows at once. Shapes are drawn until the model shows it.
    """
    index = np.arange(points_per_slot)
    for _ in range(2000):
        wide = points_per_slot - int(rng.integers(14, 30))
        mags = 0.8 * FULL_SCALE * np.abs(1 - 0.7 / (1 + 2j * (index - wide) / rng.uniform(2, 4)))
        narrow = points_per_slot - settings.half_taps - int(rng.integers(1, 5))
        depth = rng.uniform(0.3, 0.7)
        mags[narrow] *= 1 - depth
        mags[narrow - 1] *= 1 - depth * rng.uniform(0, 1)
        mags[narrow + 1] *= 1 - depth * rng.uniform(0, 1)
        sweep = BandSlice(slot, np.round(mags).astype(np.int64), np.zeros(points_per_slot, dtype=int))
        points = interleave([sweep], points_per_slot, START_WORD, STEP_WORD)
        _, detector = settings.integer_model(points)
        if detector.paired_points:
            return sweep
    raise AssertionError("no sweep with two decisions at the last point")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def two_decisions_at_end(dut):
    """One point decides an open window and a new crossing, so two candidates enter the queue together."""
    bench = Bench(dut, seeded(dut, "two_decisions_at_end"))
    rng = np.random.default_rng(seeded(dut, "two_decisions_at_end"))
    await bench.reset()
    settings = Settings()
    sweeps = [end_notch_sweep(rng, slot, settings) for slot in range(bench.num_slots)]
    points = interleave(sweeps, 128, START_WORD, STEP_WORD)
    result = await bench.run_job(points, settings, ready_chance=0.5)
    _, detector = check_exact(dut, points, settings, result)
    assert detector.paired_points == len(sweeps)
    dut._log.info("%d points gave two candidates at once, %d candidates", detector.paired_points, len(result.cands))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def flagged_points(dut):
    """A clipped, clamped or unlocked point in a dip's window makes the candidate unreliable."""
    bench = Bench(dut, seeded(dut, "flagged_points"))
    rng = np.random.default_rng(seeded(dut, "flagged_points"))
    await bench.reset()
    settings = Settings()
    points_per_slot = 200
    kinds = [FLAG_DAC_CLIP, FLAG_ADC_OVER, FLAG_CLAMP, FLAG_UNLOCK, FLAG_RETRIED, 0]
    sweeps = []
    expect = {}
    for slot in range(bench.num_slots):
        centre = float(rng.uniform(80, 120))
        sweep = make_sweep(rng, slot, points_per_slot, [random_notch(rng, centre)], 0.01)
        kind = kinds[slot % len(kinds)]
        if kind:
            sweep.flags[int(centre) + int(rng.integers(-10, 11))] = kind
        expect[slot] = kind not in (0, FLAG_RETRIED)
        sweeps.append(sweep)
    points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
    result = await bench.run_job(points, settings)
    check_exact(dut, points, settings, result)
    for sweep in sweeps:
        cands = [c for c in result.cands if c["slot"] == sweep.slot]
        assert len(cands) == 1, f"slot {sweep.slot}: {len(cands)} candidates"
        unreliable = bool(cands[0]["flags"] & CAND_UNRELIABLE)
        assert unreliable == expect[sweep.slot], f"slot {sweep.slot}: unreliable {unreliable}"
    dut._log.info("unreliable flags match on %d slots", len(sweeps))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def halt_and_restart(dut):
    """A halt drops the sweep; the next job runs as if nothing happened."""
    bench = Bench(dut, seeded(dut, "halt_and_restart"))
    rng = np.random.default_rng(seeded(dut, "halt_and_restart"))
    await bench.reset()
    settings = Settings()
    points_per_slot = 160
    sweeps = [random_sweep(rng, slot, points_per_slot, 0.01) for slot in range(bench.num_slots)]
    points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
    result = await bench.run_job(points, settings, ready_chance=0.2, halt_after=len(points) // 2, drain=40)
    assert result.done_count == 0, "chain_done after a halt"
    assert result.late_outputs == 0, f"{result.late_outputs} transfers more than 16 cycles after the halt"

    sweeps = [random_sweep(rng, slot, points_per_slot, 0.01) for slot in range(bench.num_slots)]
    points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
    result = await bench.run_job(points, settings)
    check_exact(dut, points, settings, result)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def halt_on_last_point(dut):
    """A halt in the cycle after the detector takes the sweep's last point drops that point too."""
    bench = Bench(dut, seeded(dut, "halt_on_last_point"))
    rng = np.random.default_rng(seeded(dut, "halt_on_last_point"))
    await bench.reset()
    settings = Settings()
    points_per_slot = 96
    for _ in range(2):
        sweeps = [random_sweep(rng, slot, points_per_slot, 0.01) for slot in range(bench.num_slots)]
        points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
        result = await bench.run_job(points, settings, ready_chance=1.0, halt_at_sweep_end=True, drain=40)
        assert result.derivs and result.derivs[-1]["sweep_last"], "the sweep's last derivative point never left the filter"
        assert result.done_count == 0, "chain_done after a halt"
        assert result.late_outputs == 0, f"{result.late_outputs} transfers more than 16 cycles after the halt"

    sweeps = [random_sweep(rng, slot, points_per_slot, 0.01) for slot in range(bench.num_slots)]
    points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
    result = await bench.run_job(points, settings)
    check_exact(dut, points, settings, result)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def comb_two_sub_bands(dut):
    """A comb of two sub-bands, the lowest on slot 0, is stitched and suppressed like a wider one."""
    bench = Bench(dut, seeded(dut, "comb_two_sub_bands"))
    rng = np.random.default_rng(seeded(dut, "comb_two_sub_bands"))
    await bench.reset()
    slots = [0, bench.num_slots - 3]
    mask = sum(1 << slot for slot in slots)
    for sweep_number in range(3):
        points_per_slot = int(rng.integers(96, 161))
        settings = Settings(comb=(mask, points_per_slot))
        slices, truth = comb_layout(rng, slots, points_per_slot)
        points = interleave(slices, points_per_slot, START_WORD, STEP_WORD)
        result = await bench.run_job(points, settings)
        check_exact(dut, points, settings, result)
        assert any(d["stitch"] for d in result.derivs), f"sweep {sweep_number}: no stitch pass"

        located = locate(result, slots, points_per_slot)
        for centre in truth:
            near = [cand for place, cand in located if abs(place - centre) <= MATCH_STEPS]
            assert len(near) == 1, f"sweep {sweep_number}: dip at {centre:.1f} gave {len(near)} candidates"
    dut._log.info("two sub-bands on slots %s: every dip found once", slots)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def short_and_single_slot(dut):
    """A single-tone sweep, then slots with fewer points than one filter window."""
    bench = Bench(dut, seeded(dut, "short_and_single_slot"))
    rng = np.random.default_rng(seeded(dut, "short_and_single_slot"))
    await bench.reset()
    for half_taps in (2, 7):
        settings = Settings(half_taps=half_taps)
        sweep = random_sweep(rng, bench.num_slots - 1, 300, 0.01)
        points = interleave([sweep], 300, START_WORD, STEP_WORD)
        result = await bench.run_job(points, settings, ready_chance=0.5)
        check_exact(dut, points, settings, result)

    settings = Settings(half_taps=3)
    sweeps = [random_sweep(rng, slot, 6, 0.01, margin=2, spacing=1) for slot in range(2)]
    points = interleave(sweeps, 6, START_WORD, STEP_WORD)
    result = await bench.run_job(points, settings)
    check_exact(dut, points, settings, result)
    assert len(result.derivs) == 2 and all(d["deriv"] == 0 for d in result.derivs)


def magnitude_noise(noise):
    """Rms of |1 + n| for complex Gaussian n with the given rms per quadrature (Rice distribution)."""
    # Scaled Bessel functions keep the Laguerre term finite at small noise.
    ratio = 1.0 / (2.0 * noise * noise)
    laguerre = (1.0 + ratio) * i0e(ratio / 2.0) + ratio * i1e(ratio / 2.0)
    mean = noise * np.sqrt(np.pi / 2.0) * laguerre
    return float(np.sqrt(max(0.0, 2.0 * noise * noise + 1.0 - mean * mean)))


def noise_for_depth(depth, ratio):
    """Noise per quadrature that puts a dip of this linear depth ratio times above the magnitude noise."""
    return brentq(lambda noise: magnitude_noise(noise) - depth / ratio, 1e-4, 2.0)


def near_noise_settings():
    """Noise thresholds a user would set for the smallest dip wanted, 3 dB above the noise.

    The hysteresis is twice the rms derivative noise and the prominence the depth of the dips
    sought, both as multiples of the level, which is about NOISE_LEVEL_PER_RMS times the rms
    magnitude noise.
    """
    weights = sg_coefficients(HALF_TAPS)
    deriv_per_rms = float(np.sqrt(2 * sum(w * w for w in weights)))
    scale = (1 << MULT_SHIFT) / NOISE_LEVEL_PER_RMS
    return Settings(
        thresh_mode=THRESH_NOISE,
        hyst_mult=int(round(NEAR_NOISE_HYSTERESIS * deriv_per_rms * scale)),
        prom_mult=int(round(NEAR_NOISE_RATIO * scale)),
    )


def unattended_settings():
    """Every detector setting at its reset value with the noise thresholds on, as an unattended search runs."""
    return Settings(half_taps=RESET_HALF_TAPS, hysteresis=0, prominence=0, thresh_mode=THRESH_NOISE)


async def measure_detection(dut, name, ratio, settings):
    """Found and false fractions on dips ratio times the rms magnitude noise of one point deep."""
    bench = Bench(dut, seeded(dut, name))
    rng = np.random.default_rng(seeded(dut, name))
    await bench.reset()
    score = Score()
    jobs = 320 // bench.num_slots
    for job in range(jobs):
        points_per_slot = int(rng.integers(128, 513))
        gain = float(rng.uniform(0.4, 1.0))

        # One notch shape per job, so every dip has the same depth
        shape = random_notch(rng, 0.0)
        # S21 runs on a circle of centre 1 - (a/2) e^{j phi} and radius a/2, with a = Ql/Qc
        coupling = shape.loaded_q / shape.coupling_q
        floor = abs(1 - 0.5 * coupling * np.exp(1j * shape.mismatch)) - 0.5 * coupling
        noise = noise_for_depth(1.0 - floor, ratio)
        magnitude_rms = gain * magnitude_noise(noise) * FULL_SCALE
        level = NOISE_LEVEL_PER_RMS * magnitude_rms

        slots = list(range(bench.num_slots))
        sweeps = [shaped_sweep(rng, slot, points_per_slot, noise, gain, shape) for slot in slots]
        points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
        result = await bench.run_job(points, settings, ready_chance=0.4 + 0.5 * (job % 2))
        check_exact(dut, points, settings, result)
        float_cands = settings.float_model(points).candidates
        score.add(sweeps, points_per_slot, settings, result.cands, float_cands, settings.prom_mult * level / (1 << MULT_SHIFT))
        levels = [c["noise"] / level for c in result.cands]
        dut._log.info(
            "job %d: %d points per slot, depth %.3f, noise %.4f per quadrature, %d candidates, reported level %s times the expected",
            job,
            points_per_slot,
            1.0 - floor,
            noise,
            len(result.cands),
            f"{np.median(levels):.2f}" if levels else "-",
        )
    _, found, false, _ = score.report(dut._log)
    dut._log.info("%s: found %.1f %%, false %.1f %%", name, 100 * found, 100 * false)
    return score, found, false


@cocotb.test(timeout_time=800, timeout_unit="ms")
async def detection_near_noise(dut):
    """Dips 3 dB above the noise, with noise thresholds set for them."""
    score, found, false = await measure_detection(dut, "detection_near_noise", NEAR_NOISE_RATIO, near_noise_settings())
    assert found >= FOUND_MIN, f"detection target missed near the noise ({score.found} of {score.dips})"
    assert false <= FALSE_MAX, f"false detection target missed near the noise ({score.false} of {score.candidates})"


def noise_settings(half_taps):
    """Noise thresholds at their reset multiples, with the given filter."""
    return Settings(half_taps=half_taps, hysteresis=0, prominence=0, thresh_mode=THRESH_NOISE)


def expected_level(noise, gain):
    return NOISE_LEVEL_PER_RMS * gain * magnitude_noise(noise) * FULL_SCALE


@cocotb.test(timeout_time=800, timeout_unit="ms")
async def noise_thresholds_span(dut):
    """The same register values on noise from 0.002 to 0.02 per quadrature, every dip 20 dB or more above it."""
    bench = Bench(dut, seeded(dut, "noise_thresholds_span"))
    rng = np.random.default_rng(seeded(dut, "noise_thresholds_span"))
    await bench.reset()
    score = Score()
    for job in range(192 // bench.num_slots):
        settings = noise_settings(2 if job % 2 else 4)
        points_per_slot = int(rng.integers(128, 513))
        noise = float(10 ** rng.uniform(np.log10(0.002), np.log10(0.02)))
        sweeps = [random_sweep(rng, slot, points_per_slot, noise) for slot in range(bench.num_slots)]
        points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
        result = await bench.run_job(points, settings, ready_chance=0.5)
        check_exact(dut, points, settings, result)
        level = float(np.mean([expected_level(noise, sweep.gain) for sweep in sweeps]))
        score.add(sweeps, points_per_slot, settings, result.cands, settings.float_model(points).candidates,
                  settings.prom_mult * level / (1 << MULT_SHIFT))
        dut._log.info("job %d: h = %d, noise %.4f, %d candidates", job, settings.half_taps, noise, len(result.cands))
    _, found, false, _ = score.report(dut._log)
    assert score.found == score.dips and score.false == 0, (
        f"{score.found} of {score.dips} dips found, {score.false} of {score.candidates} candidates false")


@cocotb.test(timeout_time=800, timeout_unit="ms")
async def deep_and_shallow(dut):
    """A dip 40 dB above the noise beside one 20 dB above it, 40 to 60 points apart, on every slot."""
    bench = Bench(dut, seeded(dut, "deep_and_shallow"))
    rng = np.random.default_rng(seeded(dut, "deep_and_shallow"))
    await bench.reset()
    score = Score()
    for job in range(128 // bench.num_slots):
        settings = noise_settings(2 if job % 2 else 4)
        points_per_slot = int(rng.integers(256, 513))
        deep = float(rng.uniform(0.8, 0.95))
        noise = noise_for_depth(deep, 100.0)
        shallow = 10 * magnitude_noise(noise)
        sweeps = []
        for slot in range(bench.num_slots):
            centre = float(rng.uniform(100, points_per_slot - 100))
            beside = centre + float(rng.choice([-1, 1]) * rng.uniform(40, 60))
            notches = [
                Notch(centre, 20000.0, 20000.0 / ratio, 0.0, float(rng.uniform(2.5, 8.0)))
                for centre, ratio in sorted([(centre, deep), (beside, shallow)])
            ]
            sweeps.append(make_sweep(rng, slot, points_per_slot, notches, noise))
        points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
        result = await bench.run_job(points, settings, ready_chance=0.5)
        check_exact(dut, points, settings, result)
        level = float(np.mean([expected_level(noise, sweep.gain) for sweep in sweeps]))
        score.add(sweeps, points_per_slot, settings, result.cands, settings.float_model(points).candidates,
                  settings.prom_mult * level / (1 << MULT_SHIFT))
    _, found, false, _ = score.report(dut._log)
    assert score.found == score.dips and score.false == 0, (
        f"{score.found} of {score.dips} dips found, {score.false} of {score.candidates} candidates false")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def noise_level_with_deep_dips(dut):
    """The level at each candidate against the level of the same noise without the dips."""
    bench = Bench(dut, seeded(dut, "noise_level_with_deep_dips"))
    rng = np.random.default_rng(seeded(dut, "noise_level_with_deep_dips"))
    await bench.reset()
    ratios = []
    for job in range(64 // bench.num_slots):
        settings = noise_settings(4)
        points_per_slot = int(rng.integers(256, 513))
        index = np.arange(points_per_slot, dtype=float)
        with_dips, without = [], []
        for slot in range(bench.num_slots):
            noise = float(rng.uniform(0.002, 0.005))
            gain = float(rng.uniform(0.4, 1.0))
            centres = [float(rng.uniform(40, points_per_slot / 2 - 20)), float(rng.uniform(points_per_slot / 2 + 20, points_per_slot - 40))]
            notches = [Notch(c, 20000.0, 20000.0 / float(rng.uniform(0.8, 0.98)), 0.0, float(rng.uniform(2.5, 8.0))) for c in centres]
            samples = noise * (rng.standard_normal(points_per_slot) + 1j * rng.standard_normal(points_per_slot))
            value = np.ones(points_per_slot, dtype=complex)
            for notch in notches:
                value = value * notch.s21(index)
            for target, base in ((with_dips, value), (without, np.ones(points_per_slot, dtype=complex))):
                sweep = make_sweep(rng, slot, points_per_slot, [], noise, gain=gain)
                sweep.notches = notches if target is with_dips else []
                sweep.mags = np.round(np.abs(base + samples) * gain * FULL_SCALE).astype(np.int64)
                target.append(sweep)
        points = interleave(with_dips, points_per_slot, START_WORD, STEP_WORD)
        result = await bench.run_job(points, settings, ready_chance=0.5)
        check_exact(dut, points, settings, result)
        _, clean = settings.integer_model(interleave(without, points_per_slot, START_WORD, STEP_WORD))
        levels = {(slot, step): level for slot, step, level, _ in clean.thresholds}
        for cand in result.cands:
            if cand["flags"] & CAND_EDGE:
                continue
            reference = levels.get((cand["slot"], cand["step"] + 1 + DECISION_POINTS))
            if reference:
                ratios.append(cand["noise"] / reference)
    ratios = np.array(ratios)
    dut._log.info(
        "level with deep dips over the level without: %d candidates, median %.3f, range %.3f to %.3f",
        len(ratios), float(np.median(ratios)), float(ratios.min()), float(ratios.max()))
    assert len(ratios) >= 64 // bench.num_slots * bench.num_slots, f"only {len(ratios)} candidates compared"
    assert LEVEL_RATIO_MEDIAN[0] <= np.median(ratios) <= LEVEL_RATIO_MEDIAN[1], "median level ratio out of range"
    assert LEVEL_RATIO_EACH[0] <= ratios.min() and ratios.max() <= LEVEL_RATIO_EACH[1], "level beside deep dips out of range"


def detection_row(decibels):
    async def row(dut):
        name = f"detection_{decibels}db"
        score, found, false = await measure_detection(dut, name, 10 ** (decibels / 20), unattended_settings())
        assert found >= FOUND_MIN and false <= FALSE_MAX, (
            f"detection target missed at {decibels} dB: {score.found} of {score.dips} dips found, "
            f"{score.false} of {score.candidates} candidates false"
        )

    row.__name__ = row.__qualname__ = f"detection_{decibels}db"
    row.__doc__ = f"Dips {decibels} dB above the noise, at the reset settings of an unattended search."
    return cocotb.test(timeout_time=800, timeout_unit="ms")(row)


detection_6db = detection_row(6)
detection_10db = detection_row(10)
detection_20db = detection_row(20)


def _run_chain(small_build, testcase):
    run(
        toplevel="lr_dip_chain_tb",
        sources=[
            "rtl/pkg/lr_pkg.sv",
            "rtl/if/lr_job_if.sv",
            "rtl/if/lr_stream_if.sv",
            "rtl/if/lr_err_event_if.sv",
            "rtl/common/lr_pacer.sv",
            "rtl/common/lr_fifo.sv",
            "rtl/common/lr_ram_sp.sv",
            "rtl/common/lr_mul.sv",
            "rtl/dip/lr_dip_pkg.sv",
            "rtl/dip/lr_dip_divider.sv",
            "rtl/dip/lr_dip_queue.sv",
            "rtl/dip/lr_deriv_stitch.sv",
            "rtl/dip/lr_deriv_filter.sv",
            "rtl/dip/lr_dip_cand_out.sv",
            "rtl/dip/lr_dip_detect.sv",
            "rtl/dip/lr_cand_record.sv",
            "dv/tests/dip_detect/lr_dip_chain_tb.sv",
            "rtl/checkers/lr_pacer_checker.sv",
            "rtl/checkers/lr_fifo_checker.sv",
            "rtl/checkers/lr_deriv_filter_checker.sv",
            "rtl/checkers/lr_deriv_stitch_checker.sv",
            "rtl/checkers/lr_dip_detect_checker.sv",
            "rtl/checkers/lr_dip_cand_out_checker.sv",
            "rtl/checkers/lr_cand_record_checker.sv",
        ],
        test_module="test_dip_detect",
        parameters={"NUM_SLOTS": 8 if small_build else 16},
        # The job interface has a member named like a C function (abort).
        extra_args=["-Wno-SYMRSVDWORD"] if simulator() == "verilator" else [],
        timeout=1800.0,
        testcase=testcase,
    )


NOISE_CASES = r"\.(noise_thresholds_span|deep_and_shallow)$"


@pytest.mark.parametrize("small_build", [0, 1])
def test_dip_detect(small_build):
    _run_chain(small_build, r"^(?!.*\.(detection_|noise_thresholds_span|deep_and_shallow|noise_level_with_deep_dips))")


@pytest.mark.parametrize("small_build", [0, 1])
def test_dip_noise_thresholds(small_build):
    _run_chain(small_build, NOISE_CASES)


# The detection target on dips 3 dB above the noise is missed (README, known
# issues), so this run is kept and reported as an expected failure, and an
# unexpected pass fails the suite so that the listing gets updated. The reset
# prominence multiple, 3.5 times the level or about 6.8 times the rms noise,
# lies above dips 6 and 10 dB above the noise, so those rows miss it too.
class TargetMissed(AssertionError):
    pass


def _run_measurement(small_build, name, missed_text):
    # Only the measured miss is expected. A build error, a time-out or any
    # other failure still fails the suite.
    try:
        _run_chain(small_build, rf"\.{name}$")
    except (BuildFailure, WallClockTimeout):
        raise
    except SimulationFailure as failure:
        # A mismatch against the integer model fails with its own message.
        text = str(failure)
        if f"{name} failed" not in text or "simulator exited" in text:
            raise
        if missed_text not in text:
            raise
        raise TargetMissed(str(failure)) from failure


@pytest.mark.xfail(strict=True, raises=TargetMissed, reason="detection target near the noise not met")
@pytest.mark.parametrize("small_build", [0, 1])
def test_dip_detection_near_noise(small_build):
    _run_measurement(small_build, "detection_near_noise", "target missed near the noise")


def _below_reset_prominence(decibels):
    reason = f"dips {decibels} dB above the noise lie below the reset prominence threshold"
    return pytest.param(decibels, marks=pytest.mark.xfail(strict=True, raises=TargetMissed, reason=reason))


# Deep dips still raise the level a little through their flanks, and a few
# candidates exceed the allowed ratio (README, known issues).
@pytest.mark.xfail(strict=True, raises=TargetMissed, reason="level beside deep dips above its bound on a few candidates")
@pytest.mark.parametrize("small_build", [0, 1])
def test_dip_level_beside_dips(small_build):
    _run_measurement(small_build, "noise_level_with_deep_dips", "level beside deep dips out of range")


@pytest.mark.parametrize("decibels", [_below_reset_prominence(6), _below_reset_prominence(10), 20])
@pytest.mark.parametrize("small_build", [0, 1])
def test_dip_detection_row(small_build, decibels):
    _run_measurement(small_build, f"detection_{decibels}db", f"detection target missed at {decibels} dB")


def test_model_prominence_against_scipy():
    """Every crossing window's prominence in the integer model equals SciPy's on the window's magnitudes."""
    rng = np.random.default_rng(7)
    checked = 0
    for job in range(6):
        points_per_slot = int(rng.integers(128, 513))
        settings = unattended_settings() if job % 2 else near_noise_settings()
        sweeps = [random_sweep(rng, slot, points_per_slot, float(rng.uniform(0.01, 0.1))) for slot in range(4)]
        points = interleave(sweeps, points_per_slot, START_WORD, STEP_WORD)
        stream, detector = settings.integer_model(points)
        mags = {(point.slot, point.step): point.mag for point in stream}
        for window, prominence in detector.decisions:
            if window.start:
                continue
            crossing = window.step + 1
            first = max(crossing - HISTORY_POINTS, settings.half_taps)
            values = np.array([mags[(window.slot, step)] for step in range(first, crossing + window.lag)], dtype=float)
            peak = crossing - 1 if values[crossing - 1 - first] <= values[crossing - first] else crossing
            # The three points on each side of the crossing never stop a shoulder, as if no lower than the minimum
            near = slice(max(first, crossing - NEAR_POINTS) - first, crossing + NEAR_POINTS - first)
            values[near] = np.maximum(values[near], min(values[crossing - 1 - first], values[crossing - first]))
            with warnings.catch_warnings():
                warnings.simplefilter("ignore")  # a side that falls at once has prominence 0
                expected = peak_prominences(-values, [peak - first])[0][0]
            assert prominence == expected, f"job {job}, slot {window.slot}, step {window.step}: model {prominence}, SciPy {expected}"
            checked += 1
    assert checked > 100
