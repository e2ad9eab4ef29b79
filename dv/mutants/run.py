#!/usr/bin/env python3
"""Apply each mutant of mutants.md to a copy of the repository and run its test.

A mutant is killed when its catching test reports a failure. A build error,
a missing result or a timeout is an error, never a kill. The catching test
must pass on an unmutated copy first.
"""

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
sys.path.insert(0, str(REPO / "dv"))
from run_tests import tree_fingerprint  # noqa: E402
COPIED = ("rtl", "dv", "Makefile")
# Make variables of a calling make (BUILD_DIR=... on its command line travels in MAKEFLAGS) must
# not reach the copy, or a folder Makefile that uses the same name writes its results outside it.
INHERITED = ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES", "MAKELEVEL", "BUILD_DIR")
IGNORED = shutil.ignore_patterns("build", "sim_build", "__pycache__", "results.xml", "*.vcd", "*.fst")


def read_list(path):
    entries = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, rest = line.partition(" ")
                entries[key] = rest.strip()
    return entries


def unquote(cell):
    cell = cell.strip()
    match = re.match(r"^(`+) ?(.*?) ?\1$", cell)
    if match:
        cell = match.group(2)
    return cell.replace("\\|", "|")


def read_table():
    rows = []
    for line in (HERE / "mutants.md").read_text().splitlines():
        if not re.match(r"^\| *M\d+ ", line):
            continue
        cells = [cell.strip() for cell in re.split(r"(?<!\\)\|", line)[1:-1]]
        mutant_id, unit, file, number, old, new, kind, test = cells[:8]
        commit = cells[9] if len(cells) > 9 else ""
        rows.append({"id": mutant_id, "unit": unit, "file": file, "line": int(number),
                     "old": unquote(old), "new": unquote(new), "kind": kind, "test": test,
                     "commit": commit})
    return rows


def make_copy(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPIED:
        source = REPO / name
        if source.is_dir():
            shutil.copytree(source, folder / name, ignore=IGNORED)
        elif source.is_file():
            shutil.copy2(source, folder / name)


def occurrence(row):
    """Which of the lines that read the row's old text it was, in the file at its run-on commit.

    Returns (index, count), or None when the commit is unknown or its file does not read so.
    """
    if not re.fullmatch(r"[0-9a-f]{7,40}", row["commit"]):
        return None
    shown = subprocess.run(["git", "-C", str(REPO), "show", f"{row['commit']}:{row['file']}"],
                           capture_output=True, text=True)
    if shown.returncode != 0:
        return None
    lines = [line.strip() for line in shown.stdout.split("\n")]
    if row["line"] > len(lines) or lines[row["line"] - 1] != row["old"]:
        return None
    matches = [number for number, line in enumerate(lines, 1) if line == row["old"]]
    return matches.index(row["line"]), len(matches)


def carried(row):
    """The row's line carried through the diff from its run-on commit to the working tree.

    Returns None when the commit is unknown or a hunk of the diff changed the line itself.
    """
    if not re.fullmatch(r"[0-9a-f]{7,40}", row["commit"]):
        return None
    diff = subprocess.run(["git", "-C", str(REPO), "diff", "-U0", row["commit"], "--", row["file"]],
                          capture_output=True, text=True)
    if diff.returncode != 0:
        return None
    number = row["line"]
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff.stdout, re.MULTILINE):
        old_start = int(hunk.group(1))
        old_count = int(hunk.group(2)) if hunk.group(2) is not None else 1
        new_count = int(hunk.group(4)) if hunk.group(4) is not None else 1
        # A hunk without old lines inserts after old_start
        if old_count == 0:
            if old_start < number:
                shift += new_count
        elif number >= old_start + old_count:
            shift += new_count - old_count
        elif number >= old_start:
            return None
    return number + shift


def locate(root, row):
    """Line number of the row's old text under root, or None when the line is gone.

    The recorded line wins if it still reads as recorded. Otherwise the old text must occur on
    exactly one line of the file, because a moved line is the same fault and an ambiguous one is not.
    A text that several lines share is told apart by its rank among them at the row's run-on commit,
    as long as the file still has as many such lines, and otherwise by the diff from that commit.
    """
    path = root / row["file"]
    if not path.is_file():
        return None
    lines = [line.strip() for line in path.read_text().split("\n")]
    if row["line"] <= len(lines) and lines[row["line"] - 1] == row["old"]:
        return row["line"]
    matches = [number for number, line in enumerate(lines, 1) if line == row["old"]]
    if len(matches) == 1:
        return matches[0]
    rank = occurrence(row) if matches else None
    if rank and rank[1] == len(matches):
        return matches[rank[0]]
    # Lines of the same text were added or removed, so follow the diff from the run-on commit
    number = carried(row) if rank else None
    if number in matches:
        return number
    return None


