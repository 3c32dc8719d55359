#!/usr/bin/env python3
# ============================================================================
# mutant_equiv.py : prove a mutant equivalent with a miter
# ============================================================================
"""Prove one row of the mutant table equivalent to the original design.

The module that holds the mutated line, or an enclosing module named with
--top, is elaborated twice: from the working tree and with the row applied.
Every module on the path from the mutated one up to the top is renamed in
the mutated copy. The two copies are joined in a miter with shared inputs.
The reset is asserted in the first cycle and registers without a reset
start equal in both copies. Every output pair must match in every cycle.

The proof is k-induction at the given depth, or PDR where no depth closes
the induction. With --match every register pair must match as well, those
with a reset from the first clock edge taken out of reset, which makes the
induction close in a step or two. A failed register match is not a
counterexample to equivalence. A cover run checks that the assumptions
leave traces past reset.

Exit status: 0 proved equivalent, 1 counterexample, 2 undecided or error.
--recheck reruns every command listed in dv/mutants/equivalent.tsv.
"""
import argparse
import os
import re
import subprocess
import sys

import mutants
from mutants import COLUMNS, EQUIVALENT, ROOT, TABLE, read_rows
FILE_LIST = os.path.join(ROOT, "rtl", "cwk_vce.f")
SMALL = ["CWK_VCE_NUM_LINES=2", "CWK_VCE_MAX_TONES=4"]
# a precoder row is proved within the precoder's own build
PCD_FILE_LIST = os.path.join(ROOT, "rtl", "cwk_pcd.f")
PCD_SMALL = ["CWK_PCD_NUM_LINES=2", "CWK_PCD_MAX_TONES=4"]
SUFFIX = "_mutant"
RESET = "rst_n"

# Register cells that start free unless paired, and those with a reset
FREE_FF = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$ff"}
RESET_FF = {"$adff", "$adffe", "$aldff", "$aldffe"}


# ============================================================================
# Mutated sources
# ============================================================================
def precoder(row):
    return row["file"].startswith("rtl/cwk_pcd")


def listed_files(row=None):
    with open(PCD_FILE_LIST if row and precoder(row) else FILE_LIST) as handle:
        return [line.strip() for line in handle
                if line.strip() and not line.startswith("//")]


def module_name(text):
    found = re.search(r"^\s*module\s+(\w+)", text, re.MULTILINE)
    return found.group(1) if found else None


def apply_row(row, text):
    mutated = mutants.apply_row(row, text)
    if mutated is None:
        sys.exit(f"row {row['id']}: line gone from {row['file']}")
    return mutated


def instantiates(text, names):
    own = module_name(text)
    return any(re.search(rf"^\s*{name}\s*(#|\w+\s*\()", text, re.MULTILINE)
               for name in names if name != own)


def rename(text, names):
    for name in names:
        text = re.sub(rf"\b{name}\b", name + SUFFIX, text)
    return text


def write_sources(row, extra, work):
    files = listed_files(row) + extra
    texts = {}
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            texts[path] = handle.read()
    texts[row["file"]] = apply_row(row, texts[row["file"]])

    # modules on the path from the mutated one upwards
    chain = {row["file"]: module_name(texts[row["file"]])}
    grown = True
    while grown:
        grown = False
        for path in files:
            if path not in chain and instantiates(texts[path], chain.values()):
                chain[path] = module_name(texts[path])
                grown = True

    listing = [os.path.join(ROOT, path) for path in files]
    for path in chain:
        target = os.path.join(work, "mutant", os.path.basename(path))
        os.makedirs(os.path.dirname(target), exist_ok=True)
        with open(target, "w") as handle:
            handle.write(rename(texts[path], chain.values()))
        listing.append(target)
    with open(os.path.join(work, "files.f"), "w") as handle:
        handle.write("\n".join(listing) + "\n")
    return chain


