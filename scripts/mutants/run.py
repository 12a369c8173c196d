#!/usr/bin/env python3
import argparse
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
PROOFS = ROOT / "formal" / "mutants" / "proofs.tsv"
PROVE = ROOT / "formal" / "mutants" / "prove.py"
COPIED = ["rtl", "dv", "tools", "lint", "Makefile"]
SOURCES = ["rtl", "dv", "tools"]
MAX_WAIVERS = 2

SECONDS = ROOT / "dv" / "mutants" / "seconds.tsv"

# Wall-clock limit of one test run. The testbenches' cycle watchdogs end a
# failing test long before it, and reaching it is never a kill.
ROW_SECONDS = 900

# Settings that would send a copy's simulations to another tree or folder,
# or run only part of the named item. SEED stays, so that the copy runs
# with the seeds make test used.
CLEARED = ("TEST_BUILD_ROOT", "HDL_COVERAGE", "LR_RTL_ROOT", "COCOTB_TEST_FILTER", "PYTEST_ADDOPTS")

ACCEPTED = ("killed", "equivalent", "equivalent (recorded)", "waived")


def read_table(path, columns):
    rows = []
    if path.exists():
        for text in path.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            fields = text.split("\t")
            if fields == columns:
                continue
            rows.append(dict(zip(columns, fields)))
    return rows


def make_copy(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "build")
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=ignore)
        elif source.exists():
            shutil.copy2(source, target / name)


def locate(row, lines):
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    # Edits above the line move it. It still counts when its text stands
    # exactly once in the file.
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply(row, tree):
    path = tree / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


sys.path.insert(0, str(ROOT / "dv"))
from common.runner import BUILD_ROOT, item_record, read_item_record, simulator  # noqa: E402


# TEST RUNS
# A run's outcome is pytest's own outcome of the item, read from its record.
# A failed item counts as a failure only where its simulations ran and none
# of them stopped at a build error or at the simulator's wall-clock limit.

class Run:
    def __init__(self, outcome, simulations, seconds, log):
        self.outcome = outcome  # pass, fail, build_error, timeout, no run, no record or pytest's word
        self.simulations = simulations  # outcome of each simulation of the item
        self.seconds = seconds
        self.log = log


def classify(item, simulations, returncode):
    if item is None:
        return "no record"
    if item == "passed":
        return "pass" if returncode == 0 else "error"
    if item != "failed":
        return item
    for outcome in ("build_error", "timeout"):
        if outcome in simulations:
            return outcome
    return "fail" if simulations else "no run"


def run_test(tree, test, limit=ROW_SECONDS):
    """Run one pytest item in a tree and classify its outcome."""
    node = test.removeprefix("dv/")
    build = tree / "build"
    if build.exists():
        shutil.rmtree(build)
    build.mkdir(parents=True)
    log = build / "pytest.log"
    env = {name: value for name, value in os.environ.items() if name not in CLEARED}
    start = time.monotonic()
    timed_out = False
    with open(log, "w") as output:
        # A session of its own, so that a time-out also ends the simulator
        process = subprocess.Popen(
            [sys.executable, "-m", "pytest", "-p", "no:xdist", "-q", "-x", node],
            cwd=tree / "dv",
            stdout=output,
            stderr=subprocess.STDOUT,
            env=env,
            start_new_session=True,
        )
        try:
            returncode = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            timed_out = True
            os.killpg(process.pid, signal.SIGKILL)
            returncode = process.wait()
    seconds = time.monotonic() - start

    simulations = [path.read_text().strip() for path in build.rglob("outcome.txt")]
    if timed_out:
        return Run("timeout", simulations, seconds, log)
    record = read_item_record(item_record(node, build / "test"))
    item = record["outcome"] if record else None
    return Run(classify(item, simulations, returncode), simulations, seconds, log)


# BASELINE
# A mutant counts only where its item passes on the unchanged tree. CI has
# just run make test, which leaves pytest's outcome of every item it ran in
# this tree's build folder. A record is taken when it is newer than every
# source and comes from the same simulator. Otherwise the item runs again
# on an unchanged copy.

