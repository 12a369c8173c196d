import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env.env import LurioTest
from env.research import load_design_list, run_assign_search, write_assign_config
from env.scenario import set_sweep_amplitude
from env.sweep_check import check_job_end
from model import assign as am
from model import registers as regs
from model.dsp import savgol_q15
from model.feedline import Resonator
from model.nco import PHASE_MASK, to_signed
from model.point import normalized_point
from model.records import CAUSE_CANDIDATES, CAUSE_DESCRIPTOR, STATUS_DESCRIPTOR, TYPE_DONE, TYPE_ERROR, TYPE_TRACE
from tests.dip_detect.dip_model import DipDetector, derivative_stream, stitched_input
from tests.top.search_common import comb, hz_to_word
from tests.top.test_unattended import ExactDips, describe, score, trace_points
from tests.top.top_runner import run_top

REFERENCE_BASE = 0x40000
RESET_HALF_TAPS = 2
TRUTH_STEPS = 2.0  # a candidate this close to a true minimum finds it
DEPTH_OVER_NOISE = 10.0  # 20 dB above the noise of one point
ARMED_STEP = 36  # noise thresholds arm after 24 level updates, so dips start past the first sub-band's head
TONE_PEAK = 8 * 32767 / 2**18  # DAC counts per unit of tone table amplitude


def reset_config():
    """The shadowed settings at their reset values, as the models take them."""
    return {
        "delay": 0,
        "mag_shift": 0,
        "half_taps": RESET_HALF_TAPS,
        "hysteresis": 0,
        "prominence": 0,
        "clamp": 1.0,
        "thresh_mode": regs.THRESH_NOISE,
        "hyst_mult": regs.HYST_MULT_RESET,
        "prom_mult": regs.PROM_MULT_RESET,
    }


def detector_args(config):
    return {key: config[key] for key in ("hysteresis", "prominence", "thresh_mode", "hyst_mult", "prom_mult")}


# COMB SEARCH MODEL
class CombExactDips(ExactDips):
    """The integer detector on a comb's live points and its stitch pass."""

    def run(self, points):
        half = self.config["half_taps"]
        positions = len(self.descriptor.slots(self.build))
        live = stitched_input(points, positions, self.descriptor.points, self.descriptor.step)
        stream = derivative_stream(live, half, savgol_q15(half), self.descriptor.step)
        detector = DipDetector(step_word=self.descriptor.step, stitch_points=self.descriptor.points if positions > 1 else None, **self.detector_args)
        detector.run(stream)
        return detector


def check_comb_exact(test, name, descriptor, trace, records, config):
    """DIP records of a comb's own sweep against the integer model, bit for bit."""
    board = test.scoreboard
    traces = [record for record in trace if record.kind == TYPE_TRACE][: descriptor.points]
    board.check(len(traces) == descriptor.points, f"{name}: {len(traces)} trace records of the own sweep, expected {descriptor.points}")
    points, choices = trace_points(descriptor, test.build, traces, config["mag_shift"])
    exact = CombExactDips(descriptor, test.build, config, detector_args(config))
    seen = [record.body for record in records]
    detector, flipped = exact.match(points, choices, seen)
    want = exact.bodies(detector)
    if seen != want:
        first = next((index for index, (a, b) in enumerate(zip(seen, want)) if a != b), min(len(seen), len(want)))
        board.fail(
            f"{name}: {len(seen)} DIP records, integer model {len(want)}, first difference at record {first}: "
            f"seen {describe(seen[first]) if first < len(seen) else None}, model {describe(want[first]) if first < len(want) else None} "
            f"({exact.ambiguous} magnitudes within the normalizer's error of a rounding edge)"
        )
    for index, record in enumerate(records):
        header = record.header
        board.check(header.length == 4 and header.tag == descriptor.tag and header.aux == (record.body[2] >> 16) & 0xF and header.info == record.body[2] & 0x3FF, f"{name}: DIP record {index} header {header}")
    test.logger.info(f"{name}: {len(seen)} DIP records against the integer model, {exact.ambiguous} ambiguous magnitudes, {exact.flipped if flipped else 0} taken at the other rounding")
    return detector, points


