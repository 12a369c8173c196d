import math
from dataclasses import dataclass

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from pyuvm import test

from env.apb import raw_access
from env.env import LurioTest
from env.job_end import side_run
from env.research import stage_entries, watchdog_cycles
from env.scenario import drain_until_idle
from env.tracking import track_windows, write_track_config
from env.windows import JobPlan
from model import registers as regs
from model.circle_fit import decode_fit_record
from model.descriptor import JOB_TRACK, Descriptor
from model.nco import to_signed
from model.records import CAUSE_DESCRIPTOR, STATUS_DESCRIPTOR, STATUS_OK, TYPE_DONE, TYPE_ERROR
from tests.top.search_common import AMPLITUDE, STEP_HZ, hz_to_word, prepare, quiet_feedline, resonator_at
from tests.top.top_runner import run_top

TYPE_TRACK = 0x07
TYPE_FIT = 0x08
FIT_WORDS = 7
FIT_BIT = 1 << 7  # descriptor word 0

# FIT STATUS BITS
FLAGGED_POINTS = 1 << 0
DEGENERATE = 1 << 1
NO_CROSSING = 1 << 2
NO_LO = 1 << 5
RESIDUAL_HIGH = 1 << 6
NO_RESULT = 1 << 7
NOT_FITTED = FLAGGED_POINTS | DEGENERATE | NO_CROSSING | NO_RESULT

# TRACK INFORMATION BITS
WIDE_RAN = 1 << 2
REMEASURED = 1 << 3

# SCENE
RF_HZ = 6.0e9  # the feedline's LO, so LO_FREQ of this value gives the seeded Ql
CENTRES_HZ = (12e6, 32e6)
# A linewidth of eight 75 kHz steps, so that 48 points span six linewidths, the least
# window for which Fit accuracy gives targets against the seeded resonator
LOADED_Q = 10_000
DEPTH = 0.6  # Ql / |Qc|
MISMATCH = 0.1  # phi, radians
DRIFT_STEPS = 0.3
POINTS = 48
LEAST_POINTS = 32

# Fit accuracy against the seeded resonator, with the tolerance doubled for noise
Q_TOLERANCE = 0.02
D_TOLERANCE = 0.02
F0_LINEWIDTHS = 0.05
PHI_DEGREES = 1.0


@dataclass
class FitDescriptor(Descriptor):
    fit: bool = True

    def words(self):
        words = super().words()
        words[0] |= FIT_BIT if self.fit else 0
        return words


def lo_units(build, rf_hz):
    """LO_FREQ bits 30:0 for an RF frequency of frequency word 0."""
    return int(round(rf_hz / build.sample_rate * 2**32 / 2**16))


def rf_words(lo_freq, baseband_words):
    """f_RF of a signed baseband word, in frequency words (Interface specification, section Circle fit)."""
    sign = -1 if lo_freq & regs.LO_FREQ_LOWER else 1
    return 2**16 * (lo_freq & regs.LO_FREQ_UNITS_MASK) + sign * baseband_words


def fit_f0(fit, step):
    """The record's f0 as a signed baseband word with its fraction of a step."""
    return to_signed(fit.f0_word, 32) + fit.f0_frac / 2**16 * to_signed(step, 32)


def phi_degrees(fit):
    return fit.phi / 2**32 * 360.0


