#!/usr/bin/env python3
# =============================================================================
# check_pnr.py : sign-off check of one routed unit
# =============================================================================

import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
SIDES = {"max": "setup", "min": "hold"}
NUMBER = r"-?\d+(?:\.\d+)?"


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text(errors="replace")


def sections(text):
    found = {}
    for block in re.split(r"^=== ", text, flags=re.MULTILINE)[1:]:
        title, _, body = block.partition("\n")
        found[title.strip()] = body
    return found


def section(found, title):
    if title not in found:
        raise Missing(f"section '{title}' is missing from the corner report")
    return found[title]


# Worst slack over the clock groups, the clock's own paths and the port
# clock's
def worst_slack(body, title):
    _, dashes, table = body.partition("\n--")
    rows = re.findall(rf"^(\S+)\s+({NUMBER})\s*$", table, re.MULTILINE) if dashes else []
    if not rows:
        raise Missing(f"no slack in section '{title}'")
    return min(float(value) for _, value in rows)


# Total negative slack over the failing endpoints
def total_negative(body, title):
    if "No paths found." in body:
        return 0.0, 0
    rows = re.findall(rf"\s({NUMBER})\s+\((?:VIOLATED|MET)\)\s*$", body, re.MULTILINE)
    if not rows:
        raise Missing(f"no endpoint in section '{title}'")
    slacks = [float(value) for value in rows]
    return sum(value for value in slacks if value < 0), len(slacks)


# Start, end and logic depth of the worst path over the clock groups
def worst_path(body):
    paths = []
    for block in re.split(r"^(?=Startpoint: )", body, flags=re.MULTILINE)[1:]:
        slack = re.search(rf"^\s*({NUMBER})\s+slack \((?:VIOLATED|MET)\)", block, re.MULTILINE)
        if slack:
            paths.append((float(slack.group(1)), block))
    if not paths:
        return ("?", "?", 0)
    block = min(paths, key=lambda path: path[0])[1]
    start = re.search(r"^Startpoint: (\S+)", block, re.MULTILINE)
    end = re.search(r"^Endpoint: (\S+)", block, re.MULTILINE)
    arrival = block.split("data arrival time")[0]
    gates = {
        instance
        for instance, pin in re.findall(r"\s(\S+)/(\w+) \(\w+_ASAP7_75t_\w+\)", arrival)
        if pin not in ("CLK", "D", "Q", "QN")
    }
    return (start.group(1) if start else "?", end.group(1) if end else "?", len(gates))


# Smallest and largest register latency of the rising edge
def latency(body, title):
    match = re.search(rf"^rise -> rise\n.*?^\s*({NUMBER})\s+({NUMBER}) latency\s*$", body,
                      re.MULTILINE | re.DOTALL)
    if not match:
        raise Missing(f"no rising latency in section '{title}'")
    return float(match.group(1)), float(match.group(2))


# Latency of the port clock on a port path, as the timer used it: at the
# launch of an input path, at the capture of an output path, which may also
# start at an input
def port_latency(body, title, end):
    if "No paths found." in body:
        raise Missing(f"no path in section '{title}'")
    launch, _, capture = body.partition("data arrival time")
    match = re.search(rf"^\s*({NUMBER})\s+{NUMBER}\s+clock network delay \(ideal\)\s*$",
                      launch if end == "input" else capture, re.MULTILINE)
    if not match:
        raise Missing(f"no port clock latency in section '{title}'")
    return float(match.group(1))


# Source latency of the port clock that the routed design's constraints keep,
# one value for both sides or an early and a late one
def routed_latency(text):
    figures = {}
    for side, value in re.findall(
            rf"^set_clock_latency -source(?: -(early|late))? ({NUMBER}) \[get_clocks \{{port_clk\}}\]",
            text, re.MULTILINE):
        for name in ((side,) if side else ("early", "late")):
            figures[name] = float(value)
    for side in ("early", "late"):
        if side not in figures:
            raise Missing(f"no {side} source latency of port_clk in the routed constraints")
    return figures


def hold_cells(body):
    figures = {}
    for name in ("hold cells", "hold area", "cell area"):
        match = re.search(rf"^{name} ({NUMBER})\s*$", body, re.MULTILINE)
        if not match:
            raise Missing(f"no '{name}' in the hold cell section")
        figures[name] = float(match.group(1))
    return figures


def routing(body):
    figures = {}
    for name in ("signal nets", "unrouted nets", "wiring faults"):
        match = re.search(rf"^{name} (\d+)\s*$", body, re.MULTILINE)
        if not match:
            raise Missing(f"no '{name}' in the routing section")
        figures[name] = int(match.group(1))
    return figures


def metric(path, key):
    data = json.loads(read(path))
    if key not in data:
        raise Missing(f"{key} is missing from {path}")
    return data[key]


def status(path):
    text = read(path).strip()
    if not re.fullmatch(r"-?\d+", text):
        raise Missing(f"{path} holds '{text}'")
    return int(text)


