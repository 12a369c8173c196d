from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles
from scipy.signal import savgol_filter

from model import registers as regs
from model.assign import Candidate, masked_slots
from model.circle_fit import STATUS_NAMES, fit_window
from model.dips import crossings, reference_dips, side_maximum, topographic_prominence
from model.descriptor import JOB_TRACK, SEGMENT_STEPS, Descriptor
from model.feedline import Resonator
from model.nco import to_signed
from model.point import FLAG_UNLOCK
from model.records import CAUSE_ABORT, STATUS_ABORT, STATUS_OK, TYPE_DIP, TYPE_DONE, TYPE_ERROR, TYPE_FIT, TYPE_SEGMENT
from model.track import LOST, RETUNE, TYPE_TRACK, UNLOCK_RAN, WIDE_RAN, Tracker

from . import coverage
from .fit import RESIDUAL_LIMIT_RESET, check_fit_record, check_fit_records, last_windows, traced_windows, write_fit_config
from .job_end import RING_IDS, side_run
from .research import check_tone_table, fmt_entry, read_active, watchdog_cycles, window_segment_count
from .scenario import default_config, drain_until_idle, write_config
from .sweep_check import check_job_end
from .tracking import check_track_job, dips_of_pass, track_fields, track_windows, write_track_config
from .windows import JobPlan, WindowModel, WindowStep, key_of, window_runs, window_values

MASK32 = 0xFFFFFFFF

# SCENE
HOME_SPACING_HZ = 12e6  # between the tone frequencies of neighbouring slots
WIDE_SPAN_HZ = 8e6  # largest span of a wide re-search
STEP_HZ = (20e3, 100e3)
LINEWIDTH_STEPS = (4.0, 14.0)
DEPTH_RATIO = (0.35, 0.9)
MISMATCH = 0.5
LO_HZ = (4e9, 8e9)
AMPLITUDE = 16000
AMPLITUDE_LOW = 8000
RESTAGE_HZ = 4e6  # a slot retuned this far from home is staged at home again

# Detector settings of default_config, in units of the baseline at AMPLITUDE
HALF_TAPS = 3
HYSTERESIS = 0.004
PROMINENCE = 0.15
JUDGE_MARGIN = 0.25

# Cycles from the start of the abort's register write to the done record's response within
# which either end is allowed
ABORT_SLACK = 4
START_CYCLES = 50

# Where each masked slot's resonance lies against its tone, with weights
SLOT_CASES = {
    "hold": 3,
    "retune": 3,
    "edge": 1,
    "wide": 2,
    "far": 1,
    "none": 1,
    "pair": 1,
}


@dataclass
class Unlock:
    slot: int
    points: int
    step: int
    cycles: int
    windows: int  # windows of this slot and size in which it fires
    fired: list = field(default_factory=list)


@dataclass
class Abort:
    anchor: str  # "push" or "last step"
    slot: int
    delay: int
    fired: list = field(default_factory=list)


@dataclass
class RandomJob:
    """One track job of a random item and everything that was drawn for it."""

    descriptor: object
    config: dict
    thresholds: tuple
    lo_freq: int
    residual_limit: int
    cases: dict
    resonators: list
    lower: bool
    unlock: Unlock = None
    abort: Abort = None
    late_config: bool = False
    status: int = None
    landed: tuple = None  # TRACK and FIT records in memory at a halt
    done_record: bool = False
    queued: bool = False  # pushed while the job before it ran
    records: list = field(default_factory=list)
    outcomes: dict = field(default_factory=dict)
    fit_status: dict = field(default_factory=dict)
    kinds: dict = field(default_factory=dict)

    @property
    def name(self):
        return f"job {self.descriptor.tag:#04x}"

    def describe(self):
        d = self.descriptor
        step = to_signed(d.step, 32)
        parts = [f"mask {d.slot_mask:#06x}", f"P {d.points}", f"step {step:+d}", f"repeats {d.repeats_log2}", f"dwell {d.dwell}", f"settle {d.settle}",
                 f"fit {int(d.fit)}", f"{'lower' if self.lower else 'upper'} sideband", f"LO_FREQ {self.lo_freq:#010x}",
                 f"FIT_RESIDUAL_LIMIT {self.residual_limit:#010x}", f"RT {self.thresholds[0]:#x}", f"CR {self.thresholds[1]:#x}", f"cases {self.cases}"]
        if self.unlock:
            u = self.unlock
            parts.append(f"unlock of {u.cycles} cycles at step {u.step} of slot {u.slot}'s {u.points}-point window, {u.windows} time(s)")
        if self.abort:
            parts.append(f"abort {self.abort.delay} cycles after the {self.abort.anchor}" + (f" of slot {self.abort.slot}" if self.abort.anchor == "last step" else ""))
        if self.late_config:
            parts.append("configuration rewritten in mid-job")
        if self.queued:
            parts.append("queued behind the job before")
        return ", ".join(parts)


