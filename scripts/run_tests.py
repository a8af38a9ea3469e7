#!/usr/bin/env python3
"""Build every test folder with Verilator and run each line of its runs file."""

import argparse
import concurrent.futures
import fnmatch
import os
import signal
import shlex
import subprocess
import sys
import threading
import time
import zlib
from pathlib import Path

TEST_GROUPS = ("dv/lib", "dv/unit", "dv/top/tests")
KNOWN_FAILURES = "dv/known_failures.txt"
PASS_LINE = "TEST PASSED"

VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-j", "2",
    "-Wall",
    "lint/verilator.vlt",
    "lint/verilator_tb.vlt",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVERAGE_FILE = "coverage.dat"

# Defines and test build folder of each design size
SIZE_DEFINES = {"full": [], "reduced": ["-DCW_SIZE_REDUCED"]}
SIZE_FOLDERS = {"full": "tests", "reduced": "tests-reduced"}

BUILD_TIMEOUT = int(os.environ.get("BUILD_TIMEOUT", "2400"))
RUN_TIMEOUT = int(os.environ.get("RUN_TIMEOUT", "600"))

print_lock = threading.Lock()


def run_group(command, cwd, handle, timeout, stdin=None):
    """Run a command in its own process group and kill the whole group when it times out."""
    process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, stdin=stdin,
                               start_new_session=True)
    try:
        process.wait(timeout=timeout)
    except BaseException:
        # Kill the compilers and tools below the command too, on a time-out or an interrupt
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        process.wait()
        raise
    return process


def say(message):
    with print_lock:
        print(message, flush=True)


class Test:
    def __init__(self, root, folder):
        self.root = root
        self.folder = folder
        self.name = folder.name
        self.top = f"tb_{self.name}"
        self.runs = []
        self.problem = None
        relative = folder.relative_to(root)
        for required in (f"{self.top}.sv", "files.f", "runs"):
            if not (folder / required).is_file():
                self.problem = f"missing {relative / required}"
                return
        for line in (folder / "runs").read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = shlex.split(line)
            self.runs.append(Run(self, words[0], words[1:], line))
        if not self.runs:
            self.problem = f"no run in {relative / 'runs'}"


class Run:
    def __init__(self, test, name, plusargs, line):
        self.test = test
        self.name = name
        self.plusargs = plusargs
        # Derive a fixed, nonzero seed from the run line
        self.seed = zlib.crc32(line.encode()) % 0x7FFFFFFF + 1
        self.status = None
        self.detail = ""

    @property
    def full_name(self):
        return f"{self.test.name}/{self.name}"


def discover(root):
    tests = []
    for group in TEST_GROUPS:
        group_dir = root / group
        if not group_dir.is_dir():
            continue
        for folder in sorted(group_dir.iterdir()):
            if folder.is_dir() and not folder.name.startswith("."):
                if (folder / "runs").exists() or (folder / "files.f").exists() or any(
                        folder.glob("tb_*.sv")):
                    tests.append(Test(root, folder))
    return tests


def build_order(tests):
    """Return the tests with the top-level benches first, those with the most runs first among them.

    A top-level bench takes several times as long to build as a unit bench, and its runs wait for it,
    so starting these builds first keeps the cores busy to the end.
    """
    return sorted(tests, key=lambda test: (test.folder.parent.name != "tests", -len(test.runs)))


def read_known_list(root, relative):
    """Read a list of names, each with its reason, returning ({name: reason}, [error, ...])."""
    known = {}
    errors = []
    path = root / relative
    if not path.exists():
        return known, errors
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            errors.append(f"{relative}:{number}: {parts[0]} has no reason")
            continue
        known[parts[0]] = parts[1]
    return known, errors


def read_known_failures(root):
    return read_known_list(root, KNOWN_FAILURES)


def build(test, build_dir, extra_flags=(), size="full", coverage=False):
    """Build one test, returning (ok, message)."""
    if test.problem:
        return False, test.problem
    out_dir = build_dir / SIZE_FOLDERS[size] / test.name
    out_dir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, *SIZE_DEFINES[size],
               *(COVERAGE_FLAGS if coverage else ()), *extra_flags,
               "-f", str(test.folder.relative_to(test.root) / "files.f"),
               "--top-module", test.top,
               "-Mdir", str(out_dir.resolve()),
               "-o", f"V{test.top}"]
    log = out_dir / "build.log"
    try:
        with open(log, "w") as handle:
            handle.write(" ".join(command) + "\n")
            handle.flush()
            result = run_group(command, test.root, handle, BUILD_TIMEOUT)
    except subprocess.TimeoutExpired:
        return False, f"build timed out after {BUILD_TIMEOUT} s, log {log}"
    except FileNotFoundError as error:
        return False, f"cannot start verilator: {error}"
    if result.returncode != 0:
        tail = log.read_text().splitlines()[-20:]
        return False, f"build failed, log {log}\n" + "\n".join("    " + t for t in tail)
    return True, ""


