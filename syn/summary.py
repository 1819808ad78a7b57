#!/usr/bin/env python3
"""Figures of make synth: one row per unit and per part, and the ten worst paths of the design."""

import re
import sys
from pathlib import Path

PIN_LINE = re.compile(r"^\s*(?:\d+\s+)?(-?[\d.]+)\s+(-?[\d.]+)\s+[\^v]\s+(\S+)\s+\((\S+)\)\s*$")
SLACK_LINE = re.compile(r"^\s*(-?[\d.]+)\s+slack\s+\((MET|VIOLATED)\)")
STAT_CELLS = re.compile(r"^\s+(\d+)(?:\s+[\d.Ee+-]+)?\s+cells\s*$", re.M)
STAT_AREA = re.compile(r"Chip area for (?:top )?module.*?:\s+([\d.]+)")
REPORT_COUNT = 10
PORT_GROUPS = ("from_inputs", "to_outputs")


class Unusable(Exception):
    pass


def read_stat(path, black_boxes=0):
    if not path.is_file():
        raise Unusable(f"{path} is missing")
    text = path.read_text()
    cells = STAT_CELLS.findall(text) or re.findall(r"Number of cells:\s+(\d+)", text)
    area = STAT_AREA.findall(text)
    if cells and not area and black_boxes and int(cells[-1]) == black_boxes:
        # A glue netlist of black boxes alone has no chip area
        return black_boxes, 0.0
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


def read_figure(path):
    return path.read_text().strip() if path.is_file() else "-"


def read_instances(path):
    # Unit or part of each black box of a glue netlist
    if not path.is_file():
        raise Unusable(f"{path} is missing")
    names = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3:
            raise Unusable(f"{path} has an unparsed line: {line}")
        names[fields[0]] = fields[1]
    if not names:
        raise Unusable(f"{path} lists no instance")
    return names


def read_boundary(path, names):
    # Worst path through any instance of each unit or part
    if not path.is_file():
        raise Unusable(f"{path} is missing")
    boundary = {}
    lines = path.read_text().splitlines()
    if len(lines) != len(names):
        raise Unusable(f"{path} has {len(lines)} of {len(names)} instances")
    for line in lines:
        fields = line.split("\t")
        if len(fields) == 3 and fields[2] == "none" and fields[1] in names:
            continue
        if len(fields) != 5 or fields[1] not in names:
            raise Unusable(f"{path} has an unparsed line: {line}")
        name = names[fields[1]]
        slack = float(fields[2])
        if name not in boundary or slack < boundary[name][0]:
            boundary[name] = (slack, fields[3], fields[4])
    return boundary


def read_design(work, name, problems, black_boxes=0):
    # Cells, area and paths of one mapped and timed design
    cells, area = read_stat(work / "reports/asap7" / f"karnal_{name}" / "base/synth_stat.txt", black_boxes)
    paths = read_paths(work / "timing.rpt")
    for line in read_unconstrained(work / "timing.unconstrained.rpt"):
        problems.append(f"{name}: unconstrained: {line}")
    return cells, area, paths


def unit_figures(root, unit, problems, part_rows):
    """Cells, area, internal paths, minutes and peak memory of a unit, whole or from its parts."""
    work = root / unit
    glue = work / "instances.txt"
    cells, area, paths = read_design(work, unit, problems, len(read_instances(glue)) if glue.is_file() else 0)
    minutes = [read_figure(work / "minutes.txt")]
    peaks = [read_figure(work / "peak_gb.txt")]
    if not glue.is_file():
        internal = [path for path in paths if path["group"] == "reg_to_reg"] or paths
        return cells, area, [(path, unit) for path in internal], minutes, peaks

    # A glue netlist timed with the models of its parts. The model hides the paths inside a
    # part, so those come from the part timed alone.
    names = read_instances(glue)
    boundary = read_boundary(work / "timing.units.tsv", names)
    internal = [(path, unit) for path in paths if path["group"] not in PORT_GROUPS]
    cells -= len(names)
    for part in dict.fromkeys(names.values()):
        count = list(names.values()).count(part)
        part_cells, part_area, part_paths = read_design(root / part, part, problems)
        own = [path for path in part_paths if path["group"] == "reg_to_reg"] or part_paths
        worst = min(own, key=lambda item: item["slack"])
        edge = boundary.get(part)
        cells += count * part_cells
        area += count * part_area
        internal += [(path, f"{unit}/{part}") for path in own]
        minutes.append(read_figure(root / part / "minutes.txt"))
        peaks.append(read_figure(root / part / "peak_gb.txt"))
        part_rows.append([
            unit, part, str(count), str(part_cells), f"{part_area:.1f}", f"{worst['slack']:.1f}",
            f"{edge[0]:.1f}" if edge else "-", str(logic_levels(worst)), worst["start"], worst["end"],
            minutes[-1], peaks[-1],
        ])
    return cells, area, internal, minutes, peaks


