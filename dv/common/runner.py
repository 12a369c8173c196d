import fcntl
import hashlib
import importlib.util
import inspect
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

import cocotb_tools.config as cocotb_config
import find_libpython

ROOT = Path(__file__).resolve().parents[2]
# Parallel checkouts or sessions sharing one tree give each its own TEST_BUILD_ROOT
BUILD_ROOT = ROOT / os.environ.get("TEST_BUILD_ROOT", "build/test")
SIM_HOOKS = ROOT / "tools" / "hooks" / "simulator.py"
# Simulation models of the SRAM macros behind the RAM wrappers; synthesis takes
# the macros as black boxes instead, so the models stay out of rtl/lr_vna.f.
MACRO_MODELS = ROOT / "rtl" / "lr_macros.f"
# Verilator reads the lint waivers too, for warnings that only its model
# build raises (UNOPTFLAT)
WAIVERS = ROOT / "lint" / "waivers.vlt"
# The C++ build of the whole top with coverage counters took over 15 minutes
# on a loaded 8-core machine
BUILD_TIMEOUT = 3600.0
# A shared machine can run a test ten times slower than a quiet one. The
# wall-clock limit of every simulation is multiplied by TIMEOUT_SCALE there.
TIMEOUT_SCALE = float(os.environ.get("TIMEOUT_SCALE", "1"))


class SimulationFailure(AssertionError):
    outcome = "fail"


class BuildFailure(SimulationFailure):
    outcome = "build_error"


class WallClockTimeout(SimulationFailure):
    outcome = "timeout"


@dataclass
class Job:
    toplevel: str
    sources: list
    build_dir: Path
    env: dict
    seed: int
    parameters: dict = field(default_factory=dict)
    defines: dict = field(default_factory=dict)
    extra_args: list = field(default_factory=list)
    plusargs: list = field(default_factory=list)
    waves: bool = False
    timeout: float = 900.0
    timescale: str = "1ns/1ps"
    log: Path = None
    gate_level: bool = False


# SIMULATOR SELECTION

def _load_hooks():
    if not SIM_HOOKS.exists():
        return None
    spec = importlib.util.spec_from_file_location("lr_sim_hooks", SIM_HOOKS)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def simulator():
    """Name of the simulator for this run: $SIM, else the flow's default."""
    name = os.environ.get("SIM", "").strip()
    if name:
        return name
    hooks = _load_hooks()
    return getattr(hooks, "DEFAULT", "verilator") if hooks else "verilator"


# SOURCES AND NAMES

def _source_args(sources):
    args = []
    for item in sources:
        path = Path(item)
        if not path.is_absolute():
            path = ROOT / path
        if not path.exists():
            raise FileNotFoundError(f"source not found: {path}")
        if path.suffix == ".f":
            args += ["-F", str(path)]
        else:
            args.append(str(path))
    return args


def _node_name():
    node = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" ", 1)[0]
    return node or "adhoc"


def _fixed_seed(name):
    digest = hashlib.sha256(name.encode()).digest()
    return int.from_bytes(digest[:4], "little") % 0x7FFFFFFE + 1


def item_folder(nodeid, root=None):
    path, _, name = nodeid.partition("::")
    path = re.sub(r"^(dv/)?tests/", "", path).removesuffix(".py")
    name = re.sub(r"[^A-Za-z0-9_.-]+", "_", name).strip("_")
    return (BUILD_ROOT if root is None else Path(root)) / path / (name or "run")


def _default_build_dir(sim):
    return item_folder(_node_name()) / sim


# ITEM RECORDS
# pytest's own outcome of an item and the simulator it ran on, written by
# dv/conftest.py once the item is over and read by the mutant runner

ITEM_RECORD = "item.txt"


def item_record(nodeid, root=None):
    return item_folder(nodeid, root) / ITEM_RECORD


def read_item_record(path):
    """Fields of a record, or None where it is missing or incomplete."""
    path = Path(path)
    if not path.exists():
        return None
    fields = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        fields[key] = value.strip()
    if not fields.get("outcome") or not fields.get("simulator"):
        return None
    return fields


# VERILATOR

