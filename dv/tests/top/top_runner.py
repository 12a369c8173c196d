from pathlib import Path

from common.runner import BUILD_ROOT, run

SOURCES = ["rtl/lr_vna.f", "rtl/lr_checkers.f"]


def run_top(test_module, small, seed=None, testcase=None, timeout=900.0):
    """Run one top-level test module on one build, or only its cocotb test named testcase."""
    name = f"{test_module}_{'small' if small else 'large'}" + (f"_{seed}" if seed is not None else "") + (f"_{testcase}" if testcase else "")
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
