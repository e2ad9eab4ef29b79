#!/usr/bin/env python3
"""Run every unit and top-level test folder under dv/ and summarise the results."""

import argparse
import fnmatch
import hashlib
import json
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

DV_DIR = Path(__file__).resolve().parent
GROUPS = ("unit", "tests")
# Variables of a calling make stay out of the folder runs, see dv/mutants/run.py
INHERITED = ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES", "MAKELEVEL", "BUILD_DIR")


IGNORED = ("build", "sim_build", "__pycache__", "results.xml", "*.vcd", "*.fst", "*.pyc")


def tree_fingerprint(repo):
    """Hash of the sources a test run sees, so a later run can tell it checks the same tree."""
    digest = hashlib.sha256()
    for top in ("rtl", "dv", "Makefile"):
        paths = [repo / top] if (repo / top).is_file() else sorted((repo / top).rglob("*"))
        for path in paths:
            relative = path.relative_to(repo)
            if any(fnmatch.fnmatch(part, pattern) for part in relative.parts for pattern in IGNORED):
                continue
            if path.is_file():
                digest.update(str(relative).encode() + b"\0" + path.read_bytes() + b"\0")
    return digest.hexdigest()


def is_test_folder(folder):
    return (folder / "Makefile").is_file() or bool(list(folder.glob("test_*.py")))


def find_tests(only):
    """Test folders: dv/unit/<unit>/ and dv/tests/ itself or its subfolders."""
    tests = []
    for group in GROUPS:
        root = DV_DIR / group
        if not root.is_dir():
            continue
        if is_test_folder(root):
            candidates = [(group, root)]
        else:
            candidates = [(f"{group}/{folder.name}", folder)
                          for folder in sorted(root.iterdir()) if folder.is_dir()]
        for test_id, folder in candidates:
            if only and not any(test_id.startswith(prefix) for prefix in only):
                continue
            if is_test_folder(folder):
                tests.append((test_id, folder))
    return tests


def read_known_issues():
    known = {}
    path = DV_DIR / "known_issues.txt"
    if path.is_file():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            test_id, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"known_issues.txt: {test_id} has no reason")
            known[test_id] = reason.strip()
    return known


def assertions_enabled(folder):
    """A folder must build through common.mk or pass --assert itself."""
    text = ""
    for path in [folder / "Makefile", *folder.glob("test_*.py")]:
        if path.is_file():
            text += path.read_text()
    return "common.mk" in text or "--assert" in text or "gv_runner" in text


def run_one(folder, seed, build_dir, timeout, log_path):
    env = {name: value for name, value in os.environ.items() if name not in INHERITED}
    env["SEED"] = str(seed)
    env["COCOTB_RANDOM_SEED"] = str(seed)
    env["GV_BUILD_DIR"] = str(build_dir)
    env["PYTHONDONTWRITEBYTECODE"] = "1"
    if (folder / "Makefile").is_file():
        command = ["make", "-C", str(folder)]
    else:
        command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", str(folder)]
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, env=env,
                                    timeout=timeout, cwd=folder)
        except subprocess.TimeoutExpired:
            return "timeout"
    return "pass" if result.returncode == 0 else "fail"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-dir", default=str(DV_DIR.parent / "build"))
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test folder")
    parser.add_argument("--jobs", type=int, default=1, help="test folders run at once")
    parser.add_argument("only", nargs="*", help="test id prefixes, e.g. unit/gv_fifo")
    args = parser.parse_args()

    build_dir = Path(args.build_dir).resolve()
    log_dir = build_dir / "test_logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    tests = find_tests(args.only)
    known = read_known_issues()
    fingerprint = tree_fingerprint(DV_DIR.parent)

    # Longest folders first, from the last run's times, so that the slowest does not start last
    status_path = build_dir / "test_status.json"
    previous = json.loads(status_path.read_text()) if status_path.is_file() else {}
    seconds = previous.get("seconds", {})
    tests.sort(key=lambda test: -seconds.get(test[0], 0.0))
    if not tests:
        print("test: no test folders found under dv/unit or dv/tests")
        return 1

    def run(test):
        test_id, folder = test
        log_path = log_dir / (test_id.replace("/", "_") + ".log")
        start = time.monotonic()
        if assertions_enabled(folder):
            status = run_one(folder, args.seed, build_dir, args.timeout, log_path)
        else:
            log_path.write_text("assertions are not enabled: include dv/common.mk or pass --assert\n")
            status = "fail"
        return test_id, status, time.monotonic() - start, log_path

    failures = 0
    rows = []
    statuses = {}
    with ThreadPoolExecutor(max(1, args.jobs)) as pool:
        for test_id, status, elapsed, log_path in pool.map(run, tests):
            if status != "pass" and test_id in known:
                verdict = f"known issue ({known[test_id]})"
            elif status != "pass":
                verdict = f"FAILED, log {log_path}"
                failures += 1
            elif test_id in known:
                verdict = "passes, remove it from known_issues.txt"
            else:
                verdict = "passed"
            rows.append(test_id)
            statuses[test_id] = status
            seconds[test_id] = round(elapsed, 1)
            print(f"test: {test_id:32} {status:8} {elapsed:7.1f} s  {verdict}", flush=True)

    # The mutant runner takes passing folders of this tree and seed as its baselines
    folders = previous.get("folders", {}) if previous.get("tree") == fingerprint and previous.get("seed") == args.seed else {}
    folders.update(statuses)
    status_path.write_text(json.dumps({"tree": fingerprint, "seed": args.seed, "folders": folders,
                                       "seconds": seconds}, indent=1))

    print(f"test: {len(rows)} folders, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
