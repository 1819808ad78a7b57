#!/usr/bin/env python3
"""One result row of make synth from the Yosys statistics and the OpenSTA path report."""

import re
import sys
from pathlib import Path

PIN_LINE = re.compile(r"^\s*(?:\d+\s+)?(-?[\d.]+)\s+(-?[\d.]+)\s+[\^v]\s+(\S+)\s+\((\S+)\)\s*$")
SLACK_LINE = re.compile(r"^\s*(-?[\d.]+)\s+slack\s+\((MET|VIOLATED)\)")


def fail(message):
    sys.exit(f"summary: {message}")


def read_stat(path):
    text = path.read_text()
    cells = re.findall(r"^\s+(\d+)\s+[\d.Ee+-]+\s+cells\s*$", text, re.M)
    if not cells:
        cells = re.findall(r"Number of cells:\s+(\d+)", text)
    area = re.findall(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", text)
    if not cells or not area:
        fail(f"{path} has no cell count or chip area")
    return int(cells[-1]), float(area[-1])


def read_paths(path):
    paths = []
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("Startpoint:"):
            current = {"start": line.split()[1], "pins": [], "slack": None}
        elif current is None:
            continue
        elif line.startswith("Endpoint:"):
            current["end"] = line.split()[1]
        elif "data arrival time" in line and "arrival_done" not in current:
            current["arrival_done"] = True
        elif (match := PIN_LINE.match(line)) and "arrival_done" not in current:
            current["pins"].append((match.group(3), match.group(4)))
        elif match := SLACK_LINE.match(line):
            current["slack"] = float(match.group(1))
            paths.append(current)
            current = None
    if not paths:
        fail(f"{path} holds no timed path")
    return paths


def logic_levels(path):
    # Count the cells between the launching and the capturing element
    instances = []
    for pin, cell in path["pins"]:
        if cell in ("in", "out") or "/" not in pin:
            continue
        instance = pin.rsplit("/", 1)[0]
        if not instances or instances[-1] != instance:
            instances.append(instance)
    if instances and path["start"].rsplit("/", 1)[0] == instances[0]:
        instances = instances[1:]
    elif instances and instances[0] == path["start"]:
        instances = instances[1:]
    if instances and path["end"].rsplit("/", 1)[0] == instances[-1]:
        instances = instances[:-1]
    elif instances and instances[-1] == path["end"]:
        instances = instances[:-1]
    return len(instances)


def main():
    if len(sys.argv) != 3:
        fail("usage: summary.py SYNTH_STAT_TXT TIMING_RPT")
    cells, area = read_stat(Path(sys.argv[1]))
    paths = read_paths(Path(sys.argv[2]))
    worst = min(paths, key=lambda item: item["slack"])
    print(
        f"{cells}\t{area:.1f}\t{worst['slack']:.1f}\t{logic_levels(worst)}\t"
        f"{worst['start']}\t{worst['end']}"
    )


if __name__ == "__main__":
    main()