def global_step(descriptor, dip):
    """Candidate position in steps from the comb's start."""
    return ((dip["left_word"] - descriptor.start) & PHASE_MASK) / descriptor.step + dip["fraction"]


def check_done(board, report, expected_candidates, name):
    """The done record's candidate count in the header and its zero body bits."""
    if not board.check(report and report[-1].kind == TYPE_DONE, f"{name}: no done record last"):
        return
    done = report[-1].done()
    board.check(done["candidates"] == expected_candidates, f"{name}: done record counts {done['candidates']} candidates, integer model {expected_candidates}")
    board.check(done["zero"] == 0, f"{name}: done record body bits 15:4 are {done['zero']:#x}, expected zero")


class ResetSearchTest(LurioTest):
    """A comb on a feedline with one resonance per sub-band, normalized by a host reference."""

    amplitude = {16: 1500, 8: 3000}  # probe power per slot, far from DAC clipping with every slot at once

    def setup_line(self, seed):
        self.feedline.gain = 0.5 * np.exp(0.3j)
        self.feedline.cable_delay = 20e-9
        self.rng = np.random.default_rng(seed + self.build.num_slots)

    def step_hz(self, descriptor):
        return descriptor.step / 2**32 * self.build.sample_rate

    def word_hz(self, descriptor, position):
        """Frequency of a fractional global step of the comb."""
        word = (descriptor.start + int(round(position * descriptor.step))) & PHASE_MASK
        return to_signed(word, 32) / 2**32 * self.build.sample_rate

    def place(self, descriptor, width_steps=(2.5, 4.0), ratio=(0.5, 0.9)):
        """One resonance per sub-band, clear of the arming head and the sweep's end."""
        resonators = []
        for position in range(len(descriptor.slots(self.build))):
            centre = position * descriptor.points + float(self.rng.uniform(ARMED_STEP, descriptor.points - 12))
            frequency = self.word_hz(descriptor, centre)
            loaded_q = (self.feedline.lo_frequency + frequency) / (float(self.rng.uniform(*width_steps)) * self.step_hz(descriptor))
            depth = float(self.rng.uniform(*ratio))
            resonators.append(Resonator(frequency=frequency, loaded_q=loaded_q, coupling_q=loaded_q / depth, mismatch=float(self.rng.uniform(-0.3, 0.3))))
        return resonators

    def tone_scale(self, descriptor, amplitude):
        """Accumulated point magnitude of |S21| = 1."""
        return descriptor.dwell * descriptor.repeats * abs(self.feedline.gain) * amplitude * TONE_PEAK * 32767

    def noise_for(self, descriptor, amplitude, relative):
        return relative * np.sqrt(descriptor.dwell * descriptor.repeats) * abs(self.feedline.gain) * amplitude * TONE_PEAK

    def load_reference(self, descriptor, amplitude, mag_bits):
        """A flat reference 2^(24 - mag_bits) times the through, so that MAG_SHIFT 0 gives magnitudes near 2^mag_bits.

        The through's magnitude is the same at every tone, and the normalizer's error is relative,
        so small magnitudes keep most points clear of a rounding edge.
        """
        scale = self.tone_scale(descriptor, amplitude) * 2.0 ** (24 - mag_bits)
        point = normalized_point(complex(scale, 0.0), 0)
        positions = len(descriptor.slots(self.build))
        references = {}
        for step in range(descriptor.points):
            for position in range(positions):
                self.memory.write_word(REFERENCE_BASE + 8 * (step * positions + position), point.word())
                references[(step, position)] = point.value
        return references

    def minima(self, descriptor):
        """True minima of the feedline in global steps of the comb."""
        start_hz = to_signed(descriptor.start, 32) / 2**32 * self.build.sample_rate
        step_hz = self.step_hz(descriptor)
        found = []
        for frequency in self.feedline.dip_frequencies():
            found.append((frequency - start_hz) / step_hz)
        return sorted(found)

    def noise_of(self, descriptor, points):
        """Rms magnitude noise of one point in codes, and the noise-free magnitudes in global step order."""
        response = np.array([abs(self.feedline.response_for_word(point.freq)) for point in points])
        mags = np.array([point.mag for point in points], dtype=float)
        scale = np.median(mags / response)
        clean = np.empty(len(points))
        for point, value in zip(points, scale * response):
            clean[point.slot_pos * descriptor.points + point.step] = value
        return float(np.std(mags - scale * response)), clean


