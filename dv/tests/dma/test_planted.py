import os
import re
import shutil
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

from common.runner import BUILD_ROOT, ROOT, SimulationFailure, run

TABLE = Path(__file__).with_name("planted.tsv")
COLUMNS = ["id", "file", "old", "new", "tests"]
COPIED = ["rtl"]

# The planted fault trips its own unit's checker, and only those reports are
# expected. Verilator would stop at the first one without the raised limit.
EXPECTED_ERROR = re.compile(r"lr_trace_pack_checker\.sv")
ERROR_LINE = re.compile(r"^(%?Error|ERROR|FATAL)\b")


def rows():
    found = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = dict(zip(COLUMNS, text.split("\t")))
        if fields["id"] == "id":
            continue
        found.append(fields)
    return found


def planted_tree(row, tree):
    """Copy the RTL (or the tree named by LR_RTL_ROOT) to tree and apply the row's one-line change."""
    source = Path(os.environ.get("LR_RTL_ROOT", ROOT / "rtl"))
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(source, tree / "rtl", ignore=shutil.ignore_patterns("__pycache__"))
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    assert len(matches) == 1, f"{row['id']}: the line to change stands {len(matches)} times in {row['file']}"
    index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return tree


CASES = [(row, case) for row in rows() for case in row["tests"].split()]


@pytest.mark.parametrize("row,case", CASES, ids=[f"{row['id']}-{case}" for row, case in CASES])
@pytest.mark.parametrize("small", [0, 1])
def test_planted(small, row, case):
    build_dir = BUILD_ROOT / "planted" / f"{row['id']}_{case}_{'small' if small else 'large'}"
    tree = planted_tree(row, build_dir / "tree")
    try:
        run(
            toplevel="lr_vna_top",
            sources=[tree / "rtl" / "lr_vna.f", tree / "rtl" / "lr_checkers.f"],
            test_module="planted_top",
            build_dir=build_dir,
            parameters={"SMALL_BUILD": small},
            plusargs=[f"+small_build={small}", "+verilator+error+limit+100000"],
            test_dir=Path(__file__).parent,
            testcase=rf"\.{case}$",
            timeout=900.0,
        )
        return
    except SimulationFailure as failure:
        if failure.outcome != "fail":
            raise
    # Only the planted unit's checker may have reported, and the test itself must pass
    results = ElementTree.parse(build_dir / "results.xml").getroot()
    cases = list(results.iter("testcase"))
    assert cases, "no cocotb test ran"
    for item in cases:
        assert item.find("failure") is None and item.find("error") is None, f"{item.get('name')} failed, see {build_dir / 'sim.log'}"
    log = (build_dir / "sim.log").read_text(errors="replace").splitlines()
    others = [line for line in log if ERROR_LINE.match(line.strip()) and not EXPECTED_ERROR.search(line)]
    assert not others, f"errors other than the planted fault's: {others[:3]}"