# ============================================================================
# Miter
# ============================================================================
def build_miter(top, defines, work):
    define_args = " ".join(f"-D {define}" for define in defines)
    script = f"""
read_slang {define_args} -f files.f --top {top} --top {top}{SUFFIX}
setattr -mod -unset top
proc
flatten
memory -nomap
memory_map
opt_clean
miter -equiv -flatten -make_assert -make_outputs {top} {top}{SUFFIX} cwk_miter
hierarchy -top cwk_miter
opt_clean
write_rtlil miter_raw.il
"""
    with open(os.path.join(work, "miter.ys"), "w") as handle:
        handle.write(script)
    with open(os.path.join(work, "miter.log"), "w") as log:
        result = subprocess.run(["yosys", "-q", "-s", "miter.ys"], cwd=work,
                                stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        sys.exit(2)


def registers(text):
    found = []
    for cell in re.finditer(r"^  cell (\$\w+) \S+\n(.*?)^  end\n", text,
                            re.MULTILINE | re.DOTALL):
        kind, body = cell.group(1), cell.group(2)
        width = re.search(r"parameter \\WIDTH (\d+)", body)
        output = re.search(r"connect \\Q (.+)", body)
        if output and width:
            found.append((kind, int(width.group(1)), output.group(1).strip()))
    return found


def constrain(work, match):
    with open(os.path.join(work, "miter_raw.il")) as handle:
        text = handle.read()
    cells = registers(text)
    unknown = {kind for kind, _, _ in cells} - FREE_FF - RESET_FF
    if unknown:
        print(f"register kinds not handled: {sorted(unknown)}")
        sys.exit(2)
    gate = {(kind, output) for kind, _, output in cells if "\\gate." in output}
    pairs = []
    for kind, width, output in cells:
        if "\\gold." in output:
            other = output.replace("\\gold.", "\\gate.")
            if (kind, other) in gate or (match and any(
                    o == other for _, o in gate)):
                pairs.append((kind, width, output, other))
    free = [pair for pair in pairs if pair[0] in FREE_FF]
    gold_free = sum(1 for kind, _, o in cells
                    if kind in FREE_FF and "\\gold." in o)
    print(f"registers: {len(cells)} cells, {len(pairs)} pairs, "
          f"{len(free)} of {gold_free} reset-free gold registers paired")
    if len(free) != gold_free:
        print("some reset-free registers have no partner, so they start free")

    added = ["  wire $cwk_init", "  wire $cwk_running",
             "  wire $cwk_reset_on",
             "  cell $initstate $cwk_initstate",
             "    connect \\Y $cwk_init", "  end",
             "  cell $not $cwk_running_not",
             "    parameter \\A_SIGNED 0", "    parameter \\A_WIDTH 1",
             "    parameter \\Y_WIDTH 1",
             "    connect \\A $cwk_init", "    connect \\Y $cwk_running",
             "  end",
             "  cell $not $cwk_reset_not",
             "    parameter \\A_SIGNED 0", "    parameter \\A_WIDTH 1",
             "    parameter \\Y_WIDTH 1",
             f"    connect \\A \\in_{RESET}",
             "    connect \\Y $cwk_reset_on", "  end",
             "  attribute \\init 1'0", "  wire $cwk_released_q",
             "  wire $cwk_settled",
             "  cell $dff $cwk_released",
             "    parameter \\CLK_POLARITY 1", "    parameter \\WIDTH 1",
             "    connect \\CLK \\in_clk", f"    connect \\D \\in_{RESET}",
             "    connect \\Q $cwk_released_q", "  end",
             "  cell $and $cwk_settled_and",
             "    parameter \\A_SIGNED 0", "    parameter \\B_SIGNED 0",
             "    parameter \\A_WIDTH 1", "    parameter \\B_WIDTH 1",
             "    parameter \\Y_WIDTH 1",
             f"    connect \\A \\in_{RESET}",
             "    connect \\B $cwk_released_q",
             "    connect \\Y $cwk_settled", "  end",
             "  cell $assume $cwk_reset_first",
             "    connect \\A $cwk_reset_on", "    connect \\EN $cwk_init",
             "  end",
             "  cell $cover $cwk_past_reset",
             "    connect \\A $cwk_running", "    connect \\EN 1'1", "  end"]
    for index, (kind, width, gold, other) in enumerate(pairs):
        same = f"$cwk_same_{index}"
        added += [f"  wire {same}",
                  f"  cell $eq $cwk_eq_{index}",
                  "    parameter \\A_SIGNED 0", "    parameter \\B_SIGNED 0",
                  f"    parameter \\A_WIDTH {width}",
                  f"    parameter \\B_WIDTH {width}",
                  "    parameter \\Y_WIDTH 1",
                  f"    connect \\A {gold}", f"    connect \\B {other}",
                  f"    connect \\Y {same}", "  end"]
        if kind in FREE_FF:
            added += [f"  cell $assume $cwk_start_{index}",
                      f"    connect \\A {same}",
                      "    connect \\EN $cwk_init", "  end"]
        # a register without reset is held equal through reset as well
        if match:
            enable = "$cwk_running" if kind in FREE_FF else "$cwk_settled"
            added += [f"  cell $assert $cwk_match_{index}",
                      f"    connect \\A {same}",
                      f"    connect \\EN {enable}", "  end"]

    # the miter is the only module left, so its end is the last one
    if re.findall(r"^module (\S+)", text, re.MULTILINE) != ["\\cwk_miter"]:
        sys.exit("miter: expected one flat module")
    head, tail = text.rsplit("end\n", 1)
    with open(os.path.join(work, "miter.il"), "w") as handle:
        handle.write(head + "\n".join(added) + "\nend\n" + tail)
    return pairs


def run_sby(work, depth, engine, timeout):
    engines = {"yices": "smtbmc yices", "bitwuzla": "smtbmc bitwuzla",
               "pdr": "abc pdr"}
    config = f"""[tasks]
prove
cover

[options]
prove: mode prove
prove: depth {depth}
cover: mode cover
cover: depth 4
timeout {timeout}

[engines]
prove: {engines[engine]}
cover: smtbmc yices

[script]
read_rtlil miter.il
prep -top cwk_miter

[files]
miter.il
"""
    with open(os.path.join(work, "miter.sby"), "w") as handle:
        handle.write(config)
    verdicts = {}
    for task in ("cover", "prove"):
        subprocess.run(["sby", "-f", "miter.sby", task], cwd=work,
                       stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
        status = os.path.join(work, f"miter_{task}", "status")
        verdicts[task] = (open(status).read().split()[0]
                          if os.path.exists(status) else "ERROR")
    return verdicts


# ============================================================================
# Counterexample
# ============================================================================
def read_vcd(path):
    names, values, steps, time = {}, {}, [], None
    with open(path) as handle:
        scope = []
        for line in handle:
            word = line.split()
            if not word:
                continue
            if word[0] == "$scope":
                scope.append(word[2])
            elif word[0] == "$upscope":
                scope.pop()
            elif word[0] == "$var" and len(scope) == 1:
                names.setdefault(word[3], word[4])
            elif word[0].startswith("#"):
                if time is not None:
                    steps.append(dict(values))
                time = int(word[0][1:])
            elif word[0][0] == "b" and len(word) == 2 and word[1] in names:
                values[names[word[1]]] = word[0][1:]
            elif word[0][0] in "01xz" and word[0][1:] in names:
                values[names[word[0][1:]]] = word[0][0]
    return steps


def number(value):
    if not set(value) <= set("01"):
        return value
    text = str(int(value, 2)) if len(value) <= 32 else hex(int(value, 2))
    return text if len(text) <= 40 else text[:37] + "..."


def failed_check(work):
    with open(os.path.join(work, "miter_prove", "logfile.txt")) as handle:
        found = re.findall(r"failed assertion \S*assert_(\S+)", handle.read())
    return found[0] if found else "unknown"


def show_trace(work, pairs):
    check = failed_check(work)
    if check.startswith("cwk_match_"):
        _, _, gold, _ = pairs[int(check.rsplit("_", 1)[1])]
        print(f"register pair {gold[6:]} differs, which need not reach an "
              "output: rerun without --match")
        return False
    found = []
    for base, _, files in os.walk(os.path.join(work, "miter_prove")):
        found += [os.path.join(base, name) for name in files
                  if name == "trace.vcd"]
    if not found:
        print("no trace written")
        return False
    # the trace holds two time points a step, one for each clock level
    steps = read_vcd(found[0])[::2]
    print(f"counterexample ({os.path.relpath(found[0], ROOT)}):")
    for step, values in enumerate(steps):
        inputs = [f"{name[3:]}={number(value)}"
                  for name, value in sorted(values.items())
                  if name.startswith("in_") and name != "in_clk"
                  and set(value) != {"0"}]
        print(f"  step {step}: inputs not zero: {' '.join(inputs) or '-'}")
        for name in sorted(values):
            other = values.get("gate_" + name[5:])
            if name.startswith("gold_") and values[name] != other:
                print(f"    output {name[5:]} original={number(values[name])}"
                      f" mutant={number(other)}")
    return True


# ============================================================================
# Main
# ============================================================================
def prove(args):
    rows = {row["id"]: row for row in read_rows(TABLE, COLUMNS)}
    row = rows[args.row]
    work = os.path.join(ROOT, "build", "mequiv", f"row{row['id']}"
                        + (f"_{args.top}" if args.top else ""))
    subprocess.run(["rm", "-rf", work], check=True)
    os.makedirs(work)
    chain = write_sources(row, args.harness, work)
    top = args.top or chain[row["file"]]
    if top not in chain.values():
        sys.exit(f"{top} does not enclose the mutated module")
    defines = (PCD_SMALL if precoder(row) else SMALL) if args.small else []
    build_miter(top, defines, work)
    pairs = constrain(work, args.match)
    verdicts = run_sby(work, args.depth, args.engine, args.timeout)
    method = ("PDR" if args.engine == "pdr"
              else f"k-induction depth {args.depth}, {args.engine}")
    sizes = "2 lines, 4 tones" if args.small else "default sizes"
    print(f"row {row['id']} top {top} ({sizes}): prove {verdicts['prove']} "
          f"({method}), cover past reset {verdicts['cover']}")
    if verdicts["prove"] == "PASS" and verdicts["cover"] == "PASS":
        print("equivalent (proved)")
        return 0
    if verdicts["prove"] == "FAIL" and show_trace(work, pairs):
        print("not equivalent")
        return 1
    print("undecided")
    return 2


def recheck():
    failed = 0
    for row in read_rows(EQUIVALENT, ["id", "command", "result"]):
        result = subprocess.run(["bash", "-c", row["command"]], cwd=ROOT,
                                stdout=subprocess.DEVNULL,
                                stderr=subprocess.DEVNULL)
        verdict = "proved" if result.returncode == 0 else "NOT PROVED"
        failed += result.returncode != 0
        print(f"mutant {row['id']:>3} equivalence {verdict}", flush=True)
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawTextHelpFormatter)
    parser.add_argument("row", nargs="?")
    parser.add_argument("--top", help="enclosing module to build the miter on")
    parser.add_argument("--harness", nargs="*", default=[],
                        help="extra source files, such as a harness module")
    parser.add_argument("--small", action="store_true",
                        help="2 lines and 4 tones")
    parser.add_argument("--depth", type=int, default=8)
    parser.add_argument("--engine", choices=["yices", "bitwuzla", "pdr"],
                        default="yices",
                        help="solver for k-induction, or PDR")
    parser.add_argument("--match", action="store_true",
                        help="also prove every register pair equal")
    parser.add_argument("--timeout", type=int, default=540)
    parser.add_argument("--recheck", action="store_true")
    args = parser.parse_args()
    if args.recheck:
        return recheck()
    if not args.row:
        parser.error("a row id is needed")
    return prove(args)


if __name__ == "__main__":
    sys.exit(main())
