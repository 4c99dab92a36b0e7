#!/usr/bin/env python3
# Design coverage in Verilator

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
LIMIT = 90.0

COMMON_FLAGS = [
    "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--output-split", "20000", "--output-split-cfuncs", "2000",
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1",
    "lint/verilator.vlt",
]
OPTIMIZE = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1"]
COVER_FILE = "dv/checkers/mgw_cover.sv"
EXCLUSIONS = "dv/coverage/exclusions.txt"
LANE_FILE = "rtl/mgw_lane.v"
LANE_CHECKER = "dv/checkers/mgw_lane_chk.sv"

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def model_sources():
    return sorted(str(p.relative_to(ROOT)) for p in (ROOT / "dv/model").glob("*.c")
                  if p.name not in ("ber.c", "ber_dm.c"))


def units():
    return sorted(p.parent.name for p in (ROOT / "dv/unit").glob("*/tb.f"))


# Expand a file list, following nested lists
def expand(path):
    entries = []
    for line in (ROOT / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            entries += expand(line[3:].strip())
        else:
            entries.append(line)
    return entries


def run_logged(command, log, cwd=ROOT):
    with open(log, "a") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT).returncode


# Build one lane as a library, so that the top level compiles it once, not sixteen times
def build_lane(variant, out, jobs, log, folder_name=None):
    folder = out / (folder_name or f"lane-{variant}")
    name = f"mgw_lane_{variant}"
    sources = [entry for entry in expand("dv/tb/tb.f") if not entry.startswith("dv/tb/")]
    command = ["verilator", "--cc", *COMMON_FLAGS, "--lib-create", name, "--top-module", "mgw_lane",
               f"-GHARD={1 if variant == 'hard' else 0}", *sources, COVER_FILE,
               "--Mdir", str(folder)]
    if run_logged(command, log) != 0:
        return None
    if run_logged(["make", "-C", str(folder), "-f", "Vmgw_lane.mk", f"-j{jobs}", *OPTIMIZE], log) != 0:
        return None

    # Rename the library's wrapper to the lane it stands for
    wrapper = (folder / f"{name}.sv").read_text()
    header = f"module {name} ("
    final = f"final {name}_protectlib_final(handle__V);"
    if header not in wrapper or final not in wrapper:
        return None
    wrapper = wrapper.replace(header, "module mgw_lane #(\n    parameter HARD = 0\n) (", 1)

    # Keep every lane model to the end. Its final call deletes the model, and the coverage
    # file, written after the final blocks, would then read freed counters.
    wrapper = wrapper.replace(final, "", 1)
    (folder / "mgw_lane.sv").write_text(wrapper)
    return folder / "mgw_lane.sv", folder / f"lib{name}.a"


def build_top(variant, out, jobs):
    name = f"top-{variant}"
    folder = out / name
    log = out / "logs" / f"build-{name}.log"
    log.write_text("")
    lane = build_lane(variant, out, jobs, log)
    if lane is None:
        return False
    wrapper, library = lane

    # Swap the lane for its library and leave its checker inside the library
    sources = [entry for entry in expand("dv/tb/tb.f") if entry not in (LANE_FILE, LANE_CHECKER)]
    command = ["verilator", "--binary", "--timing", *COMMON_FLAGS, *sources, str(wrapper),
               str(library), COVER_FILE, *model_sources(), "--top-module", "tb",
               f"-GHARD={1 if variant == 'hard' else 0}", "--Mdir", str(folder), "-j", str(jobs)]
    return run_logged(command, log) == 0 and (folder / "Vtb").exists()


# Build the demapper's testbench, with mgw_demap alone or inside mgw_rx
# The system top takes its own copy of the lane library, so that it can build beside top-<build>.
def build_dm(argument, out, jobs):
    rx, variant = argument
    name = f"{'rx' if rx else 'dm'}-{variant}"
    folder = out / name
    log = out / "logs" / f"build-{name}.log"
    log.write_text("")
    sources = expand("dv/tb_dm/tb.f")
    extra = []
    if rx:
        lane = build_lane(variant, out, jobs, log, f"lane-rx-{variant}")
        if lane is None:
            return False
        sources = [entry for entry in sources if entry != LANE_FILE]
        extra = [str(path) for path in lane]
    command = ["verilator", "--binary", "--timing", *COMMON_FLAGS, *sources, *extra, COVER_FILE,
               *model_sources(), "--top-module", "tb_dm", f"-GHARD={1 if variant == 'hard' else 0}",
               f"-GRX={1 if rx else 0}", "--Mdir", str(folder), "-j", str(jobs)]
    return run_logged(command, log) == 0 and (folder / "Vtb_dm").exists()


