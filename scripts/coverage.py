#!/usr/bin/env python3
# Design coverage in Verilator

import argparse
import concurrent.futures
import fcntl
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

import memory_room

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

# Compile the unit testbenches without optimization, because each runs for about a second and
# its compile takes a third less CPU time. The coverage data is the same.
UNIT_OPTIMIZE = ["OPT_FAST=-O0", "OPT_GLOBAL=-O0"]
COVER_FILE = "dv/checkers/mgw_cover.sv"
EXCLUSIONS = "dv/coverage/exclusions.txt"
COVER_MISSES = "dv/coverage/cover_misses.txt"
KNOWN_FAILURES = "dv/tests/known_failures.txt"
LANE_FILE = "rtl/mgw_lane.v"
LANE_CHECKER = "dv/checkers/mgw_lane_chk.sv"
DEMAP_FILE = "rtl/mgw_demap.v"
SLICE_FILE = "rtl/mgw_dm_slice.v"
LIBRARIES = {"mgw_lane": "lane", "mgw_dm_slice": "slice"}

# Scheduling: compile jobs of a large build, and guesses of the seconds of a task that has not
# run before. The system top's bench holds the decoder besides
# the demapper, so its build is guessed the longest.
BUILD_JOBS = 4

# Give the frame-store bench the share of a large build, because it holds the whole frame store
# of both builds and its C++ took 36 minutes to compile in one slot
LARGE_UNITS = {"fbuf"}

# Memory that the frame-store bench reserves to translate (it reached about 18 GB) and to compile
# (one of its largest files took about 11 GB)
LARGE_MEMORY = {"translation": 19 << 20, "compile": 12 << 20}
BUILD_GUESS = {"lane": 60.0, "slice": 120.0, "top": 400.0, "dm": 150.0, "rx": 450.0,
               "unit": 120.0}
RUN_GUESS = 60.0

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


def run_logged(command, log, cwd=ROOT, started=None):
    with open(log, "a") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT)
        if started:
            started(process.pid)
        return process.wait()


# Build a block as a library that its build's benches link, so that it is verilated and compiled
# once. With coverage on, Verilator writes the code of every lane and every symbol unit once for
# each instance, so a top level with sixteen lanes, or a demapper with 24 slices of four units,
# would otherwise compile each of them anew. The lane library serves the decoder's bench and the
# system top, and the slice library both demapper benches. Parameters beside HARD are fixed in
# the library, and its wrapper stops a run that sets another value.
def build_library(module, sources, variant, out, build, log, parameters=None):
    parameters = parameters or {}
    folder = out / f"{LIBRARIES[module]}-{variant}"
    name = f"{module}_{variant}"
    settings = [f"-G{key}={value}" for key, value in parameters.items()]
    command = ["verilator", "--cc", *COMMON_FLAGS, "--lib-create", name, "--top-module", module,
               f"-GHARD={1 if variant == 'hard' else 0}", *settings, *sources, COVER_FILE,
               "--Mdir", str(folder)]
    if build.verilate(command, log) != 0:
        return False
    compile_command = ["make", "-C", str(folder), "-f", f"V{module}.mk", f"-j{build.jobs()}",
                       *OPTIMIZE]
    if run_logged(compile_command, log) != 0:
        return False

    # Rename the library's wrapper to the module it stands for, with the parameters that the
    # benches set
    wrapper = (folder / f"{name}.sv").read_text()
    header = f"module {name} ("
    final = f"final {name}_protectlib_final(handle__V);"
    if header not in wrapper or final not in wrapper or "endmodule" not in wrapper:
        return False
    declared = "".join(f",\n    parameter {key} = {value}" for key, value in parameters.items())
    wrapper = wrapper.replace(header, f"module {module} #(\n    parameter HARD = 0{declared}\n) (",
                              1)
    checks = "".join(f"    initial if ({key} != {value}) $fatal(1, \"{name} is built for {key} = "
                     f"{value}\");\n" for key, value in parameters.items())
    end = wrapper.rfind("endmodule")
    wrapper = wrapper[:end] + checks + wrapper[end:]

    # Keep every library model to the end. Its final call deletes the model, and the coverage
    # file, written after the final blocks, would then read freed counters.
    wrapper = wrapper.replace(final, "", 1)
    (folder / f"{module}.sv").write_text(wrapper)
    return (folder / f"lib{name}.a").exists()