def _run_verilator(job):
    obj_dir = job.build_dir / "obj"
    harness = cocotb_config.share_dir / "lib" / "verilator" / "verilator.cpp"
    libs = cocotb_config.libs_dir
    # HDL_COVERAGE names a folder that collects one coverage file a run
    coverage = os.environ.get("HDL_COVERAGE", "")

    command = [
        "verilator",
        "--cc",
        "--exe",
        "--vpi",
        "--public-flat-rw",
        "--prefix",
        "Vtop",
        "-o",
        "sim",
        "--top-module",
        job.toplevel,
        "--timescale",
        job.timescale,
        "--assert",
        # Lint warnings are left to make lint on the shipped builds, so a unit
        # test may pick corner parameters such as a FIFO of depth 1. Checkers
        # start a flag with an initial block and set it in always_ff, which
        # Verilator reports as MULTIDRIVEN.
        "-Wno-lint",
        "-Wno-style",
        "-Wno-MULTIDRIVEN",
        "--x-initial",
        "unique",
        "--x-assign",
        "unique",
        str(WAIVERS),
        "-LDFLAGS",
        f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
    ]
    if job.waves:
        command += ["--trace-fst", "--trace-structs"]
    if coverage:
        command += ["--coverage-line", "--coverage-user"]
    command += [f"-G{name}={value}" for name, value in job.parameters.items()]
    command += [f"-D{name}={value}" for name, value in job.defines.items()]
    command += job.extra_args + [str(harness)] + job.sources

    # A coverage build of the top takes longer to compile than most tests
    # take to run, so a coverage run builds each distinct command once and
    # every test with that command runs the same model. The builds sit under
    # TEST_BUILD_ROOT, which make coverage empties before it starts.
    lock = None
    if coverage:
        key = hashlib.sha256("\0".join(command).encode()).hexdigest()[:16]
        obj_dir = BUILD_ROOT / "models" / key
        obj_dir.mkdir(parents=True, exist_ok=True)
        lock = open(obj_dir / "lock", "w")
        fcntl.flock(lock, fcntl.LOCK_EX)
    binary = obj_dir / "sim"
    command[command.index("--top-module"):command.index("--top-module")] = ["-Mdir", str(obj_dir)]

    jobs = os.environ.get("BUILD_JOBS", "2")
    with open(job.log, "w") as log:
        try:
            if binary.exists():
                log.write(f"# model already built in {obj_dir}\n")
            else:
                # Verilator's default -Os spent over 11 minutes on one file of
                # the top's model, -O1 took 16 seconds
                make = ["make", "-s", f"-j{jobs}", "-C", str(obj_dir), "-f", "Vtop.mk", "OPT_FAST=-O1"]
                for step in (command, make):
                    log.write("$ " + " ".join(step) + "\n")
                    log.flush()
                    result = subprocess.run(
                        step, stdout=log, stderr=subprocess.STDOUT, env=job.env, timeout=max(job.timeout, BUILD_TIMEOUT)
                    )
                    if result.returncode != 0:
                        raise BuildFailure(f"build failed\nlog: {job.log}\n" + _tail(job.log))
        finally:
            if lock:
                lock.close()

        run = [str(binary)]
        if job.waves:
            run.append("--trace")
        run += ["+verilator+rand+reset+2", f"+verilator+seed+{job.seed}"]
        if coverage:
            Path(coverage).mkdir(parents=True, exist_ok=True)
            name = hashlib.sha256(str(job.build_dir).encode()).hexdigest()[:16]
            data = Path(coverage).resolve() / f"{name}.dat"
            run.append(f"+verilator+coverage+file+{data}")
            # The coverage subset is chosen per pytest item
            (job.build_dir / "coverage_data.txt").write_text(f"{data}\n")
        run += job.plusargs
        log.write("$ " + " ".join(run) + "\n")
        log.flush()
        result = subprocess.run(
            run, cwd=job.build_dir, stdout=log, stderr=subprocess.STDOUT, env=job.env, timeout=job.timeout
        )
    return result.returncode, [], True


# RESULTS

def _tail(path, lines=40):
    try:
        return "".join(Path(path).read_text(errors="replace").splitlines(keepends=True)[-lines:])
    except OSError:
        return ""


