#!/usr/bin/env python3
import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "faults.tsv"
COLUMNS = ["id", "proof", "prove", "search", "file", "line", "old", "new"]
DONE = re.compile(r"^SBY .*\] DONE \(([A-Z]+), rc=(\d+)\)")


def read_table(path):
    rows = []
    for text in path.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields != COLUMNS:
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def apply(row, tree):
    # The recorded line, or the old text where it stands exactly once
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_task(formal, proof, task):
    """Run one task of a proof in the copy and return its result, exit code, seconds and log."""
    log = formal / f"{proof}_{task}.log"
    start = time.monotonic()
    with open(log, "w") as output:
        subprocess.run(["sby", "-f", f"{proof}.sby", task], cwd=formal, stdout=output, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    result, code = "none", None
    for line in log.read_text().splitlines():
        match = DONE.match(line)
        if match:
            result, code = match.group(1), int(match.group(2))
    return result, code, seconds, log


def failed_assertions(log):
    found = []
    for line in log.read_text().splitlines():
        if "summary:" in line and "failed assertion" in line:
            found.append(line.split(" at ", 1)[1].strip())
    return ", ".join(found)


def main():
    parser = argparse.ArgumentParser(description="Apply each planted fault to a copy of rtl/ and run its proof and search.")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "formal_faults")
    parser.add_argument("ids", nargs="*", help="rows to run (all by default)")
    args = parser.parse_args()

    rows = read_table(TABLE)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    failures = 0
    for row in rows:
        work = args.work / row["id"]
        if work.exists():
            shutil.rmtree(work)
        work.mkdir(parents=True)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        shutil.copytree(ROOT / "formal", work / "formal", ignore=shutil.ignore_patterns("mutants", "faults"))
        if not apply(row, work):
            print(f"{row['id']}: {row['old']} not found in {row['file']}")
            failures += 1
            continue

        # The proof must not pass, and an engine error is no result
        result, code, seconds, log = run_task(work / "formal", row["proof"], row["prove"])
        caught = result in ("FAIL", "UNKNOWN") and code != 0
        print(f"{row['id']} {row['proof']} {row['prove']}: {result}, exit code {code}, {seconds:.0f} s"
              f" ({'fails as planted' if caught else 'NOT CAUGHT'})")
        failures += not caught

        # The search, with the induction invariants off, must find a real trace
        if row["search"]:
            result, code, seconds, log = run_task(work / "formal", row["proof"], row["search"])
            caught = result == "FAIL"
            print(f"{row['id']} {row['proof']} {row['search']}: {result}, exit code {code}, {seconds:.0f} s"
                  f" ({'trace found' if caught else 'NO TRACE'}) {failed_assertions(log)}")
            failures += not caught
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