def total(figures, combine, digits):
    return "-" if "-" in figures else f"{combine(float(figure) for figure in figures):.{digits}f}"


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
    with_top = "--without-top" not in sys.argv
    args = [arg for arg in sys.argv[1:] if arg != "--without-top"]
    if len(args) < 2:
        sys.exit("usage: summary.py [--without-top] SYNTH_DIR UNIT...")
    root = Path(args[0])
    units = args[1:]
    build = (root / "build.txt").read_text().strip() if (root / "build.txt").is_file() else "-"
    problems = []
    rows = []
    part_rows = []
    all_paths = []

    # Read the assembled top
    boundary = {}
    top = root / "assembly"
    try:
        if with_top:
            for path in read_paths(top / "timing.rpt"):
                all_paths.append((path, "krn_tm"))
            for line in read_unconstrained(top / "timing.unconstrained.rpt"):
                problems.append(f"krn_tm: unconstrained: {line}")
            boundary = read_boundary(top / "timing.units.tsv", read_instances(top / "instances.txt"))
    except Unusable as error:
        problems.append(f"krn_tm: {error}")

    # Read each unit
    for unit in units:
        try:
            cells, area, internal, minutes, peaks = unit_figures(root, unit, problems, part_rows)
        except Unusable as error:
            problems.append(f"{unit}: {error}")
            rows.append([unit, build, "missing"] + ["-"] * 9)
            continue
        all_paths += internal
        worst = min((path for path, _ in internal), key=lambda item: item["slack"])
        edge = boundary.get(unit)
        slack = worst["slack"]
        start, end, levels = worst["start"], worst["end"], str(logic_levels(worst))
        if edge is not None and edge[0] < slack:
            slack, start, end, levels = edge[0], edge[1], edge[2], "-"
        rows.append([
            unit, build, str(cells), f"{area:.1f}", f"{worst['slack']:.1f}",
            f"{edge[0]:.1f}" if edge else "-", f"{slack:.1f}", levels, start, end,
            total(minutes, sum, 1), total(peaks, max, 2),
        ])

    # Add up the assembled top: its glue and every instance of each unit
    if with_top:
        try:
            names = read_instances(top / "instances.txt")
            glue_cells, glue_area, _ = read_design(top, "assembly", [], len(names))
            unit_cells = {row[0]: row for row in rows if row[2] != "missing"}
            missing = sorted(set(names.values()) - set(unit_cells))
            if missing:
                raise Unusable(f"no figures of {' '.join(missing)}, so the total is not known")
            cells = glue_cells - len(names) + sum(int(unit_cells[name][2]) for name in names.values())
            area = glue_area + sum(float(unit_cells[name][3]) for name in names.values())
            worst = min((path for path, _ in all_paths), key=lambda item: item["slack"])
            rows.append([
                "krn_tm", build, str(cells), f"{area:.1f}", "-", "-", f"{worst['slack']:.1f}",
                str(logic_levels(worst)), worst["start"], worst["end"],
                total([row[10] for row in rows] + [read_figure(top / "minutes.txt")], sum, 1),
                total([row[11] for row in rows] + [read_figure(top / "peak_gb.txt")], max, 2),
            ])
        except Unusable as error:
            problems.append(f"krn_tm: {error}")

    tables = {
        "summary.tsv": [["unit", "build", "cells", "area_um2", "internal_ps", "boundary_ps", "worst_ps",
                         "levels", "start", "end", "minutes", "peak_gb"]] + rows,
        "parts.tsv": [["unit", "part", "instances", "cells", "area_um2", "internal_ps", "boundary_ps",
                       "levels", "start", "end", "minutes", "peak_gb"]] + part_rows,
    }

    # Rank the worst paths of the design
    all_paths.sort(key=lambda item: item[0]["slack"])
    tables["paths.tsv"] = [["slack_ps", "levels", "where", "start", "end"]] + [
        [f"{path['slack']:.1f}", str(logic_levels(path)), where, path["start"], path["end"]]
        for path, where in all_paths[:REPORT_COUNT]
    ]

    for name, lines in tables.items():
        if name == "parts.tsv" and not part_rows:
            continue
        with open(root / name, "w") as out:
            for line in lines:
                out.write("\t".join(line) + "\n")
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
