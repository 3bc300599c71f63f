#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

STAGES = (
    ("3_5_place_dp_corners.rpt", "after detailed placement"),
    ("3_6_place_repair_timing_corners.rpt", "after placement timing repair"),
)


# Every line of the corner reports must be understood. A missing report, a
# missing corner or a line that no pattern takes stops with a non-zero exit.
class ReportError(Exception):
    pass


def fail(path, number, line, why):
    raise ReportError(f"{path}:{number}: {why}: {line.rstrip()!r}")


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing report")
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"{path}: empty report")
    return lines


NUMBER = r"-?\d+(?:\.\d+)?"

# FULL PATH REPORT
PATH_LINES = [
    re.compile(r"^Startpoint: \S+"),
    re.compile(r"^Endpoint: \S+"),
    re.compile(r"^\s+\(.*\)$"),
    re.compile(r"^Path Group: \S+$"),
    re.compile(r"^Path Type: max$"),
    re.compile(r"^\s*Delay\s+Time\s+Description$"),
    re.compile(r"^-+$"),
    re.compile(rf"^\s*{NUMBER}\s+{NUMBER}\s+\S.*$"),
    re.compile(rf"^\s*{NUMBER}\s+[v^]\s+\S.*$"),
    re.compile(rf"^\s*{NUMBER}\s+data (arrival|required) time$"),
]
UNCERTAINTY_LINE = re.compile(rf"^\s*-({NUMBER})\s+{NUMBER}\s+clock uncertainty$")
SLACK_LINE = re.compile(rf"^\s*({NUMBER})\s+slack \((MET|VIOLATED)\)$")
CORNER_LINE = re.compile(r"^Corner: (\S+)$")

# ENDPOINT LIST
GROUP_LINE = re.compile(r"^max_delay/setup group (\S+)$")
END_HEADER = [
    re.compile(r"^\s+Required Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
]
END_LINE = re.compile(rf"^(\S+) \(\S+\)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((MET|VIOLATED)\)$")


def parse_corners(path, corners):
    lines = read_lines(path)
    result = {"cells": None, "corners": {}}
    section = None
    corner = None
    for number, line in enumerate(lines, 1):
        stripped = line.strip()
        match = re.match(r"^cells (\d+)$", line)
        if match:
            result["cells"] = int(match.group(1))
            continue
        match = re.match(r"^(worst path|failing endpoints) at corner (\S+)$", line)
        if match:
            section, corner = match.groups()
            entry = result["corners"].setdefault(corner, {"worst": None, "failing": 0, "tns": 0.0,
                                                         "path_corner": None, "no_path": False,
                                                         "uncertainty": None})
            continue
        if line == "end of report":
            section = "end"
            continue
        if section is None or section == "end":
            if stripped:
                fail(path, number, line, "line outside any section")
            continue
        if not stripped:
            continue
        if stripped == "No paths found.":
            if section == "worst path":
                entry["no_path"] = True
            continue
        if section == "worst path":
            # One worst path per path group, such as the clock and the
            # asynchronous pins once recovery is timed
            match = SLACK_LINE.match(line)
            if match:
                slack = float(match.group(1))
                if entry["worst"] is None or slack < entry["worst"]:
                    entry["worst"] = slack
                continue
            match = UNCERTAINTY_LINE.match(line)
            if match:
                entry["uncertainty"] = float(match.group(1))
                continue
            match = CORNER_LINE.match(line)
            if match:
                entry["path_corner"] = match.group(1)
                continue
            if any(pattern.match(line) for pattern in PATH_LINES):
                continue
            fail(path, number, line, "path line not understood")
        else:
            if GROUP_LINE.match(line) or any(pattern.match(line) for pattern in END_HEADER):
                continue
            match = END_LINE.match(line)
            if not match:
                fail(path, number, line, "endpoint line not understood")
            slack = float(match.group(4))
            if match.group(5) != "VIOLATED" or slack > 0:
                fail(path, number, line, "endpoint listed as failing that meets timing")
            entry["failing"] += 1
            entry["tns"] += slack
    if section != "end":
        raise ReportError(f"{path}: no end line, the report was cut short")
    if result["cells"] is None:
        raise ReportError(f"{path}: no cell count")
    for name in corners:
        entry = result["corners"].get(name)
        if entry is None:
            raise ReportError(f"{path}: no section for corner {name}")
        if entry["no_path"]:
            raise ReportError(f"{path}: corner {name} has no timed path")
        if entry["worst"] is None:
            raise ReportError(f"{path}: no worst slack for corner {name}")
        if entry["uncertainty"] is None:
            raise ReportError(f"{path}: no setup uncertainty for corner {name}")
        if entry["path_corner"] not in (None, name):
            raise ReportError(f"{path}: the worst path of corner {name} is of corner {entry['path_corner']}")
        if (entry["worst"] < 0) != (entry["failing"] > 0):
            raise ReportError(f"{path}: corner {name} worst slack {entry['worst']} disagrees "
                              f"with {entry['failing']} failing endpoints")
    return result


# SYNTHESIS REPORT
SYNTH_FIGURES = {
    "estimate": re.compile(rf"^\| Worst slack, layout estimate [^|]*\| ({NUMBER}) ps \|$"),
    "netlist": re.compile(rf"^\| Worst slack, netlist [^|]*\| ({NUMBER}) ps \|$"),
    "failing": re.compile(r"^\| Failing endpoints, netlist \| (\d+) \|$"),
    "cells": re.compile(r"^\| Cells, of them registers \| (\d+), \d+ \|$"),
}


def parse_synth(path):
    figures = {}
    for line in read_lines(path):
        for name, pattern in SYNTH_FIGURES.items():
            match = pattern.match(line)
            if match:
                figures[name] = float(match.group(1))
    missing = [name for name in SYNTH_FIGURES if name not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)} in the synthesis report")
    return figures