# DRAWING
def home_hz(build, slot, jitter):
    """Tone frequency a slot starts from, spread over both halves of the band."""
    first = -(build.num_slots - 1) / 2 * HOME_SPACING_HZ
    return first + slot * HOME_SPACING_HZ + jitter


def hz_to_word(build, hz):
    return int(round(hz / build.sample_rate * 2**32)) & MASK32


def word_to_hz(build, word):
    return to_signed(word & MASK32, 32) / 2**32 * build.sample_rate


def draw_mask(rng, build):
    count = rng.randint(1, min(3, build.num_slots))
    slots = rng.sample(range(build.num_slots), count)
    mask = sum(1 << slot for slot in slots)
    if build.num_slots < 16 and rng.random() < 0.15:
        mask |= 1 << rng.randrange(build.num_slots, 16)
    return mask


def draw_thresholds(rng, points, step_word):
    """RETUNE_THRESHOLD and CAPTURE_RANGE in frequency words."""
    size = abs(to_signed(step_word, 32))
    choice = rng.random()
    if choice < 0.05:
        return 0, 0
    retune = rng.uniform(0.5, 6.0)
    if choice < 0.2:
        capture = rng.uniform(0.0, retune)
    else:
        capture = rng.uniform(retune, 1.2 * points)
    return int(retune * size), int(capture * size)


def draw_residual_limit(rng):
    choice = rng.random()
    if choice < 0.4:
        return RESIDUAL_LIMIT_RESET
    if choice < 0.5:
        return 0
    if choice < 0.6:
        return MASK32
    return int(2.0 ** rng.uniform(-14, -1) * 2**24)


def resonator_at(feedline, centre, linewidth_hz, rng):
    loaded_q = feedline.rf_frequency(centre) / linewidth_hz
    ratio = rng.uniform(*DEPTH_RATIO)
    return Resonator(frequency=centre, loaded_q=loaded_q, coupling_q=loaded_q / ratio, mismatch=rng.uniform(-MISMATCH, MISMATCH))


def draw_drift(rng, case, points, retune_steps, capture_steps, linewidth):
    """Resonance minus tone in steps for one slot's case."""
    half = points / 2
    sign = rng.choice((-1, 1))
    if case == "hold":
        return sign * rng.uniform(0, 0.9 * retune_steps)
    if case == "retune":
        high = min(max(capture_steps, retune_steps), half - 3)
        return sign * rng.uniform(min(retune_steps, high), high)
    if case == "edge":
        return sign * (half + rng.uniform(-3, 3))
    if case == "wide":
        low, high = half + linewidth, points - linewidth / 2
        return sign * rng.uniform(low, max(low, high))
    if case == "far":
        return sign * (points + 3 * linewidth + rng.uniform(0, 20))
    return None


def judged_exactly(magnitudes, half, hysteresis, threshold):
    """True when the environment's float dip model decides a window's candidates as the detector does.

    That model takes a dip's history from point 0, its window up to the last point and has
    no start window, while the detector sees only the centres h to N - 1 - h, with the
    first carrying min(m[0..h]) (Derivative filter, Dip detector, section Start window).
    Every crossing is therefore taken both ways, and the window is kept only when both
    sides of the threshold agree with a margin and no start candidate comes near it.
    """
    values = np.asarray(magnitudes, dtype=float)
    count = len(values)
    if count <= 2 * half + 1:
        return True
    derivative = savgol_filter(values, 2 * half + 1, 2, deriv=1, mode="interp")
    derivative[:half] = np.nan
    derivative[count - half :] = np.nan
    found = crossings(derivative, hysteresis)
    seen = values.copy()
    seen[half] = values[: half + 1].min()
    seen[:half] = -np.inf
    for index, dip in enumerate(found):
        c = dip.left + 1
        end = min(c + 32, count)
        if index + 1 < len(found):
            end = min(end, found[index + 1].left + 2)
        full = topographic_prominence(values, c, end)
        centres = topographic_prominence(seen, c, min(end, count - half))
        if min(abs(full - threshold), abs(centres - threshold)) < JUDGE_MARGIN * threshold or (full >= threshold) != (centres >= threshold):
            return False
    first_end = min(half + 32, count - half, found[0].left + 2 if found else count)
    start_min = values[: half + 1].min()
    return side_maximum(seen[half:first_end], start_min) - start_min < (1 - JUDGE_MARGIN) * threshold