def build_lane(variant, out, build, log):
    sources = [entry for entry in expand("dv/tb/tb.f") if not entry.startswith("dv/tb/")]
    return build_library("mgw_lane", sources, variant, out, build, log)


# Build the slice with the unit count that the demapper gives it
def build_slice(variant, out, build, log):
    match = re.search(r"parameter\s+SLICE_UNITS\s*=\s*(\d+)", (ROOT / DEMAP_FILE).read_text())
    if not match:
        with open(log, "a") as handle:
            handle.write(f"no SLICE_UNITS default in {DEMAP_FILE}\n")
        return False
    sources = [entry for entry in expand("dv/tb_dm/tb.f") if entry.startswith(("rtl/", "+incdir"))]
    return build_library("mgw_dm_slice", sources, variant, out, build, log,
                         {"UNITS": int(match.group(1))})


# Verilate a testbench into a binary, then compile it in a second step
# Verilator's own build keeps its process, up to a gigabyte, for the whole compile, so the
# compile runs after it has ended.
def build_binary(arguments, top, folder, build, log, optimize=OPTIMIZE, memory=None):
    memory = memory or {}
    command = ["verilator", "--cc", "--exe", "--main", "--timing", *COMMON_FLAGS, *arguments,
               "--top-module", top, "--Mdir", str(folder)]
    if build.verilate(command, log, memory.get("translation")) != 0:
        return False
    compile_command = ["make", "-C", str(folder), "-f", f"V{top}.mk", f"-j{build.jobs()}",
                       *optimize]
    if build.run(compile_command, log, memory.get("compile"), f"compile of {top}") != 0:
        return False
    return (folder / f"V{top}").exists()


def library_files(module, variant, out):
    folder = out / f"{LIBRARIES[module]}-{variant}"
    return [str(folder / f"{module}.sv"), str(folder / f"lib{module}_{variant}.a")]


def build_top(variant, out, build, log):
    folder = out / f"top-{variant}"

    # Swap the lane for its library and leave its checker inside the library
    sources = [entry for entry in expand("dv/tb/tb.f") if entry not in (LANE_FILE, LANE_CHECKER)]
    arguments = [*sources, *library_files("mgw_lane", variant, out), COVER_FILE, *model_sources(),
                 f"-GHARD={1 if variant == 'hard' else 0}"]
    return build_binary(arguments, "tb", folder, build, log)


# Build the demapper's testbench, with mgw_demap alone or inside mgw_rx
def build_dm(argument, out, build, log):
    rx, variant = argument
    folder = out / f"{'rx' if rx else 'dm'}-{variant}"
    # Swap the demapper's slices, and in the system top also the lane, for their libraries
    sources = [entry for entry in expand("dv/tb_dm/tb.f") if entry not in (SLICE_FILE, LANE_FILE)]
    extra = library_files("mgw_dm_slice", variant, out)
    if rx:
        extra += library_files("mgw_lane", variant, out)
    arguments = [*sources, *extra, COVER_FILE, *model_sources(),
                 f"-GHARD={1 if variant == 'hard' else 0}", f"-GRX={1 if rx else 0}"]
    return build_binary(arguments, "tb_dm", folder, build, log)


def build_unit(unit, out, build, log):
    folder = out / f"unit-{unit}"
    # Link the model only where the testbench calls it, because Verilator leaves out
    # its DPI runtime when nothing is imported
    calls_model = any("DPI-C" in (ROOT / entry).read_text(errors="replace")
                      for entry in expand(f"dv/unit/{unit}/tb.f") if entry.endswith(".sv"))
    model = model_sources() if calls_model else []
    arguments = ["-f", f"dv/unit/{unit}/tb.f", COVER_FILE, *model]
    memory = LARGE_MEMORY if unit in LARGE_UNITS else None
    return build_binary(arguments, f"tb_{unit}", folder, build, log, UNIT_OPTIMIZE, memory)


