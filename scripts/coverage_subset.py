#!/usr/bin/env python3
"""Choose the items of the CI coverage run from the per-item data of a full make coverage run."""

import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parents[1]
SUBSET = ROOT / "scripts" / "coverage_subset.txt"
REACHED = ROOT / "scripts" / "coverage_reached.tsv"
REGRESS_LIST = ROOT / "dv" / "regress.txt"
# Planted-fault runs simulate a faulty copy of the design, so their data counts for nothing here
PLANTED = "tests/dma/test_planted.py::"
# Left out of the figures, as in the coverage target of the Makefile
LEFT_OUT = ("rtl/checkers/", "rtl/common/macros/")
LEAST = 0.9


# RUN DATA

def read_points(path):
    points = {}
    with open(path, encoding="latin-1") as data:
        for line in data:
            if line.startswith("C '"):
                key, _, count = line[3:].rstrip("\n").rpartition("' ")
                points[key] = points.get(key, 0) + int(count)
    return points


def point_lines(key, tree):
    """Design file and source lines of one Verilator coverage point, or None outside the design."""
    fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
    name = fields.get("f", "")
    line = int(fields.get("l", "0") or 0)
    if not name.startswith(tree + "/rtl/") or line == 0:
        return None
    name = name[len(tree) + 1:]
    if name.startswith(LEFT_OUT):
        return None

    # verilator_coverage counts a point on its own line and on every line of its S ranges
    lines = {line}
    for span in fields.get("S", "").split(","):
        if span:
            first, _, last = span.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
    return name, lines


def read_bins(path):
    bins = {}
    for name, item in (yaml.safe_load(Path(path).read_text()) or {}).items():
        hits = item.get("bins:_hits") if isinstance(item, dict) else None
        if hits is not None:
            for bin_name, count in hits.items():
                bins[(name, str(bin_name))] = (count, item.get("at_least", 1))
    return bins


def model_of(log):
    with open(log, errors="replace") as text:
        for line in text:
            match = re.search(r"(?:-Mdir|model already built in) (\S+)", line)
            if match:
                return Path(match.group(1)).name, line.startswith("$")
    return None, False


class Item:
    def __init__(self, nodeid):
        self.nodeid = nodeid
        self.points = collections.Counter()
        self.bins = collections.Counter()
        self.models = set()
        self.wall = 0.0
        self.waited = 0.0
        self.outcomes = []


def read_run(folder, tree):
    items = {}
    goals = {}
    builds = {}
    for marker in sorted(folder.rglob("pytest_item.txt")):
        run = marker.parent
        nodeid = marker.read_text().strip()
        if nodeid.startswith(PLANTED):
            continue
        item = items.setdefault(nodeid, Item(nodeid))
        outcome = run / "outcome.txt"
        item.outcomes.append(outcome.read_text().strip() if outcome.exists() else "none")

        pointer = run / "coverage_data.txt"
        if pointer.exists():
            data = folder.parent / "data" / Path(pointer.read_text().strip()).name
            if data.exists():
                item.points.update(read_points(data))
        cover = run / "coverage.yml"
        if cover.exists():
            for key, (count, goal) in read_bins(cover).items():
                item.bins[key] += count
                goals[key] = goal

        # Model build time, and the time a run waited for a build
        start = marker.stat().st_mtime
        summary = run / "summary.txt"
        if summary.exists():
            wall = re.search(r"^wall ([0-9.]+)", summary.read_text(), re.M)
            item.wall += float(wall.group(1)) if wall else 0.0
        model, built = model_of(run / "sim.log") if (run / "sim.log").exists() else (None, False)
        if model:
            item.models.add(model)
            binary = folder / "models" / model / "sim"
            if binary.exists():
                ready = binary.stat().st_mtime
                item.waited += max(0.0, ready - start)
                if built:
                    builds[model] = ready - start
    return items, goals, builds


def read_durations(path):
    table = {}
    if path and path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                seconds, nodeid = line.split(None, 1)
                table[nodeid] = float(seconds)
    return table


def regress_patterns():
    patterns = []
    for line in REGRESS_LIST.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            patterns.append(re.compile(".*".join(map(re.escape, line.split("*")))))
    return patterns


