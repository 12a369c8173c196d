#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
PROOFS = ROOT / "formal" / "mutants" / "proofs.tsv"
PROVE = ROOT / "formal" / "mutants" / "prove.py"
COPIED = ["rtl", "dv", "tools", "lint", "Makefile"]

# Wall-clock limit of one row; the watchdogs in the testbenches are the only timing kill
ROW_SECONDS = 1800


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


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it. It still counts when its text stands
        # exactly once in the file.
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_test(tree, test):
    """Run one pytest node in a tree and classify what its simulations reported."""
    node = test.removeprefix("dv/")
    log = tree / "build" / "pytest.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ)
    try:
        with open(log, "w") as output:
            subprocess.run(
                [sys.executable, "-m", "pytest", "-p", "no:xdist", "-q", "-x", node],
                cwd=tree / "dv",
                stdout=output,
                stderr=subprocess.STDOUT,
                env=env,
                timeout=ROW_SECONDS,
            )
    except subprocess.TimeoutExpired:
        return "timeout"

    outcomes = [path.read_text().strip() for path in (tree / "build").rglob("outcome.txt")]
    if not outcomes:
        return "no run"
    for outcome in ("build_error", "fail", "timeout"):
        if outcome in outcomes:
            return outcome
    return "pass"


def run_row(row):
    tree = WORK / row["id"]
    make_copy(tree)
    if not apply(row, tree):
        return row["id"], "line gone"
    outcome = run_test(tree, row["test"])
    return row["id"], {"fail": "killed", "pass": "survived"}.get(outcome, outcome)


def run_baseline(test):
    tree = WORK / "baseline" / test.replace("/", "_").replace(":", "_")
    make_copy(tree)
    return test, run_test(tree, test)


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of the tree and run its test.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--table", type=Path, default=TABLE, help="mutant table, with waivers.tsv beside it")
    parser.add_argument(
        "--recorded-proofs",
        action="store_true",
        help="take a survivor's recorded proof result instead of proving it again",
    )
    parser.add_argument("ids", nargs="*", help="rows to run (all by default)")
    args = parser.parse_args()

    rows = read_table(args.table, COLUMNS)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("no mutants drawn", file=sys.stderr)
        return 1
    waivers = {row["id"]: row["reason"] for row in read_table(args.table.parent / "waivers.tsv", ["id", "reason"])}

    # Every test must pass on the unchanged tree first
    tests = sorted({row["test"] for row in rows})
    with ThreadPoolExecutor(args.jobs) as pool:
        baseline = dict(pool.map(run_baseline, tests))
    broken = [test for test, outcome in baseline.items() if outcome != "pass"]
    for test in broken:
        print(f"baseline {test}: {baseline[test]}", file=sys.stderr)
    if broken:
        return 1

    with ThreadPoolExecutor(args.jobs) as pool:
        results = dict(pool.map(run_row, rows))

    # A survivor with an equivalence proof is accepted when the proof passes
    # again now, or, with --recorded-proofs, when its recorded result is a
    # pass. Some proofs take over an hour, so CI takes the record and
    # make mutant-proofs runs them again.
    proofs = {row["id"]: row for row in read_table(PROOFS, ["id", "script", "method", "result"])}
    for row in rows:
        proof_row = proofs.get(row["id"])
        if results[row["id"]] != "survived" or not proof_row:
            continue
        if args.recorded_proofs:
            if proof_row["result"] == "pass":
                results[row["id"]] = "equivalent (recorded)"
            continue
        proof = subprocess.run([sys.executable, str(PROVE), row["id"]], cwd=ROOT)
        results[row["id"]] = "equivalent" if proof.returncode == 0 else "survived"

    failures = 0
    report = ["id\tunit\tstatus\twaiver"]
    for row in rows:
        status = results[row["id"]]
        waiver = waivers.get(row["id"], "")
        ok = status in ("killed", "equivalent", "equivalent (recorded)") or (status == "survived" and waiver)
        failures += not ok
        report.append(f"{row['id']}\t{row['unit']}\t{status}\t{waiver}")
        print(f"{row['id']:6} {row['unit']:16} {status:12} {'waived: ' + waiver if waiver else ''}")
    (WORK / "report.tsv").write_text("\n".join(report) + "\n")

    killed = sum(results[row["id"]] == "killed" for row in rows)
    print(f"{killed} killed, {len(rows) - killed} not killed, {failures} not accepted")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
