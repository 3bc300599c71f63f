#!/usr/bin/env python3
"""Run the make test targets in parallel and print one summary line."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

LOG_DIR = os.path.join("build", "logs")


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            text = line.split("#", 1)
            name = text[0].strip()
            if name:
                known[name] = text[1].strip() if len(text) > 1 else ""
    return known


def read_names(path):
    if not os.path.exists(path):
        raise SystemExit(f"{path}: the list of every test is missing")
    with open(path) as handle:
        return set(handle.read().split())


def read_times(path):
    """Seconds per test name, from lines of a name and a number."""
    times = {}
    if not path or not os.path.exists(path):
        return times
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].split()
            if not text:
                continue
            if len(text) != 2:
                raise SystemExit(f"{path}:{number}: expected a test name and its seconds")
            try:
                times[text[0]] = float(text[1])
            except ValueError:
                raise SystemExit(f"{path}:{number}: '{text[1]}' is not a number of seconds")
    return times


def write_times(path, times, note=""):
    os.makedirs(os.path.dirname(path) or ".", exist_ok=True)
    with open(path + ".new", "w") as handle:
        if note:
            handle.write(f"# {note}\n")
        for name in sorted(times):
            handle.write(f"{name} {times[name]:.1f}\n")
    # Written after every test, so a run that is stopped keeps the times it has
    os.replace(path + ".new", path)


def longest_first(tests, times):
    # A test with no recorded time may be long, so it keeps its make order ahead of the timed ones
    untimed = [name for name in tests if name not in times]
    timed = sorted((name for name in tests if name in times), key=lambda name: -times[name])
    return untimed + timed


def run_one(name, log_dir, on_coverage_build):
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, name + ".txt")
    target = ("cov-test-" if on_coverage_build else "test-") + name
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(["make", "--no-print-directory", target],
                                   stdout=log, stderr=subprocess.STDOUT)
        # The usage of the test's make holds that of every process it waited for
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    return name, process.returncode, time.time() - start, usage.ru_utime + usage.ru_stime, log_path


def collect(args):
    result_line = re.compile(r"^(PASS|KNOWN|FAIL) +(\S+) +[\d.]+ s +([\d.]+) s CPU ")
    times = {}
    for path in args.tests:
        with open(path) as handle:
            for line in handle:
                match = result_line.match(line)
                if match:
                    times.setdefault(match.group(2), float(match.group(3)))
    if not times or not args.save_times:
        print("no test results found, or no --save-times file")
        return 1
    note = f" from {args.times_note}" if args.times_note else ""
    write_times(args.save_times, times, f"CPU seconds of each test, written by dv/run_tests.py{note}")
    print(f"{len(times)} tests written to {args.save_times}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--known", default="")
    parser.add_argument("--subset", action="store_true", help="a chosen list, so known failures outside it are not stale")
    parser.add_argument("--logs", default=LOG_DIR, help="folder of the test logs and of this checkout's times")
    parser.add_argument("--all", default="", help="file naming every test, of which the tests run may be a tier")
    parser.add_argument("--coverage-tests", default="",
                        help="file naming the tests that run on the coverage builds, through make cov-test-NAME")
    parser.add_argument("--save-times", default="", help="write the seconds of this run's tests to this file")
    parser.add_argument("--times-note", default="", help="the run that --save-times names in its first line")
    parser.add_argument("--times", default=os.path.join("dv", "test_times.txt"),
                        help="seconds of each test in a full run, to start the longest first")
    parser.add_argument("--collect", action="store_true",
                        help="run nothing, and write --save-times from the CPU seconds in the given outputs of earlier runs")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    if args.collect:
        return collect(args)

    if not args.tests:
        print("no tests are listed")
        return 1
    run_start = time.time()
    # A test named twice runs once, at its first place
    args.tests = list(dict.fromkeys(args.tests))
    known = read_known(args.known)
    every_test = read_names(args.all) if args.all else args.tests
    coverage_tests = read_names(args.coverage_tests) if args.coverage_tests else set()
    stray = sorted(coverage_tests - set(args.tests))
    if stray:
        print(f"tests named to run on the coverage builds but not in the run: {' '.join(stray)}")
        return 1
    unknown_names = [] if args.subset else [name for name in known if name not in every_test]
    known_outside = [name for name in known if name in every_test and name not in args.tests]

    # Times of this machine's earlier runs take the place of the listed ones
    times = read_times(args.times)
    local_times_path = os.path.join(args.logs, "times.txt")
    local_times = read_times(local_times_path)
    times.update(local_times)
    order = longest_first(args.tests, times)

    passed, failed, known_failed = [], [], []
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # The pool starts the tests in order, and each is reported as it ends
        runs = [pool.submit(run_one, name, args.logs, name in coverage_tests) for name in order]
        for run in concurrent.futures.as_completed(runs):
            name, code, seconds, cpu_seconds, log_path = run.result()
            if code == 0:
                state = "PASS"
                passed.append(name)
            elif name in known:
                state = "KNOWN"
                known_failed.append(name)
            else:
                state = "FAIL"
                failed.append(name)
            # CPU seconds order the next run, because a loaded machine stretches wall time
            local_times[name] = cpu_seconds
            cpu_total += cpu_seconds
            print(f"{state:6} {name:40} {seconds:7.1f} s {cpu_seconds:7.1f} s CPU  {log_path}", flush=True)
            write_times(local_times_path, local_times)
    if args.save_times:
        run_times = {name: local_times[name] for name in order}
        note = f" from {args.times_note}" if args.times_note else ""
        write_times(args.save_times, run_times, f"CPU seconds of each test, written by dv/run_tests.py{note}")

    for name in failed:
        print(f"--- {name}: last lines of its log")
        with open(os.path.join(args.logs, name + ".txt")) as log:
            print("".join(log.readlines()[-25:]))
    for name in known_failed:
        print(f"known failure {name}: {known[name]}")
    for name in unknown_names:
        print(f"listed as a known failure but not a test: {name}")
    if known_outside:
        print(f"{len(known_outside)} known failures not in this run: {' '.join(known_outside)}")
    print(f"{len(known_failed)} known failures, listed in the known-issues list")
    if coverage_tests:
        print(f"{len(coverage_tests)} of the tests ran on the coverage builds")
    print(f"{len(passed)} passed, {len(failed)} failed")
    wall = time.time() - run_start
    print(f"wall time {wall:.0f} s ({wall / 60:.1f} min) for {len(order)} tests on {args.jobs} jobs, "
          f"CPU time {cpu_total:.0f} s ({cpu_total / 60:.1f} min)")
    return 1 if failed or unknown_names else 0


if __name__ == "__main__":
    sys.exit(main())
