from dataclasses import dataclass, field

from model import registers as regs
from model.assign import TYPE_ASSIGN, Assigner, Candidate, clipped_points, research_window
from model.dips import reference_dips
from model.dsp import error_db_deg
from model.nco import to_signed
from model.point import FLAG_CLAMP
from model.records import TYPE_DIP, TYPE_DONE, TYPE_ERROR, TYPE_SEGMENT, TYPE_TRACE, Header, Record

from . import coverage
from .scenario import drain_until_idle
from .sweep_check import SweepModel, check_job_end, compare_raw, compare_normalized, expected_trace, normalized_values
from .windows import JobPlan, WindowModel, key_of, window_runs, window_values

TONE_FIELDS = 4


# HOST ACCESS
async def load_design_list(test, words):
    await test.apb.write(regs.MEM_SELECT, 3)
    await test.apb.write(regs.MEM_ADDR, 0)
    for word in words:
        await test.apb.write(regs.MEM_DATA, word & 0xFFFFFFFF)


async def write_assign_config(test, tolerance, min_spacing):
    await test.apb.write(regs.TOLERANCE, tolerance & 0xFFFFFFFF)
    await test.apb.write(regs.MIN_SPACING, min_spacing & 0xFFFFFFFF)


async def read_active(test):
    """Active tone table entry of every slot as (freq, amp, angle, threshold)."""
    entries = {}
    for slot in range(test.build.num_slots):
        base = regs.TONE_ACTIVE + 0x10 * slot
        values = [await test.apb.read(base + 4 * index) for index in range(TONE_FIELDS)]
        entries[slot] = (values[0], values[1] & 0xFFFF, values[2] & 0xFFFF, to_signed(values[3], 32))
    return entries


async def stage_entries(test, entries):
    """Stage and commit whole entries {slot: (freq, amp, angle, threshold)} at once."""
    mask = 0
    for slot, (freq, amp, angle, threshold) in entries.items():
        base = regs.TONE_STAGE + 0x10 * slot
        await test.apb.write(base, freq)
        await test.apb.write(base + 4, amp)
        await test.apb.write(base + 8, angle)
        await test.apb.write(base + 12, threshold & 0xFFFFFFFF)
        mask |= 1 << slot
    await test.apb.write(regs.TONE_COMMIT, mask)
    await test.host.wait_cycles(4)


def check_tone_table(board, before, after, commits, name):
    expected = dict(before)
    for slot, entry in commits:
        expected[slot] = entry
    for slot in sorted(expected):
        board.check(after[slot] == expected[slot], f"{name}: active entry of slot {slot} is {fmt_entry(after[slot])}, model {fmt_entry(expected[slot])}")


def fmt_entry(entry):
    freq, amp, angle, threshold = entry
    return f"(freq {freq:#010x}, amp {amp}, angle {angle:#06x}, threshold {threshold})"


def watchdog_cycles(descriptor, build, windows=0, window_points=64, margin=2):
    """A watchdog well past the job's expected length, so a job that never ends fails fast."""
    dwell = descriptor.dwell // build.lanes
    repeats = 1 << min(descriptor.repeats_log2 + 2, 4)
    window_step = max(descriptor.settle, 32 - repeats * dwell) + repeats * dwell + 2
    own = descriptor.points * len(descriptor.slots(build)) * descriptor.step_cycles(build)
    return margin * (own + windows * window_points * window_step) + 20_000


# REPORT RING SPLIT
def split_passes(report, boundaries):
    """DIP records per pass and segment records in order.

    boundaries[p] is the number of segment records written before the first window of pass
    p + 1. A DIP record belongs to the last pass whose first segment record precedes it.
    """
    passes = [[] for _ in range(len(boundaries) + 1)]
    seen = 0
    segments = []
    for record in report:
        if record.kind == TYPE_SEGMENT:
            seen += 1
            segments.append(record)
        elif record.kind == TYPE_DIP:
            index = sum(1 for boundary in boundaries if seen > boundary)
            passes[index].append(record)
    return passes, segments


def window_segment_count(points):
    return (points + 15) // 16


def check_window_segments(board, records, run, name):
    count = window_segment_count(len(run.rows) if run.rows else run.key.points)
    board.check(len(records) == count, f"{name}: {len(records)} segment records, expected {count}")
    for index, record in enumerate(records):
        coverage.sample_segment(record.body[0])
        board.check(record.header.aux == run.key.slot and record.header.info == index, f"{name}: segment record {index} has aux {record.header.aux} and info {record.header.info}, expected slot {run.key.slot} and index {index}")
        if index in run.words:
            board.check(record.body[0] == run.words[index], f"{name}: segment {index} word {record.body[0]:#x}, model {run.words[index]:#x}")


