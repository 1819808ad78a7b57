#!/usr/bin/env python3
"""Liberty models of the RAM black boxes (generated into the build folder)."""

import math
import sys
from pathlib import Path

# Each black box stands for the register-file tiling that krn_ram_1r1w builds under
# KRN_RAM_MACROS. Its figures are those of the platform's fakeregfile Liberty models, which
# give one set of figures for every corner. The row and lane multiplexers after the tiles
# are not in the clock-to-output figure.
CLOCK_TO_OUTPUT_PS = 218.0
SETUP_PS = 50.0
HOLD_PS = 50.0
OUTPUT_SLEW_PS = (9.0, 227.0)
OUTPUT_LOAD_FF = (5.0, 500.0)
PIN_CAP_FF = 5.0
CLOCK_PIN_CAP_FF = 25.0

# An input of the tiling reaches its tiles through the buffer tree that layout builds, so
# the black box shows the load of one BUFx4 and adds the tree to its setup time. Without
# it, one unbuffered gate would drive the summed pins of up to 256 tiles before placement.
# A stage is BUFx4 driving four tile pins at the slow corner (20 fF, 40 ps input slew).
TREE_FANOUT = 4
TREE_STAGE_PS = 63.0
TREE_PIN_CAP_FF = 0.51
MAX_FLOP_BITS = 4096

# Same shapes and choice as krn_ram_1r1w (depth, width, area in um2)
SHAPES = (
    ("fakeregfile_32x46", 32, 46, 82.413),
    ("fakeregfile_64x64", 64, 64, 229.324),
    ("fakeregfile_128x64", 128, 64, 275.188),
)


