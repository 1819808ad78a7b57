#!/usr/bin/env python3
"""Check the reports of one make pnr layout, or of its synthesis alone, and print its figures."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
COUNTS = ("cells", "area_um2", "routed_nets", "unrouted_nets", "reset_pins_timed", "reset_pins_untimed")
SLACKS = ("setup_ps", "hold_ps", "recovery_ps", "removal_ps")


def fail(message):
    print(f"pnr_check: FAIL: {message}")
    sys.exit(1)


def find_one(work, pattern):
    matches = sorted(work.glob(pattern))
    if len(matches) != 1:
        fail(f"expected one {pattern} under {work}, found {len(matches)}")
    return matches[0]


def read_layout(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        try:
            if len(fields) == 2 and fields[0] in COUNTS:
                figures[fields[0]] = float(fields[1])
            elif len(fields) == 3 and fields[0] in SLACKS and fields[1] in CORNERS:
                figures[(fields[0], fields[1])] = float(fields[2])
            else:
                raise ValueError
        except ValueError:
            fail(f"{path}:{number} cannot be parsed: {line}")
    needed = list(COUNTS) + [(kind, corner) for kind in SLACKS for corner in CORNERS]
    for key in needed:
        if key not in figures:
            name = key if isinstance(key, str) else " ".join(key)
            fail(f"{path} has no {name} line")
    return figures


def count_drc(path):
    # The router writes one "violation type" line per marker, and an empty file when clean
    text = path.read_text()
    count = len(re.findall(r"^\s*violation type", text, re.MULTILINE))
    if text.strip() and count == 0:
        fail(f"{path} holds text but no violation could be parsed")
    return count


def read_synth(stat_path, time_path):
    # The top module's statistics come last, and the flow flattens the unit into it
    cells = None
    macros = 0
    for line in stat_path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells":
            cells = int(fields[0])
            macros = 0
        elif len(fields) == 3 and fields[2].startswith("fakeregfile_"):
            macros += int(fields[0])
    if cells is None:
        fail(f"{stat_path} has no cell count")
    times = {}
    for line in time_path.read_text().splitlines():
        name, _, value = line.strip().rpartition(": ")
        times[name] = value
    try:
        peak_mb = int(times["Maximum resident set size (kbytes)"]) / 1024
        clock = [float(part) for part in times["Elapsed (wall clock) time (h:mm:ss or m:ss)"].split(":")]
        status = times["Exit status"]
    except (KeyError, ValueError):
        fail(f"{time_path} cannot be parsed")
    seconds = 0.0
    for part in clock:
        seconds = seconds * 60 + part
    return cells, macros, peak_mb, seconds, status


def check_synth(work, unit):
    print(f"pnr_check: reading the synthesis of {unit} in {work}")
    cells, macros, peak_mb, seconds, status = read_synth(
        find_one(work / "reports", "*/*/base/synth_stat.txt"), work / "time.txt")
    print("unit\tcells\tmacros\tpeak_mb\tminutes")
    print(f"{unit}\t{cells}\t{macros}\t{peak_mb:.0f}\t{seconds / 60:.1f}")
    if status != "0":
        fail(f"the flow ended with status {status}")
    print("pnr_check: PASS")


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "--synth":
        check_synth(Path(sys.argv[2]), sys.argv[3])
        return
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_check.py [--synth] WORK_HOME UNIT")
    work = Path(sys.argv[1])
    unit = sys.argv[2]
    print(f"pnr_check: reading the reports of {unit} in {work}")

    # find the reports
    reports = work / "reports"
    layout = find_one(reports, "*/*/base/krn_layout.rpt")
    drc = find_one(reports, "*/*/base/5_route_drc.rpt")
    seconds_file = work / "seconds.txt"
    if not seconds_file.is_file():
        fail(f"{seconds_file} is missing")
    seconds = int(seconds_file.read_text().strip())
    status_file = work / "status.txt"
    if not status_file.is_file():
        fail(f"{status_file} is missing")
    status = status_file.read_text().strip()

    # collect the figures
    figures = read_layout(layout)
    drc_count = count_drc(drc)

    # print one row
    columns = ["unit", "cells", "area_um2", "routed_nets", "unrouted_nets", "drc"]
    row = [unit, f"{figures['cells']:.0f}", f"{figures['area_um2']:.1f}",
           f"{figures['routed_nets']:.0f}", f"{figures['unrouted_nets']:.0f}", str(drc_count)]
    for corner in CORNERS:
        for kind in SLACKS:
            columns.append(f"{kind.split('_')[0]}_{corner}_ps")
            row.append(f"{figures[(kind, corner)]:.1f}")
    columns += ["reset_pins", "minutes"]
    row += [f"{figures['reset_pins_timed']:.0f}", f"{seconds / 60:.1f}"]
    print("\t".join(columns))
    print("\t".join(row))

    # judge
    problems = []
    if status != "0":
        problems.append(f"the flow ended with status {status}")
    if figures["unrouted_nets"] > 0:
        problems.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if drc_count > 0:
        problems.append(f"{drc_count} DRC violations")
    if figures["reset_pins_timed"] == 0:
        problems.append("no reset pin has a recovery and removal check")
    if figures["reset_pins_untimed"] > 0:
        problems.append(f"{figures['reset_pins_untimed']:.0f} reset pins without a recovery or removal check")
    for kind in SLACKS:
        for corner in CORNERS:
            if figures[(kind, corner)] < 0:
                problems.append(f"{kind.split('_')[0]} slack {figures[(kind, corner)]:.1f} ps at {corner}")
    if problems:
        fail(", ".join(problems))
    print("pnr_check: PASS")


if __name__ == "__main__":
    main()
