#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/table.tsv and run each against its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

TABLE = "dv/mutants/table.tsv"
ENABLED = "dv/mutants/enabled.txt"
KNOWN_SURVIVORS = "dv/mutants/known_survivors.txt"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "kind", "waiver"]
WAIVERS_MAX = 2

# Each unit's share of the 30 mutants, in draw order
SHARES = {
    "rxparse": 3,
    "tcprx": 3,
    "tcptx": 3,
    "pdurx": 3,
    "task": 3,
    "pdutx": 3,
    "erl": 2,
    "dma": 3,
    "ctx": 2,
    "timer": 3,
    "fw": 2,
}

# Lines that declare, connect or loop rather than compute
SKIP = re.compile(
    r"^(?:(?:module|endmodule|package|endpackage|interface|endinterface|modport|import|input|"
    r"output|inout|parameter|localparam|typedef|logic|wire|reg|bit|int|integer|genvar|function|"
    r"endfunction|task|endtask|always_ff|always_comb|always_latch|always|initial|final|for|"
    r"generate|endgenerate|assert|assume|cover)\b|`|\)|\.|//)")

# Enumerator lines only rename a value, so a fault there rarely builds
ENUMERATOR = re.compile(r"^[A-Z][A-Z0-9_]*\s*=\s*[\w']+\s*,?$")

CONTROL_NAMES = re.compile(
    r"\b\w*(state|valid|ready|enable|busy|pending|count|pointer|full|empty|start|done|stall|"
    r"grant|request|advance|active|armed|owed|flag|phase|_en)\w*\s*(<=|=)")
CONDITION = re.compile(r"\b(if|case|while)\b|\?|==|!=|&&|\|\|| < | > | <= .*\?| >= ")

# The fixed fault operators, each a name and a function that mutates one line or returns None
def replace_first(old, new):
    def mutate(code):
        index = code.find(old)
        return None if index < 0 else code[:index] + new + code[index + len(old):]
    return mutate


def drop_not(code):
    match = re.search(r"!(?!=)", code)
    return None if not match else code[:match.start()] + code[match.end():]


def drop_invert(code):
    match = re.search(r"~(?!\^)", code)
    return None if not match else code[:match.start()] + code[match.end():]


def constant_plus_one(code):
    # Leave widths, ranges and based literals other than decimal alone
    depth = 0
    index = 0
    while index < len(code):
        character = code[index]
        if character == "[":
            depth += 1
        elif character == "]":
            depth -= 1
        elif depth == 0 and character.isdigit() and (index == 0 or not (
                code[index - 1].isalnum() or code[index - 1] in "_'$")):
            match = re.match(r"(\d+'[dD])?(\d+)(?![\w'.])", code[index:])
            if match:
                value = int(match.group(2)) + 1
                return code[:index] + f"{match.group(1) or ''}{value}" + code[index + match.end():]
        index += 1
    return None


def tie_condition(value):
    def mutate(code):
        match = re.search(r"\bif \(", code)
        if not match:
            return None
        depth = 0
        for index in range(match.end() - 1, len(code)):
            if code[index] == "(":
                depth += 1
            elif code[index] == ")":
                depth -= 1
                if depth == 0:
                    return code[:match.start()] + f"if ({value})" + code[index + 1:]
        return None
    return mutate


OPERATORS = [
    ("eq-to-ne", replace_first("==", "!=")),
    ("ne-to-eq", replace_first("!=", "==")),
    ("lt-to-le", replace_first(" < ", " <= ")),
    ("gt-to-ge", replace_first(" > ", " >= ")),
    ("ge-to-gt", replace_first(" >= ", " > ")),
    ("and-to-or", replace_first(" && ", " || ")),
    ("or-to-and", replace_first(" || ", " && ")),
    ("bitwise-and-to-or", replace_first(" & ", " | ")),
    ("bitwise-or-to-and", replace_first(" | ", " & ")),
    ("drop-not", drop_not),
    ("drop-invert", drop_invert),
    ("constant-plus-one", constant_plus_one),
    ("plus-to-minus", replace_first(" + ", " - ")),
    ("minus-to-plus", replace_first(" - ", " + ")),
    ("condition-to-0", tie_condition("1'b0")),
    ("condition-to-1", tie_condition("1'b1")),
]