class Slots:
    """Job slots that the other steps of a run share (a folder named by JOB_SLOTS), if any."""

    def __init__(self):
        folder = os.environ.get("JOB_SLOTS", "")
        self.files = sorted(Path(folder).glob("slot*")) if folder else []

    # Wait for least free slots, then take up to most of them without waiting
    def take(self, least, most, poll):
        handles = []
        least = min(least, len(self.files))
        while self.files:
            for path in self.files:
                if len(handles) == most:
                    break
                handle = open(path, "a")
                try:
                    fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                    handles.append(handle)
                except BlockingIOError:
                    handle.close()
            if len(handles) >= least:
                break
            time.sleep(poll)

        # Give back the slots that free memory cannot feed, then wait for memory for the least
        # A job started on a machine short of memory slows every other job by paging.
        shared = memory_room.folder()
        while shared and len(handles) > least and \
                not memory_room.has_room(shared, len(handles) * memory_room.SLOT_KIB):
            handles.pop().close()
        if handles:
            memory_room.wait_for_room(len(handles) * memory_room.SLOT_KIB, "a coverage job", poll)
        return handles


class Task:
    """A build or a run, started once the builds it needs have passed."""

    def __init__(self, name, kind, needs, action, large=False):
        self.name = name
        self.kind = kind
        self.needs = needs
        self.action = action
        self.large = large
        self.estimate = 0.0


# Describe every build: name, builds it needs, builder, argument, large
def build_list(units_wanted):
    builds = []
    for variant in ("soft", "hard"):
        builds.append((f"lane-{variant}", [], build_lane, variant, False))
        builds.append((f"slice-{variant}", [], build_slice, variant, False))
        builds.append((f"top-{variant}", [f"lane-{variant}"], build_top, variant, True))
        builds.append((f"rx-{variant}", [f"lane-{variant}", f"slice-{variant}"], build_dm,
                       (True, variant), True))
        builds.append((f"dm-{variant}", [f"slice-{variant}"], build_dm, (False, variant), False))
    builds += [(f"unit-{unit}", [], build_unit, unit, unit in LARGE_UNITS)
               for unit in units_wanted]
    return builds


def build_task(name, needs, builder, argument, large, out):
    def action(build):
        log = out / "logs" / f"build-{name}.log"
        log.write_text("")
        say(f"build-{name} started")
        start = time.time()
        passed = builder(argument, out, build, log)
        seconds = time.time() - start
        if not passed:
            return False, seconds, f"log in {log}"
        return True, seconds, ""
    return Task(f"build-{name}", "build", [f"build-{need}" for need in needs], action, large)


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
        return False, 0.0, "no seed in dv/tests/tests.txt"
    if not binary.exists():
        return False, 0.0, "not built"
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
    return not reason, seconds, reason


def run_task(name, binary, arguments, marker, out, timeout):
    needs = [f"build-{binary.parent.name}"] if binary is not None else []
    def action(jobs):
        passed, seconds, reason = run_one(name, binary, arguments, marker, out, timeout)
        if not passed:
            reason += f", log in {out / 'logs' / name}.log"
        return passed, seconds, reason
    return Task(name, "run", needs, action)


# Seconds of each build and run in the last coverage run, which order this one
def read_times(path):
    times = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) == 2:
                try:
                    times[fields[0]] = float(fields[1])
                except ValueError:
                    pass
    return times


# Rank every task by the longest chain of builds and runs that it starts
def rank(tasks, times):
    for task in tasks.values():
        kind = task.name.split("-")[1]
        guess = BUILD_GUESS.get(kind, RUN_GUESS) if task.kind == "build" else RUN_GUESS
        task.estimate = times.get(task.name, guess)
    chain = {}

    def longest(task):
        if task.name not in chain:
            after = [longest(other) for other in tasks.values() if task.name in other.needs]
            chain[task.name] = task.estimate + max(after, default=0.0)
        return chain[task.name]

    for task in tasks.values():
        longest(task)
    return chain


