#!/usr/bin/env python3
# ============================================================================
# coverage_check.py : coverage figures, exclusions and cover points
# ============================================================================
"""Checks the lcov files that verilator_coverage wrote for the merged runs.

Exits 1 when a file cannot be read, when the lines or branches of rtl/*.sv,
or of the sources of a block named by --block, fall under the minimum, when an exclusion has no reason or no longer matches
its source, or when a cover point of the test plan is never hit and the
known-issues list does not name it as cover.LABEL.
"""

import argparse
import os
import re
import sys

RTL_FILE = re.compile(r"(?:^|/)rtl/[^/]+\.sv$")
LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*$")


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def read_info(path, kind):
    """Returns {(file, key): count} for the DA or BRDA records of an lcov file."""
    points = {}
    source = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                source = line[3:]
            elif line.startswith(kind + ":"):
                fields = line[len(kind) + 1:].split(",")
                count = 0 if fields[-1] == "-" else int(fields[-1])
                key = (source, tuple(fields[:-1]))
                points[key] = points.get(key, 0) + count
    return points


def check_exclusions(path):
    """Returns the problems of the coverage_off commands of a .vlt file.

    Each needs a reason in the comment above it and a "text:" line that the
    first excluded source line still starts with.
    """
    problems = []
    reason = False
    expected = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            where = f"{path}:{number}"
            if line.startswith("//"):
                text = line.lstrip("/").strip()
                if text.startswith("text:"):
                    expected = text[len("text:"):].strip()
                elif text and set(text) != {"="}:
                    reason = True
                continue
            if line.startswith("coverage_off"):
                source = re.search(r'-file\s+"\*?([^"]+)"', line)
                first = re.search(r"-lines\s+(\d+)", line)
                if not reason:
                    problems.append(f"{where}: exclusion without a reason")
                if not source or not first or not expected:
                    problems.append(f"{where}: exclusion without -file, -lines or text:")
                else:
                    with open(source.group(1), encoding="utf-8") as code:
                        lines = code.readlines()
                    number_of_line = int(first.group(1))
                    if (number_of_line > len(lines)
                            or not lines[number_of_line - 1].strip().startswith(expected)):
                        problems.append(f"{where}: {source.group(1)}:{number_of_line} no longer "
                                        f"starts with '{expected}'")
            reason = False
            expected = None
    return problems


