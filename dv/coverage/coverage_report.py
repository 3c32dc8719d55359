#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line, branch and cover point figures of rtl/
# ============================================================================
"""Merge the coverage files of the counted runs and check the figures.

A run counts when the test summary marks it PASS or KNOWN. A line or branch
point of rtl/*.sv is hit when any instance in any counted run hit it. The
script exits 1 when a run produced no verdict or no coverage file, when an
exclusion has no reason, when lines or branches fall under the minimum, or
when a cover point of the cover module was never hit. A cover point that the
known-issues list names as cover.LABEL, with its reason, is reported as known
and does not fail the target, as a known test failure does not fail the test
target.
"""

import argparse
import collections
import fnmatch
import os
import re
import sys

COUNTED = ("PASS", "KNOWN")
RTL_FILE = re.compile(r"(?:^|/)(rtl/[^/]+\.sv)$")
LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*$")


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def read_runs(path):
    """Returns (id, status) for every run line of the summary."""
    runs = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"^(PASS|KNOWN|FAIL)\s+(\S+)", line)
            if match:
                runs.append((match.group(2), match.group(1)))
    return runs


def read_points(path):
    """Yields the key fields and count of each point of a coverage file."""
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            end = line.rindex("'")
            fields = {}
            for item in line[3:end].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            yield fields, int(line[end + 1:].strip())


def read_exclusions(path):
    """Returns the coverage_off commands, each with the reason above it.

    A "text:" comment names the start of the first excluded line, which must
    still match the source.
    """
    exclusions = []
    problems = []
    comment = []
    expected = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if line.startswith("//"):
                text = line.lstrip("/").strip()
                if text.startswith("text:"):
                    expected = text[len("text:"):].strip()
                elif text and not set(text) <= set("="):
                    comment.append(text)
                continue
            if line.startswith("coverage_off"):
                file_match = re.search(r'-file\s+"([^"]+)"', line)
                lines_match = re.search(r"-lines\s+(\d+)(?:-(\d+))?", line)
                where = f"{path}:{number}"
                if not comment:
                    problems.append(f"{where}: exclusion without a reason")
                if not file_match or not lines_match:
                    problems.append(f"{where}: exclusion without -file and -lines")
                else:
                    first = int(lines_match.group(1))
                    last = int(lines_match.group(2) or first)
                    source = file_match.group(1).lstrip("*")
                    problems.extend(check_text(where, source, first, expected))
                    exclusions.append((file_match.group(1), first, last, " ".join(comment)))
                comment = []
                expected = None
            else:
                comment = []
                expected = None
    return exclusions, problems


def check_text(where, source, first, expected):
    """Returns a problem unless line first of source starts as expected."""
    if not expected:
        return [f"{where}: exclusion without a text: line"]
    try:
        with open(source, encoding="utf-8") as handle:
            lines = handle.readlines()
    except OSError:
        return [f"{where}: {source} cannot be read"]
    if first > len(lines) or not lines[first - 1].strip().startswith(expected):
        return [f"{where}: {source}:{first} no longer starts with '{expected}'"]
    return []