def outcomes(log):
    """Items that pytest reported failed, and items that failed as expected."""
    failed, expected = set(), set()
    for line in Path(log).read_text(errors="replace").splitlines():
        match = re.match(r"(FAILED|ERROR|XFAIL) (\S+::\S+)", line)
        if match:
            (expected if match.group(1) == "XFAIL" else failed).add(match.group(2))
    return failed, expected


# FIGURES

class Universe:
    """Lines and branches as verilator_coverage writes them for lcov, over a set of points."""

    def __init__(self, items, tree):
        self.where = {}
        self.lines = collections.defaultdict(set)
        for item in items:
            for key in item.points:
                if key not in self.where:
                    self.where[key] = point_lines(key, tree)
        for key, place in self.where.items():
            if place:
                for line in place[1]:
                    self.lines[(place[0], line)].add(key)

    def figures(self, counts):
        """Lines hit, lines, branches hit, branches over the points in counts."""
        line_hit = line_found = branch_hit = branch_found = 0
        for points in self.lines.values():
            present = [key for key in points if key in counts]
            if not present:
                continue
            line_found += 1
            line_hit += any(counts[key] > 0 for key in present)
            if len(present) > 1:
                branch_found += len(present)
                branch_hit += sum(counts[key] > 0 for key in present)
        return line_hit, line_found, branch_hit, branch_found


def hit_sets(item, universe):
    lines = set()
    branches = set()
    for key, count in item.points.items():
        place = universe.where.get(key)
        if count and place:
            for line in place[1]:
                lines.add((place[0], line))
                if len(universe.lines[(place[0], line)]) > 1:
                    branches.add((key, line))
    return lines, branches


def percent(hit, found):
    return 100.0 * hit / found if found else 0.0


# CHOICE

