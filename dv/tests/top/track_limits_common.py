from dataclasses import dataclass, field

from env.research import check_window_segments, compare_window_raw, dip_steps, fmt_entry, pair_dips, read_active, stage_entries, window_segment_count
from env.scenario import default_config, drain_until_idle, set_sweep_amplitude, write_config
from env.sweep_check import check_job_end
from env.tracking import dips_of_pass, track_fields, track_windows, write_track_config
from env.windows import JobPlan, WindowModel, key_of, window_runs, window_values
from model.assign import Candidate
from model.descriptor import JOB_TRACK, Descriptor
from model.nco import to_signed
from model.point import FLAG_UNLOCK
from model.records import CAUSE_CANDIDATES, TYPE_DIP, TYPE_DONE, TYPE_ERROR, TYPE_SEGMENT, TYPE_TRACE, Header, Record
from model.start_window import dips_with_start
from model.track import TYPE_TRACK, Tracker
from tests.top.search_common import AMPLITUDE, STEP_HZ, hz_to_word



def limit_descriptor(build, tag, mask, points=32, trace=True, watchdog=0):
    return Descriptor(job_type=JOB_TRACK, tag=tag, slot_mask=mask, points=points, step=hz_to_word(build, STEP_HZ), settle=24, dwell=16, trace=trace, done_irq=True, watchdog=watchdog)


async def configure(test, descriptor, half_taps=3):
    await set_sweep_amplitude(test, descriptor, AMPLITUDE)
    config = default_config(test, descriptor, AMPLITUDE, divide=False, half_taps=half_taps)
    await write_config(test, config)
    return config


@dataclass
class LimitRun:
    name: str
    model: object = None
    result: object = None
    passes: list = field(default_factory=list)
    found: int = 0  # candidates of the float model over the job
    reported: int = 0
    tracks: list = field(default_factory=list)
    report: list = field(default_factory=list)


async def start_job(test, descriptor, entries, thresholds):
    """Commit the slots' entries, set the thresholds and the tone tracker's plan, and push."""
    await stage_entries(test, entries)
    await write_track_config(test, *thresholds)
    before = await read_active(test)
    amplitudes = {slot: entry[1] for slot, entry in before.items()}
    test.loop.tracker.plan = JobPlan(descriptor, test.build, amplitudes, track_windows(descriptor, test.build, before), search=False)
    first_event = len(test.loop.tracker.events)
    await test.host.push(descriptor)
    return before, first_event


async def run_job(test, descriptor, config, entries, thresholds, name, limit=200_000):
    before, first_event = await start_job(test, descriptor, entries, thresholds)
    trace, report = await drain_until_idle(test, limit)
    events = test.loop.tracker.events[first_event:]
    run = check_limit_job(test, descriptor, config, name, before, thresholds, events, trace, report)
    after = await read_active(test)
    check_entries(test.scoreboard, before, after, run.result.commits, name)
    return run


def check_entries(board, before, after, commits, name):
    expected = dict(before)
    for slot, entry in commits:
        expected[slot] = entry
    for slot in sorted(expected):
        board.check(after[slot] == expected[slot], f"{name}: active entry of slot {slot} is {fmt_entry(after[slot])}, model {fmt_entry(expected[slot])}")


