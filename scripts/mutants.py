#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL faults
# ============================================================================
"""Draw one-line faults into the mutant table, or run the table's rows.

draw  Picks lines of each named unit with shuf from a fixed random source,
      the unit's share of control and data lines, and applies the first
      operator of the fixed list that matches. Rows are only appended.
run   Applies each selected row to a copy of the tree and runs the unit's
      test command there. A row is killed when its test fails. A mutated
      design that does not build is reported as a build error, and a run
      that reaches its wall-clock limit as a time-out, never as a kill.
reference
      Runs one test command in an unmutated copy and writes its time in
      seconds, from which each row of that command takes its limit.
"""
import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS = os.path.join(ROOT, "dv", "mutants", "unit_tests.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
ROW_TESTS = os.path.join(ROOT, "dv", "mutants", "row_tests.tsv")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new"]
# A row's limit is a wide margin over the unmutated run of its command, so
# that a loaded machine does not end a row. A mutant that hangs the design is
# caught long before this by the testbench's cycle watchdog or run length.
LIMIT_FACTOR = 4
LIMIT_FLOOR = 600
REFERENCE_TIMEOUT = 3600
# A test command exits with this status when its tests reached no verdict,
# which is no kill.
NO_VERDICT = 125

# File list and top that the build check reads, by the mutated file's prefix
BLOCKS = [("rtl/cwk_pcd", "rtl/cwk_pcd.f", "cwk_pcd"),
          ("rtl/", "rtl/cwk_vce.f", "cwk_vce")]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r">>>", ">>"),
    (r"(?<![<>])>>(?!>)", "<<"),
    (r"(?<![+\-])\+(?![+:])", "-"),
    (r"(?<![\-+])-(?![\-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r"\|(?![|=])", "&"),
    (r"&(?![&=])", "|"),
    (r"\^", "|"),
]

CONTROL_WORDS = re.compile(
    r"(?:\b|_)(if|case|state|valid|ready|en|enable|pending|flight|gnt|grant|"
    r"req|last|start|end|busy|abort|bypass|hold|free|push|pop|full|empty|"
    r"count|commit|pass|tag|epoch|sym|refuse|done|seen|open|lock|cut)(?:\b|_)",
    re.IGNORECASE)

SKIP_STARTS = ("import", "`", "localparam", "parameter", "typedef", "module",
               "input", "output", "logic", "assert", "bind", "end", "//",
               "function", "return", "for ")


def read_rows(path, columns):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                rows.append(dict(zip(columns, line.rstrip("\n").split("\t"))))
    return rows


def unit_table():
    return {row["unit"]: row for row in read_rows(
        UNITS, ["unit", "pattern", "control", "data", "command"])}


def code_part(text):
    return text.split("//", 1)[0]


def bracket_depth(code, position):
    return code[:position].count("[") - code[:position].count("]")


def mutate(text):
    code = code_part(text)
    for pattern, replacement in OPERATORS:
        # operators inside a bit select only break the build
        for match in re.finditer(pattern, code):
            if bracket_depth(code, match.start()) > 0:
                continue
            new = code[:match.start()] + replacement + code[match.end():]
            return (new + text[len(code):]).rstrip()
    return None


def candidates(files):
    pool = {}
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                code = code_part(text).strip()
                if not code or code.startswith(SKIP_STARTS):
                    continue
                if code.rstrip(";").endswith(("begin", "else")):
                    continue
                # lint sinks for unused bits carry no behaviour
                if "unused" in code:
                    continue
                if mutate(text.rstrip("\n")) is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                pool[f"{path}:{number}"] = (path, number, kind,
                                            text.rstrip("\n"))
    return pool


def shuf(items, seed):
    source = os.path.join(ROOT, "build", f"mutant_seed_{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"],
                            input="\n".join(items) + "\n", text=True,
                            capture_output=True, check=True)
    os.remove(source)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    rows = read_rows(TABLE, COLUMNS)
    taken = {(row["file"], row["line"]) for row in rows}
    drawn_units = {row["unit"] for row in rows}
    units = unit_table()
    new_rows = []
    for unit in args.units:
        if unit in drawn_units and not args.extra:
            print(f"{unit}: already drawn")
            continue
        spec = dict(units[unit])
        if args.extra:
            # rows added for ones that left the table with their line gone
            spec["control"], spec["data"] = args.extra.split(":")
        files = sorted(os.path.join("rtl", name)
                       for name in os.listdir(os.path.join(ROOT, "rtl"))
                       if re.fullmatch(spec["pattern"], name))
        pool = candidates(files)
        wanted = {"control": int(spec["control"]), "data": int(spec["data"])}
        for key in shuf(sorted(pool), f"{args.seed}-{unit}"):
            path, number, kind, text = pool[key]
            if wanted[kind] == 0 or (path, str(number)) in taken:
                continue
            wanted[kind] -= 1
            taken.add((path, str(number)))
            new_rows.append({"unit": unit, "file": path, "line": str(number),
                             "kind": kind, "old": text.strip(),
                             "new": mutate(text).strip()})
        if any(wanted.values()):
            print(f"{unit}: too few candidate lines")
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    with open(TABLE, "a") as handle:
        if not rows:
            handle.write("#" + "\t".join(COLUMNS) + "\n")
        for offset, row in enumerate(new_rows):
            row["id"] = str(next_id + offset)
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"drew {len(new_rows)} rows")


def row_commands():
    """Test command of every row, by row id."""
    units = unit_table()
    row_tests = {row["id"]: row["command"] for row in read_rows(
        ROW_TESTS, ["id", "command"])}
    return {row["id"]: row_tests.get(row["id"], units[row["unit"]]["command"])
            for row in read_rows(TABLE, COLUMNS)}