def find_report(folder, name):
    found = sorted(folder.glob(f"reports/*/*/*/{name}"))
    if len(found) != 1:
        raise ReportError(f"{folder}: {len(found)} reports named {name}, expected one")
    return found[0]


def main():
    parser = argparse.ArgumentParser(description="Placed setup slack at the slow corner")
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--corner", required=True)
    parser.add_argument("--synth", required=True, type=Path)
    parser.add_argument("--target", required=True)
    args = parser.parse_args()

    try:
        synth = parse_synth(args.synth)
        stages = []
        for name, label in STAGES:
            stages.append((label, parse_corners(find_report(args.dir, name), [args.corner])))
        seconds_path = args.dir / "seconds.txt"
        seconds = read_lines(seconds_path)[0].strip()
        if not seconds.isdigit():
            raise ReportError(f"{seconds_path}: not a count of seconds: {seconds!r}")
    except ReportError as error:
        print(f"place report: {error}", file=sys.stderr)
        return 1

    placed = stages[-1][1]["corners"][args.corner]["worst"]
    placed_uncertainty = stages[-1][1]["corners"][args.corner]["uncertainty"]
    nearer = "estimate" if abs(placed - synth["estimate"]) < abs(placed - synth["netlist"]) else "netlist"
    rows = [
        ("Synthesis, layout estimate", f"{synth['estimate']:.1f} ps", "", f"{int(synth['cells'])}"),
        ("Synthesis, netlist under ideal clock", f"{synth['netlist']:.1f} ps", f"{int(synth['failing'])}",
         f"{int(synth['cells'])}"),
    ]
    for label, result in stages:
        entry = result["corners"][args.corner]
        rows.append((f"Placed, {label}", f"{entry['worst']:.1f} ps",
                     f"{entry['failing']} ({entry['tns']:.1f} ps)", f"{result['cells']}"))

    lines = [
        f"# Placement of {args.dir.name}",
        "",
        f"Measured by `{args.target}` in {seconds} s. Placed slacks are at corner {args.corner} "
        "under an ideal clock, with wires estimated from the placement, and a setup uncertainty "
        f"of {placed_uncertainty:.1f} ps. Failing endpoints of placement are followed by their "
        "total negative slack.",
        "",
        "| Figure | Worst setup slack | Failing endpoints | Cells |",
        "|---|---:|---:|---:|",
    ]
    lines += [f"| {a} | {b} | {c} | {d} |" for a, b, c, d in rows]
    lines += ["", f"The placed slack is nearer the synthesis {nearer} figure.", ""]
    (args.dir / "report.md").write_text("\n".join(lines))
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