class Build:
    """The job slots of one build: those it verilates in, and more for its compile."""

    def __init__(self, slots, shared):
        self.slots = slots
        self.shared = shared
        self.handles = []

    # Verilate in one slot, because no bench but the frame store's verilates in more than a
    # gigabyte now that the lanes and demapper slices are libraries
    def verilate(self, command, log, memory=None):
        self.handles += self.shared.take(1, 1, 0.2)
        return self.run(command, log, memory, f"translation of {command[-1]}")

    # Run one step, first reserving the memory it will take where it is given, so that no
    # other job of the run starts in that room
    def run(self, command, log, memory, what):
        if not memory or not self.shared.files:
            return run_logged(command, log)
        reservation = memory_room.Reservation(memory)
        try:
            reservation.wait(f"the {what}")
            return run_logged(command, log, started=reservation.started)
        finally:
            reservation.close()

    # Take free slots up to the build's share without waiting, and compile with those held
    def jobs(self):
        if not self.shared.files:
            return self.slots
        self.handles += self.shared.take(0, max(0, self.slots - len(self.handles)), 0.2)
        return len(self.handles)

    def close(self):
        for handle in self.handles:
            handle.close()


# Run a task in the shared slots when the run has them. A build takes its slots as it goes, a run
# one slot. Builds look for free slots more often than runs, because most runs wait for a build.
def in_slots(task, slots, shared):
    if task.kind == "run":
        handles = shared.take(1, 1, 1.0)
        try:
            return task.action(1)
        finally:
            for handle in handles:
                handle.close()
    build = Build(slots, shared)
    try:
        return task.action(build)
    finally:
        build.close()


