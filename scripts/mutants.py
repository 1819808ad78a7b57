#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv, or run them against their tests.

  mutants.py draw COUNT   add COUNT rows on lines drawn with shuf (half in control logic)
  mutants.py run [ROW..]  apply each row to a copy of the tree and run its test
"""

import os
import random
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
HEADER = (
    "# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL,\n"
    "# never to the product. Columns: id, file, line, kind, test, old text, new text, and\n"
    "# an optional note: 'equivalent' (proved by scripts/prove_mutants.sh) or 'waived: reason'.\n"
)

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + 1", " + 2"),
    (" - 1", " - 2"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|else|case|valid|ready|grant|state|done|full|empty|pause|xoff|fire)\b")

# test that exercises each unit folder
UNIT_TEST = {
    "common": "unit-common",
    "csr": "unit-csr",
    "alloc": "unit-alloc",
    "qm": "unit-qm",
    "read": "unit-read",
    "ingress": "top-errors",
    "admission": "top-lossy_limits",
    "pfc": "top-pfc_midframe",
    "egress": "top-dr8_order",
    "top": "top-smoke",
}
TOP_TEST = "top-smoke"


def candidate_lines():
    """Statement lines of the RTL that some operator can change."""
    found = []
    for path in sorted((ROOT / "rtl").glob("*/*.sv")):
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if stripped.startswith("`endif"):
                in_checks = False
            if in_checks or not stripped or stripped.startswith("//"):
                continue
            if re.match(r"(input|output|logic|localparam|parameter|typedef|module|import|function|"
                        r"task|end|begin|for|`)", stripped):
                continue
            # a reset branch fault only shows as a reset failure, so draw logic lines instead
            if "rst_n" in stripped:
                continue
            code = stripped.split("//")[0]
            if any(old in code for old, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                found.append((path.relative_to(ROOT).as_posix(), number, kind, text))
    return found


def mutate(text):
    for old, new in OPERATORS:
        if old in text:
            return text.replace(old, new, 1)
    return None


# units with a bench of their own, ahead of their folder's test
FILE_TEST = {
    "krn_adm_wred_curve.sv": "unit-admission",
    "krn_adm_wred_draw.sv": "unit-admission",
    "krn_sched.sv": "unit-sched",
    "krn_shaper.sv": "unit-sched",
    "krn_pfc_watchdog.sv": "unit-watchdog",
    "krn_qm_pick.sv": "unit-qm_stamp",
}


def test_for(rel_path):
    name = rel_path.split("/")[-1]
    unit = rel_path.split("/")[1]
    return FILE_TEST.get(name, UNIT_TEST.get(unit, TOP_TEST))


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line and not line.startswith("#"):
                rows.append(line.split("\t"))
    return rows


def draw(count):
    rows = read_table()
    taken = {(row[1], row[2]) for row in rows}
    lines = [line for line in candidate_lines() if (line[0], str(line[1])) not in taken]
    listing = "\n".join(f"{index}" for index in range(len(lines)))
    # draw with shuf from a fixed random source, so the draw can be repeated
    seed_file = ROOT / "build" / "mutant_seed"
    seed_file.parent.mkdir(exist_ok=True)
    seed_file.write_bytes(random.Random(20261220).randbytes(1 << 16))
    order = subprocess.run(["shuf", f"--random-source={seed_file}"], input=listing, text=True,
                           capture_output=True, check=True).stdout.split()
    wanted = {"control": count // 2, "data": count - count // 2}
    next_id = max([int(row[0]) for row in rows], default=0) + 1
    added = 0
    for index in order:
        rel_path, number, kind, text = lines[int(index)]
        if wanted[kind] == 0:
            continue
        new_text = mutate(text)
        if new_text is None or new_text == text:
            continue
        rows.append([str(next_id), rel_path, str(number), kind, test_for(rel_path),
                     text.strip(), new_text.strip()])
        wanted[kind] -= 1
        next_id += 1
        added += 1
        if not any(wanted.values()):
            break
    TABLE.write_text(HEADER + "".join("\t".join(row) + "\n" for row in rows))
    print(f"mutants: {added} rows added, {len(rows)} in the table")


def apply_row(row, copy, new_text=None):
    """Change the row's line in the tree at copy; return (line number, old line, new line)."""
    _, rel_path, number, _, _, old_text, row_new_text = row[:7]
    target = copy / rel_path
    if not target.exists():
        return None
    source = target.read_text().splitlines(keepends=True)
    # find the drawn line, nearest to its recorded number if the file has moved
    matches = [index for index, text in enumerate(source) if text.strip() == old_text]
    if not matches:
        return None
    index = min(matches, key=lambda candidate: abs(candidate + 1 - int(number)))
    before = source[index]
    source[index] = before.replace(old_text, row_new_text if new_text is None else new_text, 1)
    target.write_text("".join(source))
    return index + 1, before, source[index]


