#!/usr/bin/env python3
"""Draw, aim and run planted RTL faults that the tests must catch."""

import argparse
import concurrent.futures
import contextlib
import fcntl
import pathlib
import random
import re
import shutil
import subprocess
import sys

import memory_room

REPO = pathlib.Path(__file__).resolve().parents[1]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
UNITS_FILE = REPO / "dv" / "mutants" / "units.txt"
WORK = REPO / "build" / "mutants"
ID_PATTERN = re.compile(r"^m(\d+)$")
SEED = 20261220
PER_CLASS = 15
BUILD_LIMIT = 300
TEST_LIMIT = 900
SIGNAL_END = re.compile(r"exit status (1[3-5][0-9])\b")
WAIVERS_MAX = 2
COLUMNS = ["id", "file", "line", "old", "new", "unit", "test"]

HEADER = """\
# Deliberate test bugs. Each row plants one fault in a copy of the RTL or of the
# testbench, and the named test must fail on it. They never enter the shipped
# design. A row whose test reads "eqy TOP [PARAMS]" is proved equal to the
# original module instead. A row whose test reads "waived: REASON" is not run;
# at most two rows are waived, each with its reason.
"""

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|cnt|ptr|busy|pending|take|start|done|last|sof|first|"
    r"enable|\ben\b|_en\b|slot|half|iter|stripe|beat|time|stamp|seq|launch|drain|"
    r"drop|abort|fill|occupied|queue|head|tail|wait|stall|phase|\bif\b"
)
SKIP_START = re.compile(
    r"^(//|input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|"
    r"endmodule|`|function|endfunction|task|endtask|generate|endgenerate|end\b|begin\b|"
    r"case|endcase|default|for\b|\.|\)|#)"
)


def swap_mux_arms(text):
    """Swap the two arms of a single ternary ending the statement."""
    if text.count("?") != 1 or not text.endswith(";"):
        return None
    question = text.index("?")
    depth = 0
    colon = None
    for index in range(question + 1, len(text)):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == ":" and depth == 0:
            colon = index
            break
    if colon is None:
        return None
    first = text[question + 1:colon].strip()
    second = text[colon + 1:-1].strip()
    if not first or not second or first == second:
        return None
    return f"{text[:question + 1]} {second} : {first};"


def const_off_by_one(text):
    """Add one to the first sized decimal or hex literal."""
    match = re.search(r"(\d+)'([dh])([0-9a-fA-F_]+)", text)
    if not match:
        return None
    width, base, digits = match.groups()
    value = int(digits.replace("_", ""), 10 if base == "d" else 16)
    value = (value + 1) % (1 << int(width))
    literal = f"{width}'{base}{value:d}" if base == "d" else f"{width}'{base}{value:X}"
    return text[:match.start()] + literal + text[match.end():]


def invert_condition(text):
    match = re.match(r"^(.*\bif\s*)\((.*)\)(\s*begin)?$", text)
    if not match:
        return None
    head, condition, tail = match.group(1), match.group(2), match.group(3) or ""
    return f"{head}(!({condition})){tail}"


def replace_first(pattern, replacement):
    """Replace the nth match of a pattern, the first by default."""
    def apply(text, nth=1):
        matches = list(re.finditer(pattern, text))
        if len(matches) < nth:
            return None
        match = matches[nth - 1]
        new = text[:match.start()] + match.expand(replacement) + text[match.end():]
        return new if new != text else None
    apply.takes_nth = True
    return apply


def cross_connection(text, signal):
    """Connect a named port to another signal."""
    match = re.match(r"^(\.\w+\s*\()(.*)(\)\s*,?)$", text)
    if not match or not signal or match.group(2).strip() == signal:
        return None
    return f"{match.group(1)}{signal}{match.group(3)}"


