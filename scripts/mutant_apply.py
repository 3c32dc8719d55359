#!/usr/bin/env python3
# ============================================================================
# mutant_apply.py : write one mutant row's file into a folder
# ============================================================================
"""Write the file of one row of the mutant table, with the row applied,
under FOLDER at its path in the tree. Equivalence configurations read it
from there as the mutated design.
"""
import os
import sys

import mutants


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: mutant_apply.py ROW FOLDER")
    row_id, folder = sys.argv[1:]
    rows = {row["id"]: row for row in mutants.read_rows(mutants.TABLE,
                                                        mutants.COLUMNS)}
    if row_id not in rows:
        sys.exit(f"row {row_id} is not in the mutant table")
    row = rows[row_id]
    with open(os.path.join(mutants.ROOT, row["file"])) as handle:
        mutated = mutants.apply_row(row, handle.read())
    if mutated is None:
        sys.exit(f"row {row_id}: line gone from {row['file']}")
    target = os.path.join(folder, row["file"])
    os.makedirs(os.path.dirname(target), exist_ok=True)
    with open(target, "w") as handle:
        handle.write(mutated)
    return 0


if __name__ == "__main__":
    sys.exit(main())
