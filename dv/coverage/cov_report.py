#!/usr/bin/env python3
"""Print the line, branch and cover-point figures of a merged Verilator coverage file."""

import argparse
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
ARM_COMMENTS = {"if", "elsif", "else", "case"}
GOALS = ("lines", "branches", "points")


def read_list(path):
    with open(path) as handle:
        return [line.split("#", 1)[0].strip() for line in handle if line.split("#", 1)[0].strip()]


def parse_points(path):
    """Yield (fields, count) for every point; stop on a line that is not a point."""
    with open(path, encoding="latin-1") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: no coverage header")
    for number, line in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ValueError(f"{path}:{number}: cannot parse: {line[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise ValueError(f"{path}:{number}: point without '{key}'")
        yield fields, int(match.group(2))


def rtl_path(name):
    """Path below the repository of an RTL file, or None for a testbench file."""
    index = name.find("rtl/")
    while index > 0 and name[index - 1] != "/":
        index = name.find("rtl/", index + 1)
    return name[index:] if index >= 0 else None


def span_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    rules = []
    for number, text in enumerate(open(path), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?\s+(.+)", text)
        if not match:
            raise ValueError(f"{path}:{number}: not FILE:LINE[-LINE] REASON")
        first = int(match.group(2))
        rules.append({"file": match.group(1), "first": first, "last": int(match.group(3) or first),
                      "reason": match.group(4), "points": 0})
    return rules


def read_point_exclusions(path):
    """Cover point name to the reason it is never hit."""
    exclusions = {}
    for number, text in enumerate(open(path), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = text.partition(" ")
        if not reason.strip():
            raise ValueError(f"{path}:{number}: not NAME REASON")
        exclusions[name] = reason.strip()
    return exclusions


def read_goals(path):
    goals = set(read_list(path))
    unknown = goals - set(GOALS)
    if unknown:
        raise ValueError(f"{path}: unknown goals {sorted(unknown)}, expected {', '.join(GOALS)}")
    return goals


def percent(covered, total):
    return 100.0 * covered / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--status", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--point-exclusions", required=True,
                        help="cover points shown unreachable, each with its reason")
    parser.add_argument("--goals", required=True, help="goals met so far, which a run must keep")
    parser.add_argument("--partial", action="store_true", help="a chosen list of tests, whose figures judge no goal")
    args = parser.parse_args()
    problems = []
    goals_met = read_goals(args.goals)
    shortfalls = {}

    # TESTS
    tests = read_list(args.tests)
    known = {line.split()[0] for line in read_list(args.known)}
    passed, failed, known_failed, not_run, no_data = [], [], [], [], []
    wall_seconds, cpu_seconds = 0, 0.0
    for name in tests:
        status_path = os.path.join(args.status, name)
        if not os.path.exists(status_path):
            not_run.append(name)
            continue
        fields = open(status_path).read().split()
        if len(fields) != 3:
            raise ValueError(f"{status_path}: expected status, wall seconds and CPU seconds")
        code = int(fields[0])
        wall_seconds += int(fields[1])
        cpu_seconds += float(fields[2])
        if code == 0:
            passed.append(name)
        elif name in known:
            known_failed.append(name)
        else:
            failed.append(name)
        folder = os.path.join(args.data, name)
        has_data = os.path.isdir(folder) and any(f.endswith(".dat") for f in os.listdir(folder))
        # The self-test of the testbench models runs no RTL
        if not has_data and name != "top_selftest":
            no_data.append(name)
    print(f"tests: {len(tests)} listed, {len(passed)} passed, {len(failed)} failed, "
          f"{len(known_failed)} known failures, {len(not_run)} not run")
    print(f"tests: {wall_seconds} s of wall time and {cpu_seconds:.0f} s of CPU time, builds included")
    for name in failed:
        print(f"  FAIL {name}")
    for name in known_failed:
        print(f"  known failure {name}")
    for name in no_data:
        print(f"  no coverage data: {name}")
    if failed:
        problems.append(f"{len(failed)} tests failed")
    if not_run:
        problems.append(f"{len(not_run)} tests not run")
    if no_data:
        problems.append(f"{len(no_data)} tests without coverage data")

    # POINTS
    exclusions = read_exclusions(args.exclusions)
    lines = defaultdict(int)  # (file, line, point key) -> count
    arms = defaultdict(int)
    user = defaultdict(int)  # (module, label) -> count
    for fields, count in parse_points(args.merged):
        kind = fields["t"]
        if kind == "user":
            module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
            label = fields.get("o") or fields.get("h", "").rsplit(".", 1)[-1]
            user[(module, label)] += count
            continue
        path = rtl_path(fields["f"])
        if path is None or kind not in ("line", "branch"):
            continue
        line = int(fields["l"])
        rule = next((r for r in exclusions
                     if r["file"] == path and r["first"] <= line <= r["last"]), None)
        if rule:
            rule["points"] += 1
            continue
        key = (path, line, fields.get("n", ""), fields.get("o", ""), kind)
        if kind == "branch" or fields.get("o") in ARM_COMMENTS:
            arms[key] += count
        if kind == "line":
            for number in span_lines(fields):
                lines[(path, number, key)] += count

    # A source line is covered when every line point attached to it was hit
    line_hit = defaultdict(lambda: True)
    for (path, number, _), count in lines.items():
        line_hit[(path, number)] = line_hit[(path, number)] and count > 0

    units = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), hit in line_hit.items():
        unit = path.split("/")[1]
        units[unit][0] += hit
        units[unit][1] += 1
    for (path, *_), count in arms.items():
        unit = path.split("/")[1]
        units[unit][2] += count > 0
        units[unit][3] += 1
    if not units:
        problems.append("no RTL line points in the data")

    print()
    print(f"{'unit':10} {'lines':>17} {'branches':>17}")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        print(f"{unit:10} {figures[0]:6}/{figures[1]:<6} {percent(figures[0], figures[1]):5.1f}%"
              f" {figures[2]:6}/{figures[3]:<6} {percent(figures[2], figures[3]):5.1f}%")
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    print(f"{'RTL':10} {total[0]:6}/{total[1]:<6} {line_figure:5.1f}% {total[2]:6}/{total[3]:<6} "
          f"{branch_figure:5.1f}%")
    if line_figure < TARGET:
        shortfalls["lines"] = f"lines {line_figure:.1f}% under {TARGET:.0f}%"
    if branch_figure < TARGET:
        shortfalls["branches"] = f"branches {branch_figure:.1f}% under {TARGET:.0f}%"

    print()
    for rule in exclusions:
        print(f"excluded {rule['file']}:{rule['first']}-{rule['last']} ({rule['points']} points): "
              f"{rule['reason']}")
        if rule["points"] == 0:
            problems.append(f"exclusion {rule['file']}:{rule['first']} matches no point")

    # COVER POINTS
    # An excluded point is one shown unreachable. It is left out of the goal,
    # and a count above zero fails the run, because it contradicts the reason.
    print()
    missed = []
    point_exclusions = read_point_exclusions(args.point_exclusions)
    point_names = [entry.split()[0] for entry in read_list(args.points)]
    for name in point_exclusions:
        if name not in point_names:
            problems.append(f"point exclusion {name} names no cover point")
    for entry in read_list(args.points):
        name, module, label = entry.split()
        matches = [count for (point_module, point_label), count in user.items()
                   if point_module == module and point_label == label]
        if not matches:
            print(f"{name:32} missing from the data")
            if not args.partial:
                problems.append(f"{name} not in the data")
            missed.append(name)
            continue
        if name in point_exclusions:
            print(f"{name:32} {sum(matches):10}  excluded: {point_exclusions[name]}")
            if sum(matches) > 0:
                problems.append(f"{name} is excluded as unreachable and was hit")
            continue
        print(f"{name:32} {sum(matches):10}")
        if sum(matches) == 0:
            missed.append(name)
    if missed:
        shortfalls["points"] = f"{len(missed)} cover points not hit"

    # GOALS
    # A goal fails the run only once it is listed as met. Until then a
    # shortfall is printed and the run goes on.
    print()
    for goal in GOALS:
        if args.partial:
            print(f"goal {goal}: {shortfalls.get(goal, 'reached')} on a chosen list of tests, not judged")
        elif goal not in shortfalls:
            note = "" if goal in goals_met else f" for the first time: add '{goal}' to {args.goals}"
            print(f"goal {goal}: met{note}")
        elif goal in goals_met:
            print(f"goal {goal}: {shortfalls[goal]}, met before")
            problems.append(shortfalls[goal])
        else:
            print(f"goal {goal}: {shortfalls[goal]}, not met yet")

    print()
    for problem in problems:
        print(f"FAIL: {problem}")
    print("coverage run failed" if problems else "coverage run passed")
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"FAIL: {error}")
        sys.exit(1)