# Mutated copies build without lint-class warnings, because a fault often leaves a signal unused
MUTANT_FLAGS = ["-Wno-lint", "-Wno-style"]


def root_dir():
    return Path(__file__).resolve().parent.parent


def read_table(root):
    path = root / TABLE
    rows = []
    if not path.exists():
        return rows
    lines = path.read_text().splitlines()
    for line in lines[1:]:
        if line.strip():
            fields = line.split("\t")
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def shuf(items, count):
    """Pick count items with shuf, once."""
    if not items:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def code_of(text):
    return text.split("//", 1)[0].strip()


def apply_operator(operator, code):
    """Return the mutated line for one operator, or None if it does not apply."""
    mutated = operator[1](code)
    return None if mutated == code else mutated


def classify(code):
    if CONDITION.search(code) or CONTROL_NAMES.search(code):
        return "control"
    return "datapath"


def candidate_lines(root, unit):
    candidates = {"control": [], "datapath": []}
    for path in sorted((root / "rtl" / unit).glob("*.sv")):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = code_of(text)
            if not code or SKIP.match(code) or ENUMERATOR.match(code):
                continue
            if not any(apply_operator(operator, code) for operator in OPERATORS):
                continue
            relative = path.relative_to(root)
            candidates[classify(code)].append(f"{relative}:{number}")
    return candidates


def control_share(unit):
    """Split a unit's share so that the 30 lines are half control and half datapath."""
    share = SHARES[unit]
    odd_units = [name for name, count in SHARES.items() if count % 2]
    extra = 0
    if share % 2:
        extra = 1 if odd_units.index(unit) % 2 == 0 else 0
    return share // 2 + extra


def code_at(root, location):
    """The file and code of a candidate line given as file:line."""
    file_name, number = location.rsplit(":", 1)
    return file_name, code_of((root / file_name).read_text().splitlines()[int(number) - 1])


def removed_rows(root):
    """Rows that were once committed to the table and have left it since."""
    log = subprocess.run(["git", "log", "-p", "--", TABLE], cwd=root, capture_output=True, text=True)
    rows = []
    for match in re.findall(r"^-(M\d+\t.*)$", log.stdout, re.M):
        fields = match.split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def last_removed_id(root):
    # Rows removed from the table are still in its history
    log = subprocess.run(["git", "log", "-p", "--", TABLE], cwd=root, capture_output=True, text=True)
    numbers = [int(match) for match in re.findall(r"^-M(\d+)\t", log.stdout, re.M)]
    return max(numbers or [0])


