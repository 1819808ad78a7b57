#!/usr/bin/env python3
"""Copy rtl/ to DEST/rtl and apply one row of dv/mutants.tsv to the copy.

  apply_mutant.py ROW DEST [NEW_TEXT]

NEW_TEXT, if given, replaces the line of the row instead of the row's own new text.
"""

import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"


def main():
    if len(sys.argv) not in (3, 4):
        print(__doc__)
        return 2
    ident, dest = sys.argv[1], Path(sys.argv[2])

    # find the row
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()
            if line and not line.startswith("#")]
    found = [row for row in rows if row[0] == ident]
    if len(found) != 1:
        print(f"apply_mutant: row {ident} not found in {TABLE.name}")
        return 1
    _, rel_path, number, _, _, old_text, new_text = found[0][:7]
    if len(sys.argv) == 4:
        new_text = sys.argv[3]

    # copy the RTL
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT / "rtl", dest / "rtl")

    # change the line nearest to its recorded number
    target = dest / rel_path
    source = target.read_text().splitlines(keepends=True)
    matches = [index for index, text in enumerate(source) if text.strip() == old_text]
    if not matches:
        print(f"apply_mutant: line {rel_path}:{number} is gone")
        return 1
    index = min(matches, key=lambda candidate: abs(candidate + 1 - int(number)))
    changed = source[index].replace(old_text, new_text, 1)
    if changed == source[index]:
        print(f"apply_mutant: row {ident} leaves {rel_path} unchanged")
        return 1
    source[index] = changed
    target.write_text("".join(source))
    print(f"apply_mutant: row {ident} applied to {target} line {index + 1}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