def _check_results(results, returncode, errors, log):
    problems = []
    passed = []
    if not results.exists():
        problems.append("no results file was written")
    else:
        tree = ElementTree.parse(results)
        cases = tree.getroot().iter("testcase")
        count = 0
        for case in cases:
            count += 1
            name = f"{case.get('classname')}.{case.get('name')}"
            if case.find("failure") is not None or case.find("error") is not None:
                problems.append(f"{name} failed")
            elif case.find("skipped") is not None:
                problems.append(f"{name} was skipped")
            else:
                passed.append(name)
        if count == 0:
            problems.append("no cocotb test ran")
    if returncode != 0:
        problems.append(f"simulator exited with {returncode}")
    problems += errors
    if problems:
        raise SimulationFailure("; ".join(problems) + f"\nlog: {log}\n" + _tail(log))
    return passed


# ENTRY POINT

def run(
    toplevel,
    sources,
    test_module,
    build_dir=None,
    parameters=None,
    defines=None,
    extra_args=None,
    seed=None,
    waves=False,
    plusargs=None,
    test_dir=None,
    testcase=None,
    timeout=900.0,
    gate_level=False,
):
    """Build and run cocotb tests, raise SimulationFailure unless every test passed.

    sources holds file lists (.f, read with -F) and single files such as bound checkers.
    A gate-level run takes a netlist and the cell models among the sources, and
    starts every register at X.
    """
    sim = simulator()
    timeout *= TIMEOUT_SCALE
    build_dir = Path(build_dir) if build_dir else _default_build_dir(sim)
    build_dir.mkdir(parents=True, exist_ok=True)
    if seed is None:
        seed = int(os.environ["SEED"]) if os.environ.get("SEED") else _fixed_seed(_node_name())
    if test_dir is None:
        test_dir = Path(inspect.stack()[1].filename).resolve().parent
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)

    env = dict(os.environ)
    env.update(
        {
            "COCOTB_TEST_MODULES": test_module,
            "COCOTB_TOPLEVEL": toplevel,
            "TOPLEVEL_LANG": "verilog",
            "COCOTB_RESULTS_FILE": str(results),
            "COCOTB_RANDOM_SEED": str(seed),
            "PYGPI_PYTHON_BIN": sys.executable,
            "GPI_USERS": f"{find_libpython.find_libpython()};{cocotb_config.pygpi_entry_point()}",
            "PYTHONPATH": os.pathsep.join([str(test_dir), str(ROOT / "dv"), env.get("PYTHONPATH", "")]),
        }
    )
    if testcase:
        env["COCOTB_TEST_FILTER"] = testcase

    sources = list(sources)
    if MACRO_MODELS.exists():
        sources.append(MACRO_MODELS)

    job = Job(
        toplevel=toplevel,
        sources=_source_args(sources),
        build_dir=build_dir,
        env=env,
        seed=seed,
        parameters=dict(parameters or {}),
        defines=dict(defines or {}),
        extra_args=list(extra_args or []),
        plusargs=list(plusargs or []),
        waves=waves,
        timeout=timeout,
        log=build_dir / "sim.log",
        gate_level=gate_level,
    )

    outcome = build_dir / "outcome.txt"
    outcome.unlink(missing_ok=True)
    (build_dir / "pytest_item.txt").write_text(_node_name() + "\n")
    start = time.monotonic()
    try:
        try:
            if sim == "verilator":
                if gate_level:
                    raise BuildFailure("gate-level runs need the default simulator")
                returncode, errors, built = _run_verilator(job)
            else:
                hooks = _load_hooks()
                runners = getattr(hooks, "SIMULATORS", {}) if hooks else {}
                if sim not in runners:
                    raise BuildFailure(f"unknown simulator '{sim}' (known: verilator {' '.join(runners)})")
                returncode, errors, built = runners[sim](job)
        except subprocess.TimeoutExpired:
            raise WallClockTimeout(f"timed out after {timeout:.0f} s\nlog: {job.log}\n" + _tail(job.log)) from None
        if not built:
            raise BuildFailure(f"build failed\nlog: {job.log}\n" + _tail(job.log))
        passed = _check_results(results, returncode, errors, job.log)
    except SimulationFailure as failure:
        outcome.write_text(f"{failure.outcome}\n")
        raise
    elapsed = time.monotonic() - start

    outcome.write_text("pass\n")
    (build_dir / "summary.txt").write_text(
        f"simulator {sim}\nseed {seed}\nwall {elapsed:.1f} s\npassed {' '.join(passed)}\n"
    )
    return passed
