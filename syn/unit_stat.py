#!/usr/bin/env python3
"""Cell count and area per unit from the Yosys statistics of a hierarchical netlist"""
import re
import sys

CONTAINERS = {"sqm_departure", "sqm_departure_heads"}


def family(module):
    return module.split("$")[0]


def main():
    stat_path, netlist_path, top, out_path = sys.argv[1:5]

    # Read the local count, area and RAM black boxes of every module
    local = {}
    module = None
    for line in open(stat_path):
        match = re.match(r"=== \\?(.+) ===$", line.strip())
        if match:
            module = None if " " in match.group(1) else match.group(1)
            continue
        if module is None:
            continue
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells" and module not in local:
            local[module] = [int(fields[0]), 0.0, 0]
        elif len(fields) == 3 and fields[2].startswith("sqm_ram_"):
            local[module][2] += int(fields[0])
        elif line.strip().startswith("Chip area for module"):
            local[module][1] = float(line.split(":")[1])
    if top not in local:
        sys.exit(f"FAIL: {stat_path} has no statistics of {top}")

    # Read the submodule instances of every module
    children = {name: [] for name in local}
    current = None
    instance = re.compile(r"^  \\?(\S+)\s+\\?(\S+)\s+\($")
    for line in open(netlist_path):
        if line.startswith("module "):
            current = line.split()[1].lstrip("\\").split("(")[0]
            continue
        match = instance.match(line)
        if match and current in children and match.group(1) in local:
            children[current].append((match.group(2), match.group(1)))

    # Sum each module with its submodules
    totals = {}

    def total(name):
        if name not in totals:
            cells, area, rams = local[name]
            for _, child in children[name]:
                child_cells, child_area, child_rams = total(child)
                cells += child_cells
                area += child_area
                rams += child_rams
            totals[name] = (cells, area, rams)
        return totals[name]

    # Give each unit its instances, and a container its own cells
    units = {}

    def add(unit, figures):
        row = units.setdefault(unit, [0, 0.0, 0])
        for index in range(3):
            row[index] += figures[index]

    def walk(name):
        add(family(name), local[name])
        for _, child in children[name]:
            if family(child) in CONTAINERS:
                walk(child)
            else:
                add(family(child), total(child))

    walk(top)
    all_cells, _, _ = total(top)
    if sum(row[0] for row in units.values()) != all_cells:
        sys.exit("FAIL: the units do not add up to the cells of the whole design")

    # Write cells without the RAMs, area and RAMs per unit
    with open(out_path, "w") as out:
        for unit in sorted(units, key=lambda name: (name == top, name)):
            cells, area, rams = units[unit]
            out.write(f"{unit} {cells - rams} {area:.1f} {rams}\n")
    print(f"{len(units)} units, {all_cells} cells in {top}")


main()
