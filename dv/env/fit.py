import math
from dataclasses import dataclass, field

from model import registers as regs
from model.circle_fit import DEGENERATE, FLAGGED_POINTS, NO_CROSSING, NO_LO, NO_RESULT, QI_NOT_POSITIVE, RESIDUAL_HIGH, decode_fit_record, fit_window
from model.descriptor import JOB_TRACK, Descriptor
from model.nco import PHASE_MASK, to_signed
from model.point import Point
from model.records import TYPE_FIT, TYPE_TRACE

from . import coverage
from .research import check_tone_table, read_active, watchdog_cycles
from .scenario import drain_until_idle
from .tracking import check_track_job, track_windows
from .windows import JobPlan, window_runs

RESIDUAL_LIMIT_RESET = 0x000CCCCD

FIT_LENGTH = 7

# WINDOW KINDS
KIND_FIRST = 0
KIND_REMEASURE = 1
KIND_WIDE = 2
KIND_WIDE_REMEASURE = 3

# Largest Ql, |Qc| and Qi of a FIT record, 32 bits with 8 fraction bits
Q_LARGEST = 0xFFFFFFFF / 256

# Targets against the double-precision fit on the same point words (Interface
# specification, section Fit accuracy)
F0_STEPS = 0.01
Q_RELATIVE = 1e-3
D_RELATIVE = 3e-4
PHI_DEGREES = 0.02
INV_QI_TIMES_QL = 1e-3

# The specification gives no target for the centre, radius, |P| and residual. These
# bounds are the testbench's own and are far looser than d's target implies.
SHAPE_OF_RADIUS = 5e-4
RESIDUAL_ABSOLUTE = 1e-4
RESIDUAL_RELATIVE = 0.01

# Targets against the seeded resonator without noise, and the windows they hold for
SEEDED_Q_RELATIVE = 0.01
SEEDED_F0_LINEWIDTHS = 0.02
SEEDED_SPAN_LINEWIDTHS = (6.0, 10.0)
SEEDED_POINTS_PER_LINEWIDTH = 8.0
SEEDED_QL = (5_000, 50_000)
SEEDED_RATIO = (0.2, 0.9)
SEEDED_PHI = 0.5


async def write_fit_config(test, lo_freq, residual_limit=RESIDUAL_LIMIT_RESET):
    await test.apb.write(regs.LO_FREQ, lo_freq & 0xFFFFFFFF)
    await test.apb.write(regs.FIT_RESIDUAL_LIMIT, residual_limit & 0xFFFFFFFF)


def fit_descriptor(build, tag, mask, step, points=64, fit=True, dwell=16):
    """A track job that traces its normalized points, which are z1 since a track job never divides."""
    descriptor = Descriptor(job_type=JOB_TRACK, tag=tag, slot_mask=mask, points=points, step=step & PHASE_MASK, settle=24, dwell=dwell, trace=True, trace_normalized=True, done_irq=True, fit=fit)
    slots = bin(mask & build.mask_bits).count("1")
    descriptor.watchdog = watchdog_cycles(descriptor, build, 4 * slots, 2 * points)
    return descriptor


# WINDOWS OF A CHECKED JOB
@dataclass
class FittedWindow:
    slot: int
    kind: int
    window: object
    run: object
    records: list

    def words(self):
        points = [Point.from_word(record.body[0]) for record in self.records]
        return [(point.mant_i, point.mant_q, point.exponent, point.flags) for point in points]


def traced_windows(events, trace):
    """Windows as the DAC port played them, each with its trace records, in measurement order.

    A window's trace records begin at step 0. The windows are taken from the port rather
    than from the tracking model, so a FIT record is held against the window that was
    measured even where the decisions differ from the model.
    """
    runs = window_runs(events)
    groups = []
    for record in trace:
        if record.kind != TYPE_TRACE:
            continue
        if record.header.info == 0 or not groups:
            groups.append([])
        groups[-1].append(record)
    return runs, groups


def last_windows(runs, groups):
    """Each slot's last measured window with its kind."""
    last = {}
    for run, records in zip(runs, groups):
        window = run.key
        before = last.get(window.slot)
        if before is None:
            kind = KIND_FIRST
        elif (window.start, window.points) == (before.window.start, before.window.points):
            kind = before.kind | KIND_REMEASURE
        else:
            kind = KIND_WIDE
        last[window.slot] = FittedWindow(window.slot, kind, window, run, records)
    return last


