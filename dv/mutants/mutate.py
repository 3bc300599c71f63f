#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run them against their tests."""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import time

TABLE = os.path.join("dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note", "next"]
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
        handle.write("# Rows are drawn or restored by dv/mutants/mutate.py and never edited by hand.\n")
        handle.write("# The column next, where set, holds the line after the faulty one.\n")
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


def next_code(lines, index):
    """The first non-blank line after lines[index], stripped."""
    for text in lines[index + 1:]:
        if text.strip():
            return text.strip()
    return ""


def locate(row, lines):
    """Index of the row's line in lines, or None when it is gone."""
    index = int(row["line"]) - 1
    following = row.get("next") or ""
    if (index < len(lines) and lines[index].strip() == row["old"]
            and (not following or next_code(lines, index) == following)):
        return index
    # Edits above the line move it; a line that still stands once in its file is the same
    # line, and a line whose text stands several times is told apart by the line after it.
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if following:
        matches = [number for number in matches if next_code(lines, number) == following]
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


def first_test(args):
    """Move one of a row's tests to the front, so the run tries the cheapest killing test first."""
    def reordered(tests):
        names = tests.split()
        if args.test not in names:
            raise SystemExit(f"row {args.id} does not name {args.test}")
        return " ".join([args.test] + [name for name in names if name != args.test])
    return update_row(args.id, "test", reordered)


def relocate(args):
    """Point a row at the line its text moved to, when the text now stands several times in its file.

    The line must hold the row's old text exactly, so the fault and its job stay the same; the line
    after it is recorded so the row is found again after later edits.
    """
    rows = read_table()
    for row in rows:
        if row["id"] == args.id:
            with open(row["file"]) as handle:
                lines = handle.readlines()
            index = args.line - 1
            if index >= len(lines) or lines[index].strip() != row["old"]:
                raise SystemExit(f"{row['file']}:{args.line} does not hold row {args.id}'s text")
            row["line"] = str(args.line)
            row["next"] = next_code(lines, index)
            write_table(rows)
            return 0
    print(f"no row {args.id}")
    return 1


def last_version(row_id):
    """The row as the last committed table that held it gave it."""
    commits = subprocess.run(["git", "log", "--format=%H", "--", TABLE],
                             capture_output=True, text=True, check=True).stdout.split()
    for commit in commits:
        text = subprocess.run(["git", "show", f"{commit}:{TABLE}"], capture_output=True,
                              text=True, check=True).stdout
        rows = csv.DictReader((line for line in text.splitlines() if not line.startswith("#")),
                              delimiter="\t")
        for row in rows:
            if row["id"] == row_id:
                return commit, row
    return None, None


def fault_edit(old, new):
    """The fault as the text it takes out and puts in, with the text on either side."""
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix
           and old[len(old) - 1 - suffix] == new[len(new) - 1 - suffix]):
        suffix += 1
    return old[:prefix], old[prefix:len(old) - suffix], new[prefix:len(new) - suffix], old[len(old) - suffix:]


def shared_tail(left, right):
    """How many characters at the end of left match the end of right."""
    count = 0
    while count < min(len(left), len(right)) and left[-1 - count] == right[-1 - count]:
        count += 1
    return count


def shared_head(left, right):
    count = 0
    while count < min(len(left), len(right)) and left[count] == right[count]:
        count += 1
    return count


def apply_edit(text, before, removed, added, after):
    """text with the same fault, at the place whose surroundings best match the old line's.

    None when no place takes it, or when two places match equally well.
    """
    scored = []
    for start in range(len(text) - len(removed) + 1):
        if text[start:start + len(removed)] != removed:
            continue
        score = shared_tail(before, text[:start]) + shared_head(after, text[start + len(removed):])
        scored.append((score, start))
    if not scored:
        return None
    scored.sort(reverse=True)
    if len(scored) > 1 and scored[0][0] == scored[1][0]:
        return None
    start = scored[0][1]
    return text[:start] + added + text[start + len(removed):]


def restored_row(args):
    """The dropped row's fault on the line that now does its job, as a new row."""
    rows = read_table()
    if any(row["id"] == args.id for row in rows):
        raise SystemExit(f"row {args.id} is in the table")
    if any(row["note"] == f"restores row {args.id}" for row in rows):
        raise SystemExit(f"row {args.id} is restored already")
    commit, old_row = last_version(args.id)
    if old_row is None:
        raise SystemExit(f"no committed table holds row {args.id}")
    with open(args.file) as handle:
        lines = handle.readlines()
    index = args.line - 1
    text = lines[index].strip()
    code, sep, comment = text.partition("//")
    new_code = apply_edit(code, *fault_edit(old_row["old"], old_row["new"]))
    if new_code is None:
        raise SystemExit(f"row {args.id}'s fault does not apply to {args.file}:{args.line} once")
    return {"id": str(max([int(row["id"]) for row in rows] + [0]) + 1), "unit": old_row["unit"],
            "file": args.file, "line": str(args.line), "kind": old_row["kind"], "old": text,
            "new": new_code + sep + comment, "test": old_row["test"],
            "note": f"restores row {args.id}", "next": next_code(lines, index)}


