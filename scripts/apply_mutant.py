#!/usr/bin/env python3
"""Copy rtl/ to DEST/rtl and apply one row of dv/mutants.tsv to the copy.

  apply_mutant.py ROW DEST [NEW_TEXT]

NEW_TEXT, if given, replaces the line of the row instead of the row's own new text.
"""

import shutil
import sys
from pathlib import Path

from mutants import ROOT, TABLE, apply_row, read_table


def main():
    if len(sys.argv) not in (3, 4):
        print(__doc__)
        return 2
    ident, dest = sys.argv[1], Path(sys.argv[2])

    # find the row
    found = [row for row in read_table() if row[0] == ident]
    if len(found) != 1:
        print(f"apply_mutant: row {ident} not found in {TABLE.name}")
        return 1
    rel_path, number = found[0][1], found[0][2]
    new_text = sys.argv[3] if len(sys.argv) == 4 else None

    # copy the RTL
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT / "rtl", dest / "rtl")

    # change the line nearest to its recorded number
    applied = apply_row(found[0], dest, new_text)
    if applied is None:
        print(f"apply_mutant: line {rel_path}:{number} is gone")
        return 1
    line, before, after = applied
    if after == before:
        print(f"apply_mutant: row {ident} leaves {rel_path} unchanged")
        return 1
    print(f"apply_mutant: row {ident} applied to {dest / rel_path} line {line}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