def apply(folder, row):
    number = locate(folder, row)
    if number is None:
        return "line gone"
    path = folder / row["file"]
    lines = path.read_text().split("\n")
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


def relocate():
    """Bring the line numbers of moved rows up to date in mutants.md and list the gone rows."""
    table = HERE / "mutants.md"
    text = table.read_text().split("\n")
    rows = {row["id"]: row for row in read_table()}
    gone = []
    for index, line in enumerate(text):
        match = re.match(r"^\| *(M\d+) ", line)
        if not match:
            continue
        row = rows[match.group(1)]
        number = locate(REPO, row)
        if number is None:
            gone.append(row["id"])
        elif number != row["line"]:
            cells = re.split(r"(?<!\\)\|", line)
            cells[4] = f" {number} "
            text[index] = "|".join(cells)
            print(f"mutants: {row['id']} moved from line {row['line']} to {number}")
    table.write_text("\n".join(text))
    for mutant_id in gone:
        print(f"mutants: {mutant_id} line gone, to be removed from the table")
    return 1 if gone else 0


def failures_in(results):
    """Names of the failed test cases over all result files, None without any file."""
    if not results:
        return None
    failed = []
    for path in results:
        try:
            tree = ElementTree.parse(path)
        except ElementTree.ParseError:
            return None
        for case in tree.iter("testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                failed.append(case.get("name", "?"))
    return failed


# cocotb's report of a failing test, as it finishes
FAILED_TEST = re.compile(r"^\s*[\d.]+\w*s\s+\w+\s+cocotb\.regression\s+(\S+) failed\s*$", re.MULTILINE)
# A simulator stopped by an assertion of the RTL or of a testbench
ASSERTION = re.compile(r"^%Error: .*Assertion failed.*$|^.*Assertion failed in .*$", re.MULTILINE)


def run_logged(command, env, cwd, log_path, timeout, stop_at_failure):
    """Run one test command into its log; returns the exit code, "timeout" or "stopped".

    With stop_at_failure, the run is ended at the first failing test, because one failure
    already kills a mutant and the remaining tests of the folder would only cost time.
    """
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=env, cwd=cwd,
                                   start_new_session=True)
        deadline = time.monotonic() + timeout
        while process.poll() is None:
            time.sleep(1)
            stopped = stop_at_failure and FAILED_TEST.search(log_path.read_text(errors="replace"))
            if stopped or time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return ("stopped", stopped.group(1)) if stopped else "timeout"
    return process.returncode