# FIELDS
def reported_fields(status):
    """Names of the fields that a status leaves computed (Circle fit, the status table)."""
    shape = {"centre_i", "centre_q", "radius", "residual", "exp"}
    full = shape | {"f0_word", "f0_frac", "ql", "qc", "qi", "phi", "diameter", "p_mag"}
    if status & (FLAGGED_POINTS | DEGENERATE | NO_RESULT):
        return set()
    if status & NO_CROSSING:
        return shape
    fields = set(full)
    if status & QI_NOT_POSITIVE:
        fields.discard("qi")
    if status & NO_LO:
        fields -= {"ql", "qc", "qi"}
    return fields


ALL_FIELDS = ("f0_word", "f0_frac", "ql", "qc", "qi", "phi", "diameter", "p_mag", "residual", "radius", "centre_i", "centre_q", "exp")


def reserved_bits(record):
    """Bits of a FIT record that the format keeps at zero, as a list of (place, value)."""
    found = []
    if record.header.info >> 10:
        found.append(("header 63:58", record.header.info >> 10))
    masks = {1: ~((1 << 59) - 1), 4: ~((1 << 56) - 1), 5: ~((1 << 56) - 1), 6: 0xFF}
    for index, mask in masks.items():
        value = record.body[index - 1] & mask & ((1 << 64) - 1)
        if value:
            found.append((f"word {index}", value))
    return found


def record_words(record):
    return [record.header.word()] + list(record.body)


def f0_steps(result, window, step):
    """Resonance position of a result in steps past the window's first word."""
    offset = to_signed((result.f0_word - window.start) & PHASE_MASK, 32)
    return offset / to_signed(step, 32) + result.f0_frac / 65536


def relative(seen, wanted):
    return abs(seen - wanted) / abs(wanted) if wanted else abs(seen)


def fit_values(result):
    """Real values of a result's integer fields, in the record's formats."""
    ql = result.ql / 256
    qc = result.qc / 256
    qi = result.qi / 256
    return {
        "ql": ql,
        "qc": qc,
        "qi": qi,
        "inv_qi": 1 / qi if qi else math.inf,
        "phi": to_signed(result.phi & 0xFFFFFFFF, 32) / 2**32 * 2 * math.pi,
        "d": result.diameter / 2**30,
        "residual": result.residual / 2**24,
    }


# COMPARISON WITH THE MODEL
def check_fit_record(board, record, expected, fitted, step, name):
    """One FIT record against the model's fit of the words of the window it names."""
    seen = decode_fit_record(record_words(record))
    label = f"{name} slot {fitted.slot}"
    board.check(record.header.length == FIT_LENGTH, f"{label}: FIT record length {record.header.length}")
    for place, value in reserved_bits(record):
        board.fail(f"{label}: FIT record {place} holds {value:#x} in bits that must be zero")
    board.check(seen.window == fitted.kind, f"{label}: FIT record names window kind {seen.window}, the slot's last window was kind {fitted.kind}")
    board.check(seen.points == len(fitted.records), f"{label}: FIT record counts {seen.points} points, the window had {len(fitted.records)}")
    if not board.check(seen.status == expected.status, f"{label}: status {seen.status:#04x}, model {expected.status:#04x}"):
        return seen
    fields = reported_fields(expected.status)
    for name_ in ALL_FIELDS:
        if name_ not in fields:
            board.check(getattr(seen, name_) == 0, f"{label}: field {name_} is {getattr(seen, name_)} under status {expected.status:#04x}, expected zero")
    if "exp" in fields:
        board.check(seen.exp == expected.exp, f"{label}: exponent {seen.exp}, model {expected.exp}")
    if "radius" in fields and expected.radius:
        scale = expected.radius
        for name_ in ("radius", "centre_i", "centre_q") + (("p_mag",) if "p_mag" in fields else ()):
            error = abs(getattr(seen, name_) - getattr(expected, name_)) / scale
            board.check(error <= SHAPE_OF_RADIUS, f"{label}: {name_} {getattr(seen, name_)}, model {getattr(expected, name_)} ({error:.2e} of the radius)")
        rho_seen = seen.residual / 2**24
        rho_model = expected.residual_value
        board.check(abs(rho_seen - rho_model) <= RESIDUAL_ABSOLUTE + RESIDUAL_RELATIVE * rho_model, f"{label}: residual {rho_seen:.3e}, model {rho_model:.3e}")
    values = fit_values(seen)
    if "f0_word" in fields:
        position = f0_steps(seen, fitted.window, step)
        k0 = expected.k0
        board.check(abs(position - k0) <= F0_STEPS, f"{label}: f0 at {position:.4f} steps into the window, model {k0:.4f}")
        board.check(relative(values["d"], expected.d_value) <= D_RELATIVE, f"{label}: d {values['d']:.6f}, model {expected.d_value:.6f}")
        phi_error = math.degrees(abs(math.remainder(values["phi"] - expected.phi_value, 2 * math.pi)))
        board.check(phi_error <= PHI_DEGREES, f"{label}: phi {math.degrees(values['phi']):.4f} deg, model {math.degrees(expected.phi_value):.4f} deg")
    if "ql" in fields:
        # The record saturates Ql and |Qc| at its largest value
        ql_model = min(expected.ql_value, Q_LARGEST)
        qc_model = min(expected.qc_value, Q_LARGEST)
        board.check(relative(values["ql"], ql_model) <= Q_RELATIVE, f"{label}: Ql {values['ql']:.2f}, model {expected.ql_value:.2f}")
        board.check(relative(values["qc"], qc_model) <= Q_RELATIVE, f"{label}: |Qc| {values['qc']:.2f}, model {expected.qc_value:.2f}")
    if "qi" in fields:
        bound = INV_QI_TIMES_QL / expected.ql_value
        board.check(abs(values["inv_qi"] - expected.inv_qi_value) <= bound, f"{label}: 1/Qi {values['inv_qi']:.3e}, model {expected.inv_qi_value:.3e} (bound {bound:.1e})")
    return seen


