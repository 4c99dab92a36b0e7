#!/usr/bin/env python3
"""Cells per instance of a synthesized netlist whose cell names carry their instance paths."""

import argparse
import re
import statistics
import sys
from collections import Counter

CELL_LINE = re.compile(r"^\s*([A-Za-z0-9_]+_ASAP7_75t_[A-Z]+|fakeram7_[0-9x]+)\s+\\?(\S+)\s*\(")


def fail(text):
    print(f"FAIL synth_units ({text})")
    sys.exit(1)


def instance_key(name, instance):
    """Path of the innermost instance called `instance` that holds the cell, or None."""
    parts = name.split(".")[:-1]
    for index in range(len(parts) - 1, -1, -1):
        if re.sub(r"\[[^\]]*\]$", "", parts[index]) == instance:
            return ".".join(parts[: index + 1])
    return None


def read_results(path):
    figures = {}
    with open(path) as results:
        for line in results:
            match = re.match(r"^(cells|registers|area|worst slack|total negative slack) (\S+)$", line.strip())
            if match:
                figures[match.group(1)] = match.group(2)
    for key in ("cells", "worst slack", "total negative slack"):
        if key not in figures:
            fail(f"no '{key}' line in {path}")
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--results", required=True, help="results.txt of the same run")
    parser.add_argument("--unit", required=True, help="instance name of one unit")
    parser.add_argument("--group", required=True, help="instance name of the blocks that hold the units")
    parser.add_argument("--units", type=int, required=True, help="number of units expected")
    parser.add_argument("--max-unit-cells", type=int, required=True)
    args = parser.parse_args()

    # Count the cells of every unit and every group
    print(f"synth_units: reading {args.netlist}")
    unit_cells = Counter()
    group_cells = Counter()
    total = 0
    with open(args.netlist) as netlist:
        for line in netlist:
            match = CELL_LINE.match(line)
            if not match:
                continue
            total += 1
            name = match.group(2)
            unit = instance_key(name, args.unit)
            group = instance_key(name, args.group)
            if unit:
                unit_cells[unit] += 1
            if group:
                group_cells[group] += 1

    figures = read_results(args.results)
    if total != int(figures["cells"]):
        fail(f"{total} cells in the netlist, {figures['cells']} in {args.results}")
    if len(unit_cells) != args.units:
        fail(f"{len(unit_cells)} instances named {args.unit}, {args.units} expected")
    if not group_cells:
        fail(f"no instance named {args.group}")

    # Report the figures
    counts = sorted(unit_cells.values())
    first = sorted(unit_cells)[0]
    engine = sum(group_cells.values())
    print(f"synth_units: design {total} cells, {figures.get('registers', '?')} registers, "
          f"worst slack {figures['worst slack']} ps, total negative slack {figures['total negative slack']} ps")
    print(f"synth_units: {len(counts)} units ({args.unit}), cells min {counts[0]}, "
          f"max {counts[-1]}, mean {statistics.mean(counts):.0f}; {first} has {unit_cells[first]}")
    print(f"synth_units: {len(group_cells)} blocks ({args.group}) with {engine} cells, "
          f"{engine - sum(counts)} of them outside the units; {total - engine} cells outside the blocks")

    # Judge the unit size and the timing
    errors = []
    if counts[-1] > args.max_unit_cells:
        errors.append(f"a unit has {counts[-1]} cells, over {args.max_unit_cells}")
    if float(figures["worst slack"]) < 0:
        errors.append(f"worst slack {figures['worst slack']} ps")
    if errors:
        fail("; ".join(errors))
    print("PASS synth_units")


if __name__ == "__main__":
    main()
