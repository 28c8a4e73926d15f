#!/usr/bin/env python3
# =============================================================================
# run.py : regression runner for the cocotb test lists
# =============================================================================

import argparse
import concurrent.futures
import fnmatch
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "tools"))

import sim_hook  # noqa: E402

LISTS = ROOT / "dv" / "lists"
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"
OUTPUT = ROOT / "build" / "tests"
BUILD_TIMEOUT = 1800


class Test:
    def __init__(self, name, top, filelist, module, seed, pattern, origin):
        self.name = name
        self.top = top
        self.filelist = filelist
        self.module = module
        self.seed = seed
        self.pattern = pattern
        self.origin = origin
        self.work = None
        self.model = None


# -----------------------------------------------------------------------------
# Lists
# -----------------------------------------------------------------------------

def strip_comment(line):
    return line.split("#", 1)[0].strip()


def read_lists(folder=LISTS):
    tests = []
    errors = []
    for path in sorted(folder.glob("*.tests")):
        for number, line in enumerate(path.read_text().splitlines(), 1):
            text = strip_comment(line)
            if not text:
                continue
            origin = f"{path.relative_to(ROOT)}:{number}"
            fields = text.split()
            if len(fields) not in (5, 6) or not fields[4].isdigit():
                errors.append(f"{origin}: cannot parse '{text}'")
                continue
            name, top, filelist, module, seed = fields[:5]
            pattern = fields[5] if len(fields) == 6 else None
            tests.append(Test(name, top, filelist, module, int(seed), pattern, origin))

    seen = {}
    valid = []
    for test in tests:
        problem = None
        if test.name in seen:
            problem = f"test {test.name} is also in {seen[test.name]}"
        elif not (ROOT / test.filelist).is_file():
            problem = f"no file list {test.filelist}"
        elif not (ROOT / "dv" / "tests" / f"{test.module}.py").is_file():
            problem = f"no module dv/tests/{test.module}.py"
        seen.setdefault(test.name, test.origin)
        if problem:
            errors.append(f"{test.origin}: {problem}")
        else:
            valid.append(test)
    return valid, errors


def list_files(filelist, seen=None):
    seen = seen if seen is not None else set()
    files = []
    path = ROOT / filelist
    if filelist in seen or not path.is_file():
        return files
    seen.add(filelist)
    for line in path.read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if len(words) == 2 and words[0] in ("-f", "-F"):
            files += list_files(words[1], seen)
        elif len(words) == 1 and not words[0].startswith(("+", "-")):
            files.append(words[0])
    return files


# A wrapper named <unit>_tb starts its unit from a random state. The wrapper
# itself stays four-state, so inputs read as unknown until the testbench drives
# them.
def device_under_test(test):
    if test.top.endswith("_tb"):
        unit = test.top[: -len("_tb")]
        declaration = re.compile(rf"^\s*module\s+{unit}\b", re.MULTILINE)
        for source in list_files(test.filelist):
            path = ROOT / source
            if path.is_file() and declaration.search(path.read_text(errors="replace")):
                return unit
    return test.top


def read_known_issues():
    """Rows of kind 'test' in the known-issues table: kind, item, reason."""
    known = {}
    errors = []
    if not KNOWN_ISSUES.exists():
        errors.append(f"{KNOWN_ISSUES.relative_to(ROOT)} is missing")
        return known, errors
    for number, line in enumerate(KNOWN_ISSUES.read_text().splitlines(), 1):
        fields = re.split(r"\s{2,}", line.strip(), maxsplit=2)
        if fields[0] != "test":
            continue
        if len(fields) < 3:
            errors.append(f"{KNOWN_ISSUES.relative_to(ROOT)}:{number}: no reason for {fields[-1]}")
            continue
        known[fields[1]] = fields[2]
    return known, errors
    for number, line in enumerate(KNOWN_ISSUES.read_text().splitlines(), 1):
        text = strip_comment(line)
        if not text:
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            errors.append(f"{KNOWN_ISSUES.relative_to(ROOT)}:{number}: no reason for {fields[0]}")
            continue
        known[fields[0]] = fields[1]
    return known, errors


# -----------------------------------------------------------------------------
# Process control
# -----------------------------------------------------------------------------

