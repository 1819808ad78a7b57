#!/usr/bin/env python3
"""Figures of make synth: one row per unit and the ten worst paths of the design."""

import re
import sys
from pathlib import Path

PIN_LINE = re.compile(r"^\s*(?:\d+\s+)?(-?[\d.]+)\s+(-?[\d.]+)\s+[\^v]\s+(\S+)\s+\((\S+)\)\s*$")
SLACK_LINE = re.compile(r"^\s*(-?[\d.]+)\s+slack\s+\((MET|VIOLATED)\)")
STAT_CELLS = re.compile(r"^\s+(\d+)\s+[\d.Ee+-]+\s+cells\s*$", re.M)
STAT_AREA = re.compile(r"Chip area for (?:top )?module.*?:\s+([\d.]+)")
REPORT_COUNT = 10


class Unusable(Exception):
    pass


def read_stat(path):
    if not path.is_file():
        raise Unusable(f"{path} is missing")
    text = path.read_text()
    cells = STAT_CELLS.findall(text) or re.findall(r"Number of cells:\s+(\d+)", text)
    area = STAT_AREA.findall(text)
    if not cells or not area:
        raise Unusable(f"{path} has no cell count or chip area")
    return int(cells[-1]), float(area[-1])


def read_paths(path):
    if not path.is_file():
        raise Unusable(f"{path} is missing")
    paths = []
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("Startpoint:"):
            current = {"start": line.split()[1], "pins": [], "group": None}
        elif current is None:
            continue
        elif line.startswith("Endpoint:"):
            current["end"] = line.split()[1]
        elif line.startswith("Path Group:"):
            current["group"] = line.split()[2]
        elif "data arrival time" in line:
            current["arrived"] = True
        elif (match := PIN_LINE.match(line)) and "arrived" not in current:
            current["pins"].append((match.group(3), match.group(4)))
        elif match := SLACK_LINE.match(line):
            if "end" not in current:
                raise Unusable(f"{path} has a path without an endpoint")
            current["slack"] = float(match.group(1))
            paths.append(current)
            current = None
    if current is not None:
        raise Unusable(f"{path} ends inside a path")
    if not paths:
        raise Unusable(f"{path} holds no timed path")
    return paths


def logic_levels(path):
    # Count the cells between the launching and the capturing element
    instances = []
    for pin, _cell in path["pins"]:
        if "/" not in pin:
            continue
        instance = pin.rsplit("/", 1)[0]
        if not instances or instances[-1] != instance:
            instances.append(instance)
    start = path["start"].rsplit("/", 1)[0] if "/" in path["start"] else path["start"]
    end = path["end"].rsplit("/", 1)[0] if "/" in path["end"] else path["end"]
    if instances and instances[0] in (start, path["start"]):
        instances = instances[1:]
    if instances and instances[-1] in (end, path["end"]):
        instances = instances[:-1]
    return len(instances)


def read_unconstrained(path):
    if not path.is_file():
        raise Unusable(f"{path} is missing")
    return [line.strip() for line in path.read_text().splitlines() if line.strip()]


def read_minutes(path):
    return path.read_text().strip() if path.is_file() else "-"


def block_row(stat, report, unconstrained):
    # One row for a block timed alone
    try:
        cells, area = read_stat(Path(stat))
        paths = read_paths(Path(report))
        loose = read_unconstrained(Path(unconstrained))
    except Unusable as error:
        sys.exit(f"summary: {error}")
    if loose:
        sys.exit(f"summary: {report} has unconstrained endpoints: {loose[:3]}")
    worst = min(paths, key=lambda item: item["slack"])
    print(f"{cells}\t{area:.1f}\t{worst['slack']:.1f}\t{logic_levels(worst)}\t{worst['start']}\t{worst['end']}")
    if worst["slack"] < 0:
        sys.exit(f"summary: {report} has negative slack ({worst['slack']:.1f} ps)")


