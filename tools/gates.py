#!/usr/bin/env python3
# =============================================================================
# gates.py  Poppy runs of the synthesized ow_top netlist
# =============================================================================

import argparse
import os
import pathlib
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "tools"))

import sim_hook  # noqa: E402

# Runs: name, test module, test
RUNS = [
    ("outputs_known_after_reset", "test_top_gates", "outputs_known_after_reset"),
    ("march_faults_small", "test_top_gates", "march_faults_small"),
]


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------

def file_list(netlist, cells, output):
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    macros = (ROOT / "dv" / "models" / "macros.f").read_text().split()
    path = output / "gates.f"
    path.write_text("\n".join([str(netlist.resolve()), *map(str, models), *macros]) + "\n")
    return path


def read_results(path):
    if not path.is_file():
        return "no results file"
    try:
        cases = xml.etree.ElementTree.parse(path).getroot().findall(".//testcase")
    except xml.etree.ElementTree.ParseError as error:
        return f"unparsable results file ({error})"
    if not cases:
        return "no testcase ran"
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    skipped = [case.get("name") for case in cases if case.find("skipped") is not None]
    if failed:
        return f"failed: {', '.join(failed)}"
    if skipped:
        return f"skipped: {', '.join(skipped)}"
    return None


# Without --two-state every register of the netlist begins unknown. Timing
# checks are off because the run has no delays. The March run simulates
# about 6.5 us, which took 8 to 11 minutes on three threads of a loaded machine.
def run(name, module, test, filelist, output, timeout, threads):
    work = output / name
    work.mkdir(parents=True, exist_ok=True)
    results = work / "results.xml"
    results.unlink(missing_ok=True)
    environment = os.environ.copy()
    environment.update(sim_hook.environment())
    environment.update(
        {
            "PYTHONPATH": os.pathsep.join(
                [str(ROOT / "dv" / "tests"), str(ROOT / "dv" / "models"), str(ROOT / "tools")]
            ),
            "COCOTB_TEST_MODULES": module,
            "COCOTB_TEST_FILTER": test,
            "COCOTB_TOPLEVEL": "ow_top",
            "TOPLEVEL_LANG": "verilog",
            "COCOTB_RANDOM_SEED": "1",
            "COCOTB_RESULTS_FILE": str(results),
        }
    )
    command = [
        "poppy", "sim", "-f", str(filelist), "--top", "ow_top",
        "--timescale", "1ns/1ps", "--seed", "1", "-nospecify", "--threads", str(threads),
        "-vpi", sim_hook._cocotb_config("--lib-name-path", "vpi", "icarus"),
    ]
    with open(work / "sim.log", "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=ROOT, env=environment, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return f"wall-clock time-out after {timeout} s"
    problems = [text for text in (f"exit code {code}" if code else None, read_results(results)) if text]
    return "; ".join(problems) or None


def main():
    parser = argparse.ArgumentParser(description="Run the synthesized ow_top on its gates.")
    parser.add_argument("--netlist", type=pathlib.Path, required=True)
    parser.add_argument("--cells", type=pathlib.Path, required=True, help="cell models")
    parser.add_argument("--output", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=2400, help="seconds a run may take")
    parser.add_argument("--threads", type=int, default=1, help="simulator threads")
    parser.add_argument("--only", choices=[run[0] for run in RUNS], action="append",
                        help="make this run alone (repeatable)")
    arguments = parser.parse_args()

    output = arguments.output.resolve()
    output.mkdir(parents=True, exist_ok=True)
    if not arguments.netlist.is_file():
        print(f"FAIL     no netlist {arguments.netlist}")
        return 1
    filelist = file_list(arguments.netlist, arguments.cells, output)

    failed = 0
    for name, module, test in RUNS:
        if arguments.only and name not in arguments.only:
            continue
        began = time.monotonic()
        problem = run(name, module, test, filelist, output, arguments.timeout, arguments.threads)
        took = f"{time.monotonic() - began:.0f} s"
        if problem:
            failed += 1
            print(f"FAIL     gates {name}  {problem}  {took}  (log {output / name / 'sim.log'})")
        else:
            print(f"PASS     gates {name}  {took}")
        sys.stdout.flush()
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