def window_magnitudes(feedline, resonators, tone_hz, step_hz, points, first, scale):
    """Noiseless magnitudes of a slot's window in units of the configured baseline."""
    start = first // 2 if first == points else points
    frequencies = tone_hz + (np.arange(first) - start) * step_hz
    saved = feedline.resonators
    feedline.resonators = resonators
    values = np.abs(feedline.notches(frequencies)) * scale
    feedline.resonators = saved
    return values


def draw_job(rng, test, tag, slot_entries, last=False, fit=None):
    """A random track job over the current tone table entries."""
    build = test.build
    feedline = test.feedline
    fit = rng.random() < 0.8 if fit is None else fit
    points = rng.randint(32, 128) if fit or rng.random() < 0.7 else rng.randint(8, 31)
    largest = min(STEP_HZ[1], WIDE_SPAN_HZ / (2 * points))
    step_hz = rng.uniform(min(STEP_HZ[0], largest), largest) * rng.choice((-1, 1))
    step_word = hz_to_word(build, step_hz)
    mask = draw_mask(rng, build)
    if last:
        # a short closing job, so the item keeps to its time
        points = min(points, 64)
        mask &= -mask | ~build.mask_bits
    descriptor = Descriptor(job_type=JOB_TRACK, tag=tag, slot_mask=mask, points=points, step=step_word,
                            settle=rng.choice((24, 24, 32, 40)), dwell=rng.choice((16, 16, 32)), trace=True, trace_normalized=True,
                            done_irq=True, fit=fit, repeats_log2=1 if points <= 64 and rng.random() < 0.2 else 0)
    slots = masked_slots(descriptor, build)
    descriptor.watchdog = watchdog_cycles(descriptor, build, 4 * len(slots), 2 * points) + len(slots) * (8 * points + 512)

    # FEEDLINE AND FIT REGISTERS
    lower = rng.random() < 0.5
    feedline.lower_sideband = lower
    feedline.lo_frequency = rng.uniform(*LO_HZ)
    feedline.noise_rms = rng.uniform(0.5, 3.0)
    lo_freq = feedline.lo_register()
    if rng.random() < 0.1:
        lo_freq &= regs.LO_FREQ_LOWER
    elif rng.random() < 0.05:
        # a host that names the wrong sideband, so the circle turns against RF order
        lo_freq ^= regs.LO_FREQ_LOWER
    residual_limit = draw_residual_limit(rng)
    thresholds = draw_thresholds(rng, points, step_word)
    size = abs(to_signed(step_word, 32))
    retune_steps, capture_steps = thresholds[0] / size, thresholds[1] / size

    # RESONANCES
    cases = {}
    resonators = []
    for slot in slots:
        case = rng.choices(list(SLOT_CASES), weights=list(SLOT_CASES.values()))[0]
        cases[slot] = case
        tone_hz = word_to_hz(build, slot_entries[slot][0])
        linewidth = rng.uniform(*LINEWIDTH_STEPS)
        for _ in range(20):
            if case == "pair":
                first = draw_drift(rng, rng.choice(("hold", "retune")), points, retune_steps, capture_steps, linewidth)
                drifts = [first, first + rng.choice((-1, 1)) * rng.uniform(2.5 * linewidth, points / 2)]
            else:
                drift = draw_drift(rng, case, points, retune_steps, capture_steps, linewidth)
                drifts = [] if drift is None else [drift]
            placed = [resonator_at(feedline, tone_hz + drift * abs(step_hz), linewidth * abs(step_hz), rng) for drift in drifts]
            scale = slot_entries[slot][1] / AMPLITUDE
            if all(judged_exactly(window_magnitudes(feedline, placed, tone_hz, step_hz, points, size, scale), HALF_TAPS, HYSTERESIS, PROMINENCE)
                   for size in (points, 2 * points)):
                break
        else:
            cases[slot] = "none"
            placed = []
        resonators += placed
    feedline.resonators = resonators

    config = default_config(test, descriptor, AMPLITUDE, divide=False)
    job = RandomJob(descriptor, config, thresholds, lo_freq, residual_limit, cases, resonators, lower)

    # FAULTS
    if rng.random() < 0.3:
        slot = rng.choice(slots)
        wide = cases[slot] in ("edge", "wide", "far", "none") and rng.random() < 0.5
        window = 2 * points if wide else points
        job.unlock = Unlock(slot, window, rng.randrange(window), rng.randint(20, 500), 2 if rng.random() < 0.2 else 1)
    if not last and rng.random() < 0.3:
        anchor = rng.random()
        if anchor < 0.35:
            first_pass = len(slots) * points * (descriptor.step_cycles(build) + 2)
            # not before the job has surely started, since a queued job takes no abort
            job.abort = Abort("push", None, rng.randint(START_CYCLES, first_pass + 4 * points + 800))
        elif anchor < 0.6:
            job.abort = Abort("last step", rng.choice(slots), rng.randint(0, 4 * points + 700))
        elif anchor < 0.8:
            # the fit of the last window may still run while the TRACK records are written
            job.abort = Abort("first TRACK write", None, rng.randint(0, 8 * points + 600 + 60 * len(slots)))
        else:
            job.abort = Abort("first FIT write", None, rng.randint(0, 30 * len(slots) + 40))
    job.late_config = rng.random() < 0.4
    return job


