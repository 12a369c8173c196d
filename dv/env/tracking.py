from dataclasses import dataclass, field

from model import registers as regs
from model.assign import Candidate
from model.dips import reference_dips
from model.nco import to_signed
from model.point import FLAG_UNLOCK
from model.records import TYPE_DIP, TYPE_DONE, TYPE_ERROR, TYPE_FIT, TYPE_SEGMENT, TYPE_TRACE, Header, Record
from model.track import TYPE_TRACK, Tracker

from .research import check_tone_table, check_window_segments, compare_window_normalized, compare_window_raw, dip_steps, fmt_entry, pair_dips, window_segment_count
from .windows import WindowModel, key_of, window_runs, window_values
from .sweep_check import check_job_end


async def write_track_config(test, retune_threshold, capture_range):
    await test.apb.write(regs.RETUNE_THRESHOLD, retune_threshold & 0xFFFFFFFF)
    await test.apb.write(regs.CAPTURE_RANGE, capture_range & 0xFFFFFFFF)


def track_windows(descriptor, build, active):
    """Every window a track job may measure: the first window and the wide one of each slot."""
    model = Tracker(descriptor, build, 0, 0, 0, active)
    windows = []
    for state in model.slots.values():
        windows.append(model.window(state))
        state.kind = "wide"
        windows.append(model.window(state))
    return windows


def track_fields(record):
    first, second = record.body
    info = record.header.info
    return {
        "slot": record.header.aux,
        "outcome": info & 3,
        "info": info,
        "f0": first & 0xFFFFFFFF,
        "new": first >> 32,
        "drift": to_signed(second & 0xFFFFFFFF, 32),
        "flags": (second >> 32) & 0xFF,
        "count": (second >> 40) & 0x7F,
        "bit47": (second >> 47) & 1,
        "angle": second >> 48,
    }


@dataclass
class TrackRun:
    name: str
    model: object = None
    result: object = None
    runs: list = field(default_factory=list)
    passes: list = field(default_factory=list)
    measured: list = field(default_factory=list)  # (window, run, trace records) in measurement order


