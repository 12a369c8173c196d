#!/usr/bin/env python3
"""Pass or fail one layout from the reports of the flow."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")

SIGNOFF_LINES = {
    "slack": re.compile(r"^corner (\w+) (setup|hold) worst slack (-?\d+\.\d+)$"),
    "violators": re.compile(r"^(setup|hold) violating endpoints (\d+)$"),
    "nets": re.compile(r"^signal nets (\d+) unrouted (\d+)$"),
    "die": re.compile(r"^die (\d+\.\d+) by (\d+\.\d+) um$"),
    "cells": re.compile(r"^cells (\d+) macros (\d+)$"),
    "supply": re.compile(r"^macro supply pins (\d+) unconnected (\d+)$"),
    "grid": re.compile(r"^power grid (\w+) connected$"),
}
SUPPLY_NETS = ("VDD", "VSS")

DRC_LINES = re.compile(r"^(violation type:|srcs:|bbox = |comment:|congestion information:)")


class ReportError(Exception):
    pass


def read_report(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path}: missing report")
    return path, path.read_text(errors="replace").splitlines()


def read_signoff(folder):
    path, lines = read_report(folder, "6_signoff.rpt")
    figures = {"slack": {}, "violators": {}, "grid": set()}
    constraint_lines = None
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if constraint_lines is not None:
            if line == "end of constraint check":
                figures["constraints"] = constraint_lines
                constraint_lines = None
            elif line:
                constraint_lines.append(line)
            continue
        if line == "constraint check":
            constraint_lines = []
            continue
        for kind, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: cannot read: {line!r}")
        if kind == "slack":
            figures["slack"][(match[1], match[2])] = float(match[3])
        elif kind == "violators":
            figures["violators"][match[1]] = int(match[2])
        elif kind == "nets":
            figures["nets"], figures["unrouted"] = int(match[1]), int(match[2])
        elif kind == "die":
            figures["die"] = (float(match[1]), float(match[2]))
        elif kind == "cells":
            figures["cells"], figures["macros"] = int(match[1]), int(match[2])
        elif kind == "supply":
            figures["supply_pins"], figures["open_supply_pins"] = int(match[1]), int(match[2])
        else:
            figures["grid"].add(match[1])
    if constraint_lines is not None:
        raise ReportError(f"{path}: constraint check section not closed")
    for key in ("nets", "die", "cells", "supply_pins", "constraints"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in figures["slack"]:
                raise ReportError(f"{path}: no {check} slack of corner {corner}")
    for check in ("setup", "hold"):
        if check not in figures["violators"]:
            raise ReportError(f"{path}: no {check} violating endpoint count")
    for net in SUPPLY_NETS:
        if net not in figures["grid"]:
            raise ReportError(f"{path}: no power grid line of {net}")
    return figures


def read_drc(folder):
    path, lines = read_report(folder, "5_route_drc.rpt")
    count = 0
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if not line:
            continue
        if not DRC_LINES.match(line):
            raise ReportError(f"{path}:{number}: cannot read: {line!r}")
        if line.startswith("violation type:"):
            count += 1
    return count


def read_finish(folder):
    """Violation counts of the flow's own final report, as a cross-check."""
    path, lines = read_report(folder, "6_finish.rpt")
    counts = {}
    for check in ("setup", "hold"):
        pattern = re.compile(rf"^{check} violation count (\d+)$")
        found = [pattern.match(line.strip()) for line in lines]
        found = [match for match in found if match]
        if len(found) != 1:
            raise ReportError(f"{path}: expected one '{check} violation count' line, found {len(found)}")
        counts[check] = int(found[0][1])
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="reports folder of the flow's run")
    parser.add_argument("--json", type=Path, help="file for the figures")
    args = parser.parse_args()

    try:
        signoff = read_signoff(args.reports)
        drc = read_drc(args.reports)
        finish = read_finish(args.reports)
    except ReportError as error:
        print(f"check_layout: {error}", file=sys.stderr)
        return 2

    failures = []
    if signoff["unrouted"]:
        failures.append(f"{signoff['unrouted']} of {signoff['nets']} signal nets unrouted")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if signoff["open_supply_pins"]:
        failures.append(f"{signoff['open_supply_pins']} of {signoff['supply_pins']} macro supply pins unconnected")
    for (corner, check), slack in sorted(signoff["slack"].items()):
        if slack < 0:
            failures.append(f"{check} slack {slack:.3f} ns at corner {corner}")
    for check in ("setup", "hold"):
        if finish[check] != signoff["violators"][check]:
            failures.append(
                f"{check} violating endpoints differ: {finish[check]} in 6_finish.rpt, "
                f"{signoff['violators'][check]} in 6_signoff.rpt"
            )
    for line in signoff["constraints"]:
        failures.append(f"constraints: {line}")

    figures = {
        "cells": signoff["cells"],
        "macros": signoff["macros"],
        "die_um": list(signoff["die"]),
        "nets": signoff["nets"],
        "unrouted": signoff["unrouted"],
        "drc": drc,
        "slack_ns": {f"{corner} {check}": value for (corner, check), value in signoff["slack"].items()},
        "failures": failures,
    }
    if args.json:
        args.json.write_text(json.dumps(figures, indent=2) + "\n")

    slack = signoff["slack"]
    print(
        f"cells {signoff['cells']}, die {signoff['die'][0]:.0f} x {signoff['die'][1]:.0f} um, "
        f"unrouted {signoff['unrouted']}, DRC {drc}, "
        + ", ".join(f"{corner} setup {slack[(corner, 'setup')]:.3f} hold {slack[(corner, 'hold')]:.3f}" for corner in CORNERS)
    )
    for failure in failures:
        print(f"check_layout: FAIL: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