def check_limit_job(test, descriptor, config, name, active, thresholds, events, trace, report, status=0, cut=False):
    """One track job's windows, candidates, TRACK records and end records against the models.

    The float dip model includes the start window, and its candidates, counted over the job,
    tell which pass lost a candidate beyond the detector's limit. With cut set the job was
    halted in its TRACK records, which then need only be a prefix of the model's.
    """
    board = test.scoreboard
    build = test.build
    run = LimitRun(name, report=report)
    model = Tracker(descriptor, build, thresholds[0], thresholds[1], config["delay"], active)
    run.model = model
    runs = window_runs(events)
    window_model = WindowModel(descriptor, build, test.loop)
    segments = [record for record in report if record.kind == TYPE_SEGMENT]
    traces = [record for record in trace if record.kind == TYPE_TRACE]

    # PASS BY PASS
    windows = model.first_pass()
    used = 0
    boundaries = []
    segment_count = 0
    points_total = 0
    cursor_segments, cursor_traces = segments, traces
    while windows:
        number = len(boundaries)
        segment_count += sum(window_segment_count(window.points) for window in windows)
        boundaries.append(segment_count)
        taken = runs[used : used + len(windows)]
        used += len(windows)
        board.check([r.key for r in taken] == [key_of(w) for w in windows], f"{name}: pass {number + 1} windows on the DAC port {[(r.key.slot, hex(r.key.start), r.key.points) for r in taken]}, model {[(w.slot, hex(w.start), w.points) for w in windows]}")
        if len(taken) != len(windows):
            break
        dips = dips_of_pass(report, boundaries, number)
        unlocked = set()
        model_positions = []
        for run_, window in zip(taken, windows):
            label = f"{name} pass {number + 1} slot {window.slot}"
            for problem in window_model.measure(run_):
                board.fail(f"{label}: {problem}")
            if any(point.flags & FLAG_UNLOCK for _, point in run_.rows):
                unlocked.add(window.slot)
            points_total += len(run_.rows)
            count = window_segment_count(window.points)
            check_window_segments(board, cursor_segments[:count], run_, label)
            cursor_segments = cursor_segments[count:]
            walk = window.walk(descriptor.points)
            if descriptor.trace:
                compare_window_raw(board, run_, walk, cursor_traces[: len(run_.rows)], label)
                cursor_traces = cursor_traces[len(run_.rows) :]
            values = window_values(run_, walk, descriptor, config["delay"])
            mags = [abs(values[n][0]) * 2.0 ** (24 - config["mag_shift"]) for n, _ in run_.rows]
            origin = (to_signed(window.start, 32) - to_signed(descriptor.start, 32)) / to_signed(descriptor.step, 32)
            found = dips_with_start(mags, config["half_taps"], config["hysteresis"], config["prominence"])
            model_positions += [origin + dip.position for dip in found]
            run.found += len(found)

        # The keep rule acts only in a search, so a track job reports every candidate
        dropped = False
        pair_dips(board, model_positions, dip_steps(dips, descriptor), 0.1, f"{name} pass {number + 1}")
        candidates = {}
        for order, record in enumerate(dips):
            candidates.setdefault(record.header.aux, []).append(Candidate.from_dip_body(record.body, order))
        run.reported += len(dips)
        run.passes.append((windows, dropped))
        windows = model.decide(windows, candidates, unlocked, dropped)
    board.check(used == len(runs), f"{name}: {len(runs)} windows on the DAC port, the model measures {used}")
    board.check(not cursor_segments, f"{name}: {len(cursor_segments)} segment records beyond the model's windows")
    if descriptor.trace:
        board.check(not cursor_traces, f"{name}: {len(cursor_traces)} trace records beyond the model's windows")
    result = model.finish()
    run.result = result

    # TRACK RECORDS
    kinds = [record.kind for record in report]
    tracks = [record for record in report if record.kind == TYPE_TRACK]
    run.tracks = tracks
    if cut:
        board.check(len(tracks) <= len(result.records), f"{name}: {len(tracks)} TRACK records, model {len(result.records)}")
    else:
        board.check(len(tracks) == len(result.records), f"{name}: {len(tracks)} TRACK records, model {len(result.records)}")
    for record, (slot, info, body) in zip(tracks, result.records):
        board.check(record.header.length == 3 and record.header.tag == descriptor.tag, f"{name}: TRACK record of slot {record.header.aux} length {record.header.length} tag {record.header.tag}")
        if (record.header.aux, record.header.info, record.body) != (slot, info, body):
            want = track_fields(Record(Header(TYPE_TRACK, 3, descriptor.tag, slot, 0, info), body))
            board.fail(f"{name}: TRACK record {track_fields(record)}, model {want}")
    if tracks:
        tail = kinds[kinds.index(TYPE_TRACK) :]
        board.check(tail == [TYPE_TRACK] * len(tracks) + [TYPE_ERROR, TYPE_DONE], f"{name}: records from the first TRACK record on are {tail}")

    # END RECORDS
    done = check_job_end(board, report, descriptor.tag, status, None if cut else points_total, name, descriptor)
    if done is not None:
        board.check(done["candidates"] == kinds.count(TYPE_DIP), f"{name}: done record counts {done['candidates']} candidates, {kinds.count(TYPE_DIP)} DIP records")
        board.check(run.reported == run.found, f"{name}: {run.reported} DIP records, float model {run.found} candidates")
        error = report[-2].error()
        lost = 0
        board.check(error["dropped"] == lost, f"{name}: error record counts {error['dropped']} dropped candidates, model {lost}")
        board.check(bool(error["causes"] & CAUSE_CANDIDATES) == (lost > 0), f"{name}: error causes {error['causes']:#x}, candidate overflow expected {lost > 0}")
    test.logger.info(f"{name}: passes {[[(w.slot, hex(w.start), w.points) for w in p] + ['dropped' if d else 'kept'] for p, d in run.passes]}, "
                     f"float candidates {run.found}, reported {run.reported}, "
                     f"TRACK {[(slot, hex(info)) for slot, info, _ in result.records]} against {[(r.header.aux, hex(r.header.info)) for r in tracks]}, "
                     f"commits {[(slot, fmt_entry(entry)) for slot, entry in result.commits]}")
    return run


def outcomes(run):
    return [(slot, info) for slot, info, _ in run.result.records]