def check_track_job(test, descriptor, config, name, active, thresholds, events, trace, report):
    """Check one track job's windows, records and commits against the tracking model.

    active holds the slots' entries at the job's start, thresholds is (RETUNE_THRESHOLD,
    CAPTURE_RANGE). events, trace and report hold this job's share only.
    """
    board = test.scoreboard
    build = test.build
    outcome = TrackRun(name)
    model = Tracker(descriptor, build, thresholds[0], thresholds[1], config["delay"], active)
    outcome.model = model
    runs = window_runs(events)
    outcome.runs = runs
    window_model = WindowModel(descriptor, build, test.loop)
    segments = [record for record in report if record.kind == TYPE_SEGMENT]
    traces = [record for record in trace if record.kind == TYPE_TRACE]

    # PASS BY PASS
    windows = model.first_pass()
    used_runs = 0
    segment_count = 0
    boundaries = []
    pass_windows = []
    points_total = 0
    while windows:
        pass_windows.append(windows)
        segment_count += sum(window_segment_count(window.points) for window in windows)
        boundaries.append(segment_count)
        taken = runs[used_runs : used_runs + len(windows)]
        used_runs += len(windows)
        board.check([run.key for run in taken] == [key_of(window) for window in windows], f"{name}: pass {len(pass_windows)} windows on the DAC port {[(r.key.slot, hex(r.key.start), r.key.points) for r in taken]}, model {[(w.slot, hex(w.start), w.points) for w in windows]}")
        if len(taken) != len(windows):
            break
        unlocked = set()
        for run, window in zip(taken, windows):
            for problem in window_model.measure(run):
                board.fail(f"{name}: {problem}")
            if any(point.flags & FLAG_UNLOCK for _, point in run.rows):
                unlocked.add(window.slot)
            points_total += len(run.rows)
        dips = dips_of_pass(report, boundaries, len(pass_windows) - 1)
        candidates = {}
        for order, record in enumerate(dips):
            candidate = Candidate.from_dip_body(record.body, order)
            candidates.setdefault(record.header.aux, []).append(candidate)
        outcome.passes.append((windows, taken, dips, unlocked))
        windows = model.decide(windows, candidates, unlocked)
    board.check(used_runs == len(runs), f"{name}: {len(runs)} windows on the DAC port, the model measures {used_runs}")
    result = model.finish()
    outcome.result = result

    # WINDOW RECORDS
    cursor_segments = segments
    cursor_traces = traces
    for number, (windows_, taken, dips, _) in enumerate(outcome.passes):
        for run, window in zip(taken, windows_):
            label = f"{name} pass {number + 1} slot {window.slot}"
            count = window_segment_count(window.points)
            check_window_segments(board, cursor_segments[:count], run, label)
            cursor_segments = cursor_segments[count:]
            values = window_values(run, window.walk(descriptor.points), descriptor, config["delay"])
            records = []
            if descriptor.trace:
                records = cursor_traces[: len(run.rows)]
                cursor_traces = cursor_traces[len(run.rows) :]
                if descriptor.trace_normalized:
                    # A track job never divides, so these are z1 and meet its own bound
                    compare_window_normalized(board, values, run, records, label, max_db=0.005, max_deg=0.02)
                else:
                    compare_window_raw(board, run, window.walk(descriptor.points), records, label)
            outcome.measured.append((window, run, records))
            mags = [abs(values[n][0]) * 2.0 ** (24 - config["mag_shift"]) for n, _ in run.rows]
            found = reference_dips(mags, config["half_taps"], config["hysteresis"], config["prominence"]) if len(mags) > 2 * config["half_taps"] + 1 else []
            reported = [value for value, record in zip(dip_steps(dips, descriptor), dips) if record.header.aux == window.slot]
            origin = (to_signed(window.start, 32) - to_signed(descriptor.start, 32)) / to_signed(descriptor.step, 32)
            pair_dips(board, [origin + dip.position for dip in found], reported, 0.1, label)
    board.check(not cursor_segments, f"{name}: {len(cursor_segments)} segment records beyond the model's windows")
    if descriptor.trace:
        board.check(not cursor_traces, f"{name}: {len(cursor_traces)} trace records beyond the model's windows")

    # TRACK RECORDS
    kinds = [record.kind for record in report]
    tracks = [record for record in report if record.kind == TYPE_TRACK]
    board.check(len(tracks) == len(result.records), f"{name}: {len(tracks)} TRACK records, model {len(result.records)}")
    for record, (slot, info, body) in zip(tracks, result.records):
        seen = track_fields(record)
        board.check(record.header.length == 3 and record.header.tag == descriptor.tag, f"{name}: TRACK record of slot {seen['slot']} length {record.header.length} tag {record.header.tag}")
        if (record.header.aux, record.header.info, record.body) != (slot, info, body):
            want = track_fields(Record(Header(TYPE_TRACK, 3, descriptor.tag, slot, 0, info), body))
            board.fail(f"{name}: TRACK record {seen}, model {want}")
    fits = len(result.records) if getattr(descriptor, "fit", False) else 0
    if tracks:
        first = kinds.index(TYPE_TRACK)
        tail = kinds[first:]
        board.check(tail == [TYPE_TRACK] * len(tracks) + [TYPE_FIT] * fits + [TYPE_ERROR, TYPE_DONE], f"{name}: records from the first TRACK record on are {tail}")
    board.check(kinds.count(TYPE_FIT) == fits, f"{name}: {kinds.count(TYPE_FIT)} FIT records, expected {fits}")
    done = check_job_end(board, report, descriptor.tag, 0, points_total, name, descriptor)
    if done is not None:
        board.check(done["candidates"] == kinds.count(TYPE_DIP), f"{name}: done record counts {done['candidates']} candidates, {kinds.count(TYPE_DIP)} DIP records")
    test.logger.info(f"{name}: passes {[[(w.slot, hex(w.start), w.points) for w in p[0]] for p in outcome.passes]}, "
                     f"TRACK {[(slot, hex(info)) for slot, info, _ in result.records]} against {[(r.header.aux, hex(r.header.info)) for r in tracks]}, "
                     f"commits {[(slot, fmt_entry(entry)) for slot, entry in result.commits]}")
    return outcome


def dips_of_pass(report, boundaries, number):
    """DIP records written while pass number was the latest one started."""
    seen = 0
    previous = boundaries[number - 1] if number > 0 else 0
    found = []
    for record in report:
        if record.kind == TYPE_SEGMENT:
            seen += 1
        elif record.kind == TYPE_DIP and previous < seen <= boundaries[number]:
            found.append(record)
    return found