def main():
    if len(sys.argv) == 5 and sys.argv[1] == "--block":
        block_row(*sys.argv[2:])
        return
    if len(sys.argv) < 3:
        sys.exit("usage: summary.py SYNTH_DIR UNIT...")
    root = Path(sys.argv[1])
    units = sys.argv[2:]
    build = (root / "build.txt").read_text().strip() if (root / "build.txt").is_file() else "-"
    problems = []
    rows = []
    all_paths = []

    # Read the assembled top
    boundary = {}
    top = root / "assembly"
    try:
        for path in read_paths(top / "timing.rpt"):
            all_paths.append((path, "krn_tm"))
        for line in read_unconstrained(top / "timing.unconstrained.rpt"):
            problems.append(f"krn_tm: unconstrained: {line}")
        tsv = top / "timing.units.tsv"
        if not tsv.is_file():
            raise Unusable(f"{tsv} is missing")
        for line in tsv.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 3 and fields[2] == "none":
                continue
            if len(fields) != 5:
                raise Unusable(f"{tsv} has an unparsed line: {line}")
            unit = fields[1].rsplit("_", 1)[0]
            slack = float(fields[2])
            if unit not in boundary or slack < boundary[unit][0]:
                boundary[unit] = (slack, fields[3], fields[4])
    except Unusable as error:
        problems.append(f"krn_tm: {error}")

    # Read each unit
    for unit in units:
        work = root / unit
        try:
            cells, area = read_stat(work / "reports/asap7" / f"karnal_{unit}" / "base/synth_stat.txt")
            paths = read_paths(work / "timing.rpt")
            for line in read_unconstrained(work / "timing.unconstrained.rpt"):
                problems.append(f"{unit}: unconstrained: {line}")
        except Unusable as error:
            problems.append(f"{unit}: {error}")
            rows.append([unit, build, "missing"] + ["-"] * 8)
            continue
        internal = [path for path in paths if path["group"] == "reg_to_reg"]
        for path in internal:
            all_paths.append((path, unit))
        worst = min(internal or paths, key=lambda item: item["slack"])
        edge = boundary.get(unit)
        slack = worst["slack"]
        start, end, levels = worst["start"], worst["end"], str(logic_levels(worst))
        if edge is not None and edge[0] < slack:
            slack, start, end, levels = edge[0], edge[1], edge[2], "-"
        rows.append([
            unit, build, str(cells), f"{area:.1f}", f"{worst['slack']:.1f}",
            f"{edge[0]:.1f}" if edge else "-", f"{slack:.1f}", levels, start, end,
            read_minutes(work / "minutes.txt"),
        ])

    header = ["unit", "build", "cells", "area_um2", "internal_ps", "boundary_ps", "worst_ps", "levels",
              "start", "end", "minutes"]
    with open(root / "summary.tsv", "w") as out:
        for row in [header] + rows:
            out.write("\t".join(row) + "\n")

    # Rank the worst paths of the design
    all_paths.sort(key=lambda item: item[0]["slack"])
    with open(root / "paths.tsv", "w") as out:
        out.write("slack_ps\tlevels\twhere\tstart\tend\n")
        for path, where in all_paths[:REPORT_COUNT]:
            out.write(f"{path['slack']:.1f}\t{logic_levels(path)}\t{where}\t{path['start']}\t{path['end']}\n")

    for name in ("summary.tsv", "paths.tsv"):
        lines = [line.split("\t") for line in (root / name).read_text().splitlines()]
        widths = [max(len(line[i]) for line in lines) for i in range(len(lines[0]))]
        for line in lines:
            print("  ".join(field.ljust(width) for field, width in zip(line, widths)))
        print()

    for problem in problems[:40]:
        print(f"summary: {problem}")
    if len(problems) > 40:
        print(f"summary: {len(problems) - 40} more problems")
    failing = [path for path, _ in all_paths if path["slack"] < 0]
    if failing:
        print(f"summary: {len(failing)} of the reported paths fail")
    sys.exit(1 if problems or failing else 0)


if __name__ == "__main__":
    main()