def compare_window_raw(board, run, walk, records, name):
    board.check(len(records) == len(run.rows), f"{name}: {len(records)} trace records, model releases {len(run.rows)} points")
    wrong = []
    for (n, expected), record in zip(run.rows, records):
        position, step = walk[n]
        if record.header.info != step or record.header.length != 2:
            wrong.append(f"point {n}: info {record.header.info} length {record.header.length}, expected step {step} length 2")
            continue
        got = record.points()[0]
        coverage.sample_point(got.flags)
        if (got.mant_i, got.mant_q, got.exponent, got.flags) != (expected.mant_i, expected.mant_q, expected.exponent, expected.flags):
            wrong.append(f"point {n} (position {position}, step {step}): expected {expected}, seen {got}")
    board.check(not wrong, f"{name}: {len(wrong)} window points differ from the model, first {wrong[:1]}")


def compare_window_normalized(board, values, run, records, name, max_db=0.05, max_deg=0.2):
    worst_db = worst_deg = 0.0
    count = 0
    for (n, _), record in zip(run.rows, records):
        expected, clamped = values[n]
        got = record.points()[0]
        board.check(bool(got.flags & FLAG_CLAMP) == clamped, f"{name}: clamp flag of window point {n}")
        if expected == 0 or got.value == 0:
            board.check(expected == got.value, f"{name}: window point {n} zero mismatch")
            continue
        larger = max(abs(got.mant_i), abs(got.mant_q))
        board.check((1 << 22) <= larger < (1 << 23), f"{name}: normalized window point {n} has mantissa {larger:#x}")
        error_db, error_deg = error_db_deg(got.value, expected)
        worst_db = max(worst_db, abs(error_db))
        worst_deg = max(worst_deg, abs(error_deg))
        count += 1
    board.check(count > 0, f"{name}: no normalized window points to compare")
    board.check(worst_db <= max_db and worst_deg <= max_deg, f"{name}: window normalization error {worst_db:.4f} dB, {worst_deg:.4f} deg over {count} points")
    return worst_db, worst_deg


def dip_steps(records, descriptor, across=False):
    """Reported dips as grid positions, in steps from the job's start.

    With across set, for a grid whose words run across 2^31, a word's distance from the
    start is counted modulo 2^32 in the step's direction.
    """
    step = to_signed(descriptor.step, 32)
    start = to_signed(descriptor.start, 32)
    result = []
    for record in records:
        dip = record.dip()
        if across:
            distance = ((dip["left_word"] - descriptor.start) * (1 if step > 0 else -1)) & 0xFFFFFFFF
            result.append(distance / abs(step) + dip["fraction"])
        else:
            result.append((to_signed(dip["left_word"], 32) + dip["fraction"] * step - start) / step)
    return result


def crosses_2_31(descriptor, build):
    """The job's grid runs across 2^31, so its words do not rise or fall monotonically when read signed."""
    last = to_signed(descriptor.start, 32) + (len(descriptor.slots(build)) * descriptor.points - 1) * to_signed(descriptor.step, 32)
    return not -(1 << 31) <= last < 1 << 31


def pair_dips(board, model_positions, reported, tolerance, name):
    used = set()
    missed = []
    for target in model_positions:
        best = None
        for index, value in enumerate(reported):
            if index not in used and (best is None or abs(value - target) < abs(reported[best] - target)):
                best = index
        if best is not None and abs(reported[best] - target) <= tolerance:
            used.add(best)
        else:
            missed.append(round(target, 3))
    extra = [round(value, 3) for index, value in enumerate(reported) if index not in used]
    board.check(not missed and not extra, f"{name}: dips off the float model by more than {tolerance} step: model {[round(t, 3) for t in model_positions]}, reported {[round(v, 3) for v in reported]}")


def assign_fields(record):
    first, second = record.body
    return {
        "aux": record.header.aux,
        "flags": record.header.info,
        "freq": first & 0xFFFFFFFF,
        "frac": (first >> 32) & 0xFFFF,
        "width": (first >> 48) & 0xFFFF,
        "word": second & 0xFFFFFFFF,
        "index": (second >> 32) & 0x7F,
        "design": (second >> 39) & 1,
        "cand_flags": (second >> 40) & 0xFF,
        "slot": (second >> 48) & 0xF,
        "upper": second >> 52,
    }