def build_unit(unit, out, jobs):
    name = f"unit-{unit}"
    log = out / "logs" / f"build-{name}.log"
    log.write_text("")
    # Link the model only where the testbench calls it, because Verilator leaves out
    # its DPI runtime when nothing is imported
    calls_model = any("DPI-C" in (ROOT / entry).read_text(errors="replace")
                      for entry in expand(f"dv/unit/{unit}/tb.f") if entry.endswith(".sv"))
    model = model_sources() if calls_model else []
    command = ["verilator", "--binary", "--timing", *COMMON_FLAGS, "-f", f"dv/unit/{unit}/tb.f",
               COVER_FILE, *model, "--top-module", f"tb_{unit}",
               "--Mdir", str(out / name), "-j", str(jobs)]
    return run_logged(command, log) == 0 and (out / name / f"Vtb_{unit}").exists()


def build_list():
    return [(f"top-{variant}", build_top, variant) for variant in ("soft", "hard")] + \
        [(f"{kind}-{variant}", build_dm, (kind == "rx", variant))
         for kind in ("dm", "rx") for variant in ("soft", "hard")] + \
        [(f"unit-{unit}", build_unit, unit) for unit in units()]


def build_one(name, builder, argument, out, jobs):
    say(f"build {name} started")
    start = time.time()
    passed = builder(argument, out, jobs)
    seconds = time.time() - start
    if not passed:
        say(f"FAIL build {name} after {seconds:.0f} s (log in {out / 'logs'}/build-{name}.log)")
        return False
    say(f"build {name} done in {seconds:.0f} s")
    return True


# Describe every run: name, binary, arguments, line that marks a pass
def run_list(out, selected):
    runs = []
    for line in (ROOT / "dv/tests/tests.txt").read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) < 2:
            runs.append((f"top-{fields[0]}", None, [], None))
            continue
        test, seed = fields[0], fields[1]
        variant = fields[2] if len(fields) > 2 else "soft"
        if test.startswith(("dm_", "rx_")):
            binary = out / f"{test[:2]}-{variant}" / "Vtb_dm"
        else:
            binary = out / f"top-{variant}" / "Vtb"
        runs.append((f"top-{test}-{seed}-{variant}", binary, [f"+TEST={test}", f"+SEED={seed}"],
                     f"PASS {test}"))
    for unit in units():
        binary = out / f"unit-{unit}" / f"Vtb_{unit}"
        runs.append((f"unit-{unit}", binary, ["+SEED=1"], f"PASS tb_{unit}"))
    if selected:
        runs = [run for run in runs if re.search(selected, run[0])]
    return runs


def run_one(name, binary, arguments, marker, out, timeout):
    data = out / "data" / f"{name}.dat"
    log = out / "logs" / f"{name}.log"
    if binary is None:
        return name, False, 0.0, "no seed in dv/tests/tests.txt"
    if not binary.exists():
        return name, False, 0.0, "not built"
    command = [str(binary), *arguments, f"+verilator+coverage+file+{data}"]
    start = time.time()
    reason = ""
    with open(log, "w") as handle:
        try:
            status = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            status = None
            reason = f"timed out after {timeout} s"
    seconds = time.time() - start
    text = log.read_text(errors="replace")
    if not reason:
        if status != 0:
            reason = f"exit status {status}"
        elif not re.search(rf"^{re.escape(marker)}\b", text, re.MULTILINE):
            reason = f"no '{marker}' line"
        elif "%Error" in text:
            reason = "error reported"
        elif not data.exists():
            reason = "no coverage data"
    return name, not reason, seconds, reason


# Read and write coverage data
POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_key(key):
    fields = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        fields[name] = value
    return fields


def read_points(path):
    points = []
    for line in Path(path).read_text(errors="replace").splitlines():
        match = POINT.match(line)
        if match:
            points.append((match.group(1), parse_key(match.group(1)), int(match.group(2))))
        elif line and not line.startswith("#"):
            raise ValueError(f"{path}: unparsed line {line[:60]!r}")
    return points


def write_points(path, points):
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, _, count in points:
            handle.write(f"C '{key}' {count}\n")


# Apply the written exclusions
def read_exclusions():
    rules = []
    for number, line in enumerate((ROOT / EXCLUSIONS).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or not fields[2].strip():
            raise ValueError(f"{EXCLUSIONS} line {number}: needs file, lines and reason")
        rules.append({"number": number, "file": fields[0], "lines": fields[1],
                      "reason": fields[2].strip(), "used": 0})
    return rules


def source_line(path, number, cache={}):
    if path not in cache:
        cache[path] = (ROOT / path).read_text(errors="replace").splitlines()
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def excluded(fields, rules):
    path = fields.get("f", "")
    number = int(fields.get("l", "0"))
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["file"]):
            continue
        spec = rule["lines"]
        if spec == "*":
            hit = True
        elif spec.startswith("/") and spec.endswith("/"):
            hit = re.search(spec[1:-1], source_line(path, number)) is not None
        else:
            low, _, high = spec.partition("-")
            hit = int(low) <= number <= int(high or low)
        if hit:
            rule["used"] += 1
            return True
    return False


# Count a source point once, covered when any instance in either build reached it
def figure(points, kind):
    counts = {}
    for _, fields, count in points:
        if fields.get("t") == kind:
            key = (fields.get("f"), fields.get("l"), fields.get("n"), fields.get("o"))
            counts[key] = counts.get(key, 0) + count
    hit = sum(1 for count in counts.values() if count > 0)
    return hit, len(counts)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# Name each cover point and add its counts over instances and builds