# Fault operators, in a fixed order
OPERATORS = [
    ("eq to ne", replace_first(r"==", "!=")),
    ("ne to eq", replace_first(r"!=", "==")),
    ("and to or", replace_first(r"&&", "||")),
    ("or to and", replace_first(r"\|\|", "&&")),
    ("bit and to or", replace_first(r"(?<= )&(?= )", "|")),
    ("bit or to and", replace_first(r"(?<= )\|(?= )", "&")),
    ("xor to xnor", replace_first(r"(?<= )\^(?= )", "~^")),
    ("plus one to zero", replace_first(r"\+ (\d+'[bdh])?1\b", r"+ \g<1>0")),
    ("minus one to zero", replace_first(r"- (\d+'[bdh])?1\b", r"- \g<1>0")),
    ("ge to gt", replace_first(r" >= ", " > ")),
    ("lt to le", replace_first(r" < ", " <= ")),
    ("swapped mux arms", swap_mux_arms),
    ("constant off by one", const_off_by_one),
    ("inverted condition", invert_condition),
    ("shift left to right", replace_first(r"<<", ">>")),
    ("shift right to left", replace_first(r">>(?!>)", "<<")),
    ("gt to ge", replace_first(r" > ", " >= ")),
    ("plus to minus", replace_first(r" \+ ", " - ")),
    ("minus to plus", replace_first(r" - ", " + ")),
    ("dropped not", replace_first(r"!(?!=)", "")),
    ("dropped invert", replace_first(r"~(?![&|^])", "")),
]

# Faults that only an aimed row may plant, because each needs a choice the draw cannot make
AIMED_OPERATORS = {
    "crossed connection": cross_connection,
}


def say(message):
    print(message, flush=True)


def end_line():
    """End the table's last row, so that an appended row starts a line of its own."""
    if TABLE.exists():
        text = TABLE.read_text()
        if text and not text.endswith("\n"):
            TABLE.write_text(text + "\n")


@contextlib.contextmanager
def table_lock():
    """Hold the table against other writers while it is read and written."""
    lock_path = REPO / "build" / "mutants.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        end_line()
        yield


def split_tests(field):
    """The tests a row names, separated by semicolons."""
    return [test.strip() for test in field.split(";") if test.strip()]


def top_only(field):
    tests = split_tests(field)
    return bool(tests) and all(test.startswith("top ") for test in tests)


def generated(path):
    head = path.read_text().splitlines()[:3]
    return any("generated by" in line for line in head)


def unit_lists():
    """Map each unit to the RTL files of its testbench."""
    units = {}
    for tb_list in sorted((REPO / "dv" / "unit").glob("*/tb.f")):
        files = set()
        for word in tb_list.read_text().split():
            if word.startswith("rtl/") and word.endswith(".v"):
                files.add(word)
        units[tb_list.parent.name] = files
    return units


def first_top_test():
    tests = REPO / "dv" / "tests" / "tests.txt"
    if not tests.exists():
        return None
    for line in tests.read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#") and len(words) >= 2:
            variant = words[2] if len(words) > 2 else "soft"
            return f"top TEST={words[0]} SEED={words[1]} VARIANT={variant}"
    return None


def owner(rel_path, units, top_test):
    """Pick the most specific unit test that contains the file."""
    holders = [name for name, files in units.items() if rel_path in files]
    if holders:
        unit = min(holders, key=lambda name: (len(units[name]), name))
        return unit, f"unit-{unit}"
    return "top", top_test


def candidates():
    """Every RTL line with at least one applicable fault, split by class."""
    control, datapath = [], []
    for path in sorted((REPO / "rtl").glob("*.v")):
        if generated(path):
            continue
        rel = path.relative_to(REPO).as_posix()
        for number, raw in enumerate(path.read_text().splitlines(), start=1):
            text = raw.strip()
            if not text or SKIP_START.match(text):
                continue
            if "=" not in text and not text.startswith("if") and "?" not in text:
                continue
            entry = f"{rel}:{number}"
            (control if CONTROL_WORDS.search(text) else datapath).append(entry)
    return control, datapath


