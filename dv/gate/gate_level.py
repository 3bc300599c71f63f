#!/usr/bin/env python3

import argparse
import hashlib
import os
import re
import shlex
import signal
import subprocess
import sys
import time

RESULT_LINE = re.compile(
    r"^(PASS|FAIL) (\S+) seed (\d+), (\d+) cycles, (\d+) errors, (\d+) reads and (\d+) writes checked$"
)
# Lines the harness prints for a run, as opposed to the simulator's own
TRANSCRIPT_LINE = re.compile(r"^(INFO|ERROR|PASS|FAIL)\b")

RESET_LINES = {
    "start": re.compile(r"^RESET START (\d+) of (\d+) control bits unknown$"),
    "held": re.compile(r"^RESET HELD (\d+) edges, (\d+) of (\d+) output bits unknown$"),
    "result": re.compile(
        r"^RESET RESULT (PASS|FAIL): (\d+) cycles in all, (\d+) control bits checked known, (\d+) of them checked low in reset$"
    ),
    "figures": re.compile(r"^RESET FIGURES init_done_edge (-?\d+) first_ready_edge (-?\d+) credits_done_edge (-?\d+)$"),
    "credits": re.compile(r"^RESET CREDITS snoop (\d+) response (\d+) data (\d+)$"),
    "unknown": re.compile(r"^RESET UNKNOWN (\d+) of (\d+) output bits after (\d+) edges$"),
    "errors": re.compile(r"^RESET ERRORS (\d+)$"),
}


class Run:
    def __init__(self, name, log):
        self.name = name
        self.log = log
        self.returncode = None
        self.seconds = 0.0
        self.text = ""
        self.problem = ""


# A run that cannot start or times out has a problem, as has one that exits non-zero.
# Each run has a process group of its own, so that a time-out ends the shell's children too.
def run(name, command, cwd, log, timeout, shell=False):
    result = Run(name, log)
    start = time.monotonic()
    with open(log, "w") as out:
        try:
            proc = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, shell=shell,
                                    start_new_session=True)
            try:
                result.returncode = proc.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                result.problem = f"timed out after {timeout} s"
        except OSError as error:
            result.problem = f"could not start: {error}"
    result.seconds = time.monotonic() - start
    with open(log, errors="replace") as text:
        result.text = text.read()
    if not result.problem and result.returncode != 0:
        result.problem = f"exit status {result.returncode}"
    return result


def test_result(run_record, test, seed):
    lines = [m for m in (RESULT_LINE.match(line) for line in run_record.text.splitlines()) if m]
    if len(lines) != 1:
        run_record.problem = run_record.problem or f"{len(lines)} result lines in {run_record.log}, expected 1"
        return None
    match = lines[0]
    if match.group(2) != test or int(match.group(3)) != seed:
        run_record.problem = run_record.problem or f"result line names {match.group(2)} seed {match.group(3)}"
        return None
    return {
        "verdict": match.group(1),
        "cycles": int(match.group(4)),
        "errors": int(match.group(5)),
        "reads": int(match.group(6)),
        "writes": int(match.group(7)),
    }


def transcript(run_record):
    return [line for line in run_record.text.splitlines() if TRANSCRIPT_LINE.match(line)]


def reset_result(run_record):
    found = {}
    for line in run_record.text.splitlines():
        for key, pattern in RESET_LINES.items():
            match = pattern.match(line)
            if match:
                if key in found:
                    run_record.problem = run_record.problem or f"two RESET {key} lines in {run_record.log}"
                found[key] = match.groups()
    missing = [key for key in RESET_LINES if key not in found]
    if missing:
        run_record.problem = run_record.problem or f"no RESET {', '.join(missing)} line in {run_record.log}"
        return None
    return found


def digest(path):
    hash_value = hashlib.sha256()
    with open(path, "rb") as data:
        for block in iter(lambda: data.read(1 << 20), b""):
            hash_value.update(block)
    return hash_value.hexdigest()[:12]