def newest_source():
    # The mutant tables feed no simulation
    newest = 0.0
    for name in SOURCES:
        for path in (ROOT / name).rglob("*"):
            if path.is_file() and "__pycache__" not in path.parts and TABLE.parent not in path.parents:
                newest = max(newest, path.stat().st_mtime)
    return newest


def recorded(test, sim, newest):
    path = item_record(test.removeprefix("dv/"), BUILD_ROOT)
    record = read_item_record(path)
    if record is None or record["simulator"] != sim or path.stat().st_mtime < newest:
        return None
    return {"passed": "pass", "failed": "fail"}.get(record["outcome"], record["outcome"])


class Baseline:
    def __init__(self, limit):
        self.sim = simulator()
        self.newest = newest_source()
        self.limit = limit
        self.lock = threading.Lock()
        self.started = {}
        self.outcomes = {}

    def rerun(self, test):
        # One run per item, which every row naming it waits for
        with self.lock:
            first = test not in self.started
            if first:
                self.started[test] = threading.Event()
        if first:
            tree = WORK / "baseline" / test.replace("/", "_").replace(":", "_")
            make_copy(tree)
            self.outcomes[test] = run_test(tree, test, self.limit).outcome
            self.started[test].set()
        self.started[test].wait()
        return self.outcomes[test]

    def outcome(self, test):
        """Outcome of the item on the unchanged tree, and where it came from."""
        taken = recorded(test, self.sim, self.newest)
        if taken is not None:
            return taken, "make test"
        return self.rerun(test), "rerun"


# ROWS

def run_row(row, baseline):
    tree = WORK / row["id"]
    make_copy(tree)
    if not apply(row, tree):
        return row["id"], (None, None)
    run = run_test(tree, row["test"], baseline.limit)
    return row["id"], (run, baseline.outcome(row["test"]))


def read_seconds(path):
    times = {}
    for row in read_table(path, ["id", "seconds"]):
        try:
            times[row["id"]] = float(row["seconds"])
        except ValueError:
            pass
    return times