def changed_lines(revision):
    """RTL lines added or changed since a revision, as FILE:LINE entries."""
    diff = subprocess.run(["git", "-C", str(REPO), "diff", "-U0", revision, "--", "rtl"],
                          capture_output=True, text=True, check=True).stdout
    entries = set()
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            match = re.search(r"\+(\d+)(?:,(\d+))?", line)
            first, count = int(match.group(1)), int(match.group(2) or 1)
            entries.update(f"{path}:{number}" for number in range(first, first + count))
    return entries


def shuffled(entries, source):
    """Shuffle with shuf and a fixed random source, so the draw repeats."""
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(entries) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text, rng):
    applicable = []
    for name, operator in OPERATORS:
        new = operator(text)
        if new is not None and new != text:
            applicable.append((name, new))
    if not applicable:
        return None
    return rng.choice(applicable)


def prepare(mutant_id, rel_path, number, old, new):
    """Copy the RTL and plant one fault; return the mutant's root."""
    root = WORK / mutant_id
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    shutil.copytree(REPO / "rtl", root / "rtl")

    # Copy the folder of a testbench file that takes the fault, and link the others
    planted = rel_path.split("/", 1)[0]
    for name in ("dv", "include", "tests"):
        if name == planted:
            shutil.copytree(REPO / name, root / name, symlinks=True)
        elif (REPO / name).exists():
            (root / name).symlink_to(REPO / name)
    target = root / rel_path
    lines = target.read_text().splitlines(keepends=True)
    if number > len(lines) or lines[number - 1].strip() != old:
        # Follow a line that moved, as long as its text stands exactly once in the file
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == old]
        if len(matches) != 1:
            raise ValueError(f"{rel_path}:{number} is gone: '{old}'")
        number = matches[0]
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + new + "\n"
    target.write_text("".join(lines))
    return root


# Wait for free memory before the limit starts, as the slot runs do
def make(args, root, limit):
    command = ["make", "-s", "--no-print-directory", "-C", str(REPO),
               f"ROOT={root}", f"BUILD={root / 'out'}", f"TEST_TIMEOUT={limit}"] + args
    memory_room.wait_for_room(memory_room.SLOT_KIB, f"planted-fault run {' '.join(args)}")
    try:
        return subprocess.run(command, capture_output=True, text=True, timeout=limit + 60)
    except subprocess.TimeoutExpired:
        return subprocess.CompletedProcess(command, 124)


def build_args(test):
    words = test.split()
    if words[0].startswith("unit-"):
        return [words[0].replace("unit-", "unit-build-", 1)]
    return ["top-build"] + words[1:]


def builds(root, test):
    return make(build_args(test), root, BUILD_LIMIT).returncode == 0


def table_rows():
    """Rows of the table as lists of fields, in table order."""
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] != "id":
            rows.append(fields)
    return rows


def next_number(rows):
    numbers = [int(match.group(1)) for match in (ID_PATTERN.match(row[0]) for row in rows)
               if match]
    return max(numbers, default=0) + 1


def unit_files(name, units):
    """RTL files of a unit, or every RTL file when no unit is named."""
    if name is None:
        return None
    if name not in units:
        raise SystemExit(f"FAIL mutants-draw (no unit testbench dv/unit/{name}/tb.f)")
    return units[name]


