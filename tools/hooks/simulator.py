import re
import subprocess

import cocotb_tools.config as cocotb_config

DEFAULT = "poppy"

# Poppy exits 1 on a failed assertion or $error, but a failed cocotb test still
# exits 0, so the runner reads results.xml as well as these lines.
ERROR_LINE = re.compile(r"^(ERROR|FATAL)\b.*")


def run_poppy(job):
    vpi = cocotb_config.lib_name_path("vpi", "icarus")
    command = [
        "poppy",
        "sim",
        "--top",
        job.toplevel,
        "--timescale",
        job.timescale,
        "-vpi",
        str(vpi),
        "--seed",
        str(job.seed),
        "--threads",
        "1",
    ]
    # A netlist starts from X, with the cell models' timing paths off
    if getattr(job, "gate_level", False):
        command += ["-nospecify"]
    else:
        command += [f"--two-state=random:{job.seed}", "--two-state-module", job.toplevel]
    if job.waves:
        command += ["-vcd", str(job.build_dir / "dump.vcd")]
    for name, value in job.parameters.items():
        command += ["-G", f"{name}={value}"]
    for name, value in job.defines.items():
        command += ["-D", f"{name}={value}"]
    command += job.extra_args + job.sources + job.plusargs

    with open(job.log, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        result = subprocess.run(
            command, cwd=job.build_dir, stdout=log, stderr=subprocess.STDOUT, env=job.env, timeout=job.timeout
        )

    # The design was built if cocotb came up inside the simulator
    errors = []
    built = False
    with open(job.log, errors="replace") as log:
        for line in log:
            if "cocotb.initialize" in line:
                built = True
            match = ERROR_LINE.match(line)
            if match and len(errors) < 5:
                errors.append(match.group(0).strip())
    return result.returncode, errors, built


SIMULATORS = {"poppy": run_poppy}