# Start the ready task with the longest chain whenever a slot is free
# A large build takes BUILD_JOBS slots and any other build two, each compiling with up to as
# many jobs.
def schedule(tasks, jobs, times_file):
    times = read_times(times_file)
    chain = rank(tasks, times)
    finished = {}
    failures = []
    pending = dict(tasks)
    running = {}
    free = jobs
    done_runs = 0
    total_runs = sum(1 for task in tasks.values() if task.kind == "run")
    spent = {}
    shared = Slots()
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        while pending or running:
            # Fail every task whose build failed, without running it
            for task in list(pending.values()):
                if any(finished.get(need) is False for need in task.needs):
                    del pending[task.name]
                    finished[task.name] = False
                    if task.kind == "run":
                        done_runs += 1
                    failures.append(task.name)
                    say(f"FAIL {task.name} (needs {', '.join(task.needs)}, which failed)")
            ready = sorted((task for task in pending.values()
                            if all(finished.get(need) for need in task.needs)),
                           key=lambda task: (-chain[task.name], task.name))
            for task in ready:
                slots = 1 if task.kind == "run" else min(BUILD_JOBS if task.large else 2, jobs)
                if slots > free:
                    continue
                free -= slots
                del pending[task.name]
                running[pool.submit(in_slots, task, slots, shared)] = (task, slots)
            if not running:
                break
            complete, _ = concurrent.futures.wait(running,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
            for future in complete:
                task, slots = running.pop(future)
                free += slots
                passed, seconds, reason = future.result()
                finished[task.name] = passed
                spent[task.name] = seconds
                if task.kind == "run":
                    done_runs += 1
                    note = f"{seconds:.0f} s, {done_runs} of {total_runs}"
                else:
                    note = f"{seconds:.0f} s"
                if passed:
                    say(f"PASS {task.name} ({note})")
                else:
                    say(f"FAIL {task.name} ({reason})")
                    failures.append(task.name)
    for name in pending:
        failures.append(f"{name} (not started)")

    # Keep this run's times for the next one
    merged = {name: seconds for name, seconds in times.items() if name in tasks}
    merged.update(spent)
    times_file.write_text("".join(f"{name} {seconds:.0f}\n" for name, seconds in
                                  sorted(merged.items())))
    return failures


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


# Read the cover points that may be missed, each on a line with its reason
def read_cover_misses():
    listed = {}
    for number, line in enumerate((ROOT / COVER_MISSES).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2 or not fields[1].strip():
            raise ValueError(f"{COVER_MISSES} line {number}: needs a cover point and a reason")
        if fields[0] in listed:
            raise ValueError(f"{COVER_MISSES} line {number}: {fields[0]} is listed twice")
        listed[fields[0]] = fields[1].strip()
    return listed


# Judge the cover points: every point in a full run, those that match points in a selected run
def judge_cover_points(named, listed, selected, points):
    failures = []
    if selected:
        judged = {name for name in named if points and re.search(points, name)}
        if points and not judged:
            failures.append(f"no cover point matches '{points}'")
    else:
        judged = set(named)
        if not named:
            failures.append("no cover points in the coverage data")
        for name in sorted(set(listed) - set(named)):
            failures.append(f"{name} of {COVER_MISSES} is not a cover point")
    for name in sorted(named):
        if named[name] > 0 and name in listed:
            say(f"cover point {name} is listed in {COVER_MISSES} but was hit {named[name]} times")
            if name in judged:
                failures.append(f"cover point {name} hit but listed as a miss")
        elif named[name] == 0 and name in judged and name not in listed:
            failures.append(f"cover point {name} missed")
    return judged, failures


# Count a source point once, covered when any instance in either build reached it
# Read the coverage runs listed as known failures, each on a line "coverage NAME"
def known_failures():
    path = ROOT / KNOWN_FAILURES
    if not path.exists():
        return set()
    names = set()
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "coverage":
            names.add(words[1])
    return names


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
    parser.add_argument("--points", default="",
                        help="regular expression of the cover points a selected run must hit")
    parser.add_argument("--no-build", action="store_true", help="reuse the binaries")
    args = parser.parse_args()

    out = Path(args.build).resolve()
    for folder in ("logs", "data"):
        shutil.rmtree(out / folder, ignore_errors=True)
        (out / folder).mkdir(parents=True)
    if shutil.which("verilator") is None or shutil.which("verilator_coverage") is None:
        print("FAIL coverage (Verilator not found)")
        return 1
    if args.points and not args.select:
        print("FAIL coverage (--points needs --select, because a full run judges every point)")
        return 1

    # Read the listed misses before the runs, so that a faulty list fails at once
    try:
        listed = read_cover_misses()
    except (OSError, ValueError) as error:
        print(f"FAIL coverage ({error})")
        return 1
    started = time.time()
    failures = []

    # Build every testbench that a run needs, and run each test as soon as its build passes
    runs = run_list(out, args.select)
    tasks = {}
    for run in runs:
        task = run_task(*run, out, args.timeout)
        if args.no_build:
            task.needs = []
        tasks[task.name] = task
    if not args.no_build:
        wanted = {need for task in tasks.values() for need in task.needs}
        builds = build_list(sorted(units()))
        wanted |= {f"build-{need}" for build in builds if f"build-{build[0]}" in wanted
                   for need in build[1]}
        for build in builds:
            if f"build-{build[0]}" in wanted:
                task = build_task(*build, out)
                tasks[task.name] = task
    build_count = sum(1 for task in tasks.values() if task.kind == "build")
    say(f"building {build_count} testbenches and running {len(runs)} tests, "
        f"{args.jobs} jobs at a time")
    failures += schedule(tasks, args.jobs, out / "times.txt")
    say(f"builds and runs finished after {time.time() - started:.0f} s")

    # Leave listed known failures out of the verdict, as the test suite does
    known = known_failures()
    for name in [name for name in failures if name in known]:
        failures.remove(name)
        say(f"known failure: {name} (listed in {KNOWN_FAILURES})")

    # Merge every run's data
    data = sorted((out / "data").glob("*.dat"))
    expected = {run[0] for run in runs}
    missing = sorted(expected - {path.stem for path in data})
    for name in missing:
        if name not in failures and name not in known:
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

    # Print cover points by name and judge them
    named = cover_points(points)
    hit_points = sorted(name for name, count in named.items() if count > 0)
    judged, point_failures = judge_cover_points(named, listed, args.select, args.points)
    print("cover points:")
    for name in sorted(named):
        state = "hit " if named[name] > 0 else "MISS"
        note = f", listed: {listed[name]}" if name in listed else ""
        print(f"  {state} {name} ({named[name]}){note}")
    print(f"cover points: {len(hit_points)} of {len(named)} hit, {len(judged)} judged, "
          f"{sum(1 for name in named if name in listed)} listed in {COVER_MISSES}")
    failures += point_failures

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