def draw(args):
    units = unit_lists()
    top_test = first_top_test()
    label = f"{SEED}:{args.unit or ''}:{args.since or ''}"
    rng = random.Random(label)
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / "random-source"
    source.write_bytes(random.Random(label).randbytes(1 << 16))

    # Keep every row already drawn, and never draw a line twice
    existing = table_rows()
    taken_lines = {(row[1], row[2]) for row in existing}
    taken_text = {(row[1], row[3]) for row in existing}
    number = next_number(existing)
    wanted = args.count if args.count else 2 * PER_CLASS
    quotas = {"control": (wanted + 1) // 2, "datapath": wanted // 2}

    allowed = unit_files(args.unit, units)
    control, datapath = candidates()
    if allowed is not None:
        control = [entry for entry in control if entry.rsplit(":", 1)[0] in allowed]
        datapath = [entry for entry in datapath if entry.rsplit(":", 1)[0] in allowed]
    if args.since:
        recent = changed_lines(args.since)
        control = [entry for entry in control if entry in recent]
        datapath = [entry for entry in datapath if entry in recent]
    say(f"draw: {len(existing)} rows kept, {len(control)} control and "
        f"{len(datapath)} datapath lines to draw from")

    rows = []
    for label, entries in (("control", control), ("datapath", datapath)):
        taken = 0
        for entry in shuffled(entries, source):
            if taken == quotas[label]:
                break
            rel_path, line = entry.rsplit(":", 1)
            line = int(line)
            text = (REPO / rel_path).read_text().splitlines()[line - 1].strip()
            if (rel_path, str(line)) in taken_lines or (rel_path, text) in taken_text:
                continue
            choice = mutate(text, rng)
            if choice is None:
                continue
            unit, test = owner(rel_path, units, top_test)
            if args.test:
                test = args.test
            if test is None:
                continue
            mutant_id = f"m{number:02d}"
            root = prepare(mutant_id, rel_path, line, text, choice[1])
            if not builds(root, split_tests(test)[0]):
                say(f"draw: {rel_path}:{line} ({choice[0]}) does not build, drawn again")
                continue
            rows.append([mutant_id, rel_path, str(line), text, choice[1], args.unit or unit, test])
            taken_lines.add((rel_path, str(line)))
            taken_text.add((rel_path, text))
            say(f"draw: {mutant_id} {label} {rel_path}:{line} {choice[0]} -> {test}")
            number += 1
            taken += 1

    # Add the new rows after the existing ones
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    fresh = not TABLE.exists()
    with table_lock(), TABLE.open("a") as table:
        if fresh:
            table.write(HEADER)
            table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
    say(f"draw: {len(rows)} mutants added to {TABLE.relative_to(REPO)}")
    return 0


def aim(args):
    """Add one row at a chosen line, with a fault from the fixed operator list."""
    rel_path, _, line = args.at.rpartition(":")
    path = REPO / rel_path
    if not path.is_file() or not line.isdigit():
        raise SystemExit(f"FAIL mutants-aim (no line {args.at})")
    if generated(path):
        raise SystemExit(f"FAIL mutants-aim ({rel_path} is generated)")
    line = int(line)
    lines = path.read_text().splitlines()
    if line > len(lines):
        raise SystemExit(f"FAIL mutants-aim ({rel_path} has {len(lines)} lines)")
    text = lines[line - 1].strip()

    # Apply the named operator
    operators = dict(OPERATORS)
    if args.operator in AIMED_OPERATORS:
        new = AIMED_OPERATORS[args.operator](text, args.signal)
    elif args.operator in operators:
        operator = operators[args.operator]
        if args.nth > 1 and not getattr(operator, "takes_nth", False):
            raise SystemExit(f"FAIL mutants-aim ('{args.operator}' takes no --nth)")
        new = operator(text, args.nth) if args.nth > 1 else operator(text)
    else:
        names = ", ".join([name for name, _ in OPERATORS] + list(AIMED_OPERATORS))
        raise SystemExit(f"FAIL mutants-aim (operator '{args.operator}' is not one of: {names})")
    if new is None or new == text:
        raise SystemExit(f"FAIL mutants-aim ('{args.operator}' does not apply to '{text}')")
    tests = split_tests(args.test)
    if not tests:
        raise SystemExit("FAIL mutants-aim (name at least one test)")

    # Check that the fault builds before the row is kept
    with table_lock():
        existing = table_rows()
        if any(row[1] == rel_path and row[3] == text and row[4] == new for row in existing):
            raise SystemExit(f"FAIL mutants-aim (the table has this fault at {args.at})")
        mutant_id = f"m{next_number(existing):02d}"
        root = prepare(mutant_id, rel_path, line, text, new)
        if not builds(root, tests[0]):
            raise SystemExit(f"FAIL mutants-aim ({args.at} with '{args.operator}' does not build)")
        row = [mutant_id, rel_path, str(line), text, new, args.unit, "; ".join(tests)]
        with TABLE.open("a") as table:
            table.write("\t".join(row) + "\n")
    say(f"aim: {mutant_id} {rel_path}:{line} {args.operator} -> {'; '.join(tests)}")
    return 0


def rewrite_rows(change):
    """Rewrite the table, passing each row's fields through change; None drops the row."""
    output = []
    for line in TABLE.read_text().splitlines(keepends=True):
        fields = line.rstrip("\n").split("\t")
        if line.startswith("#") or fields[0] == "id" or len(fields) != len(COLUMNS):
            output.append(line)
            continue
        fields = change(fields)
        if fields is not None:
            output.append("\t".join(fields) + "\n")
    TABLE.write_text("".join(output))


def retest(args):
    """Name other tests for a row, after a test was added or strengthened."""
    tests = split_tests(args.test)
    if not tests:
        raise SystemExit("FAIL mutants-retest (name at least one test)")
    def name_tests(fields):
        if fields[0] == args.id:
            fields[COLUMNS.index("test")] = "; ".join(tests)
        return fields

    with table_lock():
        if args.id not in {row["id"] for row in read_table()}:
            raise SystemExit(f"FAIL mutants-retest (no row {args.id})")
        rewrite_rows(name_tests)
    say(f"retest: {args.id} -> {'; '.join(tests)}")
    return 0


def locate(row):
    """Return the current line of a row's text and how it was found."""
    path = REPO / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number, "in place"
    matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return None, "line gone"
    if len(matches) == 1:
        return matches[0], "moved"
    # Take the copy nearest the old place when the text stands more than once
    nearest = min(matches, key=lambda match: abs(match - number))
    return nearest, f"moved, nearest of {len(matches)} copies"


def reline(args):
    """Point moved rows at their line again, and report rows whose line is gone."""
    if not TABLE.exists():
        say(f"FAIL mutants-reline (no table in {TABLE.relative_to(REPO)})")
        return 1
    with table_lock():
        return reline_locked(args)


def reline_locked(args):
    moved = gone = 0

    def follow(fields):
        nonlocal moved, gone
        row = dict(zip(COLUMNS, fields))
        number, how = locate(row)
        if number is None:
            gone += 1
            say(f"gone: {row['id']} {row['file']}:{row['line']} ({how}) '{row['old']}'")
            return fields if not args.drop_gone else None
        if number != int(row["line"]):
            moved += 1
            say(f"moved: {row['id']} {row['file']}:{row['line']} -> {number} ({how})")
            fields[COLUMNS.index("line")] = str(number)
        return fields

    rewrite_rows(follow)
    action = "dropped" if args.drop_gone else "kept"
    say(f"reline: {moved} rows moved, {gone} rows gone ({action})")
    return 1 if gone and not args.drop_gone else 0


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_units():
    if not UNITS_FILE.exists():
        return set()
    words = []
    for line in UNITS_FILE.read_text().splitlines():
        words += line.split("#", 1)[0].split()
    return set(words)


def child_files(rel_path, base):
    """RTL files of the modules that a file instantiates, at any depth."""
    found, pending = [], [rel_path]
    while pending:
        text = (base / pending.pop()).read_text()
        for name in re.findall(r"^\s*(mgw_\w+)\s*(?:#|u_|g_)", text, re.M):
            child = f"rtl/{name}.v"
            if child != rel_path and child not in found and (base / child).is_file():
                found.append(child)
                pending.append(child)
    return found


def equivalent(row, root):
    """Prove the mutated module equal to the original for each parameter set."""
    words = row["test"].split()
    top, param_sets = words[1], words[2:] or [""]
    for index, params in enumerate(param_sets):
        chparam = ""
        if params:
            settings = " ".join(f"-set {name} {value}" for name, value in
                                (item.split("=") for item in params.split(",")))
            chparam = f"chparam {settings} {top}\n"
        # Match nets by their ports and register outputs alone, because eqy would otherwise
        # prove every named net of a wide tree as a partition of its own.
        hide = "rename -hide */w:* */x:* %d\n"
        if "posedge" in (REPO / row["file"]).read_text():
            hide = "rename -hide */w:* */x:* %d */t:$*dff* %x:+[Q] */t:$*dff* %d %d\n"
        sides = []
        for name, base in (("gold", REPO), ("gate", root)):
            files = " ".join(str(base / path) for path in [row["file"]] + child_files(row["file"], base))
            sides.append(f"[{name}]\nread_verilog -sv -I{base / 'rtl'} {files}\n"
                         f"{chparam}prep -top {top}\n{hide}")
        job = root / f"equiv{index}.eqy"
        job.write_text("\n".join(sides) + "\n[strategy sat]\nuse sat\ndepth 1\n")
        try:
            result = subprocess.run(["eqy", "-f", job.name], cwd=root, capture_output=True,
                                    text=True, timeout=TEST_LIMIT)
        except subprocess.TimeoutExpired:
            return False
        if result.returncode != 0:
            return False
    return True


def sequential_equivalent(row, root):
    """Prove the mutated module equal to the original from equal initial states."""
    words = row["test"].split()
    top, params = words[1], words[2] if len(words) > 2 else ""
    chparam = ""
    if params:
        settings = " ".join(f"-set {name} {value}" for name, value in
                            (item.split("=") for item in params.split(",")))
        chparam = f"chparam {settings} {top}\n"
    # Build a miter of the two flattened modules, with every register starting at zero
    sides = ""
    for name, base in (("gold", REPO), ("gate", root)):
        files = " ".join(str(base / path) for path in [row["file"]] + child_files(row["file"], base))
        sides += (f"read_verilog -sv -I{base / 'rtl'} {files}\n{chparam}prep -top {top}\n"
                  f"flatten\nrename {top} {name}\ndesign -stash {name}\n")
    script = root / "sequential.ys"
    script.write_text(sides + "design -copy-from gold -as gold gold\n"
                      "design -copy-from gate -as gate gate\n"
                      "miter -equiv -flatten gold gate miter\nhierarchy -top miter\n"
                      "async2sync\nmemory_map\nopt -fast\ntechmap\nopt -fast\ndffunmap\n"
                      "setundef -undriven -init -zero\naigmap\nwrite_aiger -zinit miter.aig\n")
    try:
        built = subprocess.run(["yosys", "-q", "-s", script.name], cwd=root, capture_output=True,
                               text=True, timeout=TEST_LIMIT)
        if built.returncode != 0:
            return False
        # Give the final reachability step ten minutes, because its default of one minute runs
        # out on a loaded machine and leaves the proof undecided.
        result = subprocess.run(["yosys-abc", "-c", "read_aiger miter.aig; strash; dprove -T 600"],
                                cwd=root, capture_output=True, text=True, timeout=TEST_LIMIT)
    except subprocess.TimeoutExpired:
        return False
    return "Networks are equivalent" in result.stdout


def run_one(row):
    """Return killed, equivalent, waived, survived or no build for one mutant."""
    if row["test"].startswith("waived:"):
        return "waived", ""
    try:
        root = prepare(row["id"], row["file"], int(row["line"]), row["old"], row["new"])
    except ValueError as error:
        return "no build", str(error)
    if row["test"].startswith("eqy "):
        if equivalent(row, root):
            return "equivalent", "proved equal to the original"
        return "survived", "equivalence not proved"
    if row["test"].startswith("seq "):
        if sequential_equivalent(row, root):
            return "equivalent", "proved equal to the original from equal initial states"
        return "survived", "sequential equivalence not proved"
    tests = split_tests(row["test"])
    if not tests:
        return "no build", "the row names no test"
    if not builds(root, tests[0]):
        return "no build", "the mutant does not compile"

    # Run the named tests in turn until one fails
    for test in tests:
        result = make(test.split(), root, TEST_LIMIT)
        if result.returncode == 124 or "timed out" in (result.stdout or ""):
            return "timed out", f"{test}: a wall-clock time-out is no kill"
        if SIGNAL_END.search(result.stdout or ""):
            return "stopped", f"{test}: a run ended by a signal is no kill"
        if result.returncode != 0:
            # A test that no longer compiles has not caught the fault
            if not builds(root, test):
                return "no build", f"{test} does not compile"
            return "killed", f"by {test}"
    return "survived", ""


def run(args):
    if not TABLE.exists():
        say(f"FAIL mutants (no table in {TABLE.relative_to(REPO)}: run the draw first)")
        return 1
    units = read_units()
    rows = [row for row in read_table() if row["unit"] in units]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if args.unit:
        rows = [row for row in rows if row["unit"] == args.unit]
    if not rows:
        say("FAIL mutants (no row selected, or none belongs to a unit in dv/mutants/units.txt)")
        return 1
    say(f"mutants: running {len(rows)} of the table's rows")

    counts = {"killed": 0, "equivalent": 0, "waived": 0, "survived": 0, "no build": 0,
              "timed out": 0, "stopped": 0}
    survivors = []
    killed_top = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, note = future.result()
            counts[outcome] += 1
            if outcome == "killed" and top_only(row["test"]):
                killed_top += 1
            where = f"{row['file']}:{row['line']}"
            say(f"{outcome.upper():9} {row['id']} {where} ({row['test']}) {note}".rstrip())
            if outcome == "survived":
                survivors.append(f"{row['id']} {where}: {row['old']} -> {row['new']}")

    for survivor in sorted(survivors):
        say(f"survivor: {survivor}")
    say(f"mutants: {killed_top} of {len(rows)} rows killed by top-level tests alone")
    say(f"mutants: {counts['killed']} killed, {counts['equivalent']} proved equivalent, "
        f"{counts['waived']} waived, {counts['survived']} survived, "
        f"{counts['timed out']} timed out, {counts['stopped']} stopped by a signal, "
        f"{counts['no build']} did not build")

    # Fail on more waivers in the whole table than the rules allow
    waived = [row["id"] for row in read_table() if row["test"].startswith("waived:")]
    if len(waived) > WAIVERS_MAX:
        say(f"FAIL mutants ({len(waived)} rows waived, at most {WAIVERS_MAX}: {', '.join(waived)})")
        return 1
    failing = ("survived", "timed out", "stopped", "no build")
    return 1 if any(counts[outcome] for outcome in failing) else 0


def main():
    global WORK
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=pathlib.Path, default=WORK,
                        help="folder for the mutant copies and their builds")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add drawn rows to the table")
    draw_parser.add_argument("--unit", help="draw from the RTL files of this unit testbench")
    draw_parser.add_argument("--count", type=int, default=0,
                             help="rows to add, half of them in control logic")
    draw_parser.add_argument("--test", help="test that must catch the new rows")
    draw_parser.add_argument("--since", help="draw only from RTL lines changed since this revision")
    aim_parser = commands.add_parser("aim", help="add one row at a chosen line")
    aim_parser.add_argument("--at", required=True, help="FILE:LINE of the fault")
    aim_parser.add_argument("--operator", required=True, help="name of a fault operator")
    aim_parser.add_argument("--nth", type=int, default=1, help="which match the operator takes")
    aim_parser.add_argument("--signal", help="the other signal of a crossed connection")
    aim_parser.add_argument("--unit", required=True, help="unit the row belongs to")
    aim_parser.add_argument("--test", required=True,
                            help="tests that must catch it, separated by semicolons")
    retest_parser = commands.add_parser("retest", help="name other tests for a row")
    retest_parser.add_argument("--id", required=True)
    retest_parser.add_argument("--test", required=True,
                               help="tests that must catch it, separated by semicolons")
    reline_parser = commands.add_parser("reline", help="follow rows whose line moved")
    reline_parser.add_argument("--drop-gone", action="store_true",
                               help="take rows whose line is gone out of the table")
    run_parser = commands.add_parser("run", help="run the rows of the listed units")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--ids", help="run only these rows, separated by commas")
    run_parser.add_argument("--unit", help="run only the rows of this unit")
    args = parser.parse_args()
    WORK = args.work.resolve()
    handlers = {"draw": draw, "aim": aim, "retest": retest, "reline": reline, "run": run}
    return handlers[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