def queue_behind(rng, test, first, tag):
    """A fit job on the first job's slots, feedline and step, pushed while the first runs.

    The first job never retunes, so the queued job's windows are known before either starts.
    """
    build = test.build
    first.thresholds = (MASK32, first.thresholds[1])
    first.late_config = False
    d = first.descriptor
    descriptor = Descriptor(job_type=JOB_TRACK, tag=tag, slot_mask=d.slot_mask, points=max(d.points, 32), step=d.step,
                            settle=rng.choice((24, 32, 40)), dwell=rng.choice((16, 32)), trace=True, trace_normalized=True,
                            done_irq=True, fit=True, repeats_log2=d.repeats_log2)
    slots = masked_slots(descriptor, build)
    descriptor.watchdog = watchdog_cycles(descriptor, build, 4 * len(slots), 2 * descriptor.points) + len(slots) * (8 * descriptor.points + 512)
    lo_freq = first.lo_freq & regs.LO_FREQ_LOWER if rng.random() < 0.1 else first.lo_freq
    config = default_config(test, descriptor, AMPLITUDE, divide=False)
    return RandomJob(descriptor, config, draw_thresholds(rng, descriptor.points, d.step), lo_freq, draw_residual_limit(rng),
                     dict(first.cases), first.resonators, first.lower, queued=True)


def estimated_cycles(job, build):
    """Rough length of a job, for the item's budget: first windows, likely wide windows, unlock re-measures."""
    d = job.descriptor
    points = 0
    for slot, case in job.cases.items():
        points += d.points
        if case in ("edge", "wide", "far", "none"):
            points += 2 * d.points
    if job.unlock:
        points += job.unlock.points * job.unlock.windows
    return points * (d.step_cycles(build) + 2) + 4 * 2 * d.points + 3000


# HOOKS
def arm_unlock(test, job):
    """Drive lo_lock low from a chosen step of a chosen window, once in each of its first windows."""
    unlock = job.unlock
    state = {"previous": None, "windows": 0}

    def listener(event):
        label = event.label
        if not isinstance(label, WindowStep):
            return
        previous = state["previous"]
        state["previous"] = label
        if label.key.slot != unlock.slot or label.key.points != unlock.points:
            return
        # same rule as the start of a window run
        if previous is None or previous.key != label.key or (label.step == 0 and previous.step >= SEGMENT_STEPS):
            state["windows"] += 1
        if label.step == unlock.step and len(unlock.fired) < min(state["windows"], unlock.windows):
            unlock.fired.append(event.cycle)
            test.loop.lock_low.update(range(event.cycle + 3, event.cycle + 3 + unlock.cycles))
            coverage.sample_event("lo_unlock")

    return listener


def arm_abort(test, job, closed):
    abort = job.abort

    async def fire(cycles):
        await ClockCycles(test.dut.clk, cycles)
        if closed:
            return
        abort.fired.append(test.loop.cycle)
        await test.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT)
        coverage.sample_event("host_abort")

    if abort.anchor == "push":
        cocotb.start_soon(fire(abort.delay))
        return None

    if abort.anchor in ("first TRACK write", "first FIT write"):
        kind = TYPE_TRACK if abort.anchor == "first TRACK write" else TYPE_FIT

        async def watch_records():
            # halts among the TRACK and FIT record writes
            bursts = test.watch.bursts
            index = len(bursts)
            while not closed:
                while index < len(bursts) and bursts[index].words:
                    burst = bursts[index]
                    index += 1
                    header = burst.header()
                    if burst.ident == RING_IDS[regs.RING_REPORT] and header is not None and header.tag == job.descriptor.tag and header.kind == kind:
                        await fire(abort.delay)
                        return
                await ClockCycles(test.dut.clk, 1)

        cocotb.start_soon(watch_records())
        return None

    armed = []

    def listener(event):
        label = event.label
        if isinstance(label, WindowStep) and label.key.slot == abort.slot and label.step == label.key.points - 1 and not armed:
            armed.append(event.cycle)
            cocotb.start_soon(fire(abort.delay))

    return listener


