#!/usr/bin/env python3

import argparse
import json
import re
import sys
from pathlib import Path

STEPS = ("synthesis", "layout", "check")
STEP_LOGS = {"synthesis": "synth/synth.log", "layout": "flow.log", "check": "check.log"}
SIDES = (("setup", "max"), ("hold", "min"))


# Every line of the reports read here must be understood. A missing report or
# section, or a line that no pattern takes, is an error and fails the run.
class ReportError(Exception):
    pass


def fail(path, number, line, why):
    raise ReportError(f"{path}:{number}: {why}: {line.rstrip()!r}")


def read_lines(path, empty_ok=False):
    if not path.is_file():
        raise ReportError(f"{path}: missing report")
    lines = path.read_text().splitlines()
    if not lines and not empty_ok:
        raise ReportError(f"{path}: empty report")
    return lines


NUMBER = r"-?\d+(?:\.\d+)?"

# FULL PATH REPORT
PATH_LINES = [
    re.compile(r"^Endpoint: \S+"),
    re.compile(r"^\s+\(.*\)$"),
    re.compile(r"^Path Group: \S+$"),
    re.compile(r"^\s*Delay\s+Time\s+Description$"),
    re.compile(r"^-+$"),
    re.compile(rf"^\s*{NUMBER}\s+{NUMBER}\s+\S.*$"),
    re.compile(rf"^\s*{NUMBER}\s+[v^]\s+\S.*$"),
    re.compile(rf"^\s*{NUMBER}\s+data (arrival|required) time$"),
]
START_LINE = re.compile(r"^Startpoint: (\S+)")
END_NAME_LINE = re.compile(r"^Endpoint: (\S+)")
TYPE_LINE = re.compile(r"^Path Type: (max|min)$")
CORNER_LINE = re.compile(r"^Corner: (\S+)$")
SLACK_LINE = re.compile(rf"^\s*({NUMBER})\s+slack \((MET|VIOLATED)\)$")

