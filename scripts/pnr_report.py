#!/usr/bin/env python3
"""Layout figures of routed blocks."""

import argparse
import glob
import math
import os
import re
import sys

CORNERS = ("WC", "BC")
CLOCK_PERIOD = 1876.0
CHECKS = ("setup", "hold")

NUMBER = r"\d+(?:\.\d+)?"
SLACK_LINE = re.compile(
    rf"^slack ({'|'.join(CORNERS)}) (setup|hold) worst (-?{NUMBER}) total (-?{NUMBER}) "
    r"failing (\d+)$")
COUNT_LINE = re.compile(r"^(unrouted_nets|cells|macros) (\d+)$")
AREA_LINE = re.compile(rf"^(cell_area|core_area) ({NUMBER})$")
DRC_LINE = re.compile(r"Number of violations = (\d+)")
DESIGN_AREA_LINE = re.compile(rf"^Design area ({NUMBER}) um\^2 ({NUMBER})% utilization")


class ReportError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def flow_file(folder, kind, block, name):
    matches = glob.glob(os.path.join(folder, kind, "*", block, "base", name))
    if len(matches) != 1:
        raise ReportError(f"missing {kind}/<platform>/{block}/base/{name} in {folder}")
    return matches[0]


def read_record(folder):
    record = {}
    for line in read_text(os.path.join(folder, "block.txt")).splitlines():
        key, _, value = line.partition(" ")
        record[key] = value.strip()
    for key in ("block", "top", "rtl_commit", "period"):
        if not record.get(key):
            raise ReportError(f"block.txt in {folder} has no {key}")
    if record["block"] != os.path.basename(os.path.normpath(folder)):
        raise ReportError(f"block.txt in {folder} is for {record['block']}")
    try:
        record["period"] = float(record["period"])
    except ValueError as error:
        raise ReportError(f"block.txt in {folder} has no period in ps") from error
    return record


def read_figures(path):
    slack = {}
    counts = {}
    areas = {}
    seen = set()
    for line in read_text(path).splitlines():
        line = line.strip()
        if not line:
            continue
        match = SLACK_LINE.match(line) or COUNT_LINE.match(line) or AREA_LINE.match(line)
        if not match:
            raise ReportError(f"unparsed line in {path}: {line}")

        # Refuse a figure given twice, because either value could be the one meant
        key = match.groups()[:2] if match.re is SLACK_LINE else match.group(1)
        if key in seen:
            raise ReportError(f"repeated line in {path}: {line}")
        seen.add(key)

        if match.re is SLACK_LINE:
            corner, check, worst, total, failing = match.groups()
            slack[(corner, check)] = (float(worst), float(total), int(failing))
        elif match.re is COUNT_LINE:
            counts[match.group(1)] = int(match.group(2))
        else:
            areas[match.group(1)] = float(match.group(2))

    # Check every section is present
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"no {check} slack at {corner} in {path}")
    for key in ("unrouted_nets", "cells", "macros"):
        if key not in counts:
            raise ReportError(f"no {key} in {path}")
    for key in ("cell_area", "core_area"):
        if key not in areas:
            raise ReportError(f"no {key} in {path}")
    return slack, counts, areas


def read_drc(log_path, report_path):
    counts = DRC_LINE.findall(read_text(log_path))
    if not counts:
        raise ReportError(f"no violation count in {log_path}")
    violations = int(counts[-1])

    # An empty router report must agree with a count of zero
    report = read_text(report_path)
    if violations == 0 and report.strip():
        raise ReportError(f"{report_path} lists violations but {log_path} counts none")
    return violations


def read_design_area(path):
    for line in read_text(path).splitlines():
        match = DESIGN_AREA_LINE.match(line.strip())
        if match:
            return float(match.group(1)), float(match.group(2))
    raise ReportError(f"no design area in {path}")


def read_proof(folder, record):
    """Verdict of the routed netlist's proof, or None when there is none."""
    path = os.path.join(folder, f"equiv-routed-{record['block']}", "result.tsv")
    if not os.path.isfile(path):
        return None
    fields = read_text(path).rstrip("\n").split("\t")
    if len(fields) != 7:
        raise ReportError(f"unparsed proof result in {path}")
    label, kind, parameters, _, verdict, seconds, commit = fields
    if (label != record["block"] or kind != "routed"
            or parameters.split() != record.get("parameters", "").split()
            or len(commit) < 7 or not record["rtl_commit"].startswith(commit)):
        raise ReportError(f"{path} is not the proof of this layout")
    return verdict, seconds


def negative(value):
    return math.copysign(1.0, value) < 0


def report_block(folder):
    record = read_record(folder)
    block = record["block"]
    slack, counts, areas = read_figures(flow_file(folder, "reports", block, "6_figures.rpt"))
    violations = read_drc(flow_file(folder, "logs", block, "5_2_route.log"),
                          flow_file(folder, "reports", block, "5_route_drc.rpt"))
    design_area, utilization = read_design_area(
        flow_file(folder, "logs", block, "6_report.log"))
    proof = read_proof(folder, record)

    # Judge the block
    faults = []
    if record["period"] != CLOCK_PERIOD:
        faults.append(f"clock of {record['period']:g} ps")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total, failing = slack[(corner, check)]

            # A slack of -0.0 is a small negative one rounded, so its sign decides
            if negative(worst) or negative(total) or failing:
                faults.append(f"{check} at {corner}")
    if counts["unrouted_nets"]:
        faults.append("unrouted nets")
    if violations:
        faults.append("DRC")
    if proof is None:
        faults.append("no proof")
    elif proof[0] != "equivalent":
        faults.append(f"proof {proof[0]}")

    parts = [f"{block:<16}"]
    for corner in CORNERS:
        worst_setup, total_setup, _ = slack[(corner, "setup")]
        worst_hold, total_hold, _ = slack[(corner, "hold")]
        parts.append(f"{corner} setup {worst_setup:+8.1f} ({total_setup:.1f}) "
                     f"hold {worst_hold:+7.1f} ({total_hold:.1f})")
    parts.append(f"unrouted {counts['unrouted_nets']}")
    parts.append(f"DRC {violations}")
    parts.append(f"cells {counts['cells']}")
    parts.append(f"macros {counts['macros']}")
    parts.append(f"area {design_area:.0f} um2 ({utilization:.0f}%)")
    parts.append(f"core {areas['core_area']:.0f} um2")
    parts.append(f"clock {record['period']:g} ps")
    parts.append(f"RTL {record['rtl_commit'][:7]}")
    parts.append(f"proof {proof[0] if proof else 'missing'}")
    verdict = "FAIL " + ", ".join(faults) if faults else "PASS"
    print(" | ".join(parts) + " | " + verdict, flush=True)
    return not faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", help="build folder of each block")
    args = parser.parse_args()

    print(f"pnr report: {len(args.folders)} blocks, slack in ps (total negative in brackets)",
          flush=True)
    passed = 0
    for folder in args.folders:
        try:
            if report_block(folder):
                passed += 1
        except ReportError as error:
            name = os.path.basename(os.path.normpath(folder))
            print(f"{name:<16} | FAIL {error}", flush=True)
    failed = len(args.folders) - passed
    print(f"{passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