def arm_late_config(test, rng, job, closed):
    """Rewrite every shadowed register the job reads once it is measuring, which must not reach it."""
    values = [rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(24)]
    delay = rng.randint(0, 60)
    armed = []

    async def write():
        await ClockCycles(test.dut.clk, delay)
        if closed:
            return
        lo_freq, limit, retune, capture, delay_value = values
        await write_fit_config(test, lo_freq, limit)
        await write_track_config(test, retune, capture)
        await test.apb.write(regs.DELAY, delay_value)

    def listener(event):
        if isinstance(event.label, WindowStep) and not armed:
            armed.append(event.cycle)
            cocotb.start_soon(write())

    return listener


# ONE JOB
async def write_job_config(test, job):
    await write_config(test, job.config)
    await write_track_config(test, *job.thresholds)
    await write_fit_config(test, job.lo_freq, job.residual_limit)


def arm_job(test, rng, job, closed):
    """Listeners of a job's unlock and late writes, added to the tone tracker."""
    listeners = []
    if job.unlock:
        listeners.append(arm_unlock(test, job))
    if job.late_config:
        listeners.append(arm_late_config(test, rng, job, closed))
    test.loop.tracker.listeners.extend(listeners)
    return listeners


def arm_job_abort(test, job, closed, listeners):
    if job.abort:
        listener = arm_abort(test, job, closed)
        if listener is not None:
            listeners.append(listener)
            test.loop.tracker.listeners.append(listener)