class FitLimitsTest(LurioTest):
    """Fit jobs over two slots, each with one clean resonator near its tone."""

    slot_mask = 0x3

    def slots(self):
        return [slot for slot in range(self.build.num_slots) if (self.slot_mask >> slot) & 1]

    def descriptor(self, tag, points=POINTS, fit=True):
        build = self.build
        descriptor = FitDescriptor(job_type=JOB_TRACK, tag=tag, slot_mask=self.slot_mask, points=points, step=hz_to_word(build, STEP_HZ),
                                   settle=24, dwell=16, trace=True, done_irq=True, fit=fit)
        descriptor.watchdog = watchdog_cycles(descriptor, build, 4 * len(self.slots()), 2 * points) + 4 * (4 * 2 * points + 512)
        return descriptor

    async def scene(self, descriptors):
        """Feedline, rings, configuration and tone table, and the tone plan of every job given."""
        build = self.build
        quiet_feedline(self)
        step = hz_to_word(build, STEP_HZ)
        await self.host.setup_rings()
        self.config = await prepare(self, descriptors[0])
        # Retunes are turned off, so that every job measures the same windows
        await write_track_config(self, 21 * step, 20 * step)
        self.feedline.resonators = [resonator_at(0, loaded_q=LOADED_Q, depth_ratio=DEPTH, mismatch=MISMATCH, start_hz=CENTRES_HZ[index])
                                    for index, _ in enumerate(self.slots())]
        self.entries = {slot: (hz_to_word(build, CENTRES_HZ[index] - DRIFT_STEPS * STEP_HZ), AMPLITUDE, 0x1111 * (slot + 1), 2000 + slot)
                        for index, slot in enumerate(self.slots())}
        await stage_entries(self, self.entries)
        windows = []
        for descriptor in descriptors:
            windows += track_windows(descriptor, build, self.entries)
        amplitudes = {slot: entry[1] for slot, entry in self.entries.items()}
        self.loop.tracker.plan = JobPlan(descriptors[0], build, amplitudes, windows, search=False)

    def job_limit(self, descriptors):
        cycles = sum(4 * len(self.slots()) * 2 * d.points * d.step_cycles(self.build) + 4 * (4 * 2 * d.points + 512) for d in descriptors)
        return 2 * cycles + 40_000

    # CHECKS
    def job_records(self, report, tag):
        return [record for record in report if record.header.tag == tag]

    def check_end(self, records, status, name):
        board = self.scoreboard
        kinds = [record.kind for record in records]
        if not board.check(kinds[-2:] == [TYPE_ERROR, TYPE_DONE], f"{name}: records end with {[hex(k) for k in kinds[-4:]]}, expected error and done"):
            return False
        done = records[-1].done()["status"]
        return board.check(done == status, f"{name}: done status {done}, expected {status}")

    def fits_of(self, records, descriptor, name):
        """The job's FIT records, decoded by slot, after the record order is checked."""
        board = self.scoreboard
        kinds = [record.kind for record in records]
        slots = self.slots()
        tracks = [record for record in records if record.kind == TYPE_TRACK]
        fits = [record for record in records if record.kind == TYPE_FIT]
        board.check(len(tracks) == len(slots), f"{name}: {len(tracks)} TRACK records for {len(slots)} slots")
        board.check(sorted(record.header.aux for record in fits) == slots, f"{name}: FIT records for slots {[r.header.aux for r in fits]}, expected one for each of {slots}")
        first_fit = len(kinds) - 2 - len(fits)
        tail = [TYPE_TRACK] * len(tracks) + [TYPE_FIT] * len(fits) + [TYPE_ERROR, TYPE_DONE]
        board.check(kinds[first_fit - len(tracks):] == tail, f"{name}: records end with {[hex(k) for k in kinds[-len(tail):]]}, expected the TRACK records, the FIT records back to back, error and done")
        results = {}
        for record in fits:
            board.check(record.header.length == FIT_WORDS and len(record.body) == FIT_WORDS - 1, f"{name}: FIT record of {record.header.length} words")
            board.check(record.header.info >> 10 == 0, f"{name}: FIT header bits 63:58 are {record.header.info >> 10:#x}")
            fit = decode_fit_record([record.header.word()] + list(record.body))
            results[record.header.aux] = fit
        for record in tracks:
            fit = results.get(record.header.aux)
            if fit is None:
                continue
            info = record.header.info
            wide = bool(info & WIDE_RAN)
            kinds_allowed = {(False, False): {0}, (False, True): {1}, (True, False): {2}, (True, True): {1, 3}}[(wide, bool(info & REMEASURED))]
            board.check(fit.window in kinds_allowed, f"{name}: slot {record.header.aux} window kind {fit.window}, TRACK information {info:#x} allows {sorted(kinds_allowed)}")
            points = 2 * descriptor.points if fit.window >= 2 else descriptor.points
            board.check(fit.points == points, f"{name}: slot {record.header.aux} fitted {fit.points} points, expected {points}")
        return results

    def check_fit(self, fit, slot, descriptor, lo_freq, name):
        """A clean window's fit against the seeded resonator, with Ql from the job's own LO_FREQ."""
        board = self.scoreboard
        build = self.build
        what = f"{name}: slot {slot}"
        if not board.check(fit.status & NOT_FITTED == 0, f"{what}: status {fit.status:#04x} on a clean window"):
            return
        index = self.slots().index(slot)
        centre = CENTRES_HZ[index]
        linewidth_hz = (RF_HZ + centre) / LOADED_Q
        linewidth_words = linewidth_hz / build.sample_rate * 2**32
        f0 = fit_f0(fit, descriptor.step)
        error = (f0 - centre / build.sample_rate * 2**32) / linewidth_words
        board.check(abs(error) <= F0_LINEWIDTHS, f"{what}: f0 {error:+.4f} linewidths from the resonance")
        d = fit.diameter / 2**30
        board.check(abs(d / DEPTH - 1) <= D_TOLERANCE, f"{what}: d {d:.5f}, seeded {DEPTH}")
        mirrored = bool(lo_freq & regs.LO_FREQ_LOWER)
        phi = phi_degrees(fit)
        board.note(f"{what}: status {fit.status:#04x}, window {fit.window} of {fit.points}, f0 {error:+.4f} linewidths off, Ql {fit.ql / 2**8:.1f}, "
                   f"|Qc| {fit.qc / 2**8:.1f}, Qi {fit.qi / 2**8:.1f}, d {d:.5f}, phi {phi:.3f} degrees, residual {fit.residual / 2**24:.6f}")
        seeded = math.degrees(-MISMATCH if mirrored else MISMATCH)
        board.check(abs(phi - seeded) <= PHI_DEGREES, f"{what}: phi {phi:.3f} degrees, seeded {seeded:.3f} (lower sideband {mirrored})")
        if lo_freq & regs.LO_FREQ_UNITS_MASK:
            board.check(not fit.status & NO_LO, f"{what}: no LO status with LO_FREQ {lo_freq:#x}")
            expected = rf_words(lo_freq, f0) / linewidth_words
            ql = fit.ql / 2**8
            board.check(abs(ql / expected - 1) <= Q_TOLERANCE, f"{what}: Ql {ql:.1f}, expected {expected:.1f} from LO_FREQ {lo_freq:#x}")
            qc = fit.qc / 2**8
            board.check(abs(qc / (expected / DEPTH) - 1) <= Q_TOLERANCE, f"{what}: |Qc| {qc:.1f}, expected {expected / DEPTH:.1f}")
            board.check(fit.qi > 0, f"{what}: Qi zero")
        else:
            board.check(fit.status & NO_LO, f"{what}: status {fit.status:#04x} lacks no LO frequency with LO_FREQ {lo_freq:#x}")
            board.check((fit.ql, fit.qc, fit.qi) == (0, 0, 0), f"{what}: Ql, |Qc|, Qi {fit.ql:#x} {fit.qc:#x} {fit.qi:#x} with no LO frequency")

    async def wait_running(self, tag, limit=20_000):
        """Wait until the sweep side runs the job with this tag."""
        for _ in range(limit // 20):
            active, running, _, _ = await side_run(self.apb, False)
            if active and running == tag:
                return True
            await ClockCycles(self.dut.clk, 20)
        self.scoreboard.fail(f"job {tag:#x} never started")
        return False


@test(timeout_time=120, timeout_unit="ms")
class FitPointsLimit(FitLimitsTest):
    """A fit job of P 31 is refused, the same track job without the fit bit runs, and a fit job of P 32 runs."""

    async def body(self):
        board = self.scoreboard
        refused = self.descriptor(0x31, points=LEAST_POINTS - 1)
        plain = self.descriptor(0x32, points=LEAST_POINTS - 1, fit=False)
        smallest = self.descriptor(0x33, points=LEAST_POINTS)
        await self.scene([plain, smallest])
        lo_freq = lo_units(self.build, RF_HZ)
        await self.apb.write(regs.LO_FREQ, lo_freq)

        # P OF 31 WITH THE FIT BIT
        events = len(self.loop.tracker.events)
        await self.host.push(refused)
        _, report = await drain_until_idle(self, 20_000)
        records = self.job_records(report, refused.tag)
        board.check([record.kind for record in records] == [TYPE_ERROR, TYPE_DONE], f"P of 31: records {[hex(r.kind) for r in records]}, expected the end records only")
        if self.check_end(records, STATUS_DESCRIPTOR, "P of 31"):
            board.check(records[-2].error()["causes"] & CAUSE_DESCRIPTOR, "P of 31: error record lacks the descriptor cause")
        board.check(len(self.loop.tracker.events) == events, "P of 31: tones on the DAC port")

        # P OF 31 WITHOUT IT, THEN P OF 32 WITH IT
        for descriptor, name in ((plain, "P of 31 without the fit bit"), (smallest, "P of 32")):
            await self.host.push(descriptor)
            _, report = await drain_until_idle(self, self.job_limit([descriptor]))
            records = self.job_records(report, descriptor.tag)
            self.check_end(records, STATUS_OK, name)
            if not descriptor.fit:
                board.check(not [r for r in records if r.kind == TYPE_FIT], f"{name}: FIT records in a job without the fit bit")
                continue
            # Four linewidths are below the windows that Fit accuracy covers, so only the outcome is checked
            fits = self.fits_of(records, descriptor, name)
            board.check(len(fits) == len(self.slots()), f"{name}: {len(fits)} fitted slots")
            for slot, fit in fits.items():
                board.check(fit.status & (NOT_FITTED | NO_LO) == 0, f"{name}: slot {slot} status {fit.status:#04x} on a clean window")


@test(timeout_time=200, timeout_unit="ms")
class LoFreqBetweenQueuedJobs(FitLimitsTest):
    """Three fit jobs on the same resonators, queued behind each other, with LO_FREQ written
    while the one before runs: the upper sideband, the lower sideband at another LO, and
    the lower sideband bit alone. Each job's FIT records follow its own shadowed value."""

    async def body(self):
        board = self.scoreboard
        build = self.build
        jobs = [self.descriptor(0x41 + index) for index in range(3)]
        values = [lo_units(build, RF_HZ), lo_units(build, 1.5 * RF_HZ) | regs.LO_FREQ_LOWER, regs.LO_FREQ_LOWER]
        await self.scene(jobs)

        await self.apb.write(regs.LO_FREQ, values[0])
        await self.host.push(jobs[0])
        await self.host.push(jobs[1])
        await self.wait_running(jobs[0].tag)
        await self.apb.write(regs.LO_FREQ, values[1])
        await self.host.push(jobs[2])
        await self.wait_running(jobs[1].tag)
        await self.apb.write(regs.LO_FREQ, values[2])
        running = await side_run(self.apb, False)
        board.check(running[0] and running[1] == jobs[1].tag, f"LO_FREQ written for the third job while {running[1]:#x} runs, expected {jobs[1].tag:#x}")
        _, report = await drain_until_idle(self, self.job_limit(jobs))
        board.check(await self.apb.read(regs.LO_FREQ) == values[2], "LO_FREQ changed by the jobs")

        results = []
        for descriptor, lo_freq in zip(jobs, values):
            name = f"job {descriptor.tag:#x} with LO_FREQ {lo_freq:#x}"
            records = self.job_records(report, descriptor.tag)
            self.check_end(records, STATUS_OK, name)
            fits = self.fits_of(records, descriptor, name)
            for slot, fit in fits.items():
                self.check_fit(fit, slot, descriptor, lo_freq, name)
            results.append(fits)

        # SAME WINDOWS, MIRRORED
        for slot in self.slots():
            if not all(slot in fits for fits in results):
                continue
            first, second, third = (fits[slot] for fits in results)
            step = jobs[0].step
            ratios = [fit.ql / 2**8 / rf_words(lo, fit_f0(fit, step)) for fit, lo in ((first, values[0]), (second, values[1]))]
            board.check(abs(ratios[1] / ratios[0] - 1) <= 0.01, f"slot {slot}: Ql over f_RF(f0) {ratios[0]:.4e} and {ratios[1]:.4e} in the first two jobs, the same windows")
            for other, name in ((second, "second"), (third, "third")):
                board.check(abs(phi_degrees(other) + phi_degrees(first)) <= 0.5, f"slot {slot}: phi {phi_degrees(other):.3f} degrees in the {name} job, {phi_degrees(first):.3f} in the first, expected mirrored")
                board.check(abs(other.diameter / first.diameter - 1) <= 0.005, f"slot {slot}: d {other.diameter:#x} in the {name} job, {first.diameter:#x} in the first")


@test(timeout_time=150, timeout_unit="ms")
class ResidualLimit(FitLimitsTest):
    """A clean window at the reset FIT_RESIDUAL_LIMIT is not flagged, and a queued job
    that shadows a limit of 0 flags every fitted slot."""

    async def body(self):
        board = self.scoreboard
        jobs = [self.descriptor(0x51), self.descriptor(0x52)]
        await self.scene(jobs)
        lo_freq = lo_units(self.build, RF_HZ)
        await self.apb.write(regs.LO_FREQ, lo_freq)
        limit = await self.apb.read(regs.FIT_RESIDUAL_LIMIT)
        board.check(limit == regs.FIT_RESIDUAL_RESET, f"FIT_RESIDUAL_LIMIT {limit:#x} before the jobs")

        await self.host.push(jobs[0])
        await self.host.push(jobs[1])
        await self.wait_running(jobs[0].tag)
        await self.apb.write(regs.FIT_RESIDUAL_LIMIT, 0)
        _, report = await drain_until_idle(self, self.job_limit(jobs))

        for descriptor, flagged in zip(jobs, (False, True)):
            name = f"job {descriptor.tag:#x} with the {'zero' if flagged else 'reset'} residual limit"
            records = self.job_records(report, descriptor.tag)
            self.check_end(records, STATUS_OK, name)
            fits = self.fits_of(records, descriptor, name)
            board.check(len(fits) == len(self.slots()), f"{name}: {len(fits)} fitted slots")
            for slot, fit in fits.items():
                self.check_fit(fit, slot, descriptor, lo_freq, name)
                rho = fit.residual / 2**24
                if flagged:
                    board.check(fit.status & RESIDUAL_HIGH and fit.residual > 0, f"{name}: slot {slot} status {fit.status:#04x}, residual {rho:.6f}, expected residual high")
                else:
                    board.check(not fit.status & RESIDUAL_HIGH and fit.residual <= regs.FIT_RESIDUAL_RESET, f"{name}: slot {slot} status {fit.status:#04x}, residual {rho:.6f} on a clean window")


@test(timeout_time=150, timeout_unit="ms")
class ResetMidFit(FitLimitsTest):
    """Reset while the first window is fitted, an APB read in the first cycle after reset,
    no record after the reset, and a fit job after it that runs normally."""

    async def body(self):
        board = self.scoreboard
        dut = self.dut
        before = self.descriptor(0x61)
        after = self.descriptor(0x62)
        await self.scene([before, after])
        lo_freq = lo_units(self.build, RF_HZ)
        await self.apb.write(regs.LO_FREQ, lo_freq)
        await self.apb.write(regs.FIT_RESIDUAL_LIMIT, 0x00123456)

        # RESET ONCE THE FIRST WINDOW IS IN
        # The fit of a window starts with its last point, which reaches the trace ring a few
        # tens of cycles later, so the reset comes inside the fit's first passes.
        await self.host.push(before)
        traced = 0
        for _ in range(2000):
            await ClockCycles(dut.clk, 16)
            traced += len([r for r in await self.host.collect(regs.RING_TRACE) if r.header.tag == before.tag])
            if traced >= before.points:
                break
        board.check(traced >= before.points, f"only {traced} trace records of the first window")
        seen = self.loop.cycle
        await self.apb.quiet()
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        board.note(f"reset {self.loop.cycle - seen} cycles after {traced} trace records of the job were read")
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        # ACCESS IN THE FIRST CYCLE AFTER RESET
        prdata, error, waits = await raw_access(dut, False, regs.FIT_RESIDUAL_LIMIT)
        board.check(prdata == regs.FIT_RESIDUAL_RESET and not error and waits == 0,
                    f"FIT_RESIDUAL_LIMIT read in the first cycle after reset gave {prdata:#x}, pslverr {error}, {waits} waits")
        self.apb.restart()
        value = await self.apb.read(regs.LO_FREQ)
        board.check(value == 0, f"LO_FREQ {value:#x} after reset")
        status = await self.apb.read(regs.STATUS)
        board.check(status == 0, f"STATUS {status:#x} after reset")

        # NOTHING WRITTEN AFTER THE RESET
        # The watch lasts past the time a fit and its records take, with the rings set up again.
        writes = []
        cycles = 4 * 2 * before.points + 512 + 2000

        async def watch():
            for cycle in range(cycles):
                await RisingEdge(dut.clk)
                await ReadOnly()
                if int(dut.m_axi_awvalid.value) or int(dut.m_axi_wvalid.value):
                    writes.append(cycle)

        watcher = cocotb.start_soon(watch())
        await self.host.setup_rings()
        await watcher
        board.check(not writes, f"{len(writes)} AXI write cycles after the reset, first {writes[:1]} cycles after it")
        for ring in (regs.RING_TRACE, regs.RING_REPORT):
            head = await self.apb.read(regs.ring_base(ring) + 8)
            board.check(head == 0, f"ring {ring} head {head:#x} after the reset")

        # A FIT JOB AFTER IT
        await self.scene([after])
        await self.apb.write(regs.LO_FREQ, lo_freq)
        await self.host.push(after)
        _, report = await drain_until_idle(self, self.job_limit([after]))
        board.check(not self.job_records(report, before.tag), "records of the job interrupted by the reset")
        records = self.job_records(report, after.tag)
        self.check_end(records, STATUS_OK, "fit job after the reset")
        fits = self.fits_of(records, after, "fit job after the reset")
        for slot, fit in fits.items():
            self.check_fit(fit, slot, after, lo_freq, "fit job after the reset")
            board.check(not fit.status & RESIDUAL_HIGH, f"fit job after the reset: slot {slot} residual high at the reset limit")


CASES = ["FitPointsLimit", "LoFreqBetweenQueuedJobs", "ResidualLimit", "ResetMidFit"]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("small", [0, 1])
def test_fit_limits(small, case):
    run_top("test_fit_limits", small, testcase=case)