@test(timeout_time=120, timeout_unit="ms")
class CombFromReset(ResetSearchTest):
    """A comb search with every shadowed setting at its reset value.

    After reset the host sets up the rings, the probe power of each slot and a flat reference
    trace in its memory, and pushes one comb search with the expected count. Every dip at least
    20 dB above the noise of one point must be found with no false candidate, and the slots
    assigned and committed, with every record as the models give it.
    """

    mag_bits = 11

    async def body(self):
        board = self.scoreboard
        build = self.build
        name = "comb from reset"
        self.setup_line(2000)
        await self.host.setup_rings()
        descriptor = comb(build, 0x61, build.num_slots, points=64, dwell=64, divide=True, trace_normalized=True)
        descriptor.reference_base = REFERENCE_BASE
        amplitude = self.amplitude[build.num_slots]
        self.feedline.resonators = sorted(self.place(descriptor), key=lambda item: item.frequency)
        descriptor.expected = len(self.feedline.resonators)
        self.feedline.noise_rms = self.noise_for(descriptor, amplitude, 0.035)
        references = self.load_reference(descriptor, amplitude, self.mag_bits)
        await set_sweep_amplitude(self, descriptor, amplitude)
        config = reset_config()

        result = await run_assign_search(self, descriptor, config, name, (), 0, regs.MIN_SPACING_RESET, references, main_dips=False)
        records = result.first_pass
        detector, points = check_comb_exact(self, name, descriptor, result.trace, records, config)
        check_done(board, result.report, len(detector.candidates), name)

        # every dip 20 dB above the noise found, nothing else
        rms, clean = self.noise_of(descriptor, points)
        truth = self.minima(descriptor)
        baseline = float(np.median(clean))
        depths = [baseline - float(np.min(clean[max(0, int(t) - 3) : int(t) + 4])) for t in truth]
        board.check(min(depths) >= DEPTH_OVER_NOISE * rms, f"{name}: scenario has a dip {min(depths) / rms:.1f} times the noise deep, below {DEPTH_OVER_NOISE}")
        positions = [global_step(descriptor, record.dip()) for record in records]
        missed, false = score(positions, truth, TRUTH_STEPS)
        board.check(not missed and not false, f"{name}: true minima missed {missed}, false candidates {false}")
        self.logger.info(f"{name}: rms noise {rms:.1f} codes, dips {[round(d / rms, 1) for d in depths]} times the noise, truth {[round(t, 2) for t in truth]}, reported {[round(p, 2) for p in positions]}")

        # one slot per resonance, each committed
        outcomes = result.model.records
        assigned = [outcome for outcome in outcomes if outcome.flags & am.ASSIGNED]
        board.check(len(assigned) == descriptor.expected and not any(outcome.flags & am.MISSING for outcome in outcomes), f"{name}: model outcomes {[hex(o.flags) for o in outcomes]}, expected {descriptor.expected} assigned")
        board.check(sorted(slot for slot, _ in result.model.commits) == list(range(build.num_slots)), f"{name}: commits to slots {[slot for slot, _ in result.model.commits]}")
        for slot in range(build.num_slots):
            board.check(result.after[slot][1] == amplitude, f"{name}: slot {slot} amplitude {result.after[slot][1]} after the commit")

        # the registers the host never wrote
        for offset, expected in ((regs.THRESH_MODE, regs.THRESH_NOISE), (regs.MIN_SPACING, regs.MIN_SPACING_RESET), (regs.TOLERANCE, 0), (regs.MAG_SHIFT, 0), (regs.SG_TAPS, RESET_HALF_TAPS)):
            value = await self.apb.read(offset)
            board.check(value == expected, f"register {offset:#x} reads {value:#x}, expected {expected:#x}")