# ENDPOINT LIST
GROUP_LINE = re.compile(r"^(max_delay/setup|min_delay/hold) group (\S+)$")
END_HEADER = [
    re.compile(r"^\s+Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
]
END_LINE = re.compile(rf"^(\S+) \(\S+\)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((MET|VIOLATED)\)$")

SECTION_LINE = re.compile(r"^(worst|failing) (setup|hold) (path|endpoints) at corner (\S+)$")
HEAD_FIGURES = {
    "cells": re.compile(r"^cells (\d+)$"),
    "macros": re.compile(r"^macros (\d+)$"),
    "area": re.compile(rf"^area ({NUMBER})$"),
    "unrouted": re.compile(r"^unrouted nets (\d+)$"),
    "routed": re.compile(r"^design routed ([01])$"),
}
UNROUTED_NET = re.compile(r"^unrouted net (\S+)$")
WORST_LINE = re.compile(rf"^worst (setup|hold) slack ({NUMBER}|INF|-INF)$")


def new_side():
    return {"worst": None, "start": None, "end": None, "failing": 0, "tns": 0.0,
            "path_type": None, "path_corner": None, "no_path": False, "sections": set()}


def parse_check(path, corners):
    lines = read_lines(path)
    result = {"corners": {}, "overall": {}, "unrouted_names": []}
    section = None
    entry = None
    path_start = None
    path_end = None
    ended = False
    for number, line in enumerate(lines, 1):
        stripped = line.strip()
        if ended:
            if stripped:
                fail(path, number, line, "line after the end of the report")
            continue
        if line == "end of report":
            ended = True
            continue
        match = SECTION_LINE.match(line)
        if match:
            kind, side, _, corner = match.groups()
            section = kind
            entry = result["corners"].setdefault(corner, {}).setdefault(side, new_side())
            entry["side"] = side
            if kind in entry["sections"]:
                fail(path, number, line, "section given twice")
            entry["sections"].add(kind)
            continue
        match = WORST_LINE.match(line)
        if match:
            value = match.group(2)
            result["overall"][match.group(1)] = float(value.replace("INF", "inf"))
            section = None
            continue
        if section is None:
            if not stripped:
                continue
            for name, pattern in HEAD_FIGURES.items():
                match = pattern.match(line)
                if match:
                    result[name] = float(match.group(1)) if name == "area" else int(match.group(1))
                    break
            else:
                match = UNROUTED_NET.match(line)
                if not match:
                    fail(path, number, line, "line outside any section")
                result["unrouted_names"].append(match.group(1))
            continue
        if not stripped:
            continue
        if stripped == "No paths found.":
            if section == "worst":
                entry["no_path"] = True
            continue
        if section == "worst":
            # One worst path per path group, such as the clock and the
            # asynchronous pins
            match = START_LINE.match(line)
            if match:
                path_start = match.group(1)
                continue
            match = END_NAME_LINE.match(line)
            if match:
                path_end = match.group(1)
                continue
            match = SLACK_LINE.match(line)
            if match:
                slack = float(match.group(1))
                if (slack < 0) != (match.group(2) == "VIOLATED"):
                    fail(path, number, line, "slack and its verdict disagree")
                if entry["worst"] is None or slack < entry["worst"]:
                    entry.update(worst=slack, start=path_start, end=path_end)
                continue
            match = TYPE_LINE.match(line)
            if match:
                entry["path_type"] = match.group(1)
                continue
            match = CORNER_LINE.match(line)
            if match:
                entry["path_corner"] = match.group(1)
                continue
            if any(pattern.match(line) for pattern in PATH_LINES):
                continue
            fail(path, number, line, "path line not understood")
        else:
            match = GROUP_LINE.match(line)
            if match:
                wanted = "max_delay/setup" if entry["side"] == "setup" else "min_delay/hold"
                if match.group(1) != wanted:
                    fail(path, number, line, f"group of the wrong side in the {entry['side']} list")
                continue
            if any(pattern.match(line) for pattern in END_HEADER):
                continue
            match = END_LINE.match(line)
            if not match:
                fail(path, number, line, "endpoint line not understood")
            slack = float(match.group(4))
            # A slack under half the last digit prints as -0.000 and still fails
            if match.group(5) != "VIOLATED" or slack > 0:
                fail(path, number, line, "endpoint listed as failing that meets timing")
            entry["failing"] += 1
            entry["tns"] += slack
    if not ended:
        raise ReportError(f"{path}: no end line, the check was cut short")
    for name in HEAD_FIGURES:
        if name not in result:
            raise ReportError(f"{path}: no {name} figure")
    if len(result["unrouted_names"]) != result["unrouted"]:
        raise ReportError(f"{path}: {result['unrouted']} unrouted nets counted, "
                          f"{len(result['unrouted_names'])} listed")
    for side, _ in SIDES:
        if side not in result["overall"]:
            raise ReportError(f"{path}: no overall worst {side} slack")
    extra = set(result["corners"]) - set(corners)
    if extra:
        raise ReportError(f"{path}: corners {sorted(extra)} beyond the expected {corners}")
    for corner in corners:
        for side, path_type in SIDES:
            entry = result["corners"].get(corner, {}).get(side)
            where = f"{side} at corner {corner}"
            if entry is None or entry["sections"] != {"worst", "failing"}:
                raise ReportError(f"{path}: a section for {where} is missing")
            if entry["no_path"] or entry["worst"] is None:
                raise ReportError(f"{path}: no timed path for {where}")
            if entry["path_type"] != path_type:
                raise ReportError(f"{path}: the worst path for {where} is of type {entry['path_type']}")
            if entry["path_corner"] != corner:
                raise ReportError(f"{path}: the worst path for {where} is of corner {entry['path_corner']}")
            if (entry["worst"] < 0) != (entry["failing"] > 0):
                raise ReportError(f"{path}: {where} worst slack {entry['worst']} disagrees "
                                  f"with {entry['failing']} failing endpoints")
    for side, _ in SIDES:
        worst = min(result["corners"][corner][side]["worst"] for corner in corners)
        if abs(worst - result["overall"][side]) > 0.001:
            raise ReportError(f"{path}: worst {side} slack {result['overall'][side]} over all corners "
                              f"differs from the worst of the corners, {worst}")
    return result


# ROUTER DRC
DRC_TYPE = re.compile(r"^violation type: (.+)$")
DRC_DETAIL = [re.compile(r"^\s+srcs:"), re.compile(r"^\s+bbox = .* on Layer \S+$")]
ROUTE_COUNT = re.compile(r"Number of violations = (\d+)\.?$")


def parse_drc(path, route_log, listed_max):
    kinds = {}
    for number, line in enumerate(read_lines(path, empty_ok=True), 1):
        match = DRC_TYPE.match(line)
        if match:
            kinds[match.group(1)] = kinds.get(match.group(1), 0) + 1
            continue
        if not any(pattern.match(line) for pattern in DRC_DETAIL):
            fail(path, number, line, "DRC line not understood")
    listed = sum(kinds.values())

    # The report may list only a sample of listed_max violations, so the count
    # comes from the route log's last iteration, which must agree with it.
    counts = [int(m.group(1)) for m in map(ROUTE_COUNT.search, read_lines(route_log)) if m]
    if not counts:
        raise ReportError(f"{route_log}: no count of violations")
    count = counts[-1]
    if listed != count and not (count > listed_max and listed == listed_max):
        raise ReportError(f"{path}: {listed} violations listed, the route log counts {count}")
    return count, kinds


# SYNTHESIS REPORT
SYNTH_CELLS = re.compile(r"^\| Cells, of them registers \| (\d+), (\d+) \|$")


def parse_synth_cells(path):
    for line in read_lines(path):
        match = SYNTH_CELLS.match(line)
        if match:
            return int(match.group(1)), int(match.group(2))
    raise ReportError(f"{path}: no cell count in the synthesis report")


def parse_steps(path):
    steps = {}
    for number, line in enumerate(read_lines(path, empty_ok=True), 1):
        match = re.match(r"^(\S+) (passed|failed) (\d+)$", line)
        if not match or match.group(1) not in STEPS or match.group(1) in steps:
            fail(path, number, line, "step line not understood")
        steps[match.group(1)] = (match.group(2), int(match.group(3)))
    return steps


def find_report(folder, name, kind):
    found = sorted(folder.glob(f"{kind}/*/{name}/base"))
    if len(found) != 1:
        raise ReportError(f"{folder}: {len(found)} {kind} folders of {name}, expected one")
    return found[0]


def ps(value):
    return f"{value:.1f} ps"


def verdict(ok):
    return "met" if ok else "missed"


# UNIT REPORT
def misses_of(figures, corners):
    misses = []
    for corner in corners:
        for side, _ in SIDES:
            entry = figures["timing"][corner][side]
            if entry["worst"] < 0 or entry["failing"] > 0:
                misses.append(f"{side} at {corner}")
    if figures["drc"] > 0:
        misses.append("router DRC")
    if figures["unrouted"] > 0 or not figures["routed"]:
        misses.append("routing")
    return misses


def unit_report(args):
    folder = args.dir
    corners = args.corners.split()
    steps = parse_steps(folder / "steps.txt")
    summary = {"name": args.name, "module": args.module, "params": args.params,
               "target": args.target, "steps": steps}
    lines = [f"# Layout of {args.name}", ""]
    params = f" with `{args.params}`" if args.params else " without parameters"
    head = f"Module `{args.module}`{params}, measured by `{args.target}`."

    failed = [name for name in STEPS if name in steps and steps[name][0] == "failed"]
    missing = [name for name in STEPS if name not in steps]
    if failed or missing:
        step = failed[0] if failed else missing[0]
        why = "failed" if failed else "did not run"
        log = STEP_LOGS[step]
        stopped = f"{step} step {why}"
        lines += [head, "", f"The {step} step {why}, so the layout fails. Its log is `{log}` in this folder."]
        if step == "layout":
            stopped += layout_remains(folder, args, lines)
        lines.append("")
        summary.update(passed=False, stopped=stopped, log=log)
        write_unit(folder, lines, summary)
        return 1

    check = parse_check(find_report(folder, args.name, "reports") / "6_final_check.rpt", corners)
    reports = find_report(folder, args.name, "reports")
    logs = find_report(folder, args.name, "logs")
    drc, drc_kinds = parse_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log", args.drc_listed_max)
    synth_cells, synth_registers = parse_synth_cells(folder / "synth" / "report.md")

    figures = {
        "timing": {corner: {side: {key: check["corners"][corner][side][key]
                                   for key in ("worst", "failing", "tns", "start", "end")}
                            for side, _ in SIDES} for corner in corners},
        "drc": drc, "drc_kinds": drc_kinds,
        "unrouted": check["unrouted"], "routed": bool(check["routed"]),
        "cells": check["cells"], "macros": check["macros"], "area": check["area"],
        "synth_cells": synth_cells, "synth_registers": synth_registers,
        "seconds": {name: steps[name][1] for name in STEPS},
    }
    misses = misses_of(figures, corners)
    summary.update(passed=not misses, misses=misses, figures=figures)

    lines += [head + " Timing is on the wires extracted from the finished layout, with the "
              "propagated clock, at each corner. Failing endpoints are followed by their total "
              "negative slack.", ""]
    lines += ["| Figure | Value | Target | Result |", "|---|---:|---:|---|"]
    for corner in corners:
        for side, _ in SIDES:
            entry = figures["timing"][corner][side]
            lines.append(f"| Worst {side} slack, {corner} | {ps(entry['worst'])} | >= 0 ps "
                         f"| {verdict(entry['worst'] >= 0)} |")
            lines.append(f"| Failing {side} endpoints, {corner} | {entry['failing']} "
                         f"({ps(entry['tns'])}) | 0 | {verdict(entry['failing'] == 0)} |")
    lines.append(f"| Router DRC violations | {drc} | 0 | {verdict(drc == 0)} |")
    routed_note = "" if figures["routed"] else ", design not routed"
    lines.append(f"| Unrouted nets | {figures['unrouted']}{routed_note} | 0 "
                 f"| {verdict(figures['unrouted'] == 0 and figures['routed'])} |")
    lines += ["", "| Worst path | Slack | Startpoint | Endpoint |", "|---|---:|---|---|"]
    for corner in corners:
        for side, _ in SIDES:
            entry = figures["timing"][corner][side]
            lines.append(f"| {side.capitalize()}, {corner} | {ps(entry['worst'])} "
                         f"| `{entry['start']}` | `{entry['end']}` |")
    if drc_kinds:
        lines += ["", "| Router DRC violation | Count in the report |", "|---|---:|"]
        lines += [f"| {kind} | {count} |" for kind, count in sorted(drc_kinds.items(), key=lambda item: -item[1])]
    seconds = figures["seconds"]
    lines += ["", "| Size and time | Value |", "|---|---:|",
              f"| Cells, synthesis (registers) | {synth_cells:,} ({synth_registers:,}) |",
              f"| Cells, layout, without fill and tap cells | {figures['cells']:,} |",
              f"| Macros | {figures['macros']} |",
              f"| Cell area | {figures['area']:,.1f} um2 |",
              f"| Synthesis | {seconds['synthesis']} s |",
              f"| Layout flow | {seconds['layout']} s |",
              f"| Check | {seconds['check']} s |", ""]
    if misses:
        lines += [f"The layout misses: {', '.join(misses)}.", ""]
    else:
        lines += ["The layout meets every target.", ""]
    write_unit(folder, lines, summary)
    return 0 if not misses else 1


# What a flow that stopped early leaves: the stage it stopped in, from the
# latest stage log, and the router's violations once routing has ended
def layout_remains(folder, args, lines):
    try:
        logs = find_report(folder, args.name, "logs")
    except ReportError:
        return ""
    stage_logs = [path for path in logs.glob("[1-6]_*.log") if path.name != "6_final_check.log"]
    if not stage_logs:
        return ""
    stage = max(stage_logs, key=lambda path: path.stat().st_mtime).stem
    lines.append(f"The flow stopped in its stage {stage}.")
    note = f" in stage {stage}"
    if stage > "5_2_route":
        try:
            reports = find_report(folder, args.name, "reports")
            drc, kinds = parse_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log", args.drc_listed_max)
        except ReportError as error:
            lines.append(f"Its router DRC report could not be read: {error}")
            return note
        listed = ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items(), key=lambda item: -item[1]))
        lines.append(f"Routing had ended with {drc} router DRC violations" + (f" ({listed})." if listed else "."))
        note += f", {drc} router DRC violations"
    return note