def check_fit_records(test, descriptor, track_run, events, trace, report, lo_freq, residual_limit, name):
    """FIT records of a checked fit job, one per masked slot in ascending order, against the model.

    Returns {slot: (decoded record, model result, fitted window)}.
    """
    board = test.scoreboard
    fits = [record for record in report if record.kind == TYPE_FIT]
    runs, groups = traced_windows(events, trace)
    board.check(len(runs) == len(groups), f"{name}: {len(runs)} windows on the DAC port and {len(groups)} windows in the trace ring")
    for run, records in zip(runs, groups):
        board.check(len(records) == run.key.points, f"{name}: window of slot {run.key.slot} from {run.key.start:#x} has {len(records)} trace records for {run.key.points} points")
    last = last_windows(runs, groups)
    slots = [slot for slot, _, _ in track_run.result.records]
    board.check([record.header.aux for record in fits] == slots, f"{name}: FIT records for slots {[r.header.aux for r in fits]}, expected {slots}")
    checked = {}
    for record in fits:
        slot = record.header.aux
        board.check(record.header.tag == descriptor.tag, f"{name}: FIT record of slot {slot} has tag {record.header.tag}")
        fitted = last.get(slot)
        if not board.check(fitted is not None and fitted.records, f"{name}: slot {slot} has a FIT record but no traced window"):
            continue
        expected = fit_window(fitted.words(), fitted.window.start, descriptor.step, lo_freq, residual_limit, fitted.kind)
        failures = len(board.failures)
        seen = check_fit_record(board, record, expected, fitted, descriptor.step, name)
        checked[slot] = (seen, expected, fitted)
        # Only a record that agreed with the model counts for coverage
        if len(board.failures) == failures:
            coverage.sample_fit(seen.status, seen.window, lo_freq >> 31 & 1, descriptor.step >> 31 & 1)
        located = "f0_word" in reported_fields(expected.status)
        figures = (f"f0 {f0_steps(seen, fitted.window, descriptor.step):.4f} steps (model {expected.k0:.4f}), Ql {seen.ql / 256:.1f} (model {expected.ql_value:.1f}), "
                   f"|Qc| {seen.qc / 256:.1f} (model {expected.qc_value:.1f}), Qi {seen.qi / 256:.1f}, phi {to_signed(seen.phi & 0xFFFFFFFF, 32) / 2**32 * 360:.3f} deg, "
                   f"d {seen.diameter / 2**30:.5f}, " if located else "")
        test.logger.info(f"{name} slot {slot}: window kind {fitted.kind} of {len(fitted.records)} points, status {seen.status:#04x} (model {expected.status:#04x}), "
                         f"{figures}residual {seen.residual / 2**24:.2e} (model {expected.residual_value:.2e})")
    return checked


