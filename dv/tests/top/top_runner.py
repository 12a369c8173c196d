import os
from pathlib import Path

from common.runner import BUILD_ROOT, ROOT, run

# Another tree's rtl/ folder can stand in for this one, to run the top tests
# against a unit that has not been merged here yet.
RTL_ROOT = Path(os.environ.get("LR_RTL_ROOT", ROOT / "rtl"))
SOURCES = [RTL_ROOT / "lr_vna.f", RTL_ROOT / "lr_checkers.f"]


def run_top(test_module, small, seed=None, testcase=None, timeout=900.0):
    """Run one top-level test module on one build, or only its cocotb test named testcase."""
    name = f"{test_module}_{'small' if small else 'large'}" + (f"_{seed}" if seed is not None else "") + (f"_{testcase}" if testcase else "")
    if "LR_RTL_ROOT" in os.environ:
        name += "_" + "_".join(RTL_ROOT.resolve().parts[-2:])
    return run(
        toplevel="lr_vna_top",
        sources=SOURCES,
        test_module=test_module,
        build_dir=BUILD_ROOT / "top" / name,
        parameters={"SMALL_BUILD": small},
        plusargs=[f"+small_build={small}"] + ([f"+seed={seed}"] if seed is not None else []),
        test_dir=Path(__file__).parent,
        testcase=rf"\.{testcase}$" if testcase else None,
        timeout=timeout,
        seed=seed,
    )