def run_one(row, work):
    """Apply one row to a fresh copy of the tree and run its test; return the outcome."""
    ident, rel_path, number, kind, test, old_text, new_text = row
    copy = work / ident
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "scripts", "doc"):
        shutil.copytree(ROOT / folder, copy / folder)
    shutil.copy(ROOT / "Makefile", copy / "Makefile")
    if apply_row(row, copy) is None:
        return ident, "stale", f"line {rel_path}:{number} is gone"
    test = os.environ.get("MUTANT_TEST", test)
    env = dict(os.environ, KRN_ROOT=str(copy), JOBS="2")
    result = subprocess.run(["make", "-s", *test.split(), "BUILD=build", "JOBS=2", "COVERAGE=0"], cwd=copy, env=env,
                            capture_output=True, text=True)
    log = result.stdout + result.stderr
    (work / f"{ident}.log").write_text(log)
    shutil.rmtree(copy)
    if "running" not in log:
        return ident, "no build", "the mutant does not build"
    if result.returncode != 0 and ("FAIL" in log or "Assertion failed" in log or "watchdog" in log
                                   or "%Fatal" in log or "%Error" in log):
        started = re.findall(r"^(top-\w+|unit-\w+): running", log, re.M)
        return ident, "killed", f"by {started[-1]}" if started else ""
    if result.returncode == 0 and "PASS" in log:
        return ident, "survived", ""
    return ident, "survived", "the test ended without a failing check"


def run(selected, jobs):
    rows = read_table()
    if selected:
        rows = [row for row in rows if row[0] in selected]
    # proved or waived rows are not simulated
    waived = [row for row in rows if len(row) > 7 and row[7].startswith("waived")]
    proved = [row for row in rows if len(row) > 7 and row[7] == "equivalent"]
    rows = [row[:7] for row in rows if len(row) <= 7 or not row[7]]
    for row in waived:
        print(f"mutant {row[0]}: {row[7]}")
    if len(waived) > 2:
        print("mutants: more than two rows are waived")
        return 1
    # start the equivalence proofs beside the simulations
    prover_run = None
    if proved:
        prover = ROOT / "scripts" / "prove_mutants.sh"
        if not prover.exists():
            print("mutants: rows are marked equivalent but scripts/prove_mutants.sh is missing")
            return 1
        prover_run = subprocess.Popen([str(prover)], cwd=ROOT, stdout=subprocess.PIPE,
                                      stderr=subprocess.STDOUT, text=True)
    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    outcomes = {}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {}
        for row in rows:
            print(f"mutant {row[0]}: {row[1]}:{row[2]} [{row[5]}] -> [{row[6]}], running {row[4]}",
                  flush=True)
            futures[pool.submit(run_one, row, work)] = row
        for future in as_completed(futures):
            ident, outcome, note = future.result()
            outcomes[ident] = outcome
            print(f"mutant {ident}: {outcome}{', ' + note if note else ''}", flush=True)
    proofs_ok = True
    if prover_run is not None:
        proof_log = prover_run.communicate()[0]
        print(proof_log, end="")
        for row in proved:
            if f"mutant {row[0]}: equivalent" not in proof_log:
                print(f"mutant {row[0]}: marked equivalent but not proved")
                proofs_ok = False
        if prover_run.returncode != 0:
            print("mutants: the equivalence proofs failed")
            proofs_ok = False
    killed = sum(1 for outcome in outcomes.values() if outcome == "killed")
    survived = [ident for ident, outcome in outcomes.items() if outcome == "survived"]
    other = len(outcomes) - killed - len(survived)
    print(f"mutants: {killed} killed, {len(survived)} survived, {other} not run")
    if survived:
        print("mutants: survivors " + " ".join(sorted(survived, key=int)))
    return 0 if not survived and other == 0 and proofs_ok else 1


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]))
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        jobs = int(os.environ.get("MUTANT_JOBS", "3"))
        return run(set(sys.argv[2:]), jobs)
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
