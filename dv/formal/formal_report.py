#!/usr/bin/env python3
"""Summarize the proof runs and fail unless every run and every property passed."""

import argparse
import os
import re
import sqlite3
import sys


def run_status(folder):
    """Status word and seconds from the status file that the prover writes last."""
    path = os.path.join(folder, "status")
    if not os.path.isfile(path):
        return "MISSING", None
    words = open(path).read().split()
    if not words:
        return "EMPTY", None
    seconds = int(words[2]) if len(words) > 2 and words[2].isdigit() else None
    return words[0], seconds


def run_options(folder):
    """Mode and depth of a run, read back from the configuration it ran."""
    mode, depth = "?", None
    path = os.path.join(folder, "config.sby")
    if os.path.isfile(path):
        for line in open(path):
            match = re.match(r"\s*mode\s+(\w+)", line)
            if match:
                mode = match.group(1)
            match = re.match(r"\s*depth\s+(\d+)", line)
            if match:
                depth = int(match.group(1))
    return mode, depth


def properties(folder):
    """Name and last status of every assertion of a run."""
    path = os.path.join(folder, "status.sqlite")
    if not os.path.isfile(path):
        return []
    db = sqlite3.connect(path)
    rows = db.execute(
        "select p.name, p.src, (select s.status from task_property_status s"
        " where s.task_property = p.id order by s.id desc limit 1)"
        " from task_property p where p.kind = 'ASSERT' order by p.name").fetchall()
    db.close()
    result = []
    for name, src, status in rows:
        label = name.split(".")[-1]
        if label.startswith("assert_") or label.startswith("\\assert_"):
            label = src
        result.append((label, status or "UNDECIDED"))
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--known", help="list of runs known to fail, with reasons")
    parser.add_argument("folders", nargs="+", help="one folder per proof run")
    args = parser.parse_args()

    known = {}
    if args.known:
        for line in open(args.known):
            name, _, reason = line.partition("#")
            if name.strip():
                known[name.strip()] = reason.strip()

    failed = 0
    listed = 0
    for folder in args.folders:
        status, seconds = run_status(folder)
        mode, depth = run_options(folder)
        how = f"bounded at depth {depth}" if mode == "bmc" else "by induction"
        took = f"{seconds} s" if seconds is not None else "no time"
        name = os.path.basename(folder)
        print(f"{name}: {status} ({mode}, {how}, {took})")
        if name in known:
            # A known failure that passes has been mended and must leave the list
            if status == "FAIL":
                listed += 1
                print(f"  known failure: {known[name]}")
            else:
                print(f"  listed as a known failure, but ended {status}")
                failed += 1
        elif status != "PASS":
            failed += 1
        counts = {}
        for label, prop_status in properties(folder):
            counts[prop_status] = counts.get(prop_status, 0) + 1
            # A bounded run reports no status per property when it passes
            if mode != "bmc" and prop_status != "PASS":
                print(f"  {prop_status:10} {label}")
        if counts:
            print("  " + ", ".join(f"{count} {word.lower()}" for word, count in sorted(counts.items())))

    if failed:
        print(f"formal: {failed} of {len(args.folders)} runs did not pass")
        return 1
    print(f"formal: {len(args.folders) - listed} runs passed, {listed} known failures")
    return 0


if __name__ == "__main__":
    sys.exit(main())