def command_key(command):
    # A list of tests to run first orders the tests but does not change
    # the set, so commands that differ only there share one reference.
    plain = re.sub(r'\b\w+_FIRST="[^"]*"', "", command)
    return hashlib.sha1(" ".join(plain.split()).encode()).hexdigest()[:8]


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    listed = subprocess.run(
        ["git", "-C", ROOT, "ls-files", "--cached", "--others",
         "--exclude-standard"], capture_output=True, text=True, check=True)
    for name in listed.stdout.splitlines():
        source = os.path.join(ROOT, name)
        if not os.path.isfile(source):
            continue
        target = os.path.join(work, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(source, target)


def apply_row(row, text):
    """The text with the row's line replaced, or None when the line is gone.

    The line is found by its text, nearest to where it was drawn, so that
    edits above it do not retire the row.
    """
    lines = text.splitlines(keepends=True)
    matches = [index for index, line in enumerate(lines)
               if line.strip() == row["old"]]
    if not matches:
        return None
    number = min(matches, key=lambda index: abs(index + 1 - int(row["line"])))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    return "".join(lines)


def run_one(row, command, limit):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    copy_tree(work)
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        mutated = apply_row(row, handle.read())
    if mutated is None:
        return row, "line gone"
    with open(target, "w") as handle:
        handle.write(mutated)
    with open(work + ".log", "w") as log:
        verdict = run_in_copy(work, command, log, limit, row["file"])
    # The copy and its build take several hundred megabytes; only the log
    # is kept, next to where the copy was, unless the row survived.
    if verdict != "SURVIVED":
        shutil.rmtree(work, ignore_errors=True)
    return row, verdict


def run_command(work, command, log, limit):
    """Exit status of the command, or None when it reached its limit.

    The command runs in a process group of its own, and the whole group is
    ended at the limit, so that no make or compiler outlives the copy.
    """
    process = subprocess.Popen(["bash", "-c", command], cwd=work, stdout=log,
                               stderr=subprocess.STDOUT,
                               start_new_session=True)
    try:
        return process.wait(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def run_in_copy(work, command, log, limit, path="rtl/"):
    file_list, top = next((listed, name) for prefix, listed, name in BLOCKS
                          if path.startswith(prefix))
    built = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint",
         "-Wno-style", "-f", file_list, "--top-module", top],
        cwd=work, stdout=log, stderr=subprocess.STDOUT)
    if built.returncode != 0:
        return "build error"
    status = run_command(work, command, log, limit)
    if status is None:
        return f"time-out after {limit:.0f} s"
    if status == NO_VERDICT:
        return "no verdict"
    return "killed" if status != 0 else "SURVIVED"


def run(args):
    waived = {row["id"]: row["reason"] for row in read_rows(
        WAIVERS, ["id", "reason"])}
    # rows proved equivalent by the targets of dv/mutants/equivalent.tsv
    proved = {row["id"] for row in read_rows(
        EQUIVALENT, ["id", "command", "result"])}
    rows = [row for row in read_rows(TABLE, COLUMNS)
            if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("no mutant selected")
        return 1
    # A row may name a test of its own where the unit's test cannot see the
    # fault, for example a primitive whose flag only the canceller uses.
    commands = row_commands()
    limits = {}
    for row in rows:
        key = command_key(commands[row["id"]])
        path = os.path.join(args.references, f"reference_{key}.time")
        try:
            with open(path) as handle:
                seconds = float(handle.read())
        except (OSError, ValueError):
            print(f"mutant {row['id']:>3} {row['unit']:<13} no unmutated "
                  f"run time in {path}")
            return 1
        limits[row["id"]] = LIMIT_FACTOR * seconds + LIMIT_FLOOR
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run_one, row, commands[row["id"]],
                            limits[row["id"]])
                for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, verdict = job.result()
            # A proof or a waiver answers for a survivor only, never for a
            # time-out, a build error or a run without a verdict.
            if verdict == "SURVIVED" and row["id"] in proved:
                verdict = "equivalent (proved)"
            elif verdict == "SURVIVED" and row["id"] in waived:
                verdict += " (waived: " + waived[row["id"]] + ")"
            elif verdict != "killed":
                failed += 1
            print(f"mutant {row['id']:>3} {row['unit']:<13} {verdict}",
                  flush=True)
    print(f"mutants: {len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


def keys(args):
    for row_id, command in row_commands().items():
        print(f"{row_id}={command_key(command)}")
    return 0


def reference(args):
    commands = {command_key(command): command
                for command in row_commands().values()}
    if args.key not in commands:
        print(f"no row runs a command with key {args.key}")
        return 1
    command = commands[args.key]
    work = os.path.join(ROOT, "build", "mutants", f"reference_{args.key}")
    copy_tree(work)
    print(f"command: {command}", flush=True)
    start = time.monotonic()
    status = run_command(work, command, sys.stdout, REFERENCE_TIMEOUT)
    seconds = time.monotonic() - start
    shutil.rmtree(work, ignore_errors=True)
    if status != 0:
        print(f"unmutated run ended with {status} after {seconds:.0f} s")
        return 1
    with open(args.out, "w") as handle:
        handle.write(f"{seconds:.1f}\n")
    print(f"unmutated run passed in {seconds:.0f} s")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", default="candlewick")
    draw_parser.add_argument("--extra", help="control:data rows to add")
    draw_parser.add_argument("units", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--ids", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--references",
                            default=os.path.join(ROOT, "build", "mutants"))
    run_parser.add_argument("units", nargs="*")
    sub.add_parser("keys")
    reference_parser = sub.add_parser("reference")
    reference_parser.add_argument("--key", required=True)
    reference_parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return {"run": run, "keys": keys, "reference": reference}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
