#!/usr/bin/env python3
"""Print the unit layouts under build/pnr as a reStructuredText table."""

import json
import sys
from pathlib import Path

HEADER = (
    "Unit",
    "Build",
    "Slots",
    "Cells",
    "Die (um)",
    "Unrouted / DRC",
    "Setup slow",
    "Hold slow",
    "Setup fast",
    "Hold fast",
    "Equivalence",
    "Wall time",
)


def read_int(path):
    try:
        return int(path.read_text().split()[0])
    except (OSError, ValueError, IndexError):
        return None


def row(folder):
    words = (folder / "run.txt").read_text().split()
    info = dict(zip(words[::2], words[1::2]))
    start, end = read_int(folder / "start"), read_int(folder / "end")
    routed = read_int(folder / "routed")
    layout = folder / "layout.json"
    if layout.is_file():
        figures = json.loads(layout.read_text())
        slack = figures["slack_ns"]
        cells = f"{figures['cells']:,}"
        if figures["macros"]:
            cells += f" ({figures['macros']} SRAM)"
        die = "{:.0f} x {:.0f}".format(*figures["die_um"])
        routing = f"{figures['unrouted']} / {figures['drc']}"
        slacks = [f"{slack[key]:+.3f}" for key in ("slow setup", "slow hold", "fast setup", "fast hold")]
    else:
        cells, die, routing = "", "", "no layout"
        slacks = [""] * 4
    proof = folder / "eq" / "exit"
    proof = f"exit {proof.read_text().strip()}" if proof.is_file() else "not run"
    last = end or routed
    wall = f"{(last - start) / 60:.0f} min" if start and last else "unfinished"
    return (info["unit"], info["build"], info["slots"], cells, die, routing, *slacks, proof, wall)


def print_markdown(rows):
    # The README's table: no slot and wall time columns, proofs as yes or no
    print("| Unit | Build | Cells | Die (um) | Unrouted / DRC | Setup slow | Hold slow | Setup fast | Hold fast | Equal to RTL |")
    print("| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |")
    for unit, build, _slots, cells, die, routing, *rest in rows:
        *slacks, proof, _wall = rest
        equal = "yes" if proof == "exit 0" else f"no ({proof})"
        cells = cells.replace(" SRAM)", " SRAMs)").replace("(1 SRAMs)", "(1 SRAM)").replace(" (", " and ").rstrip(")")
        print(f"| {unit} | {build} | {cells} | {die} | {routing} | {' | '.join(slacks)} | {equal} |")


def main():
    arguments = [argument for argument in sys.argv[1:] if argument != "--markdown"]
    root = Path(arguments[0] if arguments else "build/pnr")
    rows = [row(run.parent) for run in sorted(root.glob("*/*/run.txt"), key=lambda path: path.stat().st_mtime)]
    if not rows:
        print(f"no layouts under {root}")
        return 0
    if "--markdown" in sys.argv[1:]:
        print_markdown(rows)
        return 0
    table = [HEADER, *rows]
    widths = [max(len(str(line[column])) for line in table) for column in range(len(HEADER))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(str(cell).ljust(width) for cell, width in zip(HEADER, widths)).rstrip())
    print(rule)
    for line in rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(line, widths)).rstrip())
    print(rule)
    return 0


if __name__ == "__main__":
    sys.exit(main())