def check(folder, unit):
    base = pathlib.PurePath("asap7") / unit / "base"
    reports = folder / "reports" / base
    logs = folder / "logs" / base
    failures = []
    row = {"unit": unit}

    # Each part is read on its own, so that a missing report fails the check
    # without hiding the figures of the others.
    def part(function):
        try:
            function()
        except (Missing, json.JSONDecodeError) as error:
            failures.append(str(error))

    def flow():
        if status(folder / "flow.status"):
            failures.append("the layout flow ended with an error")

    def cells():
        synthesis = re.search(r"^cells (\d+)", read(folder / "synth" / "synth.log"), re.MULTILINE)
        if not synthesis:
            raise Missing("no cell count in the synthesis log")
        row["cells"] = int(synthesis.group(1))
        row["placed"] = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")

    def drc():
        read(reports / "5_route_drc.rpt")
        row["drc"] = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
        if row["drc"]:
            failures.append(f"{row['drc']} router DRC violations")

    def timing():
        found = sections(read(reports / "6_corners.rpt"))
        for corner in CORNERS:
            for delay, side in SIDES.items():
                title = f"{corner} {delay}"
                worst = worst_slack(section(found, f"{title} worst"), f"{title} worst")
                total, count = total_negative(section(found, f"{title} failing"), title)
                row[f"{corner} {side}"] = (worst, total)
                if worst < 0 or total < 0:
                    start, end, levels = worst_path(section(found, f"{title} path"))
                    failures.append(
                        f"{side} at {corner}: worst {worst:.1f} ps, total {total:.1f} ps over "
                        f"{count} endpoints, worst path {start} to {end}, {levels} logic levels"
                    )

        # An input is launched late for setup and early for hold, and an
        # output is captured early for setup and late for hold.
        kept = routed_latency(read(folder / "results" / base / "6_final.sdc"))
        expected = {
            ("max", "input"): "late",
            ("min", "input"): "early",
            ("max", "output"): "early",
            ("min", "output"): "late",
        }
        for corner in CORNERS:
            for (delay, end), side in expected.items():
                title = f"{corner} {delay} {end} path"
                used = port_latency(section(found, title), title, end)
                if abs(used - kept[side]) > 0.05:
                    failures.append(
                        f"{title}: port clock latency {used:.1f} ps, the constraints give "
                        f"{kept[side]:.1f} ps"
                    )
        row["port latency"] = (kept["early"], kept["late"])

        # The port clock's latency is a budget, so the tree's latency is
        # reported and not compared with it.
        for corner in CORNERS:
            title = f"{corner} latency"
            row[title] = latency(section(found, title), title)
        hold = hold_cells(section(found, "hold cells"))
        row["hold"] = (int(hold["hold cells"]), 100.0 * hold["hold area"] / hold["cell area"])

        route = routing(section(found, "routing"))
        row["nets"] = route["signal nets"] - route["unrouted nets"]
        if route["unrouted nets"]:
            failures.append(f"{route['unrouted nets']} of {route['signal nets']} signal nets unrouted")
        if route["wiring faults"]:
            failures.append(f"{route['wiring faults']} wiring faults")

    # An open value of the reference fails the unit even where the proof
    # passes, because the proof says nothing of what the RTL left open.
    def equivalence():
        code = status(folder / "equivalence.status")
        row["equivalence"] = "proved" if code == 0 else f"exit {code}"
        if code:
            failures.append(f"equivalence not proved (exit {code})")
        findings = read(folder / "equivalence.findings").splitlines()
        if findings:
            plural = "s" if len(findings) > 1 else ""
            row["equivalence"] += f", {len(findings)} open value{plural}"
        for finding in findings:
            failures.append(f"open value in the reference: {finding}")

    def wall():
        row["wall"] = status(folder / "finished") - status(folder / "started")

    for function in (flow, cells, drc, timing, equivalence, wall):
        part(function)
    return row, failures


def format_row(row):
    def figure(key, text):
        return text(row[key]) if key in row else "-"

    timing = "  ".join(
        f"{corner} {side} "
        + figure(f"{corner} {side}", lambda pair: f"{pair[0]:.1f}/{pair[1]:.1f}")
        for corner in CORNERS
        for side in SIDES.values()
    )
    latency = "  ".join(
        f"{corner} latency " + figure(f"{corner} latency", lambda pair: f"{pair[0]:.1f}/{pair[1]:.1f}")
        for corner in CORNERS
    )
    hold = figure("hold", lambda pair: f"{pair[0]} ({pair[1]:.1f}% of cell area)")
    port = figure("port latency", lambda pair: f"{pair[0]:.1f}/{pair[1]:.1f}")
    return (
        f"{row['unit']:9} cells {figure('cells', str)} placed {figure('placed', str)}  {timing}  "
        f"nets {figure('nets', str)} drc {figure('drc', str)}  "
        f"equivalence {figure('equivalence', str)}  wall {figure('wall', str)} s\n"
        f"{row['unit']:9} {latency}  port clock early/late {port}  hold cells {hold}"
    )


def main():
    if len(sys.argv) != 3:
        print("usage: check_pnr.py UNIT_FOLDER UNIT")
        return 2
    folder = pathlib.Path(sys.argv[1])
    unit = sys.argv[2]
    if not folder.is_dir():
        print(f"{unit:9} FAIL  no folder {folder}")
        return 1
    row, failures = check(folder, unit)
    lines = [format_row(row)] + [f"{unit:9} FAIL  {text}" for text in failures]
    if not failures:
        lines.append(f"{unit:9} PASS")
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