def draw(arguments):
    root = root_dir()
    unit = arguments.unit
    if unit not in SHARES:
        print(f"mutants: unknown unit {unit}, expected one of {', '.join(SHARES)}")
        return 1
    rows = read_table(root)
    unit_rows = [row for row in rows if row["unit"] == unit]
    if unit_rows and not arguments.refill:
        print(f"mutants: {unit} already has rows in {TABLE}; a unit is drawn only once")
        return 1
    if arguments.refill and not unit_rows:
        print(f"mutants: {unit} has no rows yet; draw it without --refill")
        return 1
    test = arguments.test
    if not test:
        runs_file = root / "dv" / "unit" / unit / "runs"
        if not runs_file.exists():
            print(f"mutants: no dv/unit/{unit}/runs, name the catching test with --test TEST/RUN")
            return 1
        first_run = next(line.split()[0] for line in runs_file.read_text().splitlines()
                         if line.strip() and not line.startswith("#"))
        test = f"{unit}/{first_run}"

    candidates = candidate_lines(root, unit)
    wanted = {"control": control_share(unit)}
    wanted["datapath"] = SHARES[unit] - wanted["control"]

    # Refill only the rows that left the table because they did not build, never a drawn line again
    if arguments.refill:
        # A dropped survivor put back on its new line is an extra row and fills no place of the share
        share_rows = [row for row in unit_rows if row["id"] not in arguments.extra]
        for kind in wanted:
            wanted[kind] = max(0, wanted[kind] - sum(row["kind"] == kind for row in share_rows))
        if sum(wanted.values()) == 0:
            print(f"mutants: {unit} already has its share of {SHARES[unit]}")
            return 1
        # A drawn line may have moved or been copied since, so match its code as well as its place
        drawn = {f"{row['file']}:{row['line']}" for row in unit_rows}
        drawn_code = {(row["file"], row["old"]) for row in unit_rows + removed_rows(root)
                      if row["unit"] == unit}
        for kind in candidates:
            candidates[kind] = [location for location in candidates[kind]
                                if location not in drawn and code_at(root, location) not in drawn_code]
    picked = []
    for kind in ("control", "datapath"):
        print(f"mutants: {unit} has {len(candidates[kind])} {kind} lines, drawing {wanted[kind]}")
        if len(candidates[kind]) < wanted[kind]:
            print(f"mutants: not enough {kind} lines in rtl/{unit}")
            return 1
        picked += [(kind, location) for location in shuf(candidates[kind], wanted[kind])]

    # Never reuse the number of a row that left the table
    next_id = 1 + max([int(row["id"][1:]) for row in rows] + [last_removed_id(root)])
    new_rows = []
    for kind, location in picked:
        file_name, number = location.rsplit(":", 1)
        text = (root / file_name).read_text().splitlines()[int(number) - 1]
        code = code_of(text)
        names = [operator[0] for operator in OPERATORS if apply_operator(operator, code)]
        name = shuf(names, 1)[0]
        operator = next(operator for operator in OPERATORS if operator[0] == name)
        new_rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "file": file_name, "line": number,
            "old": code, "new": apply_operator(operator, code), "test": test, "kind": kind,
            "waiver": "",
        })
        next_id += 1

    # Append the rows, writing the header for a new table
    path = root / TABLE
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "a") as handle:
        if not rows and path.stat().st_size == 0:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
            print(f"mutants: {row['id']} {row['kind']} {row['file']}:{row['line']}:"
                  f" {row['old']}  ->  {row['new']}")
    return 0


