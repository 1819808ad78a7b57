#!/usr/bin/env python3
"""Check the reports of one make pnr layout, or of its synthesis alone, and print its figures."""

import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
COUNTS = ("cells", "area_um2", "routed_nets", "unrouted_nets", "named_path_groups", "reset_pins_timed",
          "reset_pins_untimed", "unconstrained_endpoints", "unclocked_register_pins", "clocks",
          "ideal_clocks", "clock_period_ps", "ports_without_delays", "input_delay_max_ps",
          "input_delay_min_ps", "output_delay_max_ps", "output_delay_min_ps", "other_constraints",
          "unannotated_drivers")
SLACKS = ("setup_ps", "hold_ps", "recovery_ps", "removal_ps")
WORST = ("worst_max_ps", "worst_min_ps")
DECIMALS = ("area_um2", "clock_period_ps", "input_delay_max_ps", "input_delay_min_ps", "output_delay_max_ps",
            "output_delay_min_ps")
WHOLE_NUMBER = re.compile(r"\d+")
NUMBER = re.compile(r"-?\d+(\.\d+)?(e[-+]?\d+)?")

# Clock and port delays of the layout constraints. A tighter value passes, a looser one fails.
CLOCK_PERIOD_PS = 3125.0
PORT_MAX_PS = 0.2 * CLOCK_PERIOD_PS
INPUT_MIN_PS = 20.0
OUTPUT_MIN_PS = -10.0

# rounding between the path slacks and the endpoint slacks of the timer
SLACK_TOLERANCE_PS = 0.01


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
                key = fields[0]
            elif len(fields) == 3 and fields[0] in SLACKS + WORST and fields[1] in CORNERS:
                key = (fields[0], fields[1])
            else:
                raise ValueError
            pattern = WHOLE_NUMBER if key in COUNTS and key not in DECIMALS else NUMBER
            if key in figures or not pattern.fullmatch(fields[-1]):
                raise ValueError
            value = float(fields[-1])
            if not math.isfinite(value):
                raise ValueError
        except ValueError:
            fail(f"{path}:{number} cannot be parsed: {line}")
        figures[key] = value
    needed = list(COUNTS) + [(kind, corner) for kind in SLACKS + WORST for corner in CORNERS]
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


def read_route_metrics(path):
    # The route step writes its own count of the last iteration, so an empty or stale report
    # file shows as a mismatch. Antenna violations are counted by the same step.
    try:
        metrics = json.loads(path.read_text())
        return (int(metrics["detailedroute__route__drc_errors"]),
                int(metrics["detailedroute__antenna__violating__nets"]))
    except (OSError, ValueError, KeyError, TypeError):
        fail(f"{path} has no DRC or antenna count of the detailed router")


def read_libraries(path):
    # The flow logs every Liberty file that it reads for a corner
    libraries = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"read_liberty -corner (\S+) (\S+)", line.strip())
        if match:
            libraries.setdefault(match[1], set()).add(Path(match[2]).name)
    return libraries


def slow_and_fast(libraries):
    # WC must read the SS files and BC the same files at FF, and the register files' models
    # have no corner of their own
    slow = libraries.get("WC", set())
    return (sorted(libraries) == sorted(CORNERS) and any("_SS_" in name for name in slow)
            and not any(re.search(r"_(FF|TT)_", name) for name in slow)
            and {name.replace("_SS_", "_FF_") for name in slow} == libraries["BC"])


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
        # GNU time gives exit status 0 for a command killed by a signal
        if line.startswith("Command terminated by signal"):
            fail(f"{time_path}: {line}")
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
    route_metrics = find_one(work / "logs", "*/*/base/5_2_route.json")
    report_log = find_one(work / "logs", "*/*/base/6_report.log")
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
    drc_metric, antenna_nets = read_route_metrics(route_metrics)
    libraries = read_libraries(report_log)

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

    # judge the flow and the routing
    problems = []
    if status != "0":
        problems.append(f"the flow ended with status {status}")
    if figures["unrouted_nets"] > 0:
        problems.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if figures["routed_nets"] == 0:
        problems.append("no routed net")
    if drc_count > 0:
        problems.append(f"{drc_count} DRC violations")
    if drc_metric != drc_count:
        problems.append(f"the router counted {drc_metric} DRC violations and {drc.name} holds {drc_count}")
    if antenna_nets > 0:
        problems.append(f"{antenna_nets} nets with antenna violations")
    if figures["unannotated_drivers"] > 0:
        problems.append(f"{figures['unannotated_drivers']:.0f} driven nets without extracted parasitics")

    # judge the constraints
    if figures["clocks"] != 1:
        problems.append(f"{figures['clocks']:.0f} clocks instead of clk alone")
    if figures["ideal_clocks"] > 0:
        problems.append(f"{figures['ideal_clocks']:.0f} clocks not propagated")
    if figures["clock_period_ps"] > CLOCK_PERIOD_PS:
        problems.append(f"clock period {figures['clock_period_ps']:.1f} ps over {CLOCK_PERIOD_PS:.1f} ps")
    if figures["ports_without_delays"] > 0:
        problems.append(f"{figures['ports_without_delays']:.0f} port delays missing")
    for name, limit in (("input_delay_max_ps", PORT_MAX_PS), ("output_delay_max_ps", PORT_MAX_PS)):
        if figures[name] < limit:
            problems.append(f"{name.replace('_ps', '')} {figures[name]:.1f} ps below {limit:.1f} ps")
    for name, limit in (("input_delay_min_ps", INPUT_MIN_PS), ("output_delay_min_ps", OUTPUT_MIN_PS)):
        if figures[name] > limit:
            problems.append(f"{name.replace('_ps', '')} {figures[name]:.1f} ps above {limit:.1f} ps")
    if figures["other_constraints"] > 0:
        problems.append(f"{figures['other_constraints']:.0f} exceptions or other constraints")
    if figures["named_path_groups"] > 0:
        problems.append(f"{figures['named_path_groups']:.0f} named path groups")

    # judge the timing
    if not slow_and_fast(libraries):
        problems.append(f"{report_log.name} does not time WC with the SS libraries and BC with the same ones at FF")
    if figures["unconstrained_endpoints"] > 0:
        problems.append(f"{figures['unconstrained_endpoints']:.0f} unconstrained endpoints")
    if figures["unclocked_register_pins"] > 0:
        problems.append(f"{figures['unclocked_register_pins']:.0f} register clock pins without a clock")
    if figures["reset_pins_timed"] == 0:
        problems.append("no reset pin has a recovery and removal check")
    if figures["reset_pins_untimed"] > 0:
        problems.append(f"{figures['reset_pins_untimed']:.0f} reset pins without a recovery or removal check")
    for kind in SLACKS + WORST:
        for corner in CORNERS:
            if figures[(kind, corner)] < 0:
                problems.append(f"{kind.replace('_ps', '')} slack {figures[(kind, corner)]:.6g} ps at {corner}")
    for corner in CORNERS:
        for worst, kinds in (("worst_max_ps", ("setup_ps", "recovery_ps")),
                             ("worst_min_ps", ("hold_ps", "removal_ps"))):
            paths = min(figures[(kind, corner)] for kind in kinds)
            if abs(paths - figures[(worst, corner)]) > SLACK_TOLERANCE_PS:
                problems.append(f"{worst.replace('_ps', '')} slack {figures[(worst, corner)]:.6g} ps at {corner} "
                                f"differs from the worst path, {paths:.6g} ps")
    if problems:
        fail(", ".join(problems))
    print("pnr_check: PASS")


if __name__ == "__main__":
    main()
