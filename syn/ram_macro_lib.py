#!/usr/bin/env python3
"""Liberty models of the RAM black boxes (generated into the build folder)."""

import math
import sys
from pathlib import Path

# No memory compiler exists for ASAP7, so these slow-corner figures are assumed. They are
# about twice those of the platform's fakeram7 models (218 ps, 50 ps), which are typical-corner
# figures used for every size, to allow for 0.63 V, 100 C and banks of up to 4096 x 512 bits.
CLOCK_TO_OUTPUT_PS = 400.0
SETUP_PS = 100.0
HOLD_PS = 20.0
OUTPUT_SLEW_PS = 40.0
INPUT_CAP_FF = 1.0
CLOCK_CAP_FF = 10.0


def constraint(kind):
    value = SETUP_PS if kind == "setup" else HOLD_PS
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


def input_pin(name, width):
    head = f"    bus ({name}) {{" if width else f"    pin ({name}) {{"
    lines = [head]
    if width:
        lines.append(f"      bus_type : bits_{width};")
    lines += ["      direction : input;", f"      capacitance : {INPUT_CAP_FF};"]
    lines += constraint("setup") + constraint("hold")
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
            '          index_2 ("1, 100");',
            f'          values ("{CLOCK_TO_OUTPUT_PS}, {CLOCK_TO_OUTPUT_PS}", '
            f'"{CLOCK_TO_OUTPUT_PS}, {CLOCK_TO_OUTPUT_PS}");',
            "        }",
            f"        {edge}_transition (krn_slew) {{",
            '          index_1 ("1, 100");',
            f'          values ("{OUTPUT_SLEW_PS}, {OUTPUT_SLEW_PS}");',
            "        }",
        ]
    lines += ["      }", "    }"]
    return lines


def library(depth, width):
    name = f"krn_ram_macro_{depth}x{width}"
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
        '    index_2 ("1, 100");',
        "  }",
        "  lu_table_template (krn_slew) {",
        "    variable_1 : total_output_net_capacitance;",
        '    index_1 ("1, 100");',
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
        f"    area : {depth * width * 0.03:.1f};",
        "    interface_timing : true;",
        "    dont_use : true;",
        "    pin (clk) {",
        "      direction : input;",
        "      clock : true;",
        f"      capacitance : {CLOCK_CAP_FF};",
        "    }",
    ]
    lines += input_pin("wr_en", 0)
    lines += input_pin("wr_addr", address_bits)
    lines += input_pin("wr_data", width)
    lines += input_pin("rd_en", 0)
    lines += input_pin("rd_addr", address_bits)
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
        print(f"ram_macro_lib: wrote {name}.lib")


if __name__ == "__main__":
    main()
