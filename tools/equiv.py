#!/usr/bin/env python3

import argparse
import json
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

# FINDINGS OF THE REFERENCE
# Every kind that gatesyn ref can name gets one action. Names in use are
# counted. Where the reference holds x, the job lets the netlist take any value
# there (golden_x: dont_care). Left-out start values, delays and assertions
# are listed. A kind for which the job has no setting stops the proof, and so
# does a kind this script does not know.
NAME_KINDS = {"wire", "memory", "module", "file", "box"}
DONT_CARE_KINDS = {"x", "z", "undriven", "full_case", "parallel_case"}
NOTE_KINDS = {
    "init": "start values are dropped from the reference, and the proof lets the RTL power up in any state",
    "timing": "delays are dropped from the reference",
    "checks": "assertions are dropped from the reference",
    "warning": "a warning of the reference writer, listed for reading",
}
STOP_KINDS = {
    "stop": "no reference was written",
    "latch": "a latch, which the elaboration check refuses",
    "async": "an asynchronous control the job has no setting for",
    "case_equality": "a case equality, which the job has no setting for",
    "library": "a library cell the job has no setting for",
}
DONT_CARE_ACTION = "golden_x: dont_care, so the netlist may take any value where the RTL leaves x"

CHECKER_EXITS = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "netlist refused",
    4: "job, library or reference refused",
    5: "the checker could not run",
}

# The checker gets this long past its own wall budget before it is stopped
GRACE_S = 300


class EquivError(Exception):
    pass


def quoted(text):
    return "'" + text.replace("'", "''") + "'"


def yaml_list(items):
    return "[" + ", ".join(quoted(item) for item in items) + "]"


def read_findings(path):
    if not path.is_file():
        raise EquivError(f"{path}: missing findings of the reference")
    findings = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        kind, _, place = line.partition(" ")
        if kind not in NAME_KINDS | DONT_CARE_KINDS | set(NOTE_KINDS) | set(STOP_KINDS):
            raise EquivError(f"{path}:{number}: unknown kind of finding: {line!r}")
        findings.setdefault(kind, []).append(place.strip())
    return findings


def read_design_list(path):
    if not path.is_file():
        raise EquivError(f"{path}: missing design list of the layout synthesis (SYNTH_LAYOUT=1)")
    params = []
    files = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "-G" and len(words) == 2:
            params.append(words[1])
        elif words[0] == "-I" and len(words) == 2:
            continue
        elif len(words) == 1 and not words[0].startswith("-"):
            files += 1
        else:
            raise EquivError(f"{path}:{number}: line not understood: {line!r}")
    if files == 0:
        raise EquivError(f"{path}: no source files")
    return params


# The command runs in a process group of its own, so that a time-out ends it
# with everything it started
def run_timed(command, cwd, output, limit=None):
    stopped = threading.Event()

    def stop():
        stopped.set()
        os.killpg(process.pid, signal.SIGKILL)

    start = time.monotonic()
    with open(output, "w") as stream:
        process = subprocess.Popen(
            command, cwd=cwd, stdout=stream, stderr=subprocess.STDOUT, start_new_session=True
        )
        timer = threading.Timer(limit, stop) if limit else None
        if timer:
            timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            if timer:
                timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return {
        "exit": process.returncode,
        "wall_s": time.monotonic() - start,
        "cpu_s": usage.ru_utime + usage.ru_stime,
        "peak_mb": usage.ru_maxrss / 1024,
        "timed_out": stopped.is_set(),
    }


# A hard link saves copying the stages of a large unit, and the checker takes
# it as a plain file
def link_or_copy(source, target):
    try:
        os.link(source, target)
    except OSError:
        shutil.copyfile(source, target)
    return target


def write_job(path, args, golden_x):
    libs = [os.path.realpath(lib) for lib in args.cell_libs + args.macro_libs]
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/netlist.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: {quoted(args.unit)}",
        f"verilog_design2_top: {quoted(args.unit)}",
        f"liberty_files: {yaml_list(libs)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        "controls: plain",
        f"clock: {yaml_list([args.clock])}",
        "hints: ['in/stages']",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
        f"budget_wall_s: {args.wall}",
        f"budget_rss_gb: {args.mem_gb}",
        f"threads: {args.threads}",
    ]
    path.write_text("\n".join(lines) + "\n")