def restore(args):
    """Add a dropped row back, its fault on the line that now does the same job."""
    row = restored_row(args)
    print(f"row {row['id']} restores row {args.id}: {row['file']}:{row['line']}")
    print(f"  old {row['old']}\n  new {row['new']}\n  test {row['test']}")
    if args.trial:
        row["id"] = "trial" + args.id
        _, outcome = run_one(row, args.timeout)
        print(f"trial of row {args.id}: {outcome}")
        return 0
    write_table(read_table() + [row])
    return 0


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
    started = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(["sh", script], stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return f"proof {script} timed out, undecided"
    if status != 0:
        return f"proof {script} failed or undecided, see {log_path}"
    return f"proved equivalent by {script} in {time.time() - started:.0f} s"


def test_env(root):
    """The environment of a mutant's tests, with the C++ compiler cache when it is installed.

    Every copy compiles the same testbench sources, so the cache serves all but the first.
    """
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env["CCACHE_DIR"] = os.path.abspath(os.path.join("build", "ccache"))
        env["CCACHE_BASEDIR"] = os.path.dirname(root)
        env["CCACHE_NOHASHDIR"] = "1"
    return env


def run_one(row, timeout):
    started = time.time()
    row, outcome = run_row(row, timeout)
    return row, f"{outcome} [{time.time() - started:.0f} s]"


def run_row(row, timeout):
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
            process = subprocess.Popen(["make", "--no-print-directory", "test-" + test],
                                       cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                       env=test_env(root), start_new_session=True)
            try:
                status = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return row, f"survived (wall-clock time-out in {test}, no kill)"
            if status != 0:
                return row, f"killed by {test}"
    return row, "survived"


def run_order(rows):
    """Rows of the slow benches first, so the run does not end on one of them."""
    def cost(row):
        first = row["test"].split()[0] if row["test"].split() else ""
        return 0 if first.startswith(("top_", "bank-")) else 1
    return sorted(rows, key=cost)


def run(args):
    rows = [row for row in read_table() if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("no mutants to run")
        return 1
    proofs = read_proofs()
    waived = [row["id"] for row in read_table() if row["note"].startswith("waived")]
    waivers_kept = waived[:WAIVER_LIMIT]
    if len(waived) > WAIVER_LIMIT:
        print(f"rows {' '.join(waived)} are waived, more than the limit of {WAIVER_LIMIT}: "
              f"rows {' '.join(waived[WAIVER_LIMIT:])} fail")
    counts = {"killed": 0, "proved": 0, "waived": 0, "failed": 0}
    started = time.time()
    # A row with an equivalence proof runs its proof first. A proved mutant
    # behaves as the design does, so no test can kill it and its tests are not
    # run. A row whose proof fails runs its tests, and only a kill saves it.
    waiting = {}      # script to the rows that wait on it
    for row in rows:
        if row["id"] in proofs:
            waiting.setdefault(proofs[row["id"]], []).append(row)
    proof_queue = list(waiting)
    queue = run_order([row for row in rows if row["id"] not in proofs])
    proof_failed = {}  # row id to the outcome of its failed proof
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while queue or proof_queue or running:
            while len(running) < args.jobs and (proof_queue or queue):
                if proof_queue:
                    script = proof_queue.pop(0)
                    running[pool.submit(prove, script, args.proof_timeout)] = ("proof", script)
                else:
                    row = queue.pop(0)
                    running[pool.submit(run_one, row, args.timeout)] = ("row", row)
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = running.pop(future)
                if kind == "proof":
                    outcome = future.result()
                    for row in waiting.pop(item):
                        if outcome.startswith("proved"):
                            report(row, f"{outcome}, tests not run", "proved", counts)
                        else:
                            proof_failed[row["id"]] = outcome
                            queue.insert(0, row)
                    continue
                row, outcome = future.result()
                if outcome.startswith("killed"):
                    if row["id"] in proof_failed:
                        outcome = f"{proof_failed[row['id']]}, {outcome}"
                    report(row, outcome, "killed", counts)
                elif row["id"] in proof_failed:
                    report(row, f"{outcome}, {proof_failed[row['id']]}", "failed", counts)
                elif outcome.startswith("survived [") and row["id"] in waivers_kept:
                    report(row, outcome, "waived", counts)
                else:
                    report(row, outcome, "failed", counts)
    passed = counts["killed"] + counts["proved"] + counts["waived"]
    print(f"mutants: {counts['killed']} killed, {counts['proved']} proved, {counts['waived']} waived, "
          f"{counts['failed']} failed, in {time.time() - started:.0f} s")
    print(f"{passed} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


def report(row, outcome, verdict, counts):
    counts[verdict] += 1
    note = f" ({row['note']})" if row["note"] else ""
    print(f"mutant {row['id']:>3} {row['unit']:10} {row['file']}:{row['line']} {verdict.upper()}: "
          f"{outcome}{note}", flush=True)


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
    first_parser = sub.add_parser("first")
    first_parser.add_argument("--id", required=True)
    first_parser.add_argument("--test", required=True)
    relocate_parser = sub.add_parser("relocate")
    relocate_parser.add_argument("--id", required=True)
    relocate_parser.add_argument("--line", type=int, required=True)
    restore_parser = sub.add_parser("restore")
    restore_parser.add_argument("--id", required=True, help="id of the dropped row")
    restore_parser.add_argument("--file", required=True, help="file of the line that now does its job")
    restore_parser.add_argument("--line", type=int, required=True)
    restore_parser.add_argument("--trial", action="store_true", help="run its tests on a copy, and add no row")
    restore_parser.add_argument("--timeout", type=int, default=600)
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
    commands = {"draw": draw, "prune": prune, "addtest": addtest, "note": note, "unit": unit, "run": run,
                "first": first_test, "restore": restore,
                "relocate": relocate}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
