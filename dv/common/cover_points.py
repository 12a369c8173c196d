import argparse
import sys
from pathlib import Path

import yaml
from cocotb_coverage.coverage import merge_coverage

# Cover point groups of the test plan, each must be present in the merged data
GROUPS = ["top.job", "top.apb", "top.axi", "top.segment", "top.point.flag", "top.event", "top.fit"]
# Planted-fault runs simulate a faulty copy of the design, so their bins do not count
PLANTED = "tests/dma/test_planted.py::"


def planted(path):
    item = path.parent / "pytest_item.txt"
    return item.exists() and item.read_text().startswith(PLANTED)


def read_waivers(path):
    waivers = {}
    if path:
        for line in Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, bin_name, reason = line.split("\t")
                waivers[(name, bin_name)] = reason
    return waivers


def read_reached(path):
    reached = []
    if path:
        for line in Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, bin_name = line.split("\t")
                reached.append((name, bin_name))
    return reached


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage.yml files of a run and check every bin against its goal")
    parser.add_argument("folder", type=Path, help="build folder of the run")
    parser.add_argument("merged", type=Path, help="merged coverage file to write")
    parser.add_argument("--waivers", type=Path, help="tab-separated cover point, bin and reason of each bin known to be missed")
    parser.add_argument("--reached", type=Path, help="tab-separated cover point and bin of each bin that must be at its goal")
    args = parser.parse_args()

    files = sorted(str(path) for path in args.folder.rglob("coverage.yml") if not planted(path))
    if not files:
        print(f"cover points: no coverage.yml under {args.folder}")
        return 1
    merge_coverage(lambda message: None, str(args.merged), *files)
    database = yaml.safe_load(args.merged.read_text())
    waivers = read_waivers(args.waivers)
    reached = read_reached(args.reached)

    # Bins under their goal
    failures = []
    under_goal = set()
    waived = []
    bins = 0
    at_goal = 0
    for name, item in sorted(database.items()):
        hits = item.get("bins:_hits")
        if hits is None:
            continue
        goal = item.get("at_least", 1)
        for bin_name, count in hits.items():
            bins += 1
            key = (name, str(bin_name))
            at_goal += count >= goal
            if count < goal:
                under_goal.add(key)
            if count >= goal and key in waivers:
                failures.append(f"{name} {bin_name}: hit {count} times but listed as missed")
            elif count < goal and key in waivers:
                waived.append(f"{name} {bin_name}: {count} of {goal} ({waivers[key]})")
            elif count < goal:
                failures.append(f"{name} {bin_name}: {count} of {goal}")

    # Groups with no data and stale waivers
    for group in GROUPS:
        if not any(name == group or name.startswith(group + ".") for name in database):
            failures.append(f"{group}: no data")
    for name, bin_name in waivers:
        if name not in database or bin_name not in map(str, database[name].get("bins:_hits", {})):
            failures.append(f"{name} {bin_name}: listed as missed but not in the data")

    # Bins that the full run reached, whatever the waivers say
    for name, bin_name in reached:
        hits = {str(key): count for key, count in database.get(name, {}).get("bins:_hits", {}).items()}
        if bin_name not in hits:
            failures.append(f"{name} {bin_name}: reached in the full run but not in the data")
        elif (name, bin_name) in under_goal and (name, bin_name) in waivers:
            failures.append(f"{name} {bin_name}: reached in the full run but listed as missed")

    print(f"cover points: {at_goal} of {bins} bins at their goal, "
          f"{len(waived)} listed as missed, {len(reached)} listed as reached, {len(failures)} failing, "
          f"from {len(files)} runs")
    for line in waived:
        print(f"  missed (listed): {line}")
    for line in failures:
        print(f"  FAIL {line}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