# COMPARISON WITH THE SEEDED RESONATOR
def seeded_conditions(feedline, resonator, window, step_hz):
    """Reasons why the seeded targets do not hold for a window, empty when they do."""
    reasons = []
    linewidth = feedline.rf_frequency(resonator.frequency) / resonator.loaded_q
    span = window.points * abs(step_hz) / linewidth
    centre = feedline.word_to_hz(window.start) + (window.points - 1) / 2 * step_hz
    ratio = resonator.loaded_q / resonator.coupling_q
    if not SEEDED_QL[0] <= resonator.loaded_q <= SEEDED_QL[1]:
        reasons.append(f"Ql {resonator.loaded_q:.0f}")
    if not SEEDED_RATIO[0] <= ratio <= SEEDED_RATIO[1]:
        reasons.append(f"Ql/|Qc| {ratio:.2f}")
    if abs(resonator.mismatch) > SEEDED_PHI:
        reasons.append(f"phi {resonator.mismatch}")
    if not SEEDED_SPAN_LINEWIDTHS[0] <= span <= SEEDED_SPAN_LINEWIDTHS[1]:
        reasons.append(f"span of {span:.2f} linewidths")
    if linewidth / abs(step_hz) < SEEDED_POINTS_PER_LINEWIDTH:
        reasons.append(f"{linewidth / abs(step_hz):.2f} points per linewidth")
    if abs(centre - resonator.frequency) > linewidth / 2:
        reasons.append(f"centre {(centre - resonator.frequency) / linewidth:.2f} linewidths off")
    return reasons


def check_seeded(board, feedline, resonator, seen, fitted, step, name):
    """A FIT record's f0, Ql and |Qc| against the resonator the feedline was seeded with.

    Returns the errors (f0 in linewidths, Ql and |Qc| relative), which are worked out even
    for a window outside the targets' conditions, where they fail as such.
    """
    label = f"{name} slot {fitted.slot}"
    step_hz = feedline.word_to_hz(step)
    linewidth = feedline.rf_frequency(resonator.frequency) / resonator.loaded_q
    f0_hz = feedline.word_to_hz(fitted.window.start) + f0_steps(seen, fitted.window, step) * step_hz
    values = fit_values(seen)
    offset = (f0_hz - resonator.frequency) / linewidth
    figures = (offset, values["ql"] / resonator.loaded_q - 1, values["qc"] / resonator.coupling_q - 1)
    reasons = seeded_conditions(feedline, resonator, fitted.window, step_hz)
    if not board.check(not reasons, f"{label}: the fitted window is outside the seeded targets' conditions ({', '.join(reasons)}), errors {figures}"):
        return figures
    if not board.check(seen.status & ~RESIDUAL_HIGH == 0, f"{label}: status {seen.status:#04x} on a clean seeded window"):
        return figures
    board.check(abs(offset) <= SEEDED_F0_LINEWIDTHS, f"{label}: f0 {offset:+.4f} linewidths from the seeded resonance")
    board.check(values["ql"] > 0 and relative(values["ql"], resonator.loaded_q) <= SEEDED_Q_RELATIVE, f"{label}: Ql {values['ql']:.1f}, seeded {resonator.loaded_q:.1f}")
    board.check(relative(values["qc"], resonator.coupling_q) <= SEEDED_Q_RELATIVE, f"{label}: |Qc| {values['qc']:.1f}, seeded {resonator.coupling_q:.1f}")
    return figures


# ONE JOB
@dataclass
class FitJob:
    name: str
    descriptor: object
    run: object = None
    trace: list = field(default_factory=list)
    report: list = field(default_factory=list)
    fits: dict = field(default_factory=dict)
    before: dict = None
    after: dict = None
    events: list = field(default_factory=list)


async def run_fit_job(test, descriptor, config, thresholds, name, lo_freq=0, residual_limit=RESIDUAL_LIMIT_RESET):
    """Push one track job, with or without the fit bit, and check every record it gives."""
    build = test.build
    job = FitJob(name, descriptor)
    job.before = await read_active(test)
    amplitudes = {slot: entry[1] for slot, entry in job.before.items()}
    test.loop.tracker.plan = JobPlan(descriptor, build, amplitudes, track_windows(descriptor, build, job.before), search=False)
    first_event = len(test.loop.tracker.events)
    await test.host.push(descriptor)
    job.trace, job.report = await drain_until_idle(test, 2 * descriptor.watchdog)
    job.events = events = test.loop.tracker.events[first_event:]
    job.run = check_track_job(test, descriptor, config, name, job.before, thresholds, events, job.trace, job.report)
    job.after = await read_active(test)
    check_tone_table(test.scoreboard, job.before, job.after, job.run.result.commits, name)
    if descriptor.fit:
        job.fits = check_fit_records(test, descriptor, job.run, events, job.trace, job.report, lo_freq, residual_limit, name)
    return job
