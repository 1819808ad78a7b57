#!/usr/bin/env python3
"""Spread the cell instances of a netlist over renamed copies of their models."""

# Verilator 5.052 walks every instance of a module for each instance while it decides on
# inlining, which is quadratic in the instances of one cell type and took most of an hour on
# the reduced netlist. Instance i of type T becomes T__u<i mod COPIES>, and the models file
# holds that many copies of each model used.

import re
import sys

CELL = re.compile(r"^(\s+)([A-Za-z0-9_]+_ASAP7_75t_[RLS])\s")
MODULE = re.compile(r"^module\s+(\w+)(.*?)^endmodule\s*$", re.S | re.M)


def main():
    if len(sys.argv) < 6:
        sys.exit("usage: gate_cells.py COPIES NETLIST OUT_NETLIST OUT_MODELS MODEL_FILE...")
    copies = int(sys.argv[1])
    netlist, out_netlist, out_models = sys.argv[2:5]
    model_files = sys.argv[5:]
    if copies < 1:
        sys.exit("gate_cells: COPIES must be at least 1")

    # Rename each instance's cell type
    count = {}
    with open(netlist) as source, open(out_netlist, "w") as out:
        for line in source:
            hit = CELL.match(line)
            if hit:
                name = hit.group(2)
                index = count.get(name, 0)
                count[name] = index + 1
                line = f"{hit.group(1)}{name}__u{index % copies}" + line[hit.end(2):]
            out.write(line)
    if not count:
        sys.exit(f"gate_cells: no ASAP7 cell instance found in {netlist}")

    # Write the copies of every model used
    found = set()
    with open(out_models, "w") as out:
        for path in model_files:
            text = open(path).read()
            for module in MODULE.finditer(text):
                name = module.group(1)
                if name not in count or name in found:
                    continue
                found.add(name)
                for index in range(min(copies, count[name])):
                    out.write(f"module {name}__u{index}{module.group(2)}endmodule\n")
    missing = sorted(set(count) - found)
    if missing:
        sys.exit(f"gate_cells: no model of {' '.join(missing)}")
    print(f"gate_cells: {sum(count.values())} instances of {len(count)} cell types over "
          f"{copies} copies each")


if __name__ == "__main__":
    main()