def run_test(folder, test, seed, timeout, stop_at_failure=False):
    """Return pass, fail with the failing test, or an error text for one test folder in a copy."""
    # A test is a dv-relative folder, or folder:module for one top-level test module
    test_path, _, module = test.partition(":")
    test_dir = folder / "dv" / test_path
    if not test or not test_dir.is_dir():
        return f"error: no test folder dv/{test_path}"
    env = {name: value for name, value in os.environ.items() if name not in INHERITED}
    env.update({"SEED": str(seed), "COCOTB_RANDOM_SEED": str(seed),
                "GV_BUILD_DIR": str(folder / "build"), "PYTHONDONTWRITEBYTECODE": "1"})
    if module:
        command = ["make", "-C", str(test_dir), "sim", "GV_BUILD=large",
                   f"COCOTB_TEST_MODULES={module}"]
    elif (test_dir / "Makefile").is_file():
        command = ["make", "-C", str(test_dir)]
    else:
        command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", str(test_dir)]
    returncode = run_logged(command, env, test_dir, folder / "run.log", timeout, stop_at_failure)
    if returncode == "timeout":
        return "error: timeout"
    if isinstance(returncode, tuple):
        return f"fail {returncode[1]}"
    results = list((folder / "build").rglob("*.xml")) + list(test_dir.rglob("results*.xml"))
    failed = failures_in(results)
    if failed:
        return f"fail {failed[0]}"
    # An assertion that stops a simulator may leave no failed test case (a plain Verilator binary
    # writes no results file at all), and it still catches the fault
    if returncode != 0 or failed is None:
        assertion = ASSERTION.search((folder / "run.log").read_text(errors="replace"))
        if assertion:
            return f"fail assertion: {assertion.group(0).strip()[:120]}"
    if failed is None:
        return "error: no test results (build error?)"
    if returncode != 0:
        return "error: test run failed without a failing test case"
    return "pass"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=str(REPO / "build" / "mutants"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per test run")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--all", action="store_true", help="every row, not only enabled units")
    parser.add_argument("--test-status", default=None,
                        help="status file of make test on this tree (default: test_status.json next to the build folder)")
    parser.add_argument("--relocate", action="store_true",
                        help="rewrite the line numbers of moved rows in mutants.md, list gone rows, run nothing")
    parser.add_argument("ids", nargs="*", help="only these mutant ids")
    args = parser.parse_args()
    if args.relocate:
        return relocate()

    build_dir = Path(args.build_dir).resolve()
    enabled = read_list(HERE / "enabled.txt")
    waived = read_list(HERE / "waived.txt")
    # A misspelt or renamed unit would drop its rows from CI without a word
    units = {row["unit"] for row in read_table()}
    missing = sorted(set(enabled) - units)
    if missing:
        print(f"mutants: enabled units without a row in mutants.md: {', '.join(missing)}")
        return 1
    rows = [row for row in read_table()
            if (args.all or row["unit"] in enabled) and (not args.ids or row["id"] in args.ids)]
    # An equivalent row always survives, so it runs only when asked for by id
    for row in rows:
        if row["id"] in waived and not args.ids:
            print(f"mutants: {row['id']} equivalent, not run ({waived[row['id']]})")
    rows = [row for row in rows if args.ids or row["id"] not in waived]
    if not rows:
        print("mutants: no rows for the enabled units, nothing to run")
        return 0

    # A unit folder that make test has just passed on this tree and seed needs no second baseline.
    # A single top-level module runs in one process here but one process per test there, so
    # it always gets its own baseline.
    status_path = Path(args.test_status) if args.test_status else build_dir.parent / "test_status.json"
    passed = set()
    if status_path.is_file():
        status = json.loads(status_path.read_text())
        if status.get("seed") == args.seed and status.get("tree") == tree_fingerprint(REPO):
            passed = {test for test, outcome in status.get("folders", {}).items() if outcome == "pass"}

    # Baseline: every catching test must pass without a mutant
    def baseline(test):
        if ":" not in test and test in passed:
            print(f"mutants: baseline dv/{test} passed in make test", flush=True)
            return test, "pass"
        folder = build_dir / ("base_" + test.replace("/", "_").replace(":", "_"))
        make_copy(folder)
        start = time.monotonic()
        outcome = run_test(folder, test, args.seed, args.timeout)
        print(f"mutants: baseline dv/{test} {outcome} in {time.monotonic() - start:.0f} s", flush=True)
        return test, outcome

    with ThreadPoolExecutor(args.jobs) as pool:
        baselines = dict(pool.map(baseline, sorted({row["test"] for row in rows})))

    def mutant(row):
        if baselines[row["test"]] != "pass":
            return row, f"error: dv/{row['test']} fails without the mutant"
        folder = build_dir / row["id"]
        make_copy(folder)
        problem = apply(folder, row)
        if problem:
            return row, problem
        start = time.monotonic()
        outcome = run_test(folder, row["test"], args.seed, args.timeout, stop_at_failure=True)
        if outcome.startswith("fail"):
            outcome = "killed by" + outcome[len("fail"):]
        elif outcome == "pass":
            outcome = "survived"
        print(f"mutants: {row['id']} {outcome} in {time.monotonic() - start:.0f} s", flush=True)
        return row, outcome

    with ThreadPoolExecutor(args.jobs) as pool:
        outcomes = list(pool.map(mutant, rows))

    bad = 0
    for row, outcome in outcomes:
        note = ""
        if outcome == "survived" and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
        elif not outcome.startswith("killed"):
            bad += 1
        print(f"mutants: {row['id']} {row['unit']:16} {row['kind']:7} {outcome}{note}")
    killed = sum(outcome.startswith("killed") for _, outcome in outcomes)
    print(f"mutants: {killed} of {len(outcomes)} killed, {bad} survived or in error")
    gone = [row["id"] for row, outcome in outcomes if outcome == "line gone"]
    if gone:
        print(f"mutants: lines gone, rows to remove from the table: {', '.join(gone)}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