async def wait_started(test, tag, limit=4000):
    """Wait until the sweep side runs the job, or has already ended it."""
    for _ in range(limit // 10):
        active, running, last, _ = await side_run(test.apb, False)
        if (active and running == tag) or last == tag:
            return True
        await ClockCycles(test.dut.clk, 10)
    return test.scoreboard.check(False, f"job {tag:#04x} did not start within {limit} cycles")


async def run_random_job(test, rng, job, queued=None):
    """Push one drawn job with its faults, and the job queued behind it if any, and check every record."""
    build = test.build
    jobs = [job] + ([queued] if queued else [])
    await write_job_config(test, job)
    before = await read_active(test)
    amplitudes = {slot: entry[1] for slot, entry in before.items()}
    windows = [window for each in jobs for window in track_windows(each.descriptor, build, before)]
    test.loop.tracker.plan = JobPlan(job.descriptor, build, amplitudes, windows, search=False)
    first_event = len(test.loop.tracker.events)
    for each in jobs:
        test.logger.info(f"{each.name}: {each.describe()}, entries {[(slot, fmt_entry(before[slot])) for slot in masked_slots(each.descriptor, build)]}")

    closed = []
    listeners = arm_job(test, rng, job, closed)
    await test.host.push(job.descriptor)
    arm_job_abort(test, job, closed, listeners)
    if queued:
        # the second job's registers are written while the first runs, and shadowed only at its own dispatch
        await wait_started(test, job.descriptor.tag)
        await write_job_config(test, queued)
        await test.host.push(queued.descriptor)
    limit = sum(2 * each.descriptor.watchdog for each in jobs) + 40_000
    try:
        trace, report = await drain_until_idle(test, limit)
    finally:
        closed.append(True)
        for listener in listeners:
            test.loop.tracker.listeners.remove(listener)
    events = test.loop.tracker.events[first_event:]
    after = await read_active(test)

    # SHARES OF THE JOBS
    shares = []
    for each in jobs:
        tag = each.descriptor.tag
        shares.append(([record for record in trace if record.header.tag == tag], [record for record in report if record.header.tag == tag]))
    for each, (_, records) in zip(jobs, shares):
        await end_status(test, each, records)
    if queued and job.abort and job.abort.fired and job.status == STATUS_OK and queued.status != STATUS_OK:
        # the abort came after the first job's end and halted the queued one
        queued.abort, job.abort = job.abort, None
    ends = [end_cycle(test, each) for each in jobs]
    parts = [events]
    if queued:
        # the queued job's first window starts after the first job's end
        split = next((index for index, event in enumerate(events) if event.cycle > ends[0] and isinstance(event.label, WindowStep) and event.label.step == 0), len(events))
        parts = [events[:split], events[split:]]

    commits = []
    for each, part, (job_trace, job_report) in zip(jobs, parts, shares):
        commits.append(await check_job(test, each, before, part, job_trace, job_report))
    if queued:
        test.scoreboard.check(not commits[0], f"{job.name}: commits {commits[0]} in a job that never retunes")
    check_tone_table(test.scoreboard, before, after, commits[0] + commits[-1] if queued else commits[0], " and ".join(each.name for each in jobs))
    return jobs


async def end_status(test, job, records):
    """The job's end status from its done record, or from the side's registers for a job that has none."""
    done = records[-1].done() if records and records[-1].kind == TYPE_DONE else None
    job.done_record = done is not None
    if done is not None:
        job.status = done["status"]
        return
    _, _, last_tag, last_status = await side_run(test.apb, False)
    abort = await test.apb.read(regs.SWEEP_ABORT)
    if last_tag == job.descriptor.tag:
        job.status = last_status
    elif (abort >> 16) & 1 and (abort >> 8) & 0xFF == job.descriptor.tag:
        job.status = abort & 0xF
    else:
        job.status = None


def end_cycle(test, job):
    """Cycle by which the job has ended: its done record's response, else its abort."""
    answered = [burst.done for burst in test.watch.ring_bursts(regs.RING_REPORT)
                if burst.done is not None and (header := burst.header()) is not None and header.tag == job.descriptor.tag and header.kind == TYPE_DONE]
    if answered:
        return answered[0]
    return job.abort.fired[0] if job.abort and job.abort.fired else 0


async def check_job(test, job, before, events, trace, report):
    """Records of one job against the models, whichever way it ended. Returns the commits it must have made."""
    board = test.scoreboard
    fired = bool(job.abort and job.abort.fired)
    if fired and job.status == STATUS_OK:
        # an abort is taken until done, which follows the done record's response
        done = end_cycle(test, job)
        board.check(job.abort.fired[0] + ABORT_SLACK >= done, f"{job.name}: the abort written from cycle {job.abort.fired[0]} did not halt the job, whose done record was answered at {done}")
    test.logger.info(f"{job.name}: ended with status {job.status}, abort {'at cycle ' + str(job.abort.fired[0]) if fired else 'none'}, "
                     f"unlocks at {job.unlock.fired if job.unlock else []}, {len(trace)} trace and {len(report)} report records")
    dips = [(record.header.aux, record.dip()) for record in report if record.kind == TYPE_DIP]
    test.logger.info(f"{job.name}: DIP records (slot, step, fraction, flags, depth, prominence): "
                     f"{[(slot, dip['left_step'], round(dip['fraction'], 4), hex(dip['flags']), dip['depth'], dip['prominence']) for slot, dip in dips]}, "
                     f"hysteresis {job.config['hysteresis']}, prominence {job.config['prominence']}")
    if job.status == STATUS_OK or not fired:
        # an abort that came after the done record has nothing to halt
        return check_normal_job(test, job, before, events, trace, report)
    board.check(job.status == STATUS_ABORT, f"{job.name}: done status {job.status} after a host abort, expected {STATUS_ABORT}")
    return check_aborted_job(test, job, before, events, trace, report)


def check_normal_job(test, job, before, events, trace, report):
    descriptor = job.descriptor
    failures = len(test.scoreboard.failures)
    run = check_track_job(test, descriptor, job.config, job.name, before, job.thresholds, events, trace, report)
    if len(test.scoreboard.failures) > failures:
        log_window_dips(test, job, run)
    note_outcomes(job, run.result.records)
    if descriptor.fit:
        fits = check_fit_records(test, descriptor, run, events, trace, report, job.lo_freq, job.residual_limit, job.name)
        note_fits(job, fits)
    return list(run.result.commits)


def log_window_dips(test, job, run):
    """Every crossing of the float dip model with its prominence, on the model's and on the traced magnitudes, for a failing job."""
    config = job.config
    scale = 2.0 ** (24 - config["mag_shift"])
    for window, window_run, records in run.measured:
        values = window_values(window_run, window.walk(job.descriptor.points), job.descriptor, config["delay"])
        sources = {"model": [abs(values[n][0]) * scale for n, _ in window_run.rows], "trace": [abs(record.points()[0].value) * scale for record in records]}
        found = {}
        for source, mags in sources.items():
            if len(mags) > 2 * config["half_taps"] + 1:
                found[source] = [(round(dip.position, 3), int(dip.depth)) for dip in reference_dips(mags, config["half_taps"], config["hysteresis"], 0)]
        test.logger.info(f"{job.name}: window of slot {window.slot} from {window.start:#x}, {window.points} points: float crossings (step in the window, prominence) {found}, "
                         f"prominence threshold {config['prominence']}")


# ABORTED JOB
def model_decisions(test, job, before, events, report):
    """The tracking model run over a job's measured windows and DIP records, or None when a window is missing."""
    descriptor = job.descriptor
    model = Tracker(descriptor, test.build, job.thresholds[0], job.thresholds[1], job.config["delay"], before)
    runs = window_runs(events)
    window_model = WindowModel(descriptor, test.build, test.loop)
    windows = model.first_pass()
    used = 0
    segments = 0
    boundaries = []
    problems = []
    while windows:
        segments += sum(window_segment_count(window.points) for window in windows)
        boundaries.append(segments)
        taken = runs[used : used + len(windows)]
        used += len(windows)
        if [run.key for run in taken] != [key_of(window) for window in windows]:
            problems.append(f"windows on the DAC port {[(r.key.slot, hex(r.key.start), r.key.points) for r in taken]}, model {[(w.slot, hex(w.start), w.points) for w in windows]}")
            return None, problems
        unlocked = set()
        for run, window in zip(taken, windows):
            problems += window_model.measure(run)
            if any(point.flags & FLAG_UNLOCK for _, point in run.rows):
                unlocked.add(window.slot)
        candidates = {}
        for order, record in enumerate(dips_of_pass(report, boundaries, len(boundaries) - 1)):
            candidates.setdefault(record.header.aux, []).append(Candidate.from_dip_body(record.body, order))
        windows = model.decide(windows, candidates, unlocked)
    if used != len(runs):
        problems.append(f"{len(runs)} windows on the DAC port, the model measures {used}")
    return model.finish(), problems


def check_aborted_job(test, job, before, events, trace, report):
    """Records of a job halted by the host: a prefix of the normal records, then the end records."""
    board = test.scoreboard
    build = test.build
    descriptor = job.descriptor
    name = job.name
    slots = masked_slots(descriptor, build)
    kinds = [record.kind for record in report]
    tracks = [record for record in report if record.kind == TYPE_TRACK]
    fits = [record for record in report if record.kind == TYPE_FIT]
    job.landed = (len(tracks), len(fits))
    board.check(all(record.header.tag == descriptor.tag for record in report + trace), f"{name}: records of other tags among the job's")
    if job.done_record:
        check_job_end(board, report, descriptor.tag, STATUS_ABORT, None, name, descriptor)
        errors = [record for record in report if record.kind == TYPE_ERROR]
        board.check(bool(errors) and errors[-1].error()["causes"] & CAUSE_ABORT, f"{name}: error record lacks the abort cause")
        body = kinds[:-2] if kinds[-2:] == [TYPE_ERROR, TYPE_DONE] else kinds
    else:
        # Only an abort after the error record was handed to the ring ends a job without its
        # done record, and that record follows every TRACK and FIT record (Errors and job end)
        board.check(job.status == STATUS_ABORT, f"{name}: ended without a done record, RUN gives status {job.status}")
        body = kinds[:-1] if kinds[-1:] == [TYPE_ERROR] else kinds
        board.check(len(tracks) == len(slots) and len(fits) == (len(slots) if descriptor.fit else 0),
                    f"{name}: ended without a done record after {len(tracks)} TRACK and {len(fits)} FIT records of {len(slots)} slots")

    # ORDER
    board.check([record.header.aux for record in tracks] == slots[: len(tracks)], f"{name}: TRACK records for slots {[r.header.aux for r in tracks]}, a prefix of {slots} expected")
    board.check([record.header.aux for record in fits] == slots[: len(fits)], f"{name}: FIT records for slots {[r.header.aux for r in fits]}, a prefix of {slots} expected")
    board.check(not fits or (descriptor.fit and len(tracks) == len(slots)), f"{name}: {len(fits)} FIT records landed with {len(tracks)} of {len(slots)} TRACK records")
    if tracks or fits:
        first = body.index(TYPE_TRACK) if tracks else body.index(TYPE_FIT)
        board.check(body[first:] == [TYPE_TRACK] * len(tracks) + [TYPE_FIT] * len(fits), f"{name}: records from the first TRACK or FIT record on are {[hex(k) for k in kinds[first:]]}")
        board.check(all(kind in (TYPE_SEGMENT, TYPE_DIP) for kind in body[:first]), f"{name}: records before the TRACK records are {sorted(set(hex(k) for k in body[:first]))}")
    else:
        board.check(all(kind in (TYPE_SEGMENT, TYPE_DIP) for kind in body), f"{name}: records before the end records are {sorted(set(hex(k) for k in body))}")

    # RECORDS THAT LANDED AGAINST THE MODEL
    commits = []
    if tracks:
        result, problems = model_decisions(test, job, before, events, report)
        for problem in problems:
            board.fail(f"{name}: {problem}")
        if result is not None:
            for record, (slot, info, words) in zip(tracks, result.records):
                if (record.header.aux, record.header.info, record.body) != (slot, info, words):
                    board.fail(f"{name}: landed TRACK record {track_fields(record)}, model slot {slot} information {info:#x} body {[hex(w) for w in words]}")
            note_outcomes(job, result.records[: len(tracks)])
        for record in tracks:
            seen = track_fields(record)
            if seen["outcome"] == RETUNE:
                _, amp, _, threshold = before[seen["slot"]]
                commits.append((seen["slot"], (seen["new"], amp, seen["angle"], threshold)))
    if fits:
        runs, groups = traced_windows(events, trace)
        board.check(len(runs) == len(groups), f"{name}: {len(runs)} windows on the DAC port and {len(groups)} in the trace ring, with FIT records landed")
        last = last_windows(runs, groups)
        checked = {}
        for record in fits:
            slot = record.header.aux
            fitted = last.get(slot)
            if not board.check(fitted is not None and len(fitted.records) == fitted.window.points, f"{name}: FIT record of slot {slot} landed without its whole window in the trace ring"):
                continue
            expected = fit_window(fitted.words(), fitted.window.start, descriptor.step, job.lo_freq, job.residual_limit, fitted.kind)
            checked[slot] = (check_fit_record(board, record, expected, fitted, descriptor.step, name), expected, fitted)
        note_fits(job, checked)

    # A TRACK record lands exactly when its retune is committed (Tracking decisions)
    return commits


# ITEM CHECKS
def check_report_order(board, records, jobs, name):
    """Each job's records together in push order, its error and done records last, and none of another job among them."""
    runs = []
    for record in records:
        if runs and runs[-1][0] == record.header.tag:
            runs[-1][1].append(record.kind)
        else:
            runs.append((record.header.tag, [record.kind]))
    tags = [job.descriptor.tag for job in jobs]
    seen = [tag for tag, _ in runs]
    board.check(seen == [tag for tag in tags if tag in seen], f"{name}: jobs in the order {[hex(t) for t in seen]}, pushed {[hex(t) for t in tags]}")
    ends = {job.descriptor.tag: job.done_record for job in jobs}
    for tag, kinds in runs:
        if ends.get(tag, True):
            board.check(kinds[-2:] == [TYPE_ERROR, TYPE_DONE] and kinds.count(TYPE_ERROR) == 1 and kinds.count(TYPE_DONE) == 1,
                        f"{name}: job {tag:#x} records end with {[hex(k) for k in kinds[-4:]]}, expected one error and one done record last")
        else:
            board.check(TYPE_DONE not in kinds and TYPE_ERROR not in kinds[:-1], f"{name}: job {tag:#x}, ended without its done record, has records ending {[hex(k) for k in kinds[-4:]]}")


def check_trace_before_done(board, watch, done_at, name):
    """No trace ring write of a job is answered after its done record's write (Errors and job end)."""
    late = []
    for burst in watch.bursts:
        if burst.ident != RING_IDS[regs.RING_TRACE]:
            continue
        header = burst.header()
        if header is None or header.tag not in done_at:
            continue
        if burst.done is None or burst.done > done_at[header.tag]:
            late.append((hex(header.tag), hex(burst.address), burst.done, done_at[header.tag]))
    board.check(not late, f"{name}: trace records answered after their job's done record (tag, address, response cycle, done cycle): {late}")


# SUMMARY
def note_outcomes(job, records):
    for slot, info, _ in records:
        job.outcomes[slot] = info
        outcome = info & 3
        coverage.sample_event({0: "track_hold", RETUNE: "track_retune", LOST: "track_lost"}.get(outcome, "track_lost"))
        if info & WIDE_RAN:
            coverage.sample_event("track_wide_research")
        if info & UNLOCK_RAN:
            coverage.sample_event("track_unlock_remeasure")


def note_fits(job, checked):
    for slot, (seen, _, fitted) in checked.items():
        job.fit_status[slot] = seen.status
        job.kinds[slot] = fitted.kind


def status_names(status):
    names = [text for bit, text in STATUS_NAMES.items() if status & bit]
    return "+".join(names) if names else "ok"


def summary(jobs):
    """Counts of what an item reached, for its log."""
    counts = {}

    def add(key):
        counts[key] = counts.get(key, 0) + 1

    for job in jobs:
        add(f"end {job.status}")
        if job.landed is not None:
            add(f"halt with {job.landed[0]} TRACK and {job.landed[1]} FIT records landed")
        if job.unlock and job.unlock.fired:
            add("unlocks")
        if job.late_config:
            add("mid-job configuration")
        if job.queued:
            add("queued")
        for info in job.outcomes.values():
            add(("hold", "retune", "lost", "?")[info & 3])
            if info & WIDE_RAN:
                add("wide re-search")
            if info & UNLOCK_RAN:
                add("unlock re-measure")
        for slot, status in job.fit_status.items():
            add(f"FIT {status_names(status)}")
            add(f"kind {job.kinds[slot]}")
    return dict(sorted(counts.items()))