def write_unit(folder, lines, summary):
    (folder / "report.md").write_text("\n".join(lines))
    (folder / "report.json").write_text(json.dumps(summary, indent=1) + "\n")
    print("\n".join(lines))


# SUMMARY OF THE BUILD
def read_status(path):
    if not path.is_file():
        return None
    text = path.read_text().strip()
    if not text.isdigit():
        raise ReportError(f"{path}: not an exit code: {text!r}")
    return int(text)


def outcome(status):
    if status is None:
        return "not run"
    return "passed" if status == 0 else f"failed (exit {status})"


def summary_report(args):
    base = args.dir
    corners = args.corners.split()
    status_dir = base / "status"
    started = status_dir / "started"
    if not started.is_file():
        raise ReportError(f"{started}: missing, the run did not start here")
    failures = []
    rows = []
    proofs = []
    for name in args.units.split():
        layout_status = read_status(status_dir / f"layout-{name}")
        equiv_status = read_status(status_dir / f"equiv-{name}")
        report = base / name / "report.json"
        data = None
        if report.is_file() and report.stat().st_mtime >= started.stat().st_mtime:
            data = json.loads(report.read_text())
        proofs.append((name, outcome(equiv_status)))
        if equiv_status != 0:
            failures.append(f"proof of {name} {outcome(equiv_status)}")
        if data is None or "figures" not in data:
            why = data["stopped"] if data else "no report from this run"
            rows.append(f"| {name} | {why} | | | | | | | | {outcome(layout_status)} |")
            failures.append(f"layout of {name}: {why}")
            continue
        figures = data["figures"]
        misses = misses_of(figures, corners)
        if misses:
            failures.append(f"layout of {name} misses {', '.join(misses)}")
        if (layout_status == 0) == bool(misses) or layout_status is None:
            failures.append(f"layout of {name}: exit {layout_status} disagrees with its figures")
        slacks = " | ".join(ps(figures["timing"][corner][side]["worst"])
                            for corner in corners for side, _ in SIDES)
        rows.append(f"| {name} | {figures['cells']:,} | {figures['area']:,.0f} | {slacks} "
                    f"| {figures['drc']} | {figures['unrouted']} | {figures['seconds']['layout']} "
                    f"| {outcome(layout_status)} |")
    gate_status = read_status(status_dir / "gate-level")
    if gate_status != 0:
        failures.append(f"gate-level checks {outcome(gate_status)}")

    slack_heads = " | ".join(f"{side.capitalize()} {corner}" for corner in corners for side, _ in SIDES)
    lines = [
        "# Layout of the small build", "",
        f"Measured by `{args.target}`. Each unit is laid out from the same config and constraints, "
        "and its own report is in its folder. Slacks are the worst at each corner on the "
        "extracted wires of the finished layout. The targets are a slack of 0 ps or more, no "
        "router DRC violation and no unrouted net.", "",
        f"| Layout | Cells | Area (um2) | {slack_heads} | DRC | Unrouted | Layout (s) | Result |",
        "|---|---:|---:|" + "---:|" * (2 * len(corners)) + "---:|---:|---:|---|",
    ]
    lines += rows
    lines += ["", "| Proof against the RTL | Result |", "|---|---|"]
    lines += [f"| {name} | {result} |" for name, result in proofs]
    lines += ["", f"The gate-level checks of the whole block's netlist {outcome(gate_status)}.", ""]
    if failures:
        lines += ["The build fails:", ""] + [f"- {failure}" for failure in failures] + [""]
    else:
        lines += ["Every layout, proof and check passed.", ""]
    (base / "report.md").write_text("\n".join(lines))
    print("\n".join(lines))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description="Checks of finished layouts")
    commands = parser.add_subparsers(dest="command", required=True)
    unit = commands.add_parser("unit", help="one unit's layout")
    unit.add_argument("--dir", required=True, type=Path)
    unit.add_argument("--name", required=True)
    unit.add_argument("--module", required=True)
    unit.add_argument("--params", required=True)
    unit.add_argument("--corners", required=True)
    unit.add_argument("--target", required=True)
    unit.add_argument("--drc-listed-max", required=True, type=int)
    summary = commands.add_parser("summary", help="every unit of a build")
    summary.add_argument("--dir", required=True, type=Path)
    summary.add_argument("--units", required=True)
    summary.add_argument("--corners", required=True)
    summary.add_argument("--target", required=True)
    args = parser.parse_args()

    try:
        return unit_report(args) if args.command == "unit" else summary_report(args)
    except ReportError as error:
        print(f"layout report: {error}", file=sys.stderr)
        if args.command == "unit":
            lines = [f"# Layout of {args.name}", "", f"Measured by `{args.target}`. Its reports "
                     f"could not be read, so the layout fails: {error}", ""]
            write_unit(args.dir, lines, {"name": args.name, "passed": False,
                                         "stopped": "reports not understood", "error": str(error)})
        return 1


if __name__ == "__main__":
    sys.exit(main())
