#!/usr/bin/env python3
# RAM black-box timing model

import argparse
import re
import sys

MODULE_RE = re.compile(r"^\s*module\s+(\S+)\s*\(")
PORT_RE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;")
CLOCK_PIN = "i_clk"


def read_blackboxes(path, prefix):
    modules = {}
    name = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = MODULE_RE.match(line)
            if match:
                name = match.group(1).lstrip("\\")
                modules[name] = [] if name.startswith(prefix) else None
                continue
            if line.strip().startswith("endmodule"):
                name = None
                continue
            match = PORT_RE.match(line)
            if name and modules[name] is not None and match:
                direction, msb, lsb, port = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb else 0
                modules[name].append((direction, port, width))
    return {name: ports for name, ports in modules.items() if ports is not None}


def scalar_arc(kind, value):
    return f'{kind}(scalar) {{ values ("{value}"); }}'


def port_lines(direction, port, width, args):
    if width:
        lines = [f"bus ({port}) {{", f"  bus_type : bus_{width};"]
    else:
        lines = [f"pin ({port}) {{"]
    lines.append(f"  direction : {direction};")
    if port == CLOCK_PIN:
        lines += ["  clock : true;", f"  capacitance : {args.clock_cap};"]
    elif direction == "input":
        lines.append(f"  capacitance : {args.pin_cap};")
        for kind, value in (("setup_rising", args.setup), ("hold_rising", args.hold)):
            lines += [
                "  timing () {",
                f'    related_pin : "{CLOCK_PIN}";',
                f"    timing_type : {kind};",
                "    " + scalar_arc("rise_constraint", value),
                "    " + scalar_arc("fall_constraint", value),
                "  }",
            ]
    else:
        lines += [
            f"  max_capacitance : {args.max_load};",
            "  timing () {",
            f'    related_pin : "{CLOCK_PIN}";',
            "    timing_type : rising_edge;",
            "    " + scalar_arc("cell_rise", args.clock_to_out),
            "    " + scalar_arc("cell_fall", args.clock_to_out),
            f'    rise_transition (output_slew) {{ values ("{args.min_slew}, {args.max_slew}"); }}',
            f'    fall_transition (output_slew) {{ values ("{args.min_slew}, {args.max_slew}"); }}',
            "  }",
        ]
    lines.append("}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("blackboxes")
    parser.add_argument("liberty")
    parser.add_argument("--prefix", default="sqm_ram_")
    parser.add_argument("--clock-to-out", type=float, default=218.0)
    parser.add_argument("--setup", type=float, default=50.0)
    parser.add_argument("--hold", type=float, default=50.0)
    parser.add_argument("--pin-cap", type=float, default=5.0)
    parser.add_argument("--clock-cap", type=float, default=25.0)
    parser.add_argument("--max-load", type=float, default=500.0)
    parser.add_argument("--min-slew", type=float, default=9.0)
    parser.add_argument("--max-slew", type=float, default=227.0)
    args = parser.parse_args()

    modules = read_blackboxes(args.blackboxes, args.prefix)
    if not modules:
        sys.exit(f"FAIL: no {args.prefix}* black box in {args.blackboxes}")
    for name, ports in modules.items():
        if not any(port == CLOCK_PIN for _, port, _ in ports):
            sys.exit(f"FAIL: black box {name} has no {CLOCK_PIN} pin")

    # Library header in ASAP7 units
    lines = [
        "library (sqm_ram_blackboxes) {",
        "  delay_model : table_lookup;",
        '  time_unit : "1ps";',
        '  voltage_unit : "1V";',
        '  current_unit : "1mA";',
        '  leakage_power_unit : "1nW";',
        "  capacitive_load_unit (1, ff);",
        '  pulling_resistance_unit : "1kohm";',
        "  nom_process : 1;",
        "  nom_temperature : 100;",
        "  nom_voltage : 0.63;",
        "  input_threshold_pct_rise : 50;",
        "  input_threshold_pct_fall : 50;",
        "  output_threshold_pct_rise : 50;",
        "  output_threshold_pct_fall : 50;",
        "  slew_lower_threshold_pct_rise : 10;",
        "  slew_upper_threshold_pct_rise : 90;",
        "  slew_lower_threshold_pct_fall : 10;",
        "  slew_upper_threshold_pct_fall : 90;",
        "  lu_table_template (output_slew) {",
        "    variable_1 : total_output_net_capacitance;",
        f'    index_1 ("5, {args.max_load}");',
        "  }",
    ]

    # Bus types
    widths = sorted({width for ports in modules.values() for _, _, width in ports if width})
    for width in widths:
        lines += [
            f"  type (bus_{width}) {{",
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {width};",
            f"    bit_from : {width - 1};",
            "    bit_to : 0;",
            "    downto : true;",
            "  }",
        ]

    # One cell per black box
    for name, ports in sorted(modules.items()):
        lines += [f"  cell ({name}) {{", "    area : 0;", "    dont_use : true;"]
        for direction, port, width in ports:
            lines += ["    " + line for line in port_lines(direction, port, width, args)]
        lines.append("  }")
        summary = ", ".join(f"{port}[{width or 1}]" for _, port, width in ports)
        print(f"{name}: {summary}")

    lines.append("}")
    with open(args.liberty, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"wrote {len(modules)} black-box cells to {args.liberty}")


if __name__ == "__main__":
    main()
