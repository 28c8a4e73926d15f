#!/usr/bin/env python3
# =============================================================================
# run.py : plants each mutant in a copy and runs its test
# =============================================================================

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import run as regression  # noqa: E402
import sim_hook  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
WAIVER_LIMIT = 2
COLUMNS = ("id", "file", "line", "class", "operator", "old", "new", "test")


def read_waivers():
    """Surviving rows waived with a reason, at most WAIVER_LIMIT."""
    waivers = {}
    if WAIVERS.is_file():
        for line in WAIVERS.read_text().splitlines():
            if line and not line.startswith("#"):
                fields = line.split("\t", 1)
                if len(fields) != 2 or not fields[1].strip():
                    sys.exit(f"{WAIVERS.relative_to(ROOT)}: no reason in '{line}'")
                waivers[fields[0]] = fields[1].strip()
    if len(waivers) > WAIVER_LIMIT:
        sys.exit(f"{len(waivers)} waived mutants, at most {WAIVER_LIMIT} are allowed")
    return waivers


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#") and not line.startswith("id\t"):
            fields = line.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"{TABLE.relative_to(ROOT)}: cannot parse '{line}'")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def make_copy(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))


# The table keeps the line number of the draw. Where the RTL has moved since,
# the fault goes to the one line that still reads exactly as the old text.
def locate(lines, row):
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
    return matches[0] if len(matches) == 1 else None


# -----------------------------------------------------------------------------
# Test runs
# -----------------------------------------------------------------------------

def run_test(tree, name, timeout):
    command = [sys.executable, "dv/run.py", "--only", name, "--jobs", "1", "--timeout", str(timeout)]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    (tree / "build").mkdir(exist_ok=True)
    (tree / "build" / f"run_{name}.log").write_text(result.stdout + result.stderr)
    for line in result.stdout.splitlines():
        words = line.split(None, 4)
        if len(words) >= 2 and words[1] == name and words[0] in ("PASS", "FAIL", "KNOWN"):
            return words[0], words[4] if len(words) > 4 else ""
    return "FAIL", "no result line from dv/run.py"


def builds(tree, test):
    command = sim_hook.check(sim_hook.DEFAULT, test.top, test.filelist)
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    return result.returncode == 0


def judge(row, tests, baseline, timeout):
    test = tests.get(row["test"])
    if test is None:
        return "not judged", f"no test named '{row['test']}'"
    if baseline[test.name] != "PASS":
        return "not judged", f"{test.name} does not pass without the mutant"

    tree = WORK / row["id"]
    make_copy(tree)
    path = tree / row["file"]
    if not path.is_file():
        return "not judged", "file is gone"
    lines = path.read_text().splitlines()
    number = locate(lines, row)
    if number is None:
        return "not judged", "line is gone"
    lines[number - 1] = row["new"]
    path.write_text("\n".join(lines) + "\n")

    if not builds(tree, test):
        return "not judged", "build error"
    status, detail = run_test(tree, test.name, timeout)
    if status == "PASS":
        return "survived", ""
    if "wall-clock time-out" in detail:
        return "not judged", "wall-clock time-out"
    return "killed", detail


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    global TABLE, WAIVERS, WORK
    parser = argparse.ArgumentParser(description="Run the mutant table.")
    parser.add_argument("--only", action="append", metavar="ID")
    parser.add_argument("--jobs", type=int, default=regression.available_cpus())
    parser.add_argument("--timeout", type=int, default=300, help="seconds a test may run")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    arguments = parser.parse_args()

    # Each table has its waivers beside it, and its own work folder.
    TABLE = arguments.table.resolve()
    WAIVERS = TABLE.with_name(TABLE.stem.replace("mutants", "waivers") + ".tsv")
    WORK = ROOT / "build" / TABLE.stem

    if not TABLE.is_file():
        sys.exit(f"no table {TABLE.relative_to(ROOT)}")
    rows = read_table()
    if arguments.only:
        rows = [row for row in rows if row["id"] in arguments.only]
    if not rows:
        sys.exit("no mutant to run")
    tests = {test.name: test for test in regression.read_lists()[0]}
    waivers = read_waivers()
    unknown = sorted(set(waivers) - {row["id"] for row in read_table()})
    if unknown:
        sys.exit(f"waivers name no row of the table: {', '.join(unknown)}")
    waived = [row for row in rows if row["id"] in waivers]
    rows = [row for row in rows if row["id"] not in waivers]

    # Unmutated runs
    clean = WORK / "clean"
    make_copy(clean)
    names = sorted({row["test"] for row in rows if row["test"] in tests})
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        outcomes = pool.map(lambda name: run_test(clean, name, arguments.timeout)[0], names)
        baseline = dict(zip(names, outcomes))

    counts = {"killed": 0, "survived": 0, "not judged": 0, "waived": len(waived)}
    for row in waived:
        location = f"{row['file']}:{row['line']}"
        print(f"{row['id']:5} {'waived':11} {location:36} {'-':24} {waivers[row['id']]}")
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(judge, row, tests, baseline, arguments.timeout): row for row in rows}
        results = {futures[future]["id"]: future.result() for future in concurrent.futures.as_completed(futures)}
    for row in rows:
        verdict, detail = results[row["id"]]
        counts[verdict] += 1
        location = f"{row['file']}:{row['line']}"
        detail = " ".join(detail.split())[:100]
        print(f"{row['id']:5} {verdict:11} {location:36} {row['test']:24} {detail}")

    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['not judged']} not judged, {counts['waived']} waived")
    return 0 if counts["killed"] == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
