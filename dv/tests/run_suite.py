#!/usr/bin/env python3
"""Run top-level tests one simulator process each, in parallel, on one compiled model per build."""

import argparse
import ast
import json
import os
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TESTS_DIR = Path(__file__).resolve().parent
COMPILE_TIMEOUT = 1800


def tests_in(module):
    """Names of the pyuvm tests a module defines, in file order."""
    tree = ast.parse((TESTS_DIR / f"{module}.py").read_text())
    names = []
    for node in tree.body:
        if not isinstance(node, ast.ClassDef):
            continue
        for decorator in node.decorator_list:
            if isinstance(decorator, ast.Call):
                decorator = decorator.func
            if ast.unparse(decorator) == "pyuvm.test":
                names.append(node.name)
    return names


def run_group(command, log, timeout, **options):
    """Run a command in its own process group; returns the exit code (None after a time-out)
    and the CPU seconds of the command and its children.

    A time-out kills the whole group, because the simulator is a grandchild of make and would
    otherwise run on.
    """
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                               **options)
    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop)
    timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        log.write(f"\ntimed out after {timeout} s\n")
        return None, cpu
    return process.returncode, cpu


def outcome(results):
    """pass, fail or missing, from a cocotb results file."""
    if not results.is_file():
        return "missing"
    cases = ElementTree.parse(results).getroot().findall(".//testcase")
    if not cases:
        return "missing"
    for case in cases:
        if case.find("failure") is not None or case.find("error") is not None:
            return "fail"
    return "pass"


class Suite:
    """One build: its make command, results folder and compiled model."""

    def __init__(self, spec, out, make_args):
        build, _, modules = spec.partition(":")
        self.build, _, self.label = build.partition("/")
        self.label = self.label or self.build
        self.modules = modules.split(",")
        self.out = out / self.label
        (self.out / "logs").mkdir(parents=True, exist_ok=True)
        self.make = ["make", "-C", str(TESTS_DIR), f"GV_BUILD={self.build}", *make_args]
        self.keep = []
        self.compile_cpu = 0.0

    def compile(self):
        log_path = self.out / "logs" / "compile.log"
        with open(log_path, "w") as log:
            returncode, self.compile_cpu = run_group([*self.make, "model"], log, COMPILE_TIMEOUT)
        if returncode != 0:
            return f"compile failed, see {log_path}"

        # The RTL may change while the suite runs, so the tests keep the model compiled here
        where = subprocess.run([*self.make, "--no-print-directory", "-s", "model-dir"],
                               capture_output=True, text=True)
        model_dir = where.stdout.strip().splitlines()[-1]
        self.keep = ["-o", f"{model_dir}/Vtop.mk", "-o", f"{model_dir}/Vtop"]
        return None

    def run(self, module, name, timeout):
        results = self.out / f"{module}.{name}.xml"
        log_path = self.out / "logs" / f"{module}.{name}.log"
        results.unlink(missing_ok=True)
        command = [*self.make, *self.keep, "sim", f"COCOTB_TEST_MODULES={module}",
                   f"COCOTB_RESULTS_FILE={results}"]
        env = dict(os.environ, COCOTB_TEST_FILTER=f"^{module}\\.{name}$")
        start = time.monotonic()
        with open(log_path, "w") as log:
            returncode, cpu = run_group(command, log, timeout, env=env)
        status = "timeout" if returncode is None else outcome(results)
        return status, time.monotonic() - start, log_path, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suite", action="append", required=True,
                        help="build[/label]:module,module (label names the results folder)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--out", required=True, help="folder for results and logs")
    parser.add_argument("make_args", nargs="*", help="extra NAME=value arguments for make")
    args = parser.parse_intermixed_args()

    out = Path(args.out).resolve()
    suites = [Suite(spec, out, args.make_args) for spec in args.suite]

    # Compile every build at once, then run every test on its own so an RTL assertion stops
    # only that test
    with ThreadPoolExecutor(len(suites)) as pool:
        errors = list(pool.map(Suite.compile, suites))
    cases = []
    for suite, error in zip(suites, errors):
        if error:
            print(f"suite {suite.label}: {error}")
            continue
        cases += [(suite, module, name) for module in suite.modules for name in tests_in(module)]
    if not cases:
        print("no tests to run")
        return 1

    # Longest first, from the durations of the last run, to keep the tail short
    timing_path = out / "durations.json"
    durations = json.loads(timing_path.read_text()) if timing_path.is_file() else {}

    def key(case):
        return f"{case[0].label}.{case[1]}.{case[2]}"

    order = sorted(cases, key=lambda case: -durations.get(key(case), 0.0))

    def run(case):
        suite, module, name = case
        return case, *suite.run(module, name, args.timeout)

    rows = {}
    with ThreadPoolExecutor(max(1, args.jobs)) as pool:
        for case, status, seconds, log_path, _ in pool.map(run, order):
            rows[key(case)] = (case, status, seconds, log_path)
            durations[key(case)] = round(seconds, 1)
    timing_path.write_text(json.dumps(durations, indent=1, sort_keys=True))

    # Known issues: "tests/<module>.<test> reason" lines run but do not fail the suite
    known = {}
    known_path = Path(__file__).resolve().parent.parent / "known_issues.txt"
    if known_path.is_file():
        for line in known_path.read_text().splitlines():
            entry, _, reason = line.strip().partition(" ")
            if entry.startswith("tests/") and "." in entry:
                known[entry.removeprefix("tests/")] = reason.strip()
    failed = 0
    for case in cases:
        (suite, module, name), status, seconds, log_path = rows[key(case)]
        known_reason = known.get(f"{module}.{name}")
        if status != "pass" and known_reason is None:
            failed += 1
        note = "" if status == "pass" else f"  {log_path}"
        if status != "pass" and known_reason is not None:
            note += f"  known issue: {known_reason}"
        print(f"{suite.label:14} {module:12} {name:28} {status:8} {seconds:6.1f} s{note}")
    failed += sum(1 for error in errors if error)
    print(f"{len(cases)} tests, {failed} not passed" + ("" if not any(errors) else ", compile failed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