# Each command gets its own process group, so a time-out also ends the
# simulator's children.
def execute(command, log, environment, timeout):
    with open(log, "a") as stream:
        stream.write("$ " + " ".join(command) + "\n")
        stream.flush()
        try:
            process = subprocess.Popen(
                command,
                cwd=ROOT,
                env=environment,
                stdout=stream,
                stderr=subprocess.STDOUT,
                start_new_session=True,
            )
        except OSError as error:
            stream.write(f"{error}\n")
            return f"cannot start {command[0]}: {error.strerror}"
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return f"wall-clock time-out after {timeout} s"
    program = os.path.basename(command[0])
    if code < 0:
        return f"{program} ended by signal {-code}"
    if code != 0:
        return f"{program} exit code {code}"
    return None


# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------

def read_results(path):
    if not path.is_file():
        return None, "no results file"
    try:
        tree = xml.etree.ElementTree.parse(path)
    except xml.etree.ElementTree.ParseError as error:
        return None, f"unparsable results file ({error})"
    cases = tree.getroot().findall(".//testcase")
    if not cases:
        return None, "no testcase ran"
    failed = []
    skipped = []
    for case in cases:
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case.get("name"))
        elif case.find("skipped") is not None:
            skipped.append(case.get("name"))
    passed = len(cases) - len(failed) - len(skipped)
    if failed:
        return passed, f"{len(failed)} of {len(cases)} testcases failed: {', '.join(failed)}"
    if skipped:
        return passed, f"{len(skipped)} of {len(cases)} testcases skipped: {', '.join(skipped)}"
    return passed, None


def first_error(log):
    for line in log.read_text(errors="replace").splitlines():
        if re.match(r"\s*(ERROR|FATAL|%Error|%Fatal)\b", line):
            return line.strip()[:160]
    return None


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------

def build_model(simulator, test, output, coverage, jobs):
    key = test.top + "-" + re.sub(r"[^A-Za-z0-9]+", "_", test.filelist)
    model = output / f"_{simulator}" / key
    commands = sim_hook.build(simulator, test.top, test.filelist, str(model), coverage, jobs)
    if not commands:
        return str(model), None
    if model.exists():
        shutil.rmtree(model)
    model.mkdir(parents=True)
    log = model / "build.log"
    for command in commands:
        problem = execute(command, log, os.environ.copy(), BUILD_TIMEOUT)
        if problem:
            return str(model), f"build failed, {problem} (log {os.path.relpath(log, ROOT)})"
    return str(model), None


def run_test(simulator, test, hook_environment, timeout):
    if test.work.exists():
        shutil.rmtree(test.work)
    test.work.mkdir(parents=True)
    results = test.work / "results.xml"
    log = test.work / "sim.log"

    environment = os.environ.copy()
    environment.update(hook_environment)
    search = [str(ROOT / "dv" / "tests"), str(ROOT / "dv" / "models")]
    if environment.get("PYTHONPATH"):
        search.append(environment["PYTHONPATH"])
    environment.update(
        {
            "PYTHONPATH": os.pathsep.join(search),
            "COCOTB_TEST_MODULES": test.module,
            "COCOTB_TOPLEVEL": test.top,
            "TOPLEVEL_LANG": "verilog",
            "COCOTB_RANDOM_SEED": str(test.seed),
            "COCOTB_RESULTS_FILE": str(results),
        }
    )
    environment.pop("COCOTB_TEST_FILTER", None)
    if test.pattern:
        environment["COCOTB_TEST_FILTER"] = test.pattern

    start = time.monotonic()
    command = sim_hook.run(
        simulator, test.top, device_under_test(test), test.filelist, test.model, str(test.work), test.seed
    )
    problem = execute(command, log, environment, timeout)
    passed, failure = read_results(results)
    elapsed = time.monotonic() - start
    reasons = [text for text in (problem, failure, first_error(log) if problem else None) if text]
    # Only a run that ended by itself with failed testcases can stand for a
    # known issue; a time-out, a signal or a missing result never does.
    ran_to_end = problem is None or " exit code " in problem
    checks_failed = ran_to_end and failure is not None and "testcases failed" in failure
    return passed, "; ".join(reasons), elapsed, checks_failed