def write_seconds(path, times):
    lines = [
        "# Wall-clock seconds of each row in the last full run, written by",
        "# scripts/mutants/run.py --write-seconds. It sets the run order only.",
        "id\tseconds",
    ]
    lines += [f"{ident}\t{seconds:.0f}" for ident, seconds in sorted(times.items())]
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of the tree and run its test.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--table", type=Path, default=TABLE, help="mutant table, with waivers.tsv and gone.tsv beside it")
    parser.add_argument(
        "--recorded-proofs",
        action="store_true",
        help="take a survivor's recorded proof result instead of proving it again",
    )
    parser.add_argument("--row-seconds", type=float, default=ROW_SECONDS, help="wall-clock limit of one test run")
    parser.add_argument("--write-seconds", action="store_true", help=f"record the row times in {SECONDS.name}")
    parser.add_argument("ids", nargs="*", help="rows to run (all by default)")
    args = parser.parse_args()
    start = time.monotonic()

    if not args.table.exists():
        print(f"mutant table missing: {args.table}", file=sys.stderr)
        return 1
    rows = read_table(args.table, COLUMNS)
    if not rows:
        print(f"mutant table has no rows: {args.table}", file=sys.stderr)
        return 1
    unknown = sorted(set(args.ids) - {row["id"] for row in rows})
    if unknown:
        print(f"rows not in the table: {' '.join(unknown)}", file=sys.stderr)
        return 1
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waivers = {row["id"]: row["reason"] for row in read_table(args.table.parent / "waivers.tsv", ["id", "reason"])}
    gone = {row["id"]: row["reason"] for row in read_table(args.table.parent / "gone.tsv", ["id", "reason"])}
    proofs = {row["id"]: row for row in read_table(PROOFS, ["id", "script", "method", "result"])}
    failures = 0
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed", file=sys.stderr)
        failures += 1

    # Longest first, so that the last rows to start are short. Rows without
    # a recorded time go first.
    WORK.mkdir(parents=True, exist_ok=True)
    times = read_seconds(SECONDS)
    times.update(read_seconds(WORK / "seconds.tsv"))
    live = sorted(rows, key=lambda row: -times.get(row["id"], float("inf")))
    baseline = Baseline(args.row_seconds)
    with ThreadPoolExecutor(args.jobs) as pool:
        runs = dict(pool.map(lambda row: run_row(row, baseline), live))
    times.update({ident: run.seconds for ident, (run, _) in runs.items() if run})
    write_seconds(WORK / "seconds.tsv", times)
    if args.write_seconds:
        write_seconds(SECONDS, times)

    results = {}
    for row in rows:
        ident = row["id"]
        run, unchanged = runs[ident]
        if run is None:
            results[ident] = ("line gone", f"{row['old']} not found in {row['file']}", None)
            continue
        before, source = unchanged
        if before != "pass":
            results[ident] = (
                f"baseline {before}",
                f"{row['test']} does not pass on the unchanged tree ({source}), so the row proves nothing",
                run.seconds,
            )
            continue
        status = {"fail": "killed", "pass": "survived", "build_error": "build error"}.get(run.outcome, run.outcome)
        log = run.log.relative_to(ROOT)
        detail = f"baseline from {source}"
        if status == "killed" and all(outcome == "pass" for outcome in run.simulations):
            detail += ", failed in Python after its simulations passed"
        elif status not in ("killed", "survived"):
            reason = {
                "timeout": "wall-clock limit reached",
                "build error": "a simulation did not build",
                "no run": "failed before any simulation ran",
                "no record": "pytest left no outcome of the item",
            }.get(status, f"pytest gave {status}")
            detail = f"{reason}, which is no kill, see {log}"
        results[ident] = (status, detail, run.seconds)

    # A row listed as gone must neither apply nor build
    for ident, reason in gone.items():
        if ident not in results:
            continue
        status, detail, seconds = results[ident]
        if status in ("line gone", "build error"):
            results[ident] = ("gone", f"{status}: {reason}", seconds)
        elif not status.startswith("baseline"):
            results[ident] = ("listed as gone", f"but {status}", seconds)

    # A survivor with an equivalence proof is accepted when the proof passes
    # again now, or, with --recorded-proofs, when its recorded result is a
    # pass. Some proofs take over an hour, so CI takes the record and
    # make mutant-proofs runs them again.
    for row in rows:
        ident = row["id"]
        status, detail, seconds = results[ident]
        if status != "survived":
            continue
        proof_row = proofs.get(ident)
        if proof_row and args.recorded_proofs and proof_row["result"] == "pass":
            results[ident] = ("equivalent (recorded)", f"{proof_row['method']} ({proof_row['script']})", seconds)
        elif proof_row and not args.recorded_proofs:
            proof = subprocess.run([sys.executable, str(PROVE), ident], cwd=ROOT)
            if proof.returncode == 0:
                results[ident] = ("equivalent", f"{proof_row['method']} ({proof_row['script']})", seconds)
        if results[ident][0] == "survived" and ident in waivers:
            results[ident] = ("waived", waivers[ident], seconds)

    # REPORT
    report = ["id\tunit\tstatus\tseconds\tdetail"]
    counts = {}
    for row in rows:
        ident = row["id"]
        status, detail, seconds = results[ident]
        ok = status in ACCEPTED or status == "gone"
        failures += not ok
        counts[status] = counts.get(status, 0) + 1
        shown = "" if seconds is None else f"{seconds:.0f}"
        report.append(f"{ident}\t{row['unit']}\t{status}\t{shown}\t{detail}")
        mark = "" if ok else "NOT ACCEPTED "
        print(f"{ident:6} {row['unit']:11} {status:22} {shown:>5} s  {mark}{detail}")
        if status == "killed" and (ident in waivers or ident in proofs):
            print(f"{ident:6} is killed now, so its waiver or proof can go")
    (WORK / "report.tsv").write_text("\n".join(report) + "\n")

    total = time.monotonic() - start
    summary = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"mutants: {len(rows)} rows, {summary}; {failures} not accepted; {total:.0f} s with {args.jobs} jobs")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