def compare_assign(board, records, expected, tag, name):
    board.check(len(records) == len(expected), f"{name}: {len(records)} ASSIGN records, model {len(expected)}")
    for index, (record, outcome) in enumerate(zip(records, expected)):
        want_body = outcome.record_body()
        seen = assign_fields(record)
        board.check(record.header.length == 3 and record.header.tag == tag, f"{name}: ASSIGN record {index} length {record.header.length} tag {record.header.tag}")
        if (record.header.aux, record.header.info, record.body) != (outcome.aux, outcome.flags, want_body):
            want = assign_fields(Record(Header(TYPE_ASSIGN, 3, tag, outcome.aux, 0, outcome.flags), want_body))
            board.fail(f"{name}: ASSIGN record {index} is {seen}, model {want}")


@dataclass
class AssignRun:
    name: str
    trace: list = field(default_factory=list)
    report: list = field(default_factory=list)
    model: object = None
    runs: list = field(default_factory=list)
    first_pass: list = field(default_factory=list)
    research: list = field(default_factory=list)
    before: dict = None
    after: dict = None


async def start_assign_search(test, descriptor, design=(), more_windows=()):
    """Read the tone table, set the tracker's plan and push the search."""
    build = test.build
    before = await read_active(test)
    amplitudes = {slot: entry[1] for slot, entry in before.items()}
    count = min(descriptor.expected, build.num_slots) if descriptor.match_design else 0
    possible = [research_window(word, descriptor, build, index) for index, word in enumerate(list(design)[:count])]
    test.loop.tracker.plan = JobPlan(descriptor, build, amplitudes, possible + list(more_windows), search=True)
    first_event = len(test.loop.tracker.events)
    await test.host.push(descriptor)
    return before, first_event


async def run_assign_search(test, descriptor, config, name, design=(), tolerance=0, min_spacing=0, references=None, main_dips=True, timeout_cycles=None):
    """Push one search with the bin assigner at work and check every record it gives."""
    build = test.build
    before, first_event = await start_assign_search(test, descriptor, design)
    count = min(descriptor.expected, build.num_slots) if descriptor.match_design else 0
    limit = timeout_cycles or (descriptor.points * len(descriptor.slots(build)) + 64 * 4 * count) * descriptor.step_cycles(build) * 8 + 60_000
    trace, report = await drain_until_idle(test, limit)
    events = test.loop.tracker.events[first_event:]
    result = check_assign_search(test, descriptor, config, name, before, events, trace, report, design, tolerance, min_spacing, references, main_dips)
    result.after = await read_active(test)
    check_tone_table(test.scoreboard, result.before, result.after, result.model.commits, name)
    return result