async def watch_dac(dut, seen):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.dac_valid.value) and (int(dut.dac_i.value) or int(dut.dac_q.value)):
            seen.append(1)


@test(timeout_time=150, timeout_unit="ms")
class DesignListNeedsTolerance(ResetSearchTest):
    """A search against the design list is refused while TOLERANCE keeps its reset value of zero,
    and the same search runs once the host sets it."""

    mag_bits = 11

    async def body(self):
        board = self.scoreboard
        build = self.build
        self.setup_line(2100)
        await self.host.setup_rings()
        await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_SWEEP_ABNORMAL)
        descriptor = comb(build, 0x62, build.num_slots, points=64, dwell=64, divide=True, trace_normalized=True, match_design=True)
        descriptor.reference_base = REFERENCE_BASE
        amplitude = self.amplitude[build.num_slots]
        self.feedline.resonators = sorted(self.place(descriptor), key=lambda item: item.frequency)
        descriptor.expected = len(self.feedline.resonators)
        self.feedline.noise_rms = self.noise_for(descriptor, amplitude, 0.035)
        references = self.load_reference(descriptor, amplitude, self.mag_bits)
        design = [hz_to_word(build, frequency) for frequency in self.feedline.dip_frequencies()]
        await load_design_list(self, design)
        await set_sweep_amplitude(self, descriptor, amplitude)
        config = reset_config()

        # REFUSED WITH TOLERANCE 0
        name = "tolerance 0"
        board.check(descriptor.error(build, tolerance=0) == "tolerance", f"{name}: model gives {descriptor.error(build, tolerance=0)}")
        dac = []
        watcher = cocotb.start_soon(watch_dac(self.dut, dac))
        await self.host.push(descriptor)
        try:
            waited = await self.host.wait_sweep_idle(4000, poll=16)
            self.logger.info(f"{name}: sweep side idle {waited} cycles after the push")
        except TimeoutError as problem:
            board.fail(f"{name}: job did not end at once: {problem}")
            await self.host.wait_sweep_idle(200_000)
        await ClockCycles(self.dut.clk, 50)
        watcher.cancel()
        traces = await self.host.collect(regs.RING_TRACE)
        records = await self.host.collect(regs.RING_REPORT)
        board.check(not traces, f"{name}: {len(traces)} trace records")
        board.check([record.kind for record in records] == [TYPE_ERROR, TYPE_DONE], f"{name}: report records {[hex(record.kind) for record in records]}, expected error and done only")
        done = check_job_end(board, records, descriptor.tag, STATUS_DESCRIPTOR, 0, name, descriptor)
        if done is not None:
            error = records[-2].error()
            board.check(error["causes"] == CAUSE_DESCRIPTOR, f"{name}: error record causes {error['causes']:#x}, expected only the descriptor bit (37)")
            counters = [error[field] for field in ("adc_over", "dac_clip", "gap", "unlock", "clamp", "retries", "flagged_segments", "dropped")]
            board.check(not any(counters), f"{name}: error record counters {counters}")
            board.check(done["candidates"] == 0 and done["zero"] == 0, f"{name}: done record {done}")
        board.check(not dac, f"{name}: the DAC port played {len(dac)} non-zero beats")
        run = await self.apb.read(regs.SWEEP_RUN)
        board.check((run & 0x1FF) == 0 and ((run >> 16) & 0xFF) == descriptor.tag and ((run >> 24) & 0xF) == STATUS_DESCRIPTOR, f"{name}: SWEEP_RUN {run:#x}")
        abort = await self.apb.read(regs.SWEEP_ABORT)
        board.check((abort & 0xF) == STATUS_DESCRIPTOR and ((abort >> 4) & 3) == 0 and ((abort >> 8) & 0xFF) == descriptor.tag and (abort >> 16) & 1, f"{name}: SWEEP_ABORT {abort:#x}")
        irq_status = await self.apb.read(regs.IRQ_STATUS)
        board.check(irq_status == regs.IRQ_SWEEP_ABNORMAL | regs.IRQ_SWEEP_DONE, f"{name}: IRQ_STATUS {irq_status:#x}, expected abnormal end and done")
        board.check(int(self.dut.irq.value) == 1, f"{name}: irq low with the abnormal end enabled")
        await self.apb.write(regs.IRQ_STATUS, 0x1F)

        # THE SAME SEARCH WITH A TOLERANCE
        name = "tolerance 2 steps"
        tolerance = 2 * descriptor.step
        board.check(descriptor.error(build, tolerance=tolerance) is None, f"{name}: model refuses the descriptor for {descriptor.error(build, tolerance=tolerance)}")
        await write_assign_config(self, tolerance, regs.MIN_SPACING_RESET)
        result = await run_assign_search(self, descriptor, config, name, design, tolerance, regs.MIN_SPACING_RESET, references, main_dips=False)
        detector, _ = check_comb_exact(self, name, descriptor, result.trace, result.first_pass, config)
        check_done(board, result.report, len(detector.candidates), name)
        matched = [outcome for outcome in result.model.records if outcome.design_index is not None and outcome.flags & am.MATCHED]
        board.check(len(matched) == len(design), f"{name}: model matches {len(matched)} of {len(design)} design frequencies")
        self.logger.info(f"{name}: outcomes {[hex(outcome.flags) for outcome in result.model.records]}")