def choose(candidates, universe, full, goals, reached, builds, margin):
    """Greedy by gain per second, then drop every item the others make redundant."""
    sets = {}
    for item in candidates:
        lines, branches = hit_sets(item, universe)
        bins = {key for key, count in item.bins.items() if key in reached}
        sets[item.nodeid] = (lines, branches, bins)
    line_hit, line_total, branch_hit, branch_total = universe.figures(full)
    line_goal = max(LEAST, line_hit / line_total - margin / 100) * line_total
    branch_goal = max(LEAST, branch_hit / branch_total - margin / 100) * branch_total

    def state(chosen):
        lines, branches = set(), set()
        hits = collections.Counter()
        for nodeid in chosen:
            lines |= sets[nodeid][0]
            branches |= sets[nodeid][1]
            for key in sets[nodeid][2]:
                hits[key] += by_id[nodeid].bins[key]
        missing = {key for key in reached if hits[key] < goals.get(key, 1)}
        return lines, branches, missing

    def cost(item, chosen_models):
        seconds = max(item.seconds, 1.0)
        return seconds + sum(builds.get(model, 0.0) for model in item.models - chosen_models)

    by_id = {item.nodeid: item for item in candidates}
    chosen, models = [], set()
    lines, branches, missing = state(chosen)
    while len(lines) < line_goal or len(branches) < branch_goal or missing:
        best, best_score = None, 0.0
        for item in candidates:
            if item.nodeid in chosen:
                continue
            new_lines = len(sets[item.nodeid][0] - lines) if len(lines) < line_goal else 0
            new_branches = len(sets[item.nodeid][1] - branches) if len(branches) < branch_goal else 0
            new_bins = len(sets[item.nodeid][2] & missing)
            # A bin counts as much as one percent of the lines
            gain = new_lines / line_total + new_branches / branch_total + new_bins * 0.01
            score = gain / cost(item, models)
            if score > best_score:
                best, best_score = item, score
        if best is None:
            raise SystemExit(f"the per-landing set reaches {len(lines)} lines and {len(branches)} branches "
                             f"({line_goal:.0f} and {branch_goal:.0f} sought), and misses the bins "
                             + ", ".join(f"{name} {bin_name}" for name, bin_name in sorted(missing)))
        chosen.append(best.nodeid)
        models |= best.models
        lines, branches, missing = state(chosen)

    # Redundant items, costliest first
    for nodeid in sorted(chosen, key=lambda name: -by_id[name].seconds):
        rest = [name for name in chosen if name != nodeid]
        lines, branches, missing = state(rest)
        if len(lines) >= line_goal and len(branches) >= branch_goal and not missing:
            chosen = rest
    return chosen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run", type=Path, help="coverage folder of a full make coverage run (with runs/ and data/)")
    parser.add_argument("--log", type=Path, required=True, help="output of that run, for the items that failed")
    parser.add_argument("--durations", type=Path, help="durations table written by that run")
    parser.add_argument("--tree", type=Path, help="tree that made the run (default: two folders above RUN)")
    parser.add_argument("--margin", type=float, default=2.0, help="points of lines and branches the subset may lose")
    parser.add_argument("--subset", type=Path, default=SUBSET)
    parser.add_argument("--reached", type=Path, default=REACHED)
    args = parser.parse_args()

    tree = (args.tree or args.run.resolve().parents[1]).resolve()
    items, goals, builds = read_run(args.run / "runs", str(tree))
    durations = read_durations(args.durations)
    failed, expected = outcomes(args.log)
    patterns = regress_patterns()
    for item in items.values():
        # Run time only, the model build is counted once per model
        item.seconds = max(durations.get(item.nodeid, item.wall) - item.waited, 0.0)

    # An item still running in an unfinished run has no outcome yet
    items = {nodeid: item for nodeid, item in items.items() if "none" not in item.outcomes}
    universe = Universe(items.values(), str(tree))
    full = collections.Counter()
    bins = collections.Counter()
    for item in items.values():
        full.update(item.points)
        bins.update(item.bins)
    reached = {key for key, count in bins.items() if count >= goals.get(key, 1)}

    # An expected failure counts only where the log says so, because its simulation fails
    failed |= {nodeid for nodeid, item in items.items() if set(item.outcomes) != {"pass"} and nodeid not in expected}
    candidates = [
        item for nodeid, item in sorted(items.items())
        if nodeid not in failed and not any(pattern.fullmatch(nodeid) for pattern in patterns)
    ]
    for key in sorted(reached):
        if not any(item.bins[key] for item in candidates):
            holders = [nodeid for nodeid, item in sorted(items.items()) if item.bins[key]]
            print(f"{key[0]} {key[1]} is reached only by {' '.join(holders)}")
    chosen = choose(candidates, universe, full, goals, reached, builds, args.margin)

    subset = collections.Counter()
    for nodeid in chosen:
        subset.update(items[nodeid].points)
    line_hit, line_found, branch_hit, branch_found = universe.figures(full)
    own = universe.figures(subset)
    seconds = sum(items[nodeid].seconds for nodeid in chosen)
    models = set().union(*(items[nodeid].models for nodeid in chosen))
    commit = subprocess.run(["git", "-C", str(tree), "rev-parse", "--short", "HEAD"],
                            capture_output=True, text=True).stdout.strip() or "unknown"

    finished = re.search(r"^[0-9]+ passed, [0-9]+ failed", args.log.read_text(errors="replace"), re.M)
    run = "a full make coverage run" if finished else "an unfinished make coverage run"
    source = (f"# Generated by scripts/coverage_subset.py from {run} of every item at commit {commit},\n"
              f"# {len(items)} items with simulations, {len(failed)} of them failed or not known to pass and left out.\n"
              f"# Do not edit.\n")
    summary = [
        f"# Every item: lines {percent(line_hit, line_found):.1f}% of {line_found}, "
        f"branches {percent(branch_hit, branch_found):.1f}% of {branch_found}, {len(reached)} bins reached.",
        f"# Subset: {len(chosen)} items, {seconds:.0f} s of Verilator runs and {len(models)} models, "
        f"lines {percent(own[0], own[1]):.1f}% of {own[1]}, branches {percent(own[2], own[3]):.1f}% of {own[3]}.",
    ]
    args.subset.write_text(source + "\n".join(summary) + "\n" + "\n".join(sorted(chosen)) + "\n")
    args.reached.write_text(source + "# Cover point and bin of every bin at its goal in that run\n"
                            + "".join(f"{name}\t{bin_name}\n" for name, bin_name in sorted(reached)))
    print("\n".join(line.removeprefix("# ") for line in summary))
    print(f"models built: {' '.join(f'{model} {builds.get(model, 0):.0f} s' for model in sorted(models))}")
    if own[0] < LEAST * own[1] or own[2] < LEAST * own[3]:
        print(f"the subset's own figures are under {100 * LEAST:.0f}%")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