def check_assign_search(test, descriptor, config, name, before, events, trace, report, design=(), tolerance=0, min_spacing=0, references=None, main_dips=True):
    """Check one search's trace, windows, DIP, ASSIGN and end records against the models."""
    board = test.scoreboard
    build = test.build
    result = AssignRun(name)
    result.before = before
    result.trace, result.report = trace, report
    kinds = [record.kind for record in report]

    # JOB'S OWN SWEEP
    positions = len(descriptor.slots(build))
    across = crosses_2_31(descriptor, build)
    model = SweepModel(descriptor, build, test.loop, config)
    problems = []
    rows, words = expected_trace(model, model.attempts(events), problems)
    for problem in problems:
        board.fail(f"{name}: {problem}")
    board.check(len(rows) == descriptor.points, f"{name}: model saw {len(rows)} released steps of {descriptor.points}")
    main_segments = len(descriptor.segments())
    passes, segments = split_passes(report, [main_segments])
    result.first_pass, result.research = passes
    for index, record in enumerate(segments[:main_segments]):
        coverage.sample_segment(record.body[0])
        if record.header.info in words:
            board.check(record.body[0] == words[record.header.info], f"{name}: segment {record.header.info} word {record.body[0]:#x}, model {words[record.header.info]:#x}")
    traces = [record for record in result.trace if record.kind == TYPE_TRACE]
    main_traces = traces[: descriptor.points]
    board.check([record.header.info for record in main_traces] == list(range(descriptor.points)), f"{name}: trace steps of the job's own sweep {[r.header.info for r in main_traces][:8]}...")
    values = normalized_values(rows, descriptor, config, references or {})
    if descriptor.trace_normalized:
        compare_normalized(board, values, main_traces, name)
    else:
        compare_raw(board, rows, main_traces, name)
    if main_dips:
        model_positions = []
        for position in range(positions):
            mags = [abs(values[(step, position)][0]) * 2.0 ** (24 - config["mag_shift"]) for step in range(descriptor.points) if (step, position) in values]
            found = reference_dips(mags, config["half_taps"], config["hysteresis"], config["prominence"])
            model_positions += [position * descriptor.points + dip.position for dip in found]
        pair_dips(board, model_positions, dip_steps(result.first_pass, descriptor, across), 0.1, name)

    # ASSIGNER MODEL ON THE REPORTED CANDIDATES
    first = [Candidate.from_dip_body(record.body, order) for order, record in enumerate(result.first_pass)]
    late = [Candidate.from_dip_body(record.body, len(first) + order, True) for order, record in enumerate(result.research)]
    assigner = Assigner(descriptor, build, tolerance, min_spacing, config["delay"], design, result.before)
    expected = assigner.run(first, late)
    result.model = expected

    # RE-SEARCH WINDOWS
    runs = window_runs(events)
    result.runs = runs
    board.check([run.key for run in runs] == [key_of(window) for window in expected.windows], f"{name}: windows on the DAC port {[(hex(r.key.start), r.key.points) for r in runs]}, model {[(hex(w.start), w.points) for w in expected.windows]}")
    window_model = WindowModel(descriptor, build, test.loop)
    window_traces = traces[descriptor.points :]
    window_segments = segments[main_segments:]
    points_total = descriptor.points * positions
    research_mags = []
    for index, (run, window) in enumerate(zip(runs, expected.windows)):
        label = f"{name} window {index}"
        measured = clipped_points(window, descriptor, build)
        for problem in window_model.measure(run, measured):
            board.fail(f"{label}: {problem}")
        walk = window.walk(descriptor.points, measured)
        points_total += len(run.rows)
        count_segments = window_segment_count(measured)
        check_window_segments(board, window_segments[:count_segments], run, label)
        window_segments = window_segments[count_segments:]
        records = window_traces[: len(run.rows)]
        window_traces = window_traces[len(run.rows) :]
        window_values_ = window_values(run, walk, descriptor, config["delay"], references if descriptor.divide else None, config["clamp"])
        if descriptor.trace_normalized:
            compare_window_normalized(board, window_values_, run, records, label)
        else:
            compare_window_raw(board, run, walk, records, label)
        mags = [abs(window_values_[n][0]) * 2.0 ** (24 - config["mag_shift"]) for n, _ in run.rows]
        origin = window.first_pos * descriptor.points + window.first_step
        research_mags.append((origin, mags))
    board.check(not window_traces and not window_segments, f"{name}: {len(window_traces)} trace and {len(window_segments)} segment records left after the windows")
    if research_mags and len(runs) == len(expected.windows):
        model_positions = []
        for origin, mags in research_mags:
            if len(mags) > 2 * config["half_taps"] + 1:
                model_positions += [origin + dip.position for dip in reference_dips(mags, config["half_taps"], config["hysteresis"], config["prominence"])]
        pair_dips(board, model_positions, dip_steps(result.research, descriptor, across), 0.1, f"{name} re-search")

    # ASSIGN RECORDS, ORDER AND JOB END
    assigns = [record for record in report if record.kind == TYPE_ASSIGN]
    compare_assign(board, assigns, expected.records, descriptor.tag, name)
    if assigns:
        first_assign = kinds.index(TYPE_ASSIGN)
        last_dip = max((index for index, kind in enumerate(kinds) if kind == TYPE_DIP), default=-1)
        tail = kinds[first_assign:]
        board.check(first_assign > last_dip, f"{name}: ASSIGN record before a DIP record")
        board.check(tail == [TYPE_ASSIGN] * len(assigns) + [TYPE_ERROR, TYPE_DONE], f"{name}: records after the first ASSIGN record are {tail}")
    done = check_job_end(board, report, descriptor.tag, 0, points_total, name, descriptor)
    if done is not None:
        dips = kinds.count(TYPE_DIP)
        board.check(done["candidates"] == dips, f"{name}: done record counts {done['candidates']} candidates, {dips} DIP records")

    test.logger.info(f"{name}: {len(result.first_pass)} first-pass and {len(result.research)} re-search candidates, "
                     f"windows {[(hex(w.start), w.points, w.first_pos, w.first_step) for w in expected.windows]}, "
                     f"ASSIGN {[(hex(r.aux), hex(r.flags)) for r in expected.records]} against {[(hex(r.header.aux), hex(r.header.info)) for r in assigns]}")

    test.logger.info(f"{name}: commits {[(slot, fmt_entry(entry)) for slot, entry in expected.commits]}")
    return result
