# =============================================================================
# sim_hook.py  Simulator and Verilator command lines for cocotb
# =============================================================================

import os
import subprocess
import sys

SIMULATORS = ("poppy", "verilator")
DEFAULT = SIMULATORS[0]


def _cocotb_config(*arguments):
    result = subprocess.run(
        [sys.executable, "-m", "cocotb_tools.config", *arguments],
        check=True,
        capture_output=True,
        text=True,
    )
    return result.stdout.strip()


def environment():
    return {
        "PYGPI_PYTHON_BIN": sys.executable,
        "GPI_USERS": _cocotb_config("--libpython")
        + ";"
        + _cocotb_config("--pygpi-entry-point"),
    }


# -----------------------------------------------------------------------------
# Poppy
# -----------------------------------------------------------------------------

# Compile and run are one command, so build() returns nothing. Every instance
# of the unit starts from a random two-state value drawn from the seed, while
# its assertions stay in (no --two-state-no-assert).
def _poppy_run(top, unit, filelist, seed):
    return [
        "poppy",
        "sim",
        "-f",
        filelist,
        "--top",
        top,
        "--timescale",
        "1ns/1ps",
        "--seed",
        str(seed),
        f"--two-state=random:{seed}",
        "--two-state-module",
        unit,
        "-vpi",
        _cocotb_config("--lib-name-path", "vpi", "icarus"),
    ]


def _poppy_check(top, filelist):
    return ["poppy", "sim", "-f", filelist, "--top", top, "--lint-only"]


# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------

def _verilator_build(top, filelist, model, coverage, jobs):
    library = _cocotb_config("--lib-dir")
    harness = os.path.join(_cocotb_config("--share"), "lib", "verilator", "verilator.cpp")
    command = [
        "verilator",
        "--cc",
        "--exe",
        "--vpi",
        "--public-flat-rw",
        "--assert",
        "--timing",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--x-initial",
        "unique",
        "--x-assign",
        "unique",
        "--timescale",
        "1ns/1ps",
        "--prefix",
        "Vtop",
        "-o",
        "Vtop",
        "-Mdir",
        model,
        "--top-module",
        top,
        "-LDFLAGS",
        f"-Wl,-rpath,{library} -L{library} -lcocotbvpi_verilator",
    ]
    if coverage:
        command += ["--coverage-line", "lint/coverage.vlt"]
    command += ["-f", filelist, harness]
    return [command, ["make", "-s", "-j", str(jobs), "-C", model, "-f", "Vtop.mk"]]


def _verilator_check(top, filelist):
    return [
        "verilator",
        "--lint-only",
        "--timing",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--top-module",
        top,
        "-f",
        filelist,
    ]


def _verilator_run(model, work, seed):
    return [
        os.path.join(model, "Vtop"),
        f"+verilator+seed+{seed}",
        "+verilator+rand+reset+2",
        f"+verilator+coverage+file+{os.path.join(work, 'coverage.dat')}",
    ]


# -----------------------------------------------------------------------------
# Entry points
# -----------------------------------------------------------------------------

# Both are run from the repository root, where file lists are relative.
def build(simulator, top, filelist, model, coverage=False, jobs=2):
    if simulator == "verilator":
        return _verilator_build(top, filelist, model, coverage, jobs)
    return []


def check(simulator, top, filelist):
    if simulator == "verilator":
        return _verilator_check(top, filelist)
    return _poppy_check(top, filelist)


def run(simulator, top, unit, filelist, model, work, seed):
    if simulator == "verilator":
        return _verilator_run(model, work, seed)
    return _poppy_run(top, unit, filelist, seed)