def run_one(run, build_dir, size="full", coverage=False):
    """Run one line of a runs file and set its status to pass, fail or timeout."""
    test = run.test
    out_dir = build_dir / SIZE_FOLDERS[size] / test.name
    run_dir = out_dir / run.name
    run_dir.mkdir(parents=True, exist_ok=True)
    binary = (out_dir / f"V{test.top}").resolve()
    command = [str(binary), *run.plusargs, "+verilator+rand+reset+2",
               f"+verilator+seed+{run.seed}", f"+out_dir={run_dir}"]
    # Drop the data of an earlier run, so that only this run's own counts are read
    coverage_file = run_dir / COVERAGE_FILE
    coverage_file.unlink(missing_ok=True)
    if coverage:
        command.append(f"+verilator+coverage+file+{coverage_file}")
    log = out_dir / f"{run.name}.log"
    start = time.monotonic()
    try:
        with open(log, "w") as handle:
            handle.write(" ".join(command) + "\n")
            handle.flush()
            result = run_group(command, test.root, handle, RUN_TIMEOUT, stdin=subprocess.DEVNULL)
    except subprocess.TimeoutExpired:
        run.status = "timeout"
        run.detail = f"no finish within {RUN_TIMEOUT} s, log {log}"
        return
    elapsed = time.monotonic() - start
    text = log.read_text(errors="replace")
    passed_line = any(line.strip() == PASS_LINE for line in text.splitlines())
    if result.returncode == 0 and passed_line:
        run.status = "pass"
        run.detail = f"{elapsed:.1f} s"
    else:
        run.status = "fail"
        errors = [line for line in text.splitlines()
                  if "%Error" in line or "%Fatal" in line or "Assertion failed" in line]
        reason = errors[0].strip() if errors else (
            "no TEST PASSED line" if result.returncode == 0 else f"exit code {result.returncode}")
        run.detail = f"{reason}, log {log}"


def build_and_report(test, build_dir, size, coverage):
    """Build one test and mark its runs when the build fails; return True when it built."""
    ok, message = build(test, build_dir, size=size, coverage=coverage)
    if not ok:
        say(f"BUILD ERROR {test.name}: {message}")
        for run in test.runs:
            run.status = "build error"
            run.detail = message.splitlines()[0]
        if not test.runs:
            test.runs.append(Run(test, "build", [], test.name))
            test.runs[0].status = "build error"
            test.runs[0].detail = message
        return False
    say(f"built {test.name}")
    return True


def run_and_report(run, build_dir, size, coverage):
    run_one(run, build_dir, size, coverage)
    say(f"{'PASS' if run.status == 'pass' else run.status.upper()} {run.full_name}"
        f" ({run.detail})")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=Path(__file__).resolve().parent.parent, type=Path)
    parser.add_argument("--build", default="build", help="build folder, relative to the root")
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("JOBS") or os.cpu_count() or 2))
    parser.add_argument("--test", default="", help="glob on test names, or test/run")
    parser.add_argument("--size", default="full", choices=sorted(SIZE_DEFINES),
                        help="design size the tests are built at")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and user coverage, one data file per run")
    arguments = parser.parse_args()

    root = arguments.root.resolve()
    build_dir = (root / arguments.build).resolve()
    tests = discover(root)
    names = [test.name for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        print(f"test folder names are not unique: {', '.join(duplicates)}")
        return 1
    # A glob with a slash picks runs inside the matching tests, as "top/rw_*", and commas
    # separate several globs
    if arguments.test:
        patterns = [pattern.partition("/")[::2] for pattern in arguments.test.split(",")]
        chosen = []
        for test in tests:
            globs = [run_glob for test_glob, run_glob in patterns
                     if fnmatch.fnmatch(test.name, test_glob)]
            if not globs:
                continue
            if all(globs):
                test.runs = [run for run in test.runs
                             if any(fnmatch.fnmatch(run.name, run_glob) for run_glob in globs)]
            if test.runs or test.problem:
                chosen.append(test)
        tests = chosen
    known, known_errors = read_known_failures(root)
    if not tests:
        print("no test found")
        print("0 passed, 0 failed")
        return 1

    run_count = sum(len(test.runs) for test in tests)
    print(f"running {len(tests)} tests, {run_count} runs, {arguments.jobs} at a time, "
          f"{arguments.size} size", flush=True)
    # Build the tests, then start the runs of each test as soon as it has built, so
    # that the runs of one test share the cores too
    workers = max(1, arguments.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=workers) as run_pool:
        builds = {build_pool.submit(build_and_report, test, build_dir, arguments.size,
                                     arguments.coverage): test for test in build_order(tests)}
        run_futures = []
        for future in concurrent.futures.as_completed(builds):
            if future.result():
                test = builds[future]
                run_futures += [run_pool.submit(run_and_report, run, build_dir, arguments.size,
                                                arguments.coverage)
                                for run in test.runs]
        for future in run_futures:
            future.result()

    # Sort the results against the known failures
    runs = [run for test in tests for run in test.runs]
    passed = failed = 0
    unexpected = []
    print("\nsummary")
    for run in runs:
        reason = known.get(run.full_name) or known.get(run.test.name)
        if run.status == "pass":
            passed += 1
            if reason:
                print(f"  UNEXPECTED PASS {run.full_name} (listed as known: {reason})")
                unexpected.append(run)
        else:
            failed += 1
            if reason:
                print(f"  KNOWN FAIL {run.full_name}: {run.status}, {run.detail} ({reason})")
            else:
                print(f"  FAIL {run.full_name}: {run.status}, {run.detail}")
                unexpected.append(run)

    # Report list entries that match nothing, so the list stays honest
    all_names = {test.name for test in discover(root)}
    for entry in sorted(known):
        test_name = entry.split("/", 1)[0]
        if test_name not in all_names:
            known_errors.append(f"{KNOWN_FAILURES}: {entry} matches no test")
        elif "/" in entry and not any(run.full_name == entry for test in discover(root)
                                      if test.name == test_name for run in test.runs):
            known_errors.append(f"{KNOWN_FAILURES}: {entry} matches no run")
    for error in known_errors:
        print(f"  {error}")

    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected or known_errors else 0


if __name__ == "__main__":
    sys.exit(main())