def cover_points(points):
    named = {}
    for _, fields, count in points:
        kind = fields.get("t")
        if kind == "user" and fields.get("o"):
            name = fields["o"]
        elif kind == "covergroup":
            name = fields.get("h", "")
        else:
            continue
        named[name] = named.get(name, 0) + count
    return named


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage")
    parser.add_argument("--build", default="build/coverage", help="output folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per run")
    parser.add_argument("--select", default="", help="regular expression of run names")
    parser.add_argument("--no-build", action="store_true", help="reuse the binaries")
    args = parser.parse_args()

    out = Path(args.build).resolve()
    for folder in ("logs", "data"):
        shutil.rmtree(out / folder, ignore_errors=True)
        (out / folder).mkdir(parents=True)
    if shutil.which("verilator") is None or shutil.which("verilator_coverage") is None:
        print("FAIL coverage (Verilator not found)")
        return 1
    started = time.time()
    failures = []

    # Build both top-level builds and every unit testbench that a run needs
    runs = run_list(out, args.select)
    needed = {run[1].parent.name for run in runs if run[1] is not None}
    if not args.no_build:
        builds = [build for build in build_list() if build[0] in needed]
        workers = max(1, min(len(builds), args.jobs // 4))
        per_build = max(1, args.jobs // workers)
        say(f"building {len(builds)} testbenches, {workers} at a time with -j {per_build}")
        with concurrent.futures.ThreadPoolExecutor(workers) as pool:
            jobs = [pool.submit(build_one, *build, out, per_build) for build in builds]
            for build, job in zip(builds, jobs):
                if not job.result():
                    failures.append(f"build {build[0]}")
        say(f"builds finished after {time.time() - started:.0f} s")

    # Run every listed test and every unit test
    say(f"running {len(runs)} tests, {args.jobs} at a time")
    done = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run_one, *run, out, args.timeout) for run in runs]
        for job in concurrent.futures.as_completed(jobs):
            name, passed, seconds, reason = job.result()
            done += 1
            if passed:
                say(f"PASS {name} ({seconds:.0f} s, {done} of {len(runs)})")
            else:
                say(f"FAIL {name} ({reason}, log in {out / 'logs' / name}.log)")
                failures.append(name)

    # Merge every run's data
    data = sorted((out / "data").glob("*.dat"))
    expected = {run[0] for run in runs}
    missing = sorted(expected - {path.stem for path in data})
    for name in missing:
        if name not in failures:
            failures.append(f"{name} (no coverage data)")
    if not data:
        print("FAIL coverage (no coverage data)")
        return 1
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)],
                   cwd=ROOT, check=True)
    points = read_points(merged)

    # Keep the design's points and take out the written exclusions
    rules = read_exclusions()
    design = [p for p in points if p[1].get("f", "").startswith("rtl/")]
    kept = [p for p in design if not excluded(p[1], rules)]
    design_file = out / "rtl.dat"
    write_points(design_file, kept)
    annotated = out / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    summary = subprocess.run(["verilator_coverage", "--annotate", str(annotated), str(design_file)],
                             cwd=ROOT, capture_output=True, text=True)
    for rule in rules:
        if rule["used"] == 0 and not args.select:
            failures.append(f"exclusion on line {rule['number']} of {EXCLUSIONS} matches nothing")

    # Report uncovered design points
    uncovered = {}
    for _, fields, count in kept:
        if count == 0 and fields.get("t") in ("line", "branch"):
            uncovered.setdefault(fields["f"], set()).add(int(fields.get("l", "0")))
    report = out / "uncovered.txt"
    with open(report, "w") as handle:
        for path in sorted(uncovered):
            handle.write(f"{path}: {' '.join(str(n) for n in sorted(uncovered[path]))}\n")

    # Print cover points by name
    named = cover_points(points)
    hit_points = sorted(name for name, count in named.items() if count > 0)
    print("cover points:")
    for name in sorted(named):
        state = "hit " if named[name] > 0 else "MISS"
        print(f"  {state} {name} ({named[name]})")
    print(f"cover points: {len(hit_points)} of {len(named)} hit")

    # Print the figures against the limit
    excluded_count = len(design) - len(kept)
    print(f"design points: {len(design)}, excluded {excluded_count} by {EXCLUSIONS}")
    print("annotated sources in", annotated, "and uncovered lines in", report)
    for line in summary.stdout.splitlines():
        if line.strip().startswith(("line", "branch")):
            print("per instance:", line.strip())
    for kind in ("line", "branch"):
        hit, total = figure(kept, kind)
        value = percent(hit, total)
        verdict = "ok" if value >= LIMIT else "below"
        print(f"{kind} coverage of rtl/: {value:.1f}% ({hit} of {total}), {verdict} {LIMIT:.0f}%")
        if total == 0 or value < LIMIT:
            failures.append(f"{kind} coverage {value:.1f}%")

    print(f"coverage run took {time.time() - started:.0f} s")
    if failures:
        print("FAIL coverage: " + "; ".join(failures))
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
