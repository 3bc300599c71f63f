#!/usr/bin/env python3

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

MACRO_PREFIXES = ("fakeram7_", "fakeregfile_")


# Every line of every raw report must be understood. A missing report, a line
# that no pattern takes, a tool error or a constraint that was not applied
# stops the report with a non-zero exit.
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


def is_stamp(line):
    return line.startswith("# generated-by: gatesyn ")


# LOG AND RUN RECORD
LOG_LINE = re.compile(r"^(Note|Warning): \[([A-Z]+-\d+)\] ")
FLOW_040 = re.compile(
    r"^Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of (\d+) ps is (met|missed) (?:with|by) (-?\d+) ps(?: to spare)?")


def parse_log(path):
    estimate = None
    warnings = []
    relaxed = []
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("generated-by: gatesyn "):
            continue
        if line.startswith("ERROR") or "ERROR:" in line:
            fail(path, number, line, "tool error")
        match = LOG_LINE.match(line)
        if not match:
            fail(path, number, line, "log line not understood")
        kind, code = match.groups()
        if code.startswith("SDC-"):
            fail(path, number, line, "constraint not applied")
        if code == "FLOW-042":
            relaxed.append(line)
        if code == "FLOW-040":
            found = FLOW_040.match(line)
            if not found:
                fail(path, number, line, "FLOW-040 note not understood")
            cells, registers, area, period, verdict, spare = found.groups()
            slack = int(spare) if verdict == "met" else -abs(int(spare))
            estimate = {
                "cells": int(cells),
                "registers": int(registers),
                "area": float(area),
                "period": int(period),
                "slack": slack,
            }
        if kind == "Warning":
            warnings.append(line)
    if estimate is None:
        raise ReportError(f"{path}: no FLOW-040 note, the run did not finish")
    estimate["relaxed"] = relaxed
    return estimate, warnings


