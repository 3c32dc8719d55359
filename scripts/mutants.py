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
      design that does not build is reported as a build error, never as a
      kill.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS = os.path.join(ROOT, "dv", "mutants", "unit_tests.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
ROW_TESTS = os.path.join(ROOT, "dv", "mutants", "row_tests.tsv")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new"]
RUN_TIMEOUT = 900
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


def run_one(row, command):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    copy_tree(work)
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        mutated = apply_row(row, handle.read())
    if mutated is None:
        return row, "line gone"
    with open(target, "w") as handle:
        handle.write(mutated)
    verdict = run_in_copy(work, command, open(work + ".log", "w"),
                          row["file"])
    # The copy and its build take several hundred megabytes; only the log
    # is kept, next to where the copy was, unless the row survived.
    if verdict != "SURVIVED":
        shutil.rmtree(work, ignore_errors=True)
    return row, verdict


def run_in_copy(work, command, log, path="rtl/"):
    file_list, top = next((listed, name) for prefix, listed, name in BLOCKS
                          if path.startswith(prefix))
    built = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint",
         "-Wno-style", "-f", file_list, "--top-module", top],
        cwd=work, stdout=log, stderr=subprocess.STDOUT)
    if built.returncode != 0:
        return "build error"
    try:
        result = subprocess.run(["bash", "-c", command], cwd=work,
                                stdout=log, stderr=subprocess.STDOUT,
                                timeout=RUN_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "time-out"
    if result.returncode == NO_VERDICT:
        return "no verdict"
    return "killed" if result.returncode != 0 else "SURVIVED"


def run(args):
    units = unit_table()
    waived = {row["id"]: row["reason"] for row in read_rows(
        WAIVERS, ["id", "reason"])}
    # rows that scripts/mutant_equiv.py proved equivalent to the design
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
    row_tests = {row["id"]: row["command"] for row in read_rows(
        ROW_TESTS, ["id", "command"])}
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run_one, row, row_tests.get(
                    row["id"], units[row["unit"]]["command"]))
                for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, verdict = job.result()
            if verdict == "SURVIVED" and row["id"] in proved:
                verdict = "equivalent (proved)"
            elif verdict != "killed" and row["id"] in waived:
                verdict += " (waived: " + waived[row["id"]] + ")"
            elif verdict != "killed":
                failed += 1
            print(f"mutant {row['id']:>3} {row['unit']:<13} {verdict}",
                  flush=True)
    print(f"mutants: {len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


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
    run_parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