def copy_tree(root, target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(root, target, ignore=shutil.ignore_patterns(".git", "build"), symlinks=True)


def apply_row(tree, row):
    """Apply one row to the copy, returning an error message or None."""
    path = tree / row["file"]
    if not path.exists():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or code_of(lines[number - 1]) != row["old"]:
        matches = [index + 1 for index, text in enumerate(lines) if code_of(text) == row["old"]]
        if len(matches) != 1:
            return f"line {row['line']} of {row['file']} no longer reads: {row['old']}"
        number = matches[0]
    text = lines[number - 1]
    start = text.index(row["old"])
    lines[number - 1] = text[:start] + row["new"] + text[start + len(row["old"]):]
    path.write_text("".join(lines))
    return None


def run_test(tree, build_dir, test_name, run_name, extra_flags=()):
    """Return pass, fail, timeout or an error message for one run of one test."""
    tests = [test for test in run_tests.discover(tree) if test.name == test_name]
    if not tests:
        return f"test {test_name} not found"
    test = tests[0]
    runs = [run for run in test.runs if run.name == run_name]
    if not runs:
        return f"run {run_name} not found in {test_name}"
    ok, message = run_tests.build(test, build_dir, extra_flags)
    if not ok:
        return message.splitlines()[0]
    run_tests.run_one(runs[0], build_dir)
    return runs[0].status


def run_mutant(root, build_root, row, baselines):
    """Build one row in its own copy, wait for its test's baseline, and return (outcome, message)."""
    label = f"{row['id']} {row['file']}:{row['line']}"
    start = time.monotonic()
    work = build_root / "mutants" / row["id"]
    tree = work / "tree"
    copy_tree(root, tree)
    problem = apply_row(tree, row)
    if problem:
        return "error", f"mutants: ERROR {label}: {problem}"
    test_name, run_name = row["test"].split("/", 1)
    tests = [test for test in run_tests.discover(tree) if test.name == test_name]
    runs = [entry for entry in tests[0].runs if entry.name == run_name] if tests else []
    if not runs:
        return "error", f"mutants: ERROR {label}: no run {row['test']}"
    ok, message = run_tests.build(tests[0], work / "build", MUTANT_FLAGS)

    # Run the fault only against a test that passes without it
    if baselines[test_name].status(run_name) != "pass":
        return "error", f"mutants: ERROR {label}: {row['test']} fails without the fault"
    if not ok:
        return "error", f"mutants: ERROR {label}: {message.splitlines()[0]}"
    run_tests.run_one(runs[0], work / "build")
    status = runs[0].status
    elapsed = f"{time.monotonic() - start:.0f} s"
    if status == "fail":
        return "killed", f"mutants: killed {label} by {row['test']} ({elapsed})"
    if status == "pass":
        if row["waiver"]:
            return "waived", f"mutants: survived {label}, waived: {row['waiver']} ({elapsed})"
        return "survived", f"mutants: SURVIVED {label}: {row['old']}  ->  {row['new']} ({elapsed})"
    return "error", f"mutants: ERROR {label}: {status} ({elapsed})"


class Baseline:
    """The build of one test on the unchanged tree, and the status of each of its runs, each made once."""

    def __init__(self, root, build_root, test_name):
        self.root = root
        self.test_name = test_name
        self.build_dir = build_root / "mutants" / "baseline"
        self.built = threading.Event()
        self.problem = None
        self.test = None
        self.statuses = {}
        self.run_locks = {}
        self.lock = threading.Lock()

    def build(self):
        try:
            tests = [test for test in run_tests.discover(self.root) if test.name == self.test_name]
            if not tests:
                self.problem = f"test {self.test_name} not found"
                return
            ok, message = run_tests.build(tests[0], self.build_dir, MUTANT_FLAGS)
            if ok:
                self.test = tests[0]
            else:
                self.problem = message.splitlines()[0]
        finally:
            self.built.set()

    def status(self, run_name):
        """Run one run on the baseline build the first time it is asked for, and return its status."""
        self.built.wait()
        with self.lock:
            run_lock = self.run_locks.setdefault(run_name, threading.Lock())
        with run_lock:
            if run_name not in self.statuses:
                runs = [entry for entry in self.test.runs if entry.name == run_name] if self.test else []
                if self.problem:
                    status = self.problem
                elif not runs:
                    status = f"run {run_name} not found in {self.test_name}"
                else:
                    run_tests.run_one(runs[0], self.build_dir)
                    status = runs[0].status
                self.statuses[run_name] = status
                print(f"mutants: baseline {self.test_name}/{run_name}: {status}", flush=True)
            return self.statuses[run_name]


def run(arguments):
    root = root_dir()
    build_root = (root / arguments.build).resolve()
    rows = read_table(root)
    if arguments.enabled:
        enabled_file = root / ENABLED
        units = [line.strip() for line in enabled_file.read_text().splitlines()
                 if line.strip() and not line.startswith("#")] if enabled_file.exists() else []
        if not units:
            print(f"mutants: no unit is enabled in {ENABLED}, so nothing can be checked")
            return 1
        rows = [row for row in rows if row["unit"] in units]
        missing = [unit for unit in units if not any(row["unit"] == unit for row in rows)]
        if missing:
            print(f"mutants: enabled units without rows: {', '.join(missing)}")
            return 1
    elif arguments.unit:
        rows = [row for row in rows if row["unit"] == arguments.unit]
    if arguments.ids:
        by_id = {row["id"]: row for row in rows}
        rows = [by_id[mutant_id] for mutant_id in arguments.ids if mutant_id in by_id]
    if not rows:
        print("mutants: no rows to run")
        return 1
    waivers = [row for row in read_table(root) if row["waiver"]]
    if len(waivers) > WAIVERS_MAX:
        print(f"mutants: {len(waivers)} waivers, at most {WAIVERS_MAX} are allowed")
        return 1
    jobs = max(1, arguments.jobs)
    start = time.monotonic()
    print(f"mutants: {len(rows)} rows, {jobs} at a time", flush=True)

    # Build each test on the unchanged tree first, because a kill means nothing against a test that
    # fails anyway. The faults build meanwhile. The first fault built for a run runs that run on the
    # baseline, so baseline runs share the workers instead of queuing behind one
    baselines = {}
    for row in rows:
        test_name = row["test"].split("/", 1)[0]
        baselines.setdefault(test_name, Baseline(root, build_root, test_name))
    # Survivors that no test kills yet are listed with their reason and reported, like known failures.
    # A listed row that is killed, or that is not in the table, is an error, so the list stays true
    known, known_errors = run_tests.read_known_list(root, KNOWN_SURVIVORS)
    table_ids = {row["id"] for row in read_table(root)}
    known_errors += [f"{KNOWN_SURVIVORS} names {mutant_id}, which is not in the table"
                     for mutant_id in known if mutant_id not in table_ids]
    if known_errors:
        for error in known_errors:
            print(f"mutants: {error}")
        return 1
    counts = {"killed": 0, "survived": 0, "known": 0, "waived": 0, "error": 0}
    # Start the baselines and faults of the top-level benches first, because their builds take longest
    order = {test.name: rank for rank, test in enumerate(run_tests.build_order(run_tests.discover(root)))}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        builds = [pool.submit(baseline.build) for baseline in
                  sorted(baselines.values(), key=lambda baseline: order.get(baseline.test_name, len(order)))]
        ordered = sorted(rows, key=lambda row: order.get(row["test"].split("/", 1)[0], len(order)))
        futures = {pool.submit(run_mutant, root, build_root, row, baselines): row["id"] for row in ordered}
        for future in concurrent.futures.as_completed(futures):
            outcome, message = future.result()
            mutant_id = futures[future]
            if mutant_id in known and outcome == "survived":
                outcome = "known"
                message = message.replace("SURVIVED", "KNOWN SURVIVOR", 1) + f" (listed: {known[mutant_id]})"
            elif mutant_id in known and outcome == "killed":
                outcome = "error"
                message += f", but it is listed in {KNOWN_SURVIVORS}"
            counts[outcome] += 1
            print(message, flush=True)
        for build in builds:
            build.result()

    print(f"mutants: {counts['killed']} killed, {counts['survived'] + counts['known'] + counts['waived']}"
          f" survived ({counts['known']} listed as known survivors, {counts['waived']} waived),"
          f" {counts['error']} errors in {time.monotonic() - start:.0f} s")
    return 1 if counts["survived"] or counts["error"] else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="draw a unit's share of the mutants once")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--test", help="TEST/RUN that should catch the faults")
    draw_parser.add_argument("--refill", action="store_true",
                             help="add rows for a unit whose drawn rows left the table because they did not build")
    draw_parser.add_argument("--extra", nargs="*", default=[],
                             help="rows of the unit that are extra (a dropped survivor put back) and fill no place of its share")
    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--unit")
    run_parser.add_argument("--enabled", action="store_true",
                            help=f"run the rows of the units listed in {ENABLED}")
    run_parser.add_argument("--build", default="build")
    run_parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS") or 2),
                            help="mutants built and run at a time")
    run_parser.add_argument("ids", nargs="*", help="run only these rows")
    arguments = parser.parse_args()
    return draw(arguments) if arguments.command == "draw" else run(arguments)


if __name__ == "__main__":
    sys.exit(main())
