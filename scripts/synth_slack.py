#!/usr/bin/env python3
# Netlist slack verdict of a synthesis run

import argparse
import re
import sys

FIGURES = {
    "worst_slack": re.compile(r"-?\d+(\.\d+)?"),
    "total_negative_slack": re.compile(r"-?\d+(\.\d+)?"),
    "failing_endpoints": re.compile(r"\d+"),
}


def fail(name, text):
    print(f"FAIL {name} ({text})")
    sys.exit(1)


def read_figures(name, path):
    try:
        text = open(path).read()
    except OSError:
        fail(name, f"no slack report {path}")
    if not text.endswith("\n"):
        fail(name, f"{path} is empty or cut short")
    figures = {}
    lines = text.splitlines()
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if len(fields) == 2 and fields[0] == "worst_slack" and fields[1] == "none":
            fail(name, f"no timed path in {path}")
        if len(fields) != 2 or fields[0] not in FIGURES or not FIGURES[fields[0]].fullmatch(fields[1]):
            fail(name, f"unparsed line {number} of {path}: {line[:60]!r}")
        if fields[0] in figures:
            fail(name, f"{fields[0]} given twice in {path}")
        figures[fields[0]] = fields[1]
    for key in FIGURES:
        if key not in figures:
            fail(name, f"no {key} in {path}")
    return figures


def main():
    parser = argparse.ArgumentParser(description="Fail a synthesis run on a negative netlist slack")
    parser.add_argument("report", help="slack.txt of the run")
    parser.add_argument("--name", required=True, help="target named in the verdict")
    args = parser.parse_args()

    figures = read_figures(args.name, args.report)
    worst = float(figures["worst_slack"])
    total = float(figures["total_negative_slack"])
    failing = int(figures["failing_endpoints"])
    print(f"{args.name}: worst netlist slack {figures['worst_slack']} ps, total negative slack "
          f"{figures['total_negative_slack']} ps, {failing} failing endpoints")

    # Refuse figures that contradict each other
    if total > 0 or (worst < 0) != (failing > 0) or (worst < 0) != (total < 0):
        fail(args.name, f"inconsistent figures in {args.report}: worst {figures['worst_slack']} ps, "
             f"total {figures['total_negative_slack']} ps, {failing} failing endpoints")
    if worst < 0:
        fail(args.name, f"worst netlist slack {figures['worst_slack']} ps, "
             f"{failing} failing endpoints")
    print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
