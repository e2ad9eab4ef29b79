#!/usr/bin/env python3
"""Run every task of every dv/formal/*/*.sby in its own work folder and summarise."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

FORMAL_DIR = Path(__file__).resolve().parent
DEFAULT_DEPTH = 20

# Programs behind each engine and solver name of an [engines] line
SOLVERS = {
    "yices": "yices-smt2",
    "boolector": "boolector",
    "bitwuzla": "bitwuzla",
    "z3": "z3",
    "cvc4": "cvc4",
    "cvc5": "cvc5",
    "mathsat": "mathsat",
}
ENGINES = {"abc": "yosys-abc", "aiger": "yosys-abc", "btor": "yosys-btor"}


def sby_files():
    return sorted(FORMAL_DIR.glob("*/*.sby"))


def tasks_of(sby):
    """Task names of a .sby file, or [None] for a file without tasks."""
    listed = subprocess.run(["sby", "--dumptasks", sby.name], cwd=sby.parent, capture_output=True,
                            text=True, check=True).stdout.split()
    return listed or [None]


def config_of(sby, task):
    """The file's configuration as sby sees it for one task."""
    command = ["sby", "--dumpcfg", sby.name] + ([task] if task else [])
    text = subprocess.run(command, cwd=sby.parent, capture_output=True, text=True,
                          check=True).stdout
    sections = {}
    section = None
    for line in text.splitlines():
        heading = re.match(r"^\[(\w+)\]", line)
        if heading:
            section = heading.group(1)
            sections[section] = []
        elif section and line.strip() and not line.strip().startswith("#"):
            sections[section].append(line.strip())
    return sections


def depth_of(config):
    for line in config.get("options", []):
        words = line.split()
        if words[0] == "depth":
            return int(words[1])
    return DEFAULT_DEPTH


def programs_of(config):
    """Solver and engine programs that the [engines] section names."""
    programs = set()
    for line in config.get("engines", []):
        words = [word for word in line.split() if not word.startswith("-")]
        if not words:
            continue
        if words[0] == "smtbmc":
            solver = words[1] if len(words) > 1 else "yices"
            programs.add(SOLVERS.get(solver, solver))
        elif words[0] in ENGINES:
            programs.add(ENGINES[words[0]])
    return programs


def check_tools():
    """Fail unless sby and every solver that a .sby file names are on PATH."""
    if shutil.which("sby") is None:
        print("formal: sby is not on PATH", file=sys.stderr)
        return False
    needed = {"yosys"}
    for sby in sby_files():
        for task in tasks_of(sby):
            needed |= programs_of(config_of(sby, task))
    missing = sorted(program for program in needed if shutil.which(program) is None)
    for program in missing:
        print(f"formal: {program} is not on PATH", file=sys.stderr)
    return not missing


def run_task(sby, task, build_dir, timeout):
    """One sby task in its own folder. Anything but PASS with exit code 0 is a failure."""
    name = sby.parent.name + ("/" + task if task else "")
    work = build_dir / (sby.parent.name + "_" + sby.stem + ("_" + task if task else ""))
    log = build_dir / (work.name + ".log")
    depth = depth_of(config_of(sby, task))
    command = ["sby", "-f", "-d", str(work), sby.name] + ([task] if task else [])
    start = time.monotonic()
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=sby.parent, stdout=output, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # sby starts the solvers in its own process group
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - start
    if code is None:
        result = "TIMEOUT"
    else:
        status = work / "status"
        words = status.read_text().split() if status.is_file() else []
        result = words[0] if words else "ERROR"
        if result == "PASS" and code != 0:
            result = "ERROR"
    return name, result, depth, seconds, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=Path("build/formal"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=1800.0,
                        help="seconds a task may run before it counts as failed")
    parser.add_argument("--check-tools", action="store_true",
                        help="only check that sby and the named solvers are on PATH")
    args = parser.parse_args()

    try:
        if not check_tools():
            return 1
        if args.check_tools:
            return 0
        jobs = [(sby, task) for sby in sby_files() for task in tasks_of(sby)]
    except subprocess.CalledProcessError as error:
        # A .sby file that sby cannot read
        print(f"formal: {' '.join(error.cmd)} failed: {error.stderr.strip()}", file=sys.stderr)
        return 1

    if not jobs:
        print("formal: no .sby file under dv/formal", file=sys.stderr)
        return 1
    args.build_dir.mkdir(parents=True, exist_ok=True)
    build_dir = args.build_dir.resolve()

    failed = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_task, sby, task, build_dir, args.timeout) for sby, task in jobs]
        for future in as_completed(futures):
            name, result, depth, seconds, log = future.result()
            print(f"formal: {name} {result} at depth {depth} in {seconds:.0f} s", flush=True)
            if result != "PASS":
                failed.append(name)
                print(f"formal: {name} log in {log}", file=sys.stderr)

    print(f"formal: {len(jobs) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