def available_cpus():
    """CPUs this process may use: its affinity, capped by a cgroup CPU quota."""
    count = len(os.sched_getaffinity(0))
    limits = (("/sys/fs/cgroup/cpu.max", None),
              ("/sys/fs/cgroup/cpu/cpu.cfs_quota_us", "/sys/fs/cgroup/cpu/cpu.cfs_period_us"))
    for quota_file, period_file in limits:
        try:
            words = pathlib.Path(quota_file).read_text().split()
            if period_file:
                words.append(pathlib.Path(period_file).read_text().strip())
        except OSError:
            continue
        if len(words) >= 2 and words[0] not in ("max", "-1"):
            count = min(count, -(-int(words[0]) // int(words[1])))
        break
    return max(1, count)


def plural(count):
    return f"{count} testcase" + ("" if count == 1 else "s")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Run the cocotb test lists.")
    parser.add_argument("--sim", choices=sim_hook.SIMULATORS, default=sim_hook.DEFAULT)
    parser.add_argument("--coverage", action="store_true", help="line and branch coverage (Verilator)")
    parser.add_argument("--only", action="append", metavar="NAME", help="run this test (repeatable)")
    parser.add_argument("--jobs", type=int, default=available_cpus())
    parser.add_argument("--cpus", action="store_true", help="print the number of CPUs to use and stop")
    parser.add_argument("--timeout", type=int, default=300, help="seconds a test may run")
    parser.add_argument("--output", type=pathlib.Path, default=OUTPUT, help="folder of the test runs")
    parser.add_argument("--include", action="append", default=[], metavar="GLOB",
                        help="run only the lists whose file name matches (repeatable)")
    parser.add_argument("--exclude", action="append", default=[], metavar="GLOB",
                        help="leave out the lists whose file name matches (repeatable)")
    parser.add_argument("--lists", type=pathlib.Path, default=LISTS, metavar="FOLDER",
                        help="folder of the test lists")
    arguments = parser.parse_args()
    if arguments.cpus:
        print(available_cpus())
        return 0
    output = arguments.output.resolve()

    if arguments.coverage and arguments.sim != "verilator":
        parser.error("--coverage needs --sim verilator")

    tests, errors = read_lists(arguments.lists.resolve())
    known, known_errors = read_known_issues()
    errors += known_errors
    names = {test.name for test in tests}
    if arguments.lists.resolve() == LISTS:
        errors += [f"{KNOWN_ISSUES.relative_to(ROOT)}: no test named {name}" for name in known if name not in names]
    if arguments.include:
        tests = [test for test in tests
                 if any(fnmatch.fnmatch(test.origin.split(":")[0].split("/")[-1], pattern)
                        for pattern in arguments.include)]
    for pattern in arguments.exclude:
        tests = [test for test in tests if not fnmatch.fnmatch(test.origin.split(":")[0].split("/")[-1], pattern)]

    # A selected run counts only its own faults, so that a broken line
    # elsewhere in the lists does not decide a mutant.
    if arguments.only:
        for line in errors:
            print(f"WARNING  {line}")
        errors = [f"--only {name}: no such test" for name in arguments.only if name not in names]
        tests = [test for test in tests if test.name in arguments.only]

    for line in errors:
        print(f"ERROR    {line}")
    if not tests and not errors:
        errors.append(f"no tests found in {os.path.relpath(arguments.lists, ROOT)}/*.tests")
        print(f"ERROR    {errors[-1]}")

    output.mkdir(parents=True, exist_ok=True)
    for test in tests:
        test.work = output / test.name
    hook_environment = sim_hook.environment()
    passed = failed = expected = 0
    failed += len(errors)

    # Models
    models = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        for test in tests:
            key = (test.top, test.filelist)
            if key not in models:
                models[key] = pool.submit(build_model, arguments.sim, test, output, arguments.coverage, 2)
    built = {key: future.result() for key, future in models.items()}

    # Tests
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {}
        for test in tests:
            test.model, problem = built[(test.top, test.filelist)]
            if problem:
                futures[pool.submit(lambda reason=problem: (None, reason, 0.0, False))] = test
            else:
                futures[pool.submit(run_test, arguments.sim, test, hook_environment, arguments.timeout)] = test
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            cases, reason, elapsed, checks_failed = future.result()
            listed = test.name in known
            timing = f"{elapsed:6.1f} s"
            if not reason and listed:
                passed += 1
                print(f"PASS     {test.name:32} {timing}  {plural(cases)}, listed as a known issue but passes")
            elif not reason:
                passed += 1
                print(f"PASS     {test.name:32} {timing}  {plural(cases)}")
            elif listed and checks_failed:
                expected += 1
                print(f"KNOWN    {test.name:32} {timing}  {reason}  [known issue: {known[test.name]}]")
            else:
                failed += 1
                log = os.path.relpath(test.work / "sim.log", ROOT)
                print(f"FAIL     {test.name:32} {timing}  {reason}  (log {log})")
            sys.stdout.flush()

    summary = f"tests: {passed} passed, {failed} failed"
    if expected:
        summary += f", {expected} known"
    print(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
