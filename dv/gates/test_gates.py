import os
from pathlib import Path

from common.runner import BUILD_ROOT, run

# The netlist of the whole design and the build it was synthesized for come
# from make gates. The cell models are the PDK's own.
NETLIST = os.environ.get("GATES_NETLIST", "")
SMALL_BUILD = int(os.environ.get("GATES_SMALL_BUILD", "1"))
CELL_MODELS = Path(os.environ.get("PDK_ROOT", "/opt/pdk")) / "ihp-sg13g2" / "libs.ref" / "sg13g2_stdcell" / "verilog"


def run_gates(test_module, test_dir):
    assert NETLIST and Path(NETLIST).is_file(), f"no synthesized netlist at '{NETLIST}' (set GATES_NETLIST)"
    name = f"{test_module}_{'small' if SMALL_BUILD else 'large'}"
    return run(
        toplevel="lr_vna_top",
        sources=[NETLIST, CELL_MODELS / "sg13g2_stdcell.v", CELL_MODELS / "sg13g2_udp.v"],
        test_module=test_module,
        build_dir=BUILD_ROOT / "gates" / name,
        plusargs=[f"+small_build={SMALL_BUILD}"],
        test_dir=test_dir,
        timeout=7200.0,
        gate_level=True,
    )


def test_controls_known_after_reset():
    run_gates("gate_reset", Path(__file__).parent)


def test_register_reset_values():
    run_gates("gate_top", Path(__file__).parent)
