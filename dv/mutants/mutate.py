#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run them against their tests."""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys

TABLE = os.path.join("dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]
PROOFS = os.path.join("dv", "mutants", "equiv", "proofs.tsv")
WAIVER_LIMIT = 2

# Fault operators, tried in this order on a drawn line; the first that applies is used.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"\+ *1\b", "- 1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|count|ptr|full|empty|grant|gnt|pending|busy|hit|match|"
    r"credit|free|lock|replay|park|stall|advance)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|"
                  r"typedef|function|endfunction|package|endpackage|\)|\(|end\b|begin\b)")
SYNTHESIS_DEFINES = ("SYNTHESIS", "HDC_RAM_ARRAYS")
ASSERTION = re.compile(r"HDC_ASSERT|HDC_COVER|assert|\$error|\$fatal|\$display")
FOR_HEADER = re.compile(r"\bfor\s*\(")


def blank_for_headers(code):
    """The code with every for header blanked, so no operator lands in a loop's bounds.

    A loop bound moved by one either runs an index past its array, which does not build,
    or is a fault of the loop rather than of the logic it repeats.
    """
    masked = list(code)
    for match in FOR_HEADER.finditer(code):
        depth = 0
        for index in range(match.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                break
        masked[match.start():index + 1] = " " * (index + 1 - match.start())
    return "".join(masked)


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        rows = [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]
    return rows


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL.\n")
        handle.write("# Rows are drawn by dv/mutants/mutate.py draw and never edited by hand.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def candidate_lines(files):
    lines = []
    for path in files:
        with open(path) as handle:
            in_block_comment = False
            simulation_only = []  # stack of flags: inside a branch that synthesis skips
            for number, text in enumerate(handle, start=1):
                stripped = text.strip()
                directive = re.match(r"`(ifdef|ifndef|else|endif)\b\s*(\w*)", stripped)
                if directive:
                    word, name = directive.groups()
                    if word in ("ifdef", "ifndef"):
                        simulation_only.append((word == "ifndef") == (name in SYNTHESIS_DEFINES))
                    elif word == "else" and simulation_only:
                        simulation_only[-1] = not simulation_only[-1]
                    elif word == "endif" and simulation_only:
                        simulation_only.pop()
                    continue
                if any(simulation_only):
                    continue
                if "/*" in stripped:
                    in_block_comment = True
                if in_block_comment:
                    if "*/" in stripped:
                        in_block_comment = False
                    continue
                if not stripped or SKIP.match(stripped) or ASSERTION.search(stripped):
                    continue
                code = blank_for_headers(stripped.split("//", 1)[0])
                if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    lines.append((path, number, text.rstrip("\n"), kind))
    return lines


def shuffled(items, seed):
    """Order the candidates with shuf, seeded so a draw can be repeated."""
    text = "\n".join(str(index) for index in range(len(items)))
    seed_file = os.path.join("build", "mutants", f"seed-{seed}")
    os.makedirs(os.path.dirname(seed_file), exist_ok=True)
    with open(seed_file, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    order = subprocess.run(["shuf", f"--random-source={seed_file}"], input=text,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


def mutate_text(text):
    code, sep, comment = text.partition("//")
    searched = blank_for_headers(code)
    for kind, pattern, replacement in OPERATORS:
        match = re.search(pattern, searched)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return kind, new_code + sep + comment
    return None, None


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files = sorted(f for pattern in args.files for f in sorted(_glob(pattern)))
    if not files:
        print(f"no RTL files match {args.files}")
        return 1
    candidates = [c for c in candidate_lines(files) if (c[0], str(c[1])) not in taken]
    wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    added = 0
    for path, number, text, kind in shuffled(candidates, args.seed):
        if wanted[kind] == 0:
            continue
        operator, new = mutate_text(text)
        if operator is None:
            continue
        rows.append({"id": str(next_id), "unit": args.unit, "file": path, "line": str(number),
                     "kind": kind, "old": text.strip(), "new": new.strip(),
                     "test": args.test, "note": ""})
        next_id += 1
        wanted[kind] -= 1
        added += 1
        if not any(wanted.values()):
            break
    write_table(rows)
    print(f"added {added} rows for {args.unit}")
    return 0 if added == args.count else 1


def locate(row, lines):
    """Index of the row's line in lines, or None when it is gone."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    # Edits above the line move it; a line that still stands once in its file is the same line.
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def mutant_root(row):
    return os.path.abspath(os.path.join("build", "mutants", "m" + row["id"]))


def build_check(row, root, log):
    """Whether the mutant copy in root passes the build check, its output going to log."""
    result = subprocess.run(["make", "--no-print-directory", "mutant-build-check", f"MUTANT_FILE={row['file']}"],
                            cwd=root, stdout=log, stderr=subprocess.STDOUT)
    return result.returncode == 0


def builds(row):
    """Whether the row's mutant passes the build check on a copy of the committed tree."""
    root = mutant_root(row)
    if apply_to_copy(row, root):
        return False
    with open(os.path.join(root, "mutant.txt"), "w") as log:
        return build_check(row, root, log)


def prune(args):
    """Drop the rows whose line is gone, and the named rows whose mutant does not build: the two ways a row leaves."""
    rows = read_table()
    kept = []
    for row in rows:
        with open(row["file"]) as handle:
            lines = handle.readlines()
        if locate(row, lines) is None:
            print(f"mutant {row['id']:>3} {row['unit']:10} {row['file']}:{row['line']}: line gone, row leaves")
        elif row["id"] in args.check_build and not builds(row):
            print(f"mutant {row['id']:>3} {row['unit']:10} {row['file']}:{row['line']}: does not build, row leaves")
        else:
            kept.append(row)
    write_table(kept)
    return 0


def update_row(row_id, field, value_of):
    """Set one field of one row to value_of(its old value)."""
    rows = read_table()
    for row in rows:
        if row["id"] == row_id:
            row[field] = value_of(row[field])
            write_table(rows)
            return 0
    print(f"no row {row_id}")
    return 1


def addtest(args):
    """Name one more test for a row, the one that catches a mutant its first test missed."""
    return update_row(args.id, "test", lambda tests: (tests + " " + args.test).strip())


def note(args):
    """Record why a survivor is waived or how it was proved equivalent."""
    return update_row(args.id, "note", lambda _: args.text)


def _glob(pattern):
    import glob
    return glob.glob(pattern, recursive=True)


def apply_to_copy(row, root):
    """Copy the committed tree, so a mutant runs against what CI sees."""
    if os.path.exists(root):
        shutil.rmtree(root)
    os.makedirs(root)
    archive = subprocess.run(["git", "archive", "HEAD"], capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", root], input=archive, check=True)
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = locate(row, lines)
    if index is None:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None


def read_proofs():
    """Row id to the script that proves its mutant equivalent."""
    proofs = {}
    with open(PROOFS) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                row_id, script = line.split()
                proofs[row_id] = script
    return proofs


def unit(args):
    """Write the row's file with its fault applied and its module renamed, for a miter."""
    rows = [row for row in read_table() if row["id"] == args.id]
    if not rows:
        print(f"no row {args.id}")
        return 1
    row = rows[0]
    with open(row["file"]) as handle:
        lines = handle.readlines()
    index = locate(row, lines)
    if index is None:
        print(f"mutant {row['id']}: line gone")
        return 1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    renamed = 0
    for number, text in enumerate(lines):
        if re.match(rf"^module {module}\b", text):
            lines[number] = text.replace(module, module + args.suffix, 1)
            renamed += 1
    if renamed != 1:
        print(f"mutant {row['id']}: module {module} not found once in {row['file']}")
        return 1
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w") as handle:
        handle.writelines(lines)
    return 0


def prove(script, timeout):
    """Run one proof script from the top of the tree; only exit status 0 is a proof."""
    log_path = os.path.abspath(os.path.join("build", "mutants", "proof-" + script.replace("/", "_") + ".txt"))
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(["sh", script], stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"proof {script} timed out, undecided"
    if result.returncode != 0:
        return f"proof {script} failed or undecided, see {log_path}"
    return f"proved equivalent by {script}"


def run_one(row, timeout):
    root = mutant_root(row)
    problem = apply_to_copy(row, root)
    if problem:
        return row, problem
    log_path = os.path.join(root, "mutant.txt")
    with open(log_path, "w") as log:
        if not build_check(row, root, log):
            return row, "does not build"
        # A row may name several tests; the first that fails kills the mutant.
        for test in row["test"].split():
            try:
                result = subprocess.run(["make", "--no-print-directory", "test-" + test],
                                        cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=timeout)
            except subprocess.TimeoutExpired:
                return row, f"survived (wall-clock time-out in {test}, no kill)"
            if result.returncode != 0:
                return row, f"killed by {test}"
    return row, "survived"


def run(args):
    rows = [row for row in read_table() if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("no mutants to run")
        return 1
    proofs = read_proofs()
    waived = [row["id"] for row in read_table() if row["note"].startswith("waived")]
    failed = 0
    if len(waived) > WAIVER_LIMIT:
        print(f"rows {' '.join(waived)} are waived, more than the limit of {WAIVER_LIMIT}")
        failed += 1
    proved = {}
    survivors = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(lambda r: run_one(r, args.timeout), rows):
            passed = outcome.startswith("killed")
            # A survivor counts as equivalent only when its proof script passes in this run.
            if outcome == "survived" and row["id"] in proofs:
                script = proofs[row["id"]]
                if script not in proved:
                    proved[script] = prove(script, args.proof_timeout)
                outcome = "survived, " + proved[script]
                passed = proved[script].startswith("proved")
            elif outcome == "survived":
                passed = row["note"].startswith("waived")
            print(f"mutant {row['id']:>3} {row['unit']:10} {row['file']}:{row['line']} "
                  f"{row['test']}: {outcome}{' (' + row['note'] + ')' if row['note'] else ''}",
                  flush=True)
            if not passed:
                survivors += 1
    failed += survivors
    print(f"{len(rows) - survivors} passed, {survivors} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--files", nargs="+", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    prune_parser = sub.add_parser("prune")
    prune_parser.add_argument("--check-build", nargs="*", default=[], help="ids of rows to build, each dropped if it fails")
    note_parser = sub.add_parser("note")
    note_parser.add_argument("--id", required=True)
    note_parser.add_argument("--text", required=True)
    addtest_parser = sub.add_parser("addtest")
    addtest_parser.add_argument("--id", required=True)
    addtest_parser.add_argument("--test", required=True)
    unit_parser = sub.add_parser("unit")
    unit_parser.add_argument("--id", required=True)
    unit_parser.add_argument("--out", required=True)
    unit_parser.add_argument("--suffix", default="_mutant")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="*", default=[])
    run_parser.add_argument("--ids", nargs="*", default=[], help="ids of rows to run, all rows of the units when empty")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--timeout", type=int, default=600)
    run_parser.add_argument("--proof-timeout", type=int, default=1800)
    args = parser.parse_args()
    commands = {"draw": draw, "prune": prune, "addtest": addtest, "note": note, "unit": unit, "run": run}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