def read_checker_report(path):
    if not path.is_file():
        raise EquivError(f"{path}: the checker wrote no report")
    try:
        report = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise EquivError(f"{path}: not JSON: {error}")
    for key in ("verdict", "exit_code", "claim", "designs", "comparison", "counted"):
        if key not in report:
            raise EquivError(f"{path}: no '{key}' in the checker's report")
    return report


def figure(value, digits=1):
    return f"{value:,.{digits}f}"


def write_report(args, state):
    out = []
    out.append(f"# Equivalence of {args.unit}, small build")
    out.append("")
    version = state.get("version", "the equivalence checker")
    out.append(
        f"Measured by `{args.target}` with {version}, on the netlist "
        f"`{args.netlist}` against a reference written from the unit's RTL."
    )
    out.append("")
    out.append("| Figure | Value |")
    out.append("|---|---|")
    out.append(f"| Result | {state['result']} |")
    if "checker" in state:
        checker = state["checker"]
        out.append(f"| Checker exit | {checker['exit']} ({CHECKER_EXITS.get(checker['exit'], 'unknown code')}) |")
    if "report" in state:
        report = state["report"]
        counted = report["counted"]
        stores = counted.get("stores", ["?", "?"])
        out.append(f"| Verdict | {report['verdict']} |")
        out.append(f"| Outputs compared | {counted.get('outputs_compared', '?')} |")
        out.append(f"| Macro pins compared | {counted.get('box_pins_compared', '?')} |")
        out.append(f"| Register bits, reference and netlist | {stores[0]}, {stores[1]} |")
    if "params" in state:
        out.append(f"| Parameters | {', '.join(state['params']) or 'none'} |")
    if "reference" in state:
        out.append(f"| Reference written in | {figure(state['reference']['wall_s'])} s |")
    if "checker" in state:
        checker = state["checker"]
        out.append(f"| Proof wall time | {figure(checker['wall_s'])} s |")
        out.append(f"| Proof CPU time | {figure(checker['cpu_s'])} s |")
        out.append(f"| Proof peak memory | {figure(checker['peak_mb'], 0)} MB |")
    out.append(f"| Budget | {args.wall} s, {args.mem_gb} GB, {args.threads} threads |")
    out.append("")

    if "report" in state:
        report = state["report"]
        out.append("## Verdict")
        out.append("")
        out.append(report["claim"] or report.get("why", ""))
        out.append("")
        differences = report["comparison"].get("differences", [])
        if differences:
            out.append("## Differences")
            out.append("")
            out.append("| Reference | Netlist | Frames |")
            out.append("|---|---|---:|")
            for difference in differences:
                out.append(
                    f"| `{difference.get('golden', '?')}` | `{difference.get('candidate', '?')}` "
                    f"| {difference.get('frames', '?')} |"
                )
            out.append("")

    if "findings" in state:
        findings = state["findings"]
        out.append("## Findings of the reference")
        out.append("")
        out.append("| Kind | Count | Action |")
        out.append("|---|---:|---|")
        for kind in sorted(findings):
            if kind in NAME_KINDS:
                action = "names in use, none"
            elif kind in DONT_CARE_KINDS:
                action = DONT_CARE_ACTION
            elif kind in NOTE_KINDS:
                action = NOTE_KINDS[kind]
            else:
                action = "proof stopped: " + STOP_KINDS[kind]
            out.append(f"| {kind} | {len(findings[kind])} | {action} |")
        out.append("")
        listed = [kind for kind in sorted(findings) if kind not in NAME_KINDS]
        for kind in listed:
            for place in findings[kind]:
                out.append(f"- {kind}: {place}")
        if listed:
            out.append("")

    if "job" in state:
        out.append("## Job")
        out.append("")
        out.append("```")
        out.append(state["job"].rstrip())
        out.append("```")
        out.append("")

    (args.dir / "report.md").write_text("\n".join(out) + "\n")


