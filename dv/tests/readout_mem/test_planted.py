import re
import shutil
from pathlib import Path

import pytest

from common.runner import ROOT, SimulationFailure, run, simulator

TABLE = Path(__file__).with_name("planted.tsv")
COLUMNS = ["id", "file", "old", "new"]
# Verilator puts the time before its report
CHECKER_ERROR = re.compile(r"(%Error|^ERROR)\b.*lr_readout_mem_checker\.sv")
MODEL_ERROR = "wrong rows read"


def rows():
    found = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = dict(zip(COLUMNS, text.split("\t")))
        if fields["id"] != "id":
            found.append(fields)
    return found


def planted_tree(row, tree):
    """Copy rtl/ to tree and apply the row's one-line change."""
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(ROOT / "rtl", tree / "rtl", ignore=shutil.ignore_patterns("__pycache__"))
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    assert len(matches) == 1, f"{row['id']}: the line to change stands {len(matches)} times in {row['file']}"
    index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return tree / "rtl"


@pytest.mark.parametrize("row", rows(), ids=[row["id"] for row in rows()])
@pytest.mark.parametrize("num_slots", [16, 8])
def test_planted(num_slots, row):
    """The unit test's model and the memory's checker must both catch the planted fault."""
    build_dir = ROOT / "build" / "readout_mem" / "planted" / f"{row['id']}_slots{num_slots}_{simulator()}"
    rtl = planted_tree(row, build_dir / "tree")
    sources = [
        rtl / "pkg" / "lr_pkg.sv",
        rtl / "common" / "lr_ram_sp.sv",
        rtl / "readout" / "lr_readout_mem.sv",
        rtl / "checkers" / "lr_readout_mem_checker.sv",
    ]
    with pytest.raises(SimulationFailure) as caught:
        run(
            toplevel="lr_readout_mem",
            sources=[str(path) for path in sources],
            test_module="test_readout_mem",
            test_dir=Path(__file__).parent,
            build_dir=build_dir,
            parameters={"NUM_SLOTS": num_slots},
            plusargs=["+verilator+error+limit+100000"],
        )
    assert caught.value.outcome == "fail", f"{row['id']} ended as {caught.value.outcome}, not as a failed test"
    log = (build_dir / "sim.log").read_text(errors="replace")
    assert MODEL_ERROR in log, f"{row['id']}: the model did not see a wrong row"
    assert any(CHECKER_ERROR.search(line.strip()) for line in log.splitlines()), (
        f"{row['id']}: the memory's checker did not report the fault"
    )