def parse_run_record(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing run record")
    record = json.loads(path.read_text())
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        raise ReportError(f"{path}: run ended {record.get('end')} ({record.get('cause')})")
    return record


# TIMING
RESULT_LINES = {
    "cells": re.compile(r"^cells (\d+)$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "area": re.compile(r"^area ([\d.]+)$"),
    "worst_slack": re.compile(r"^worst slack (-?[\d.]+)$"),
    "tns": re.compile(r"^total negative slack (-?[\d.]+)$"),
    "cpu": re.compile(r"^cpu ([\d.]+) s$"),
    "memory": re.compile(r"^peak memory (\d+) MB$"),
}


def parse_results(path):
    results = {}
    for number, line in enumerate(read_lines(path), 1):
        if is_stamp(line) or line.startswith("slacks are by ideal clocks"):
            continue
        for key, pattern in RESULT_LINES.items():
            match = pattern.match(line)
            if match:
                results[key] = float(match.group(1))
                break
        else:
            fail(path, number, line, "result line not understood")
    missing = set(RESULT_LINES) - set(results)
    if missing:
        raise ReportError(f"{path}: missing {', '.join(sorted(missing))}")
    return results


def parse_single(path, pattern):
    values = []
    for number, line in enumerate(read_lines(path), 1):
        match = re.match(pattern, line)
        if not match:
            fail(path, number, line, "line not understood")
        values.append(float(match.group(1)))
    if len(values) != 1:
        raise ReportError(f"{path}: expected one value")
    return values[0]


ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")


def unit_of(pin):
    return pin.split("/", 1)[0] if "/" in pin else "top"


# A unit run keeps no module, so its paths are told by the first instance name
# of the flattened pin, and its own registers and ports count as the top.
def instance_of(pin):
    if "/" not in pin:
        return "top"
    cell = pin.split("/", 1)[0]
    return cell.split(".", 1)[0] if "." in cell else "top"


def parse_endpoints(path):
    endpoints = []
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        match = ENDPOINT.match(line)
        if not match:
            fail(path, number, line, "endpoint line not understood")
        pin, slack, start = match.groups()
        endpoints.append({"pin": pin, "slack": float(slack), "start": start})
    return endpoints


STAGE5_GROUPS = 30
STAGE5_START = re.compile(r"u_bank/u_tag_pipe\.st5_")


def register_group(pin):
    name = re.sub(r"^g_bank\[\d+\]\.", "", pin)
    name = re.sub(r"\$_[A-Z0-9_]+/\w+$", "", name)
    return re.sub(r"\[\d+\]", "", name)


PATH_HEAD = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
PATH_START = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
PATH_COLUMNS = re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
PATH_STEP = re.compile(
    r"^\s+(-?[\d.]+)\s+(-?[\d.]+) ([v^])\s+(\d+)\s+([\d.]+)\s+([\d.]+)\s+(\S+) -> (\S+) "
    r"\((\S+)\)(?: (\S+))?$")
PATH_PORT = re.compile(
    r"^\s+(-?[\d.]+)\s+(-?[\d.]+) ([v^])\s+(\d+)\s+([\d.]+)\s+([\d.]+)\s+(\S+) \(port\)(?: (\S+))?$")
PATH_INPUT = re.compile(r"^\s+(-?[\d.]+)\s+(-?[\d.]+)\s+input delay and latency$")
PATH_ARRIVAL = re.compile(r"^\s+(-?[\d.]+)\s+arrival at (\S+)(?: \((\S+)\))?$")
PATH_REQUIRED = re.compile(r"^\s+(-?[\d.]+)\s+required$")
PATH_SLACK = re.compile(r"^\s+(-?[\d.]+)\s+slack \((met|violated)\)$")


def parse_paths(path):
    paths = []
    current = None
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        match = PATH_HEAD.match(line)
        if match:
            current = {"pin": match.group(1), "slack": float(match.group(2)), "levels": 0,
                       "start": None, "arrival": None, "required": None, "cells": []}
            paths.append(current)
            continue
        if current is None:
            fail(path, number, line, "path line before any endpoint")
        match = PATH_START.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        if PATH_COLUMNS.match(line):
            continue
        match = PATH_STEP.match(line)
        if match:
            current["cells"].append(match.group(9))
            continue
        if PATH_PORT.match(line) or PATH_INPUT.match(line):
            continue
        match = PATH_ARRIVAL.match(line)
        if match:
            current["arrival"] = float(match.group(1))
            continue
        match = PATH_REQUIRED.match(line)
        if match:
            current["required"] = float(match.group(1))
            continue
        match = PATH_SLACK.match(line)
        if match:
            if abs(float(match.group(1)) - current["slack"]) > 0.15:
                fail(path, number, line, "slack differs from the endpoint line")
            continue
        fail(path, number, line, "path line not understood")
    for item in paths:
        if item["start"] is None or item["arrival"] is None or item["required"] is None:
            raise ReportError(f"{path}: path to {item['pin']} is incomplete")
        # The launching register is a cell of the path but no level of logic
        launch = 1 if item["cells"] and not item["start"].startswith(tuple("0123456789")) \
            and "/" in item["start"] else 0
        item["levels"] = len(item["cells"]) - launch
    return paths


# AREA
USAGE_HEAD = re.compile(r"^=== (\S+) ===$")
USAGE_PORTS = re.compile(r"^\s+(\d+)\s+- (?:port(?: bit)?s|submodules)$")
USAGE_CHILD = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
USAGE_CELLS = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
USAGE_CELL = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
USAGE_AREA = re.compile(r"^\s+Chip area for (?:top )?module '\\(\S+)': ([\d.]+)$")
USAGE_SEQUENTIAL = re.compile(
    r"^\s+of which used for sequential elements: ([\d.]+) \(([\d.]+)%\)$")


def parse_cell_usage(path):
    modules = {}
    current = None
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        match = USAGE_HEAD.match(line)
        if match:
            name = match.group(1)
            current = {"cells": None, "area": None, "sequential": None, "types": {}}
            modules["design hierarchy" if name == "design" else name] = current
            continue
        if line.strip() == "=== design hierarchy ===":
            current = {"cells": None, "area": None, "sequential": None, "types": {}}
            modules["<design>"] = current
            continue
        if current is None:
            fail(path, number, line, "cell usage line before any module")
        if USAGE_PORTS.match(line) or USAGE_CHILD.match(line):
            continue
        match = USAGE_CELLS.match(line)
        if match:
            current["cells"] = int(match.group(1))
            current["cell_area"] = float(match.group(2))
            continue
        match = USAGE_CELL.match(line)
        if match:
            current["types"][match.group(3)] = (int(match.group(1)), float(match.group(2)))
            continue
        match = USAGE_AREA.match(line)
        if match:
            current["area"] = float(match.group(2))
            continue
        match = USAGE_SEQUENTIAL.match(line)
        if match:
            current["sequential"] = float(match.group(1))
            continue
        fail(path, number, line, "cell usage line not understood")
    for name, module in modules.items():
        if module["cells"] is None or module["area"] is None or module["sequential"] is None:
            raise ReportError(f"{path}: module {name} lacks its totals")
    return modules


MEMORY = re.compile(r"^(\S+) (\S+): (\d+) x (\d+) = (\d+) bits, (.+)$")


def parse_memories(path):
    memories = []
    for number, line in enumerate(read_lines(path), 1):
        if is_stamp(line) or not line.strip():
            continue
        match = MEMORY.match(line)
        if not match:
            fail(path, number, line, "memory line not understood")
        module, name, depth, width, bits, ports = match.groups()
        memories.append({"module": module, "name": name, "depth": int(depth),
                         "width": int(width), "bits": int(bits), "ports": ports})
    return memories


NETLIST_MODULE = re.compile(r"^module (\S+)\(")
NETLIST_INSTANCE = re.compile(r"^  (\S+) (\\\S+|\S+)\s+\($")


def parse_top_instances(path, top, modules):
    """Instances of kept modules in the top module of the netlist."""
    instances = {}
    in_top = False
    with path.open() as netlist:
        for line in netlist:
            match = NETLIST_MODULE.match(line)
            if match:
                in_top = match.group(1) == top
                continue
            if not in_top:
                continue
            match = NETLIST_INSTANCE.match(line.rstrip("\n"))
            if match and match.group(1) in modules:
                name = match.group(2).strip()
                instances[name[1:] if name.startswith("\\") else name] = match.group(1)
    if not instances:
        raise ReportError(f"{path}: no unit instance found in module {top}")
    return instances


# REPORT
def build_report(args):
    folder = Path(args.dir)
    raw = folder / "raw"
    record = parse_run_record(folder / "run.json")
    estimate, warnings = parse_log(folder / "synth.log")
    results = parse_results(raw / "results.txt")
    worst = parse_single(raw / "worst_slack.txt", r"^worst slack (-?[\d.]+)$")
    tns = parse_single(raw / "tns.txt", r"^tns (-?[\d.]+)$")
    endpoints = parse_endpoints(raw / "endpoints.txt")
    paths = parse_paths(raw / "unit_paths.txt")
    usage = parse_cell_usage(raw / "cell_usage.txt")
    memories = parse_memories(raw / "memories.txt")
    wanted = args.units.split()
    flat = not wanted
    if flat:
        instances = {}
        group_of = instance_of
    else:
        instances = parse_top_instances(folder / "netlist.v", args.top, usage)
        group_of = unit_of

    if abs(worst - results["worst_slack"]) > 0.15:
        raise ReportError("worst slack differs between report_results and report_worst_slack")
    if flat and list(usage) == [args.top]:
        usage["<design>"] = usage[args.top]
    if "<design>" not in usage or args.top not in usage:
        raise ReportError("cell usage lacks the design totals or the top module")
    design = usage["<design>"]
    if design["cells"] != estimate["cells"] or int(results["cells"]) != estimate["cells"]:
        raise ReportError("cell counts of the log, the results and the cell usage differ")

    units = sorted(instances)
    present_modules = {re.sub(r"__[0-9a-f]{8}$", "", module) for module in instances.values()}
    absent = [module for module in wanted if module not in present_modules]

    by_unit = defaultdict(list)
    for endpoint in endpoints:
        by_unit[group_of(endpoint["pin"])].append(endpoint)
    for unit in by_unit:
        if not flat and unit != "top" and unit not in instances:
            raise ReportError(f"endpoint unit {unit} is no instance of the top")
    paths_by_unit = defaultdict(list)
    for item in paths:
        paths_by_unit[group_of(item["pin"])].append(item)

    lines = []
    add = lines.append
    if flat:
        add(f"# Synthesis of {args.top} alone, {args.build} build")
    else:
        add(f"# Synthesis of the {args.build} build")
    add("")
    add(f"Measured by `{args.target}` with {record['tool'].get('name', 'the synthesis tool')} "
        f"{record['tool'].get('version', '')}. Every figure is the tool's estimate before layout. "
        "Slacks are after the setup uncertainty of the constraints, which before layout "
        "holds back the layout margin too.")
    add("")
    add("## Setup slack")
    add("")
    add("| Figure | Value |")
    add("|---|---|")
    add(f"| Clock period | {estimate['period']} ps |")
    add(f"| Worst slack, layout estimate (wires, clock tree, port buffers) | {estimate['slack']} ps |")
    add(f"| Worst slack, netlist under ideal clock, wires by fan-out | {worst:.1f} ps |")
    add(f"| Total negative slack, netlist | {tns:.1f} ps |")
    failing = [e for e in endpoints if e["slack"] < 0]
    capped = " (list capped)" if endpoints and endpoints[-1]["slack"] < 0 else ""
    add(f"| Failing endpoints, netlist | {len(failing)}{capped} |")
    add(f"| Clock out of reach, aimed at what is in reach | {'yes' if estimate['relaxed'] else 'no'} |")
    add(f"| Cells, of them registers | {estimate['cells']}, {estimate['registers']} |")
    add(f"| Cell area, macros included | {design['area']:.1f} um2 |")
    add("")

    add("## Units")
    add("")
    add("| Unit | Module | Cells | Area (um2) | Sequential (um2) | Macros | Worst slack (ps) "
        "| Failing endpoints |")
    add("|---|---|---:|---:|---:|---:|---:|---:|")
    unit_rows = units + ["top"]
    for unit in unit_rows:
        module = instances.get(unit, args.top)
        figures = usage[module]
        macro_count = sum(count for name, (count, _) in figures["types"].items()
                          if name.startswith(MACRO_PREFIXES))
        cells = figures["cells"] - macro_count
        listed = endpoints if flat else by_unit.get(unit, [])
        worst_unit = f"{min(e['slack'] for e in listed):.1f}" if listed else "not listed"
        failing_unit = sum(1 for e in listed if e["slack"] < 0)
        add(f"| {unit} | {module} | {cells} | {figures['area']:.1f} | "
            f"{figures['sequential']:.1f} | {macro_count} | {worst_unit} | {failing_unit} |")
    add("")
    floor = max(e["slack"] for e in endpoints) if endpoints else 0.0
    add("Cells exclude macros. A unit marked not listed has no endpoint among the "
        f"{len(endpoints)} worst of the design, so each of its endpoints has at least "
        f"{floor:.1f} ps of slack.")
    if absent:
        add(f"Units with no cells left (outputs unread or empty): {', '.join(absent)}.")
    add("")

    if flat:
        add("## Instances")
        add("")
        add("| Instance | Worst slack (ps) | Endpoints listed | Failing endpoints |")
        add("|---|---:|---:|---:|")
        for unit in sorted(by_unit, key=lambda u: min(e["slack"] for e in by_unit[u])):
            listed = by_unit[unit]
            add(f"| {unit} | {min(e['slack'] for e in listed):.1f} | {len(listed)} | "
                f"{sum(1 for e in listed if e['slack'] < 0)} |")
        add("")
        add("The unit is flattened. Its own registers and ports are listed as top here, and the "
            "table above counts every endpoint of the unit.")
        add("")

    path_rows = unit_rows
    if flat:
        path_rows = sorted(paths_by_unit, key=lambda u: min(p["slack"] for p in paths_by_unit[u]))
    add("## Worst paths by unit")
    add("")
    add("| Unit | Slack (ps) | Levels | Startpoint | Endpoint |")
    add("|---|---:|---:|---|---|")
    for unit in path_rows:
        for item in sorted(paths_by_unit.get(unit, []), key=lambda p: p["slack"]):
            add(f"| {unit} | {item['slack']:.1f} | {item['levels']} | `{item['start']}` "
                f"| `{item['pin']}` |")
    add("")

    add("## Bank stage-5 paths")
    add("")
    stage5 = [e for e in endpoints if STAGE5_START.search(e["start"])]
    groups = defaultdict(list)
    for endpoint in stage5:
        groups[register_group(endpoint["pin"])].append(endpoint)
    if stage5:
        ranked = sorted(groups.items(), key=lambda g: min(e["slack"] for e in g[1]))
        add("Endpoints among the worst listed whose path starts at a register of the bank's "
            "stage 5, grouped by the register they end at (bank and bit index removed), "
            f"the {min(len(ranked), STAGE5_GROUPS)} worst of {len(ranked)} groups.")
        add("")
        add("| Ends at | Worst slack (ps) | Endpoints listed | Failing |")
        add("|---|---:|---:|---:|")
        for name, items in ranked[:STAGE5_GROUPS]:
            add(f"| `{name}` | {min(e['slack'] for e in items):.1f} | {len(items)} | "
                f"{sum(1 for e in items if e['slack'] < 0)} |")
    else:
        add(f"No path from a stage-5 register is among the {len(endpoints)} worst endpoints.")
    add("")

    add("## Macros")
    add("")
    add("| Unit | Macro | Count | Area (um2) |")
    add("|---|---|---:|---:|")
    totals = defaultdict(lambda: [0, 0.0])
    for unit in unit_rows:
        module = instances.get(unit, args.top)
        for name, (count, area) in sorted(usage[module]["types"].items()):
            if name.startswith(MACRO_PREFIXES):
                add(f"| {unit} | {name} | {count} | {area:.1f} |")
                totals[name][0] += count
                totals[name][1] += area
    for name, (count, area) in sorted(totals.items()):
        add(f"| all | {name} | {count} | {area:.1f} |")
    design_macros = {name: value for name, value in design["types"].items()
                     if name.startswith(MACRO_PREFIXES)}
    if {name: count for name, (count, _) in design_macros.items()} != \
            {name: value[0] for name, value in totals.items()}:
        raise ReportError("macro counts by unit do not add up to the design's")
    add("")

    add("## Memories built from flops")
    add("")
    add("| Module | Array | Depth | Width | Bits |")
    add("|---|---|---:|---:|---:|")
    for memory in memories:
        add(f"| {memory['module']} | {memory['name']} | {memory['depth']} | {memory['width']} "
            f"| {memory['bits']} |")
    add("")

    if warnings:
        add("## Warnings")
        add("")
        for warning in warnings:
            add(f"- {warning}")
        add("")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--target", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--path-count", type=int, required=True)
    args = parser.parse_args()
    try:
        text = build_report(args)
    except (ReportError, json.JSONDecodeError, OSError) as error:
        print(f"synthesis report: {error}", file=sys.stderr)
        return 1
    out = Path(args.dir) / "report.md"
    out.write_text(text + "\n")
    print(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
