#!/usr/bin/env python3
import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants" / "draw"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
HEADER = (
    "# Deliberate one-line faults in the RTL, used to test the tests. Each row is applied to a copy\n"
    "# of the tree under build/mutants/<id>, never to rtl/. Rows are only ever added.\n"
)

# Fixed list of faults, tried on the code part of a line
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge_to_gt", r"(?<=\s)>=(?=\s)", ">"),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("plus_to_minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus_to_plus", r"(?<=\s)-(?=\s)", "+"),
    ("bitand_to_bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor_to_bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("xor_to_or", r"(?<=\s)\^(?=\s)", "|"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("drop_not", r"~(?![\^&|])", ""),
    ("drop_logic_not", r"!(?!=)", ""),
    ("constant_plus_one", r"(?<![\w'.$])\d+(?![\w'.])", None),
]

CONTROL = re.compile(
    r"\b(if|else|case|casez|unique|priority)\b|state|valid|ready|count|ptr|busy|done|start|flush|"
    r"rst_n|full|empty|enable|last|first|pending|grant|request|stall"
)
SKIP = re.compile(
    r"^\s*(module|endmodule|import|input|output|inout|logic|wire|reg|bit|int|parameter|localparam|"
    r"typedef|function|endfunction|task|endtask|genvar|generate|endgenerate|"
    r"`|//|\)|\(|assert|assume|cover|property|endproperty)\b"
)


def code_part(text):
    return text.split("//", 1)[0]


def mutations(text):
    code = code_part(text)
    found = []
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if not match:
            continue
        new = str(int(match.group(0)) + 1) if replacement is None else replacement
        found.append((name, text[: match.start()] + new + text[match.end() :]))
    return found


def candidates(files):
    control = []
    datapath = []
    for path in files:
        relative = path.resolve().relative_to(ROOT).as_posix()
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if not text.strip() or SKIP.match(text) or not mutations(text):
                continue
            key = f"{relative}:{number}"
            (control if CONTROL.search(code_part(text)) else datapath).append(key)
    return control, datapath


def random_source(unit):
    # shuf reads its randomness from this file, so the same unit always draws alike
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"random-{unit}.bin"
    blocks = [hashlib.sha256(f"{unit}:{index}".encode()).digest() for index in range(4096)]
    path.write_bytes(b"".join(blocks))
    return path


def shuffle(keys, count, source, name):
    if count <= 0 or not keys:
        return []
    listing = WORK / name
    listing.write_text("\n".join(keys) + "\n")
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
        check=True,
        capture_output=True,
        text=True,
    )
    return result.stdout.split()


def read_rows(table):
    rows = []
    if table.exists():
        for text in table.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            fields = text.split("\t")
            if fields == COLUMNS:
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults and add them to the mutant table.")
    parser.add_argument("--unit", required=True, help="unit name, such as lr_fifo")
    parser.add_argument("--test", required=True, help="pytest node id that must catch them, from the top folder")
    parser.add_argument("--count", type=int, required=True, help="number of lines to draw")
    parser.add_argument("--table", type=Path, default=TABLE, help="mutant table to add to")
    parser.add_argument("files", nargs="+", type=Path, help="RTL files of the unit")
    args = parser.parse_args()
    table = args.table

    rows = read_rows(table)
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    control, datapath = candidates(args.files)
    control = [key for key in control if key not in taken]
    datapath = [key for key in datapath if key not in taken]

    source = random_source(args.unit)
    control_count = (args.count + 1) // 2
    picked = shuffle(control, control_count, source, f"{args.unit}-control.txt")
    picked += shuffle(datapath, args.count - len(picked), source, f"{args.unit}-datapath.txt")
    if len(picked) < args.count:
        print(f"only {len(picked)} lines could be drawn", file=sys.stderr)

    numbers = [int(row["id"].lstrip("m")) for row in rows]
    next_id = max(numbers, default=0) + 1
    new_rows = []
    for key in picked:
        file_name, number = key.rsplit(":", 1)
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        options = mutations(text)
        digest = hashlib.sha256(f"{key}:{text}".encode()).digest()
        _, new_text = options[int.from_bytes(digest[:4], "little") % len(options)]
        new_rows.append(
            {
                "id": f"m{next_id:03d}",
                "unit": args.unit,
                "file": file_name,
                "line": number,
                "old": text.strip(),
                "new": new_text.strip(),
                "test": args.test,
            }
        )
        next_id += 1

    table.parent.mkdir(parents=True, exist_ok=True)
    if not table.exists():
        table.write_text(HEADER + "\t".join(COLUMNS) + "\n")
    with table.open("a") as output:
        for row in new_rows:
            output.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    for row in new_rows:
        print(f"{row['id']} {row['file']}:{row['line']}: {row['old']}  ->  {row['new']}")


if __name__ == "__main__":
    main()
