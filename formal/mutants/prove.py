#!/usr/bin/env python3
import argparse
import importlib.util
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]

spec = importlib.util.spec_from_file_location("mutant_run", ROOT / "scripts" / "mutants" / "run.py")
mutant_run = importlib.util.module_from_spec(spec)
spec.loader.exec_module(mutant_run)


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant equal to the unchanged RTL with eqy.")
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "formal_mutants")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    rows = {row["id"]: row for row in mutant_run.read_table(mutant_run.TABLE, mutant_run.COLUMNS)}
    failures = 0
    for name in args.ids:
        work = args.work / name
        if work.exists():
            shutil.rmtree(work)
        work.mkdir(parents=True)

        # Gold and gate trees side by side, the gate with the row applied
        for side in ("gold", "gate"):
            shutil.copytree(ROOT / "rtl", work / side / "rtl")
        if not mutant_run.apply(rows[name], work / "gate"):
            print(f"{name}: line gone", file=sys.stderr)
            failures += 1
            continue
        for source in HERE.glob("*.sv"):
            shutil.copy2(source, work / source.name)
        for source in HERE.glob(f"{name}.*"):
            shutil.copy2(source, work / source.name)

        # An eqy job where partitions suffice, else a Yosys induction script
        if (work / f"{name}.eqy").exists():
            result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", "eqy", f"{name}.eqy"], cwd=work)
            proved = result.returncode == 0 and (work / "eqy" / "PASS").exists()
        else:
            result = subprocess.run(["yosys", "-q", "-l", "run.log", f"{name}.ys"], cwd=work, stdout=subprocess.DEVNULL)
            proved = result.returncode == 0
        status = "PASS" if proved else "FAIL"
        print(f"{name}: {status}")
        failures += status != "PASS"
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