def cover_labels(path):
    """Returns the cover point labels of the cover module, in order."""
    labels = []
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    for index, line in enumerate(lines):
        match = LABEL.match(line)
        if match and index + 1 < len(lines) and "cover property" in lines[index + 1]:
            labels.append(match.group(1))
    return labels


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def read_known_points(path):
    """Returns {label: reason} for the known-issues lines named cover.LABEL."""
    known = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = [field.strip() for field in line.split(" :: ")]
            if line.startswith("#") or len(fields) < 3 or not fields[0].startswith("cover."):
                continue
            known[fields[0][len("cover."):]] = fields[2]
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-source", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    failures = []
    os.makedirs(args.out, exist_ok=True)

    # runs
    runs = read_runs(args.runs)
    if not runs:
        failures.append("no runs in the summary")
    counted = []
    left_out = []
    for run_id, status in runs:
        log = os.path.join(args.logs, run_id + ".log")
        data = os.path.join(args.data, run_id + ".dat")
        verdict = False
        if os.path.isfile(log):
            with open(log, encoding="utf-8", errors="replace") as handle:
                verdict = any(re.match(r"^TEST (PASSED|FAILED)", line) for line in handle)
        if not verdict or not os.path.isfile(data):
            failures.append(f"run {run_id} ended without a verdict or a coverage file")
        elif status in COUNTED:
            counted.append((run_id, data))
        else:
            left_out.append(run_id)
    with open(os.path.join(args.out, "merged_inputs.txt"), "w", encoding="utf-8") as handle:
        for _, data in counted:
            handle.write(data + "\n")

    # exclusions
    exclusions, problems = read_exclusions(args.exclusions)
    failures.extend(problems)

    # points
    code = collections.defaultdict(int)
    users = collections.defaultdict(int)
    for _, data in counted:
        for fields, count in read_points(data):
            kind = fields.get("t")
            source = fields.get("f", "")
            if kind in ("line", "branch"):
                match = RTL_FILE.search(source)
                if not match:
                    continue
                key = (match.group(1), int(fields.get("l", "0")), fields.get("n", ""), kind,
                       fields.get("o", ""))
                code[key] += count
            elif kind == "user":
                users[(source, fields.get("o", ""))] += count

    # per file
    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for key, count in code.items():
        source, line, _, kind, label = key
        table[source][kind][1] += 1
        if count > 0:
            table[source][kind][0] += 1
        else:
            missed.append((source, line, kind, label))
    if not table:
        failures.append("no line or branch points of rtl/ in the counted runs")

    excluded = collections.Counter()
    for pattern, first, last, _ in exclusions:
        matched = [name for name in table if fnmatch.fnmatch(name, pattern.lstrip("*"))
                   or fnmatch.fnmatch(name, pattern)]
        for name in matched or [pattern]:
            excluded[name] += last - first + 1

    totals = {"line": [0, 0], "branch": [0, 0]}
    rows = []
    for source in sorted(table):
        entry = table[source]
        for kind in totals:
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        rows.append((source, entry["line"], entry["branch"], excluded.get(source, 0)))

    line_pct = percent(*totals["line"])
    branch_pct = percent(*totals["branch"])

    report = []
    report.append(f"{'file':34s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s} {'excl':>5s}")
    for source, lines, branches, excl in rows:
        report.append(f"{source:34s} {lines[0]:>7d}/{lines[1]:<7d} {percent(*lines):6.1f} "
                      f"{branches[0]:>7d}/{branches[1]:<7d} {percent(*branches):6.1f} {excl:>5d}")
    report.append(f"{'total':34s} {totals['line'][0]:>7d}/{totals['line'][1]:<7d} "
                  f"{line_pct:6.1f} {totals['branch'][0]:>7d}/{totals['branch'][1]:<7d} "
                  f"{branch_pct:6.1f}")
    report.append(f"runs merged: {len(counted)}, left out as unexpected failures: {len(left_out)}")
    for run_id in left_out:
        report.append(f"  not merged: {run_id}")
    report.append(f"excluded source lines: {sum(excluded.values())} in {len(exclusions)} exclusions")

    # cover points
    labels = cover_labels(args.cover_source)
    if not labels:
        failures.append(f"no cover points found in {args.cover_source}")
    cover_name = os.path.basename(args.cover_source)
    cover_counts = {}
    for (source, label), count in users.items():
        if os.path.basename(source) == cover_name:
            cover_counts[label] = cover_counts.get(label, 0) + count
    point_lines = []
    unhit = []
    for label in labels:
        if label not in cover_counts:
            unhit.append(label)
            point_lines.append(f"{label:40s} absent")
        else:
            if cover_counts[label] == 0:
                unhit.append(label)
            point_lines.append(f"{label:40s} {cover_counts[label]}")
    other_lines = [f"{os.path.basename(source)}:{label} {count}"
                   for (source, label), count in sorted(users.items())
                   if os.path.basename(source) != cover_name]

    known = read_known_points(args.known)
    report.append(f"cover points hit: {len(labels) - len(unhit)} of {len(labels)}")
    for label in unhit:
        if label in known:
            report.append(f"  never hit, known: {label} ({known[label]})")
        else:
            report.append(f"  never hit: {label}")
    for label in sorted(set(known) - set(unhit)):
        report.append(f"  known-issues line for a point that is hit or absent: {label}")
    unknown = [label for label in unhit if label not in known]

    # verdict
    if line_pct < args.min:
        failures.append(f"line coverage {line_pct:.1f} % under {args.min:.0f} %")
    if branch_pct < args.min:
        failures.append(f"branch coverage {branch_pct:.1f} % under {args.min:.0f} %")
    if unknown:
        failures.append(f"{len(unknown)} cover points never hit and not listed as known")
    if set(known) - set(unhit):
        failures.append("a known-issues line names a cover point that is hit or absent")

    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    with open(os.path.join(args.out, "missed.txt"), "w", encoding="utf-8") as handle:
        for source, line, kind, label in sorted(missed):
            handle.write(f"{source}:{line}: {kind} {label}\n")
    with open(os.path.join(args.out, "cover_points.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(point_lines) + "\n")
        handle.write("\nchecker cover points\n")
        handle.write("\n".join(other_lines) + "\n")

    print("\n".join(report))
    print(f"RESULT coverage_line_percent={line_pct:.1f} coverage_branch_percent={branch_pct:.1f} "
          f"cover_points_hit={len(labels) - len(unhit)}/{len(labels)} limit={args.min:.0f}")
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if not failures:
        print("coverage: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