def prove(args, state):
    # The checker refuses inputs in its own folder and paths through links
    if args.dir.exists():
        shutil.rmtree(args.dir)
    inputs = args.dir / "in"
    inputs.mkdir(parents=True)
    folder = args.dir.resolve()

    design_list = args.synth_dir / "design.f"
    stages = args.synth_dir / "stages"
    state["params"] = read_design_list(design_list)
    if not (stages / "hints.lec").is_file():
        raise EquivError(f"{stages}: missing stages of the layout synthesis (SYNTH_LAYOUT=1)")
    if not args.netlist.is_file():
        raise EquivError(f"{args.netlist}: missing routed netlist")

    # REFERENCE
    command = [args.ref_tool, "ref", "--top", args.unit]
    for lib in args.cell_libs + args.macro_libs:
        command += ["--lib", lib]
    command += ["-o", str(inputs / "ref.v"), "--findings", str(inputs / "findings.txt")]
    command += ["-f", str(design_list)]
    state["reference"] = run_timed(command, None, args.dir / "reference.log")
    if state["reference"]["exit"] != 0:
        raise EquivError(f"the reference writer failed (exit {state['reference']['exit']}), see {args.dir / 'reference.log'}")
    findings = read_findings(inputs / "findings.txt")
    state["findings"] = findings
    stops = [kind for kind in findings if kind in STOP_KINDS]
    if stops:
        raise EquivError("the reference names " + ", ".join(f"{kind} ({STOP_KINDS[kind]})" for kind in sorted(stops)))
    for name in ("ref.v", "ref.v.boxes"):
        if not (inputs / name).is_file():
            raise EquivError(f"{inputs / name}: not written")

    # JOB
    link_or_copy(args.netlist, inputs / "netlist.v")
    shutil.copytree(stages, inputs / "stages", copy_function=link_or_copy)
    golden_x = "dont_care" if any(kind in DONT_CARE_KINDS for kind in findings) else "free"
    write_job(folder / "job.yaml", args, golden_x)
    state["job"] = (folder / "job.yaml").read_text()

    # PROOF
    version = subprocess.run([args.checker, "--version"], capture_output=True, text=True)
    if version.returncode == 0 and version.stdout.strip():
        state["version"] = " ".join(version.stdout.split()[:2])
    checker = run_timed(
        [args.checker, "--config", "job.yaml"], folder, folder / "eqcheck.out", limit=args.wall + GRACE_S
    )
    state["checker"] = checker
    if checker["timed_out"]:
        raise EquivError(f"the checker was stopped after {figure(checker['wall_s'])} s, past its budget")
    report = read_checker_report(folder / "report.json")
    state["report"] = report
    if checker["exit"] != report["exit_code"]:
        raise EquivError(f"the checker exited {checker['exit']} but its report says {report['exit_code']}")
    if checker["exit"] != 0 or report["verdict"] != "EQUIVALENT":
        why = report.get("why") or report["verdict"]
        raise EquivError(f"{CHECKER_EXITS.get(checker['exit'], 'unknown exit')} (exit {checker['exit']}): {why}")

    notes = []
    if golden_x == "dont_care":
        notes.append("x of the RTL taken as don't care")
    listed = sum(len(findings[kind]) for kind in findings if kind in NOTE_KINDS)
    if listed:
        notes.append(f"{listed} findings listed")
    counted = report["counted"]
    stores = counted.get("stores", [0, 0])
    summary = (
        f"PASS {args.unit}: netlist proved equal to its RTL, "
        f"{counted.get('outputs_compared', 0)} outputs, {counted.get('box_pins_compared', 0)} macro pins, "
        f"{stores[1]} registers, {figure(checker['wall_s'])} s, {figure(checker['peak_mb'], 0)} MB"
    )
    if notes:
        summary += " (" + "; ".join(notes) + ")"
    return summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--dir", type=Path, required=True, help="working folder of the proof")
    parser.add_argument("--synth-dir", type=Path, required=True, help="folder of the layout synthesis")
    parser.add_argument("--netlist", type=Path, required=True, help="routed netlist")
    parser.add_argument("--cell-libs", nargs="+", required=True)
    parser.add_argument("--macro-libs", nargs="*", default=[])
    parser.add_argument("--clock", required=True)
    parser.add_argument("--ref-tool", required=True)
    parser.add_argument("--checker", required=True)
    parser.add_argument("--wall", type=int, required=True, help="wall budget of the proof in seconds")
    parser.add_argument("--mem-gb", type=int, required=True)
    parser.add_argument("--threads", type=int, required=True)
    parser.add_argument("--target", required=True, help="make target named in the report")
    args = parser.parse_args()

    state = {}
    try:
        summary = prove(args, state)
        state["result"] = "proved equal"
        status = 0
    except (EquivError, OSError) as error:
        summary = f"FAIL {args.unit}: {error}"
        state["result"] = f"not proved: {error}"
        status = 1
    args.dir.mkdir(parents=True, exist_ok=True)
    write_report(args, state)
    (args.dir / "result.txt").write_text(summary + "\n")
    print(summary)
    return status


if __name__ == "__main__":
    sys.exit(main())