NOISE_MULTIPLES = (0x00, 0x10)  # a candidate at nearly every noise crossing


@test(timeout_time=200, timeout_unit="ms")
class DoneCountPast255(ResetSearchTest):
    """Low noise multiples give a comb more than 255 candidates, all counted in the done record."""

    mag_bits = 10  # at 2^11 a comb this long has too many points within the normalizer's error of a rounding edge

    async def body(self):
        board = self.scoreboard
        build = self.build
        name = "done count past 255"
        self.setup_line(2200)
        await self.host.setup_rings(report_size=0x4000)
        points = 2048 // build.num_slots
        # Steps of 2^18 on the small build, where the first beat of a step often rounds to
        # the DAC samples of the step before
        descriptor = comb(build, 0x63, build.num_slots, points=points, dwell=64, divide=True, trace_normalized=True)
        descriptor.reference_base = REFERENCE_BASE
        amplitude = self.amplitude[build.num_slots]
        self.feedline.resonators = []
        self.feedline.noise_rms = self.noise_for(descriptor, amplitude, 0.01)
        references = self.load_reference(descriptor, amplitude, self.mag_bits)
        await set_sweep_amplitude(self, descriptor, amplitude)
        config = reset_config()
        config["hyst_mult"], config["prom_mult"] = NOISE_MULTIPLES
        await self.apb.write(regs.HYST_MULT, config["hyst_mult"])
        await self.apb.write(regs.PROM_MULT, config["prom_mult"])

        result = await run_assign_search(self, descriptor, config, name, (), 0, regs.MIN_SPACING_RESET, references, main_dips=False)
        detector, _ = check_comb_exact(self, name, descriptor, result.trace, result.first_pass, config)
        count = len(detector.candidates)
        board.check(count > 255, f"{name}: scenario gives {count} candidates, not more than 255")
        check_done(board, result.report, count, name)
        errors = [record for record in result.report if record.kind == TYPE_ERROR]
        if board.check(errors, f"{name}: no error record"):
            error = errors[-1].error()
            dropped = result.model.dropped
            board.check(error["dropped"] == dropped and bool(error["causes"] & CAUSE_CANDIDATES) == (dropped > 0), f"{name}: error record drops {error['dropped']}, causes {error['causes']:#x}, keep rule model {dropped}")
            register = await self.apb.read(regs.CAND_DROPS)
            board.check(register == dropped, f"{name}: CAND_DROPS reads {register}, keep rule model {dropped}")
        self.logger.info(f"{name}: {count} DIP records, {result.model.dropped} dropped by the keep rule")


CASES = ["CombFromReset", "DesignListNeedsTolerance", "DoneCountPast255"]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_reset_search(small, case):
    run_top("test_reset_search", small, testcase=case)
