#!/usr/bin/env python3
"""Run the make test targets in parallel and print one summary line."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time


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


def run_one(name):
    log_dir = os.path.join("build", "logs")
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, name + ".txt")
    start = time.time()
    with open(log_path, "w") as log:
        result = subprocess.run(["make", "--no-print-directory", "test-" + name],
                                stdout=log, stderr=subprocess.STDOUT)
    return name, result.returncode, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--known", default="")
    parser.add_argument("--subset", action="store_true", help="a chosen list, so known failures outside it are not stale")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    if not args.tests:
        print("no tests are listed")
        return 1
    # A test named twice runs once, at its first place
    args.tests = list(dict.fromkeys(args.tests))
    known = read_known(args.known)
    unknown_names = [] if args.subset else [name for name in known if name not in args.tests]
    passed, failed, known_failed = [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, code, seconds, log_path in pool.map(run_one, args.tests):
            if code == 0:
                state = "PASS"
                passed.append(name)
            elif name in known:
                state = "KNOWN"
                known_failed.append(name)
            else:
                state = "FAIL"
                failed.append(name)
            print(f"{state:6} {name:40} {seconds:7.1f} s  {log_path}", flush=True)

    for name in failed:
        print(f"--- {name}: last lines of its log")
        with open(os.path.join("build", "logs", name + ".txt")) as log:
            print("".join(log.readlines()[-25:]))
    for name in known_failed:
        print(f"known failure {name}: {known[name]}")
    for name in unknown_names:
        print(f"listed as a known failure but not a test: {name}")
    print(f"{len(known_failed)} known failures, listed in the known-issues list")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or unknown_names else 0


if __name__ == "__main__":
    sys.exit(main())