def main():
    parser = argparse.ArgumentParser(description="Gate-level checks of the small block's netlist")
    parser.add_argument("--dir", required=True, help="run folder for logs and the report")
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--timeout", type=int, required=True, help="seconds for each run")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--netlist-simv", required=True, help="top-level bench built on the netlist")
    parser.add_argument("--rtl-simv", required=True, help="top-level bench built on the RTL")
    parser.add_argument("--run-args", default="", help="arguments added to both bench runs")
    parser.add_argument("--reset-command", required=True, help="shell command that runs the reset testbench")
    parser.add_argument("--target", required=True, help="make target named in the report")
    args = parser.parse_args()

    os.makedirs(args.dir, exist_ok=True)
    failures = []

    for path in (args.netlist, args.netlist_simv, args.rtl_simv):
        if not os.path.isfile(path):
            failures.append(f"missing {path}")
    if failures:
        for text in failures:
            print(f"gate-level: {text}")
        return 1
    netlist_digest = digest(args.netlist)

    # NETLIST TEST, AND THE SAME TEST ON THE RTL
    bench_args = [args.test, "--seed", str(args.seed)] + shlex.split(args.run_args)
    runs = {}
    results = {}
    for name, simv in (("netlist", args.netlist_simv), ("rtl", args.rtl_simv)):
        simv = os.path.abspath(simv)
        log = os.path.join(args.dir, f"{name}_test.log")
        label = "RTL" if name == "rtl" else name
        print(f"gate-level: {args.test} seed {args.seed} on the {label}, log {log}", flush=True)
        runs[name] = run(name, [simv] + bench_args, os.path.dirname(simv), log, args.timeout)
        results[name] = test_result(runs[name], args.test, args.seed)

    netlist_problems = []
    for name in ("netlist", "rtl"):
        record, result = runs[name], results[name]
        if record.problem:
            netlist_problems.append(f"{name} run: {record.problem}")
        elif result["verdict"] != "PASS" or result["errors"]:
            netlist_problems.append(f"{name} run: {result['verdict']} with {result['errors']} errors")
    differences = []
    if results["netlist"] and results["rtl"]:
        for key in ("cycles", "reads", "writes"):
            if results["netlist"][key] != results["rtl"][key]:
                differences.append(f"{key} {results['netlist'][key]} on the netlist, {results['rtl'][key]} on the RTL")
        gate_lines, rtl_lines = transcript(runs["netlist"]), transcript(runs["rtl"])
        if gate_lines != rtl_lines:
            first = next(
                (n for n, (a, b) in enumerate(zip(gate_lines, rtl_lines)) if a != b), min(len(gate_lines), len(rtl_lines))
            )
            differences.append(
                f"transcripts part at line {first + 1} of {len(gate_lines)} (netlist) and {len(rtl_lines)} (RTL)"
            )
    netlist_problems += differences
    netlist_pass = not netlist_problems
    transcript_lines = len(transcript(runs["netlist"]))

    # RESET FROM UNKNOWN STATE
    reset_log = os.path.join(args.dir, "reset.log")
    print(f"gate-level: reset from unknown state on the netlist, log {reset_log}", flush=True)
    reset_run = run("reset", args.reset_command, os.getcwd(), reset_log, args.timeout, shell=True)
    reset = reset_result(reset_run)
    reset_problems = []
    if reset_run.problem:
        reset_problems.append(reset_run.problem)
    if reset and (reset["result"][0] != "PASS" or int(reset["errors"][0]) != 0):
        reset_problems.append(f"testbench reports {reset['result'][0]} with {reset['errors'][0]} errors")
    reset_pass = not reset_problems

    # REPORT
    def figure(result, key):
        return f"{result[key]:,}" if result else "none"

    lines = [
        "# Gate-level checks of the small build",
        "",
        f"Measured by `{args.target}` on the netlist with digest {netlist_digest} (SHA-256, first 12 digits).",
        "",
        "## Top-level test on the netlist",
        "",
        f"Test `{args.test}` with seed {args.seed}, the same bench and arguments on both.",
        "",
        "| Figure | Netlist | RTL |",
        "|---|---:|---:|",
    ]
    for key, label in (("verdict", "Result"), ("cycles", "Cycles"), ("reads", "Reads checked"),
                       ("writes", "Writes checked"), ("errors", "Errors")):
        cells = []
        for name in ("netlist", "rtl"):
            result = results[name]
            cells.append(result["verdict"] if result and key == "verdict" else figure(result, key))
        lines.append(f"| {label} | {cells[0]} | {cells[1]} |")
    lines.append(f"| Wall time | {runs['netlist'].seconds:.0f} s | {runs['rtl'].seconds:.0f} s |")
    lines += [
        "",
        f"Harness transcript lines compared: {transcript_lines}, "
        + ("identical." if not differences else "different."),
        "",
        f"Check: {'PASS' if netlist_pass else 'FAIL'}" + ("" if netlist_pass else f" ({'; '.join(netlist_problems)})"),
        "",
        "## Reset from unknown state",
        "",
    ]
    if reset:
        start_unknown, control_bits = reset["start"]
        held_edges, held_unknown, output_bits = reset["held"]
        _, cycles, known_bits, low_bits = reset["result"]
        init_edge, ready_edge, credits_edge = (edge if edge != "-1" else "none" for edge in reset["figures"])
        snoop, response, data = reset["credits"]
        after_unknown, _, watched = reset["unknown"]
        lines += [
            "| Figure | Value |",
            "|---|---:|",
            f"| Cycles simulated | {cycles} |",
            f"| Control bits unknown before reset | {start_unknown} of {control_bits} |",
            f"| Control bits checked known in and after reset | {known_bits} |",
            f"| Control bits checked low in reset | {low_bits} |",
            f"| Reset held | {held_edges} edges |",
            f"| STATUS.INIT_DONE first read set, edges after rst_ni rises | {init_edge} |",
            f"| First ready or credit, edge | {ready_edge} |",
            f"| H2D credits returned (snoop, response, data) | {snoop}, {response}, {data} |",
            f"| Last initial credit, edge | {credits_edge} |",
            f"| Output bits unknown in reset | {held_unknown} of {output_bits} |",
            f"| Output bits unknown {watched} edges after reset | {after_unknown} of {output_bits} |",
            f"| Wall time | {reset_run.seconds:.0f} s |",
            "",
        ]
    lines += [f"Check: {'PASS' if reset_pass else 'FAIL'}" + ("" if reset_pass else f" ({'; '.join(reset_problems)})"), ""]
    with open(os.path.join(args.dir, "report.md"), "w") as report:
        report.write("\n".join(lines))

    for name, passed, problems in (("netlist test", netlist_pass, netlist_problems),
                                   ("reset from unknown state", reset_pass, reset_problems)):
        print(f"gate-level: {name} {'PASS' if passed else 'FAIL'}" + ("" if passed else f": {'; '.join(problems)}"))
    if results["netlist"] and results["rtl"]:
        print(
            "gate-level: {} seed {}: netlist {:,} cycles, {:,} reads, {:,} writes; RTL {:,} cycles, {:,} reads, {:,} writes".format(
                args.test, args.seed, results["netlist"]["cycles"], results["netlist"]["reads"],
                results["netlist"]["writes"], results["rtl"]["cycles"], results["rtl"]["reads"],
                results["rtl"]["writes"]))
    if reset:
        print("gate-level: reset {} cycles, {} control bits checked known, credits {}/{}/{}".format(
            reset["result"][1], reset["result"][2], *reset["credits"]))
    print(f"gate-level: report in {os.path.join(args.dir, 'report.md')}")
    return 0 if netlist_pass and reset_pass else 1


if __name__ == "__main__":
    sys.exit(main())