def ceil_div(value, step):
    return -(-value // step)


def lanes_of(width, shape_width):
    """Words per macro line, a power of two, as in krn_ram_1r1w."""
    lanes = 1
    while 2 * lanes * width <= shape_width:
        lanes *= 2
    return lanes


def tiling(depth, width):
    """Return the macro name, rows, columns and total area of one RAM."""
    best = None
    for name, shape_depth, shape_width, area in SHAPES:
        lines = ceil_div(depth, lanes_of(width, shape_width))
        rows = ceil_div(lines, shape_depth)
        cols = ceil_div(width, shape_width)
        total = area * rows * cols
        if best is None or round(total * 1000) < round(best[3] * 1000):
            best = (name, rows, cols, total)
    return best


def tree_stages(loads):
    """Buffer levels of a tree of fan-out TREE_FANOUT that reaches every tile pin."""
    stages = 0
    while TREE_FANOUT**stages < loads:
        stages += 1
    return stages


def constraint(kind, loads):
    value = SETUP_PS + tree_stages(loads) * TREE_STAGE_PS if kind == "setup" else HOLD_PS
    table = f'        values ("{value}, {value}", "{value}, {value}");'
    lines = [
        "      timing () {",
        '        related_pin : "clk";',
        f"        timing_type : {kind}_rising;",
    ]
    for edge in ("rise", "fall"):
        lines += [
            f"        {edge}_constraint (krn_constraint) {{",
            '          index_1 ("5, 200");',
            '          index_2 ("5, 200");',
            "  " + table,
            "        }",
        ]
    lines.append("      }")
    return lines


def input_pin(name, width, loads):
    head = f"    bus ({name}) {{" if width else f"    pin ({name}) {{"
    lines = [head]
    if width:
        lines.append(f"      bus_type : bits_{width};")
    capacitance = PIN_CAP_FF if loads == 1 else TREE_PIN_CAP_FF
    lines += ["      direction : input;", f"      capacitance : {capacitance};"]
    lines += constraint("setup", loads) + constraint("hold", loads)
    lines.append("    }")
    return lines


def output_bus(name, width):
    lines = [
        f"    bus ({name}) {{",
        f"      bus_type : bits_{width};",
        "      direction : output;",
        "      timing () {",
        '        related_pin : "clk";',
        "        timing_type : rising_edge;",
    ]
    for edge in ("rise", "fall"):
        lines += [
            f"        cell_{edge} (krn_delay) {{",
            '          index_1 ("5, 200");',
            f'          index_2 ("{OUTPUT_LOAD_FF[0]}, {OUTPUT_LOAD_FF[1]}");',
            f'          values ("{CLOCK_TO_OUTPUT_PS}, {CLOCK_TO_OUTPUT_PS}", '
            f'"{CLOCK_TO_OUTPUT_PS}, {CLOCK_TO_OUTPUT_PS}");',
            "        }",
            f"        {edge}_transition (krn_slew) {{",
            f'          index_1 ("{OUTPUT_LOAD_FF[0]}, {OUTPUT_LOAD_FF[1]}");',
            f'          values ("{OUTPUT_SLEW_PS[0]}, {OUTPUT_SLEW_PS[1]}");',
            "        }",
        ]
    lines += ["      }", "    }"]
    return lines


def library(depth, width):
    name = f"krn_ram_macro_{depth}x{width}"
    _, rows, cols, area = tiling(depth, width)
    tiles = rows * cols
    address_bits = max(1, math.ceil(math.log2(depth)))
    lines = [
        f"library ({name}) {{",
        "  delay_model : table_lookup;",
        '  time_unit : "1ps";',
        '  voltage_unit : "1V";',
        '  current_unit : "1mA";',
        '  leakage_power_unit : "1pW";',
        "  capacitive_load_unit (1, ff);",
        "  nom_process : 1;",
        "  nom_temperature : 100;",
        "  nom_voltage : 0.63;",
        "  input_threshold_pct_rise : 50;",
        "  input_threshold_pct_fall : 50;",
        "  output_threshold_pct_rise : 50;",
        "  output_threshold_pct_fall : 50;",
        "  slew_lower_threshold_pct_rise : 10;",
        "  slew_lower_threshold_pct_fall : 10;",
        "  slew_upper_threshold_pct_rise : 90;",
        "  slew_upper_threshold_pct_fall : 90;",
        "  lu_table_template (krn_delay) {",
        "    variable_1 : input_net_transition;",
        "    variable_2 : total_output_net_capacitance;",
        '    index_1 ("5, 200");',
        f'    index_2 ("{OUTPUT_LOAD_FF[0]}, {OUTPUT_LOAD_FF[1]}");',
        "  }",
        "  lu_table_template (krn_slew) {",
        "    variable_1 : total_output_net_capacitance;",
        f'    index_1 ("{OUTPUT_LOAD_FF[0]}, {OUTPUT_LOAD_FF[1]}");',
        "  }",
        "  lu_table_template (krn_constraint) {",
        "    variable_1 : related_pin_transition;",
        "    variable_2 : constrained_pin_transition;",
        '    index_1 ("5, 200");',
        '    index_2 ("5, 200");',
        "  }",
    ]
    for bits in sorted({address_bits, width}):
        lines += [
            f"  type (bits_{bits}) {{",
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {bits};",
            f"    bit_from : {bits - 1};",
            "    bit_to : 0;",
            "    downto : true;",
            "  }",
        ]
    lines += [
        f"  cell ({name}) {{",
        f"    area : {area:.3f};",
        "    interface_timing : true;",
        "    dont_use : true;",
        "    pin (clk) {",
        "      direction : input;",
        "      clock : true;",
        f"      capacitance : {CLOCK_PIN_CAP_FF * tiles};",
        "    }",
    ]
    lines += input_pin("wr_en", 0, tiles)
    lines += input_pin("wr_addr", address_bits, tiles)
    lines += input_pin("wr_data", width, rows)
    lines += input_pin("rd_en", 0, tiles)
    lines += input_pin("rd_addr", address_bits, tiles)
    lines += output_bus("rd_data", width)
    lines += ["  }", "}"]
    return name, "\n".join(lines) + "\n"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: ram_macro_lib.py KRN_RAM_MACROS_TXT OUTPUT_DIR")
    report = Path(sys.argv[1])
    output = Path(sys.argv[2])
    if not report.is_file():
        sys.exit(f"ram_macro_lib: {report} is missing")
    output.mkdir(parents=True, exist_ok=True)

    # Write one model per macro size
    sizes = set()
    for number, line in enumerate(report.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 4 or fields[0] not in ("macro", "flops"):
            sys.exit(f"ram_macro_lib: {report}:{number} cannot be parsed: {line}")
        if fields[0] == "macro":
            sizes.add((int(fields[1]), int(fields[2])))
    for depth, width in sorted(sizes):
        name, text = library(depth, width)
        (output / f"{name}.lib").write_text(text)
        macro, rows, cols, area = tiling(depth, width)
        print(f"ram_macro_lib: wrote {name}.lib, {rows} x {cols} {macro}, {area:.1f} um2")


if __name__ == "__main__":
    main()