def cover_labels(path):
    """Returns (label, line numbers) of each cover point of the cover module."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    labels = []
    for index, line in enumerate(lines):
        match = LABEL.match(line)
        if match and index + 1 < len(lines) and "cover property" in lines[index + 1]:
            labels.append((match.group(1), {str(index + 1), str(index + 2)}))
    return labels


def known_points(path):
    known = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = [field.strip() for field in line.split(" :: ")]
            if not line.startswith("#") and len(fields) >= 3 and fields[0].startswith("cover."):
                known[fields[0][len("cover."):]] = fields[2]
    return known


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def figure(points, prefix=None):
    counted = [count for (source, _), count in points.items()
               if source and RTL_FILE.search(source)
               and (prefix is None or re.search(r"(?:^|/)" + re.escape(prefix), source))]
    hit = sum(1 for count in counted if count > 0)
    return hit, len(counted)


def cover_counts(users, path):
    """Returns {line number: count} of the user points of one cover source."""
    name = os.path.basename(path)
    counts = {}
    for (source, key), count in users.items():
        if source and os.path.basename(source) == name:
            counts[key[0]] = counts.get(key[0], 0) + count
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--report", required=True)
    parser.add_argument("--exclusions", required=True, action="append")
    parser.add_argument("--cover-source", required=True, action="append")
    parser.add_argument("--block", action="append", default=[],
                        help="NAME=PREFIX, a block whose rtl/PREFIX* sources get their own figure")
    parser.add_argument("--known", required=True)
    parser.add_argument("--min", type=float, required=True)
    args = parser.parse_args()

    failures = []
    for path in args.exclusions:
        failures += check_exclusions(path)
    lines = read_info(os.path.join(args.report, "lines.info"), "DA")
    branches = read_info(os.path.join(args.report, "branches.info"), "BRDA")
    users = read_info(os.path.join(args.report, "cover.info"), "DA")

    line_hit, line_total = figure(lines)
    branch_hit, branch_total = figure(branches)
    if not line_total or not branch_total:
        failures.append("no line or branch points of rtl/ in the merged runs")
    line_pct = 100.0 * line_hit / max(line_total, 1)
    branch_pct = 100.0 * branch_hit / max(branch_total, 1)

    # blocks with figures of their own
    blocks = []
    for block in args.block:
        name, _, prefix = block.partition("=")
        block_lines = figure(lines, prefix)
        block_branches = figure(branches, prefix)
        if not block_lines[1] or not block_branches[1]:
            failures.append(f"no line or branch points of rtl/{prefix}* in the merged runs")
        blocks.append((name, prefix, block_lines, block_branches))

    # cover points, by the lines of their label and property
    labels = []
    known = known_points(args.known)
    unhit = []
    with open(os.path.join(args.report, "cover_points.txt"), "w", encoding="utf-8") as handle:
        for path in args.cover_source:
            counts = cover_counts(users, path)
            found = cover_labels(path)
            if not found:
                failures.append(f"no cover points found in {path}")
            labels += found
            for label, numbers in found:
                seen = [counts[number] for number in numbers if number in counts]
                handle.write(f"{label:40s} {sum(seen) if seen else 'absent'}\n")
                if not seen or sum(seen) == 0:
                    unhit.append(label)

    print(f"coverage: lines {line_hit} of {line_total} ({line_pct:.1f} %), "
          f"branches {branch_hit} of {branch_total} ({branch_pct:.1f} %) of rtl/")
    for name, prefix, (b_line_hit, b_line_total), (b_branch_hit, b_branch_total) in blocks:
        b_line_pct = 100.0 * b_line_hit / max(b_line_total, 1)
        b_branch_pct = 100.0 * b_branch_hit / max(b_branch_total, 1)
        print(f"coverage: {name} lines {b_line_hit} of {b_line_total} ({b_line_pct:.1f} %), "
              f"branches {b_branch_hit} of {b_branch_total} ({b_branch_pct:.1f} %) "
              f"of rtl/{prefix}*")
        print(f"RESULT coverage_{name}_line_percent={b_line_pct:.1f} "
              f"coverage_{name}_branch_percent={b_branch_pct:.1f} limit={args.min:.0f}")
        if b_line_pct < args.min:
            failures.append(f"{name} line coverage {b_line_pct:.1f} % under {args.min:.0f} %")
        if b_branch_pct < args.min:
            failures.append(f"{name} branch coverage {b_branch_pct:.1f} % under {args.min:.0f} %")
    print(f"coverage: cover points hit {len(labels) - len(unhit)} of {len(labels)}")
    for label in unhit:
        print(f"  never hit{', known' if label in known else ''}: {label}")
    print(f"RESULT coverage_line_percent={line_pct:.1f} coverage_branch_percent={branch_pct:.1f} "
          f"cover_points_hit={len(labels) - len(unhit)}/{len(labels)} limit={args.min:.0f}")

    if line_pct < args.min:
        failures.append(f"line coverage {line_pct:.1f} % under {args.min:.0f} %")
    if branch_pct < args.min:
        failures.append(f"branch coverage {branch_pct:.1f} % under {args.min:.0f} %")
    unknown = [label for label in unhit if label not in known]
    if unknown:
        failures.append(f"{len(unknown)} cover points never hit and not listed as known")
    if set(known) - set(unhit):
        failures.append("a known-issues line names a cover point that is hit or absent: "
                        + " ".join(sorted(set(known) - set(unhit))))
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if not failures:
        print("coverage: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
